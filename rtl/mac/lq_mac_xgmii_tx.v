// ============================================================================
// lq_mac_xgmii_tx.v : XGMII transmit framing with deficit idle count
// ============================================================================

module lq_mac_xgmii_tx #(
    parameter integer FIFO_W = 71
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              link_ready,
    // tx FIFO read side
    input  wire              fifo_rd_valid,
    input  wire [FIFO_W-1:0] fifo_rd_data,
    output wire              fifo_rd_ready,
    // launch of a held frame
    input  wire              launch,
    // pins
    output reg  [      63:0] xgmii_txd,
    output reg  [       7:0] xgmii_txc,
    output wire              sfd_pulse,
    output reg  [       2:0] sfd_lane,
    output wire              done_pulse,
    output wire              underrun
);

  `include "lq_defs.vh"

  localparam integer W_SOF = 64;
  localparam integer W_EOF = 65;
  localparam integer W_NBYTES = 66;
  localparam integer W_HOLD = 70;

  localparam [7:0] START_CHAR = 8'hFB;
  localparam [7:0] TERM_CHAR = 8'hFD;
  localparam [7:0] ERROR_CHAR = 8'hFE;
  localparam [7:0] IDLE_CHAR = 8'h07;
  localparam [63:0] IDLE_WORD = {8{IDLE_CHAR}};
  localparam [63:0] PREAMBLE_WORD = {8'hD5, {6{8'h55}}, START_CHAR};
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;

  localparam integer QUEUE_DEPTH = 8;
  localparam integer COUNT_W = 12;
  localparam integer REM_W = 6;
  localparam signed [REM_W-1:0] REM_LATE = -6'sd8;
  localparam [COUNT_W-1:0] MIN_DATA = LQ_MIN_STORE[COUNT_W-1:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DATA = 2'd1;
  localparam [1:0] ST_DROP = 2'd2;

  // ==========================================================================
  // Prefetch queue
  // ==========================================================================
  // A frame starts only with eight words or its end in the queue, which
  // covers 58 ns of line time against the crossing delay and the egress
  // read slot spacing.
  reg     [FIFO_W-1:0] queue_q                                        [0:QUEUE_DEPTH-1];
  reg     [       7:0] slot_valid_q;
  reg     [       2:0] queue_wr_q;
  reg     [       2:0] queue_rd_q;
  wire    [FIFO_W-1:0] head = queue_q[queue_rd_q];
  wire                 head_valid = slot_valid_q[queue_rd_q];
  wire                 head_sof = head[W_SOF];
  wire                 head_eof = head[W_EOF];
  wire                 head_hold = head[W_HOLD];
  wire    [       3:0] head_nbytes = head[W_NBYTES+:4];
  // an end word without bytes ends a frame that the core cut off
  wire                 head_abort = head_eof && (head_nbytes == 4'd0);
  wire                 queue_full = &slot_valid_q;
  reg     [       7:0] slot_eof;
  wire                 queue_has_end = |(slot_valid_q & slot_eof);
  reg                  pop;

  integer              slot;
  always @(*) begin
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      slot_eof[slot] = queue_q[slot][W_EOF];
    end
  end

  assign fifo_rd_ready = link_ready && !queue_full;
  wire push = fifo_rd_valid && fifo_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 8'd0;
      queue_wr_q   <= 3'd0;
      queue_rd_q   <= 3'd0;
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
        queue_q[slot] <= {FIFO_W{1'b0}};
      end
    end else if (!link_ready) begin
      slot_valid_q <= 8'd0;
      queue_wr_q   <= 3'd0;
      queue_rd_q   <= 3'd0;
    end else begin
      if (push) begin
        queue_q[queue_wr_q] <= fifo_rd_data;
        queue_wr_q          <= queue_wr_q + 1'b1;
      end
      if (pop) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      slot_valid_q <= (slot_valid_q & ~(pop ? (8'd1 << queue_rd_q) : 8'd0)) |
                      (push ? (8'd1 << queue_wr_q) : 8'd0);
    end
  end

  // ==========================================================================
  // Frame words in frame alignment
  // ==========================================================================
  // Each cycle yields one word of the frame stream: the preamble word, then
  // data padded to 60 bytes, the FCS, the terminate and idle. The second
  // stage below shifts the stream by four lanes for a start in lane 4.
  reg [1:0] state_q;
  reg [COUNT_W-1:0] offset_q;
  reg past_end_q;
  reg signed [7:0] pad_end_q;
  reg [31:0] crc_q;
  reg [1:0] launch_count_q;
  reg signed [REM_W-1:0] gap_q;
  reg [1:0] deficit_q;
  reg shift_q;

  // A launch can arrive before its frame is ready and a second one before
  // that frame starts, so launches are counted rather than flagged.
  wire launch_seen = (launch_count_q != 2'd0) || launch;
  wire frame_ready = head_valid && head_sof && (queue_full || queue_has_end);
  wire gap_done = (gap_q <= 6'sd4);
  wire may_start = (state_q == ST_IDLE) && link_ready && gap_done && frame_ready &&
                   (!head_hold || launch_seen);
  wire launch_taken = may_start && head_hold;
  wire start_shift = (gap_q == 6'sd4);

  // End of data and padding relative to this word
  wire data_here = (state_q == ST_DATA) && !past_end_q;
  wire [COUNT_W-1:0] length_here = offset_q + {8'd0, head_nbytes};
  wire short_frame = length_here < MIN_DATA;
  wire signed [5:0] data_end = (data_here && head_eof) ? {2'b00, head_nbytes} :
                               data_here ? 6'sd8 : 6'sd0;
  wire signed [7:0] pad_end_here = short_frame ? $signed(
      MIN_DATA[7:0] - offset_q[7:0]
  ) : $signed(
      {4'd0, head_nbytes}
  );
  wire signed [7:0] pad_end = !past_end_q ? ((data_here && head_eof) ? pad_end_here : 8'sd16) :
                              pad_end_q;

  wire [63:0] head_word = head[63:0];
  reg [63:0] masked_word;
  reg [3:0] crc_bytes;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      masked_word[lane*8+:8] = ($signed({2'b00, lane[3:0]}) < data_end) ? head_word[lane*8+:8] :
          8'h00;
    end
    if (pad_end <= 8'sd0) begin
      crc_bytes = 4'd0;
    end else if (pad_end >= 8'sd8) begin
      crc_bytes = 4'd8;
    end else begin
      crc_bytes = pad_end[3:0];
    end
  end

  wire [31:0] crc_chain[0:8];
  assign crc_chain[0] = crc_q;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_crc
      lq_mac_crc8 u_crc (
          .crc_in (crc_chain[byte_index]),
          .data   (masked_word[byte_index*8+:8]),
          .crc_out(crc_chain[byte_index+1])
      );
    end
  endgenerate

  // crc_bytes never exceeds 8, so bit 3 alone selects the last stage
  wire    [31:0] crc_after = crc_bytes[3] ? crc_chain[8] : crc_chain[{1'b0, crc_bytes[2:0]}];
  wire    [31:0] fcs = ~crc_after;

  // Lane contents past the data
  reg     [63:0] word_out;
  reg     [ 7:0] ctrl_out;
  reg     [ 3:0] term_lane;
  reg            term_here;
  integer        rel;

  always @(*) begin
    word_out  = masked_word;
    ctrl_out  = 8'h00;
    term_here = 1'b0;
    term_lane = 4'd0;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      rel = lane - {{24{pad_end[7]}}, pad_end};
      if ((rel >= 0) && (rel < 4)) begin
        word_out[lane*8+:8] = fcs[rel[1:0]*8+:8];
      end else if (rel == 4) begin
        word_out[lane*8+:8] = TERM_CHAR;
        ctrl_out[lane]      = 1'b1;
        term_here           = 1'b1;
        term_lane           = lane[3:0];
      end else if (rel > 4) begin
        word_out[lane*8+:8] = IDLE_CHAR;
        ctrl_out[lane]      = 1'b1;
      end
    end
  end

  // Deficit idle count
  // The gap is counted in bytes from the stream base of this cycle: twelve
  // after the terminate, moved to a four-byte boundary by taking up to three
  // bytes of deficit or by adding idle.
  wire [4:0] gap_ideal = {1'b0, term_lane} + (shift_q ? 5'd4 : 5'd0) + 5'd12;
  wire [1:0] gap_rem = gap_ideal[1:0];
  wire [2:0] deficit_sum = {1'b0, deficit_q} + {1'b0, gap_rem};
  reg  [4:0] gap_start;
  reg  [1:0] deficit_next;
  // verilator lint_off UNUSEDSIGNAL
  // never negative, because the deficit covers the shortfall here
  wire [2:0] deficit_left = {1'b0, deficit_q} - (3'd4 - {1'b0, gap_rem});
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    if (gap_rem == 2'd0) begin
      gap_start    = gap_ideal;
      deficit_next = deficit_q;
    end else if (deficit_sum <= 3'd3) begin
      gap_start    = {gap_ideal[4:2], 2'b00};
      deficit_next = deficit_sum[1:0];
    end else begin
      gap_start    = {gap_ideal[4:2], 2'b00} + 5'd4;
      deficit_next = deficit_left[1:0];
    end
  end

  // ==========================================================================
  // Stage one: frame stream
  // ==========================================================================
  reg        s1_valid_q;
  reg [63:0] s1_word_q;
  reg [ 7:0] s1_ctrl_q;
  reg        s1_shift_q;
  reg        s1_preamble_q;
  reg        short_now;
  reg        abort_now;
  reg        done_now;

  always @(*) begin
    pop       = 1'b0;
    short_now = 1'b0;
    abort_now = 1'b0;
    done_now  = 1'b0;
    if (!link_ready) begin
      pop = 1'b0;
    end else if (state_q == ST_IDLE) begin
      pop = head_valid && !head_sof;
    end else if (state_q == ST_DATA) begin
      if (!past_end_q) begin
        pop       = head_valid;
        short_now = !head_valid;
        abort_now = head_valid && head_abort;
      end
      done_now = !short_now && !abort_now && term_here;
    end else begin
      pop      = head_valid;
      done_now = head_valid && head_eof && !head_abort;
    end
  end

  assign underrun   = short_now;
  assign done_pulse = done_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      offset_q       <= {COUNT_W{1'b0}};
      past_end_q     <= 1'b0;
      pad_end_q      <= 8'sd0;
      crc_q          <= CRC_INIT;
      launch_count_q <= 2'd0;
      gap_q          <= REM_LATE;
      deficit_q      <= 2'd0;
      shift_q        <= 1'b0;
      s1_valid_q     <= 1'b0;
      s1_word_q      <= IDLE_WORD;
      s1_ctrl_q      <= 8'hFF;
      s1_shift_q     <= 1'b0;
      s1_preamble_q  <= 1'b0;
    end else begin
      s1_valid_q    <= 1'b0;
      s1_word_q     <= IDLE_WORD;
      s1_ctrl_q     <= 8'hFF;
      s1_preamble_q <= 1'b0;

      // gap count, eight bytes a cycle
      if (gap_q > REM_LATE) begin
        gap_q <= gap_q - 6'sd8;
      end

      if (!link_ready) begin
        launch_count_q <= 2'd0;
      end else if (launch && !launch_taken) begin
        launch_count_q <= launch_count_q + 2'd1;
      end else if (!launch && launch_taken) begin
        launch_count_q <= launch_count_q - 2'd1;
      end

      if (!link_ready) begin
        if (state_q == ST_DATA) begin
          // cut off with an error and a terminate
          s1_valid_q <= 1'b1;
          s1_word_q  <= {TERM_CHAR, {7{ERROR_CHAR}}};
          s1_ctrl_q  <= 8'hFF;
          s1_shift_q <= shift_q;
          gap_q      <= 6'sd24;
        end
        state_q <= ST_IDLE;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (may_start) begin
              state_q       <= ST_DATA;
              offset_q      <= {COUNT_W{1'b0}};
              past_end_q    <= 1'b0;
              crc_q         <= CRC_INIT;
              shift_q       <= start_shift;
              s1_valid_q    <= 1'b1;
              s1_word_q     <= PREAMBLE_WORD;
              s1_ctrl_q     <= 8'h01;
              s1_shift_q    <= start_shift;
              s1_preamble_q <= 1'b1;
              // a late start clears the deficit
              if (gap_q < 6'sd0) begin
                deficit_q <= 2'd0;
              end
            end
          end
          ST_DATA: begin
            s1_valid_q <= 1'b1;
            s1_shift_q <= shift_q;
            if (abort_now) begin
              s1_word_q <= {TERM_CHAR, {7{ERROR_CHAR}}};
              s1_ctrl_q <= 8'hFF;
              state_q   <= ST_IDLE;
              gap_q     <= 6'sd24;
            end else if (short_now) begin
              s1_word_q <= {TERM_CHAR, {7{ERROR_CHAR}}};
              s1_ctrl_q <= 8'hFF;
              state_q   <= ST_DROP;
              gap_q     <= 6'sd24;
            end else begin
              s1_word_q <= word_out;
              s1_ctrl_q <= ctrl_out;
              crc_q     <= crc_after;
              offset_q  <= offset_q + 12'd8;
              if (data_here && head_eof) begin
                past_end_q <= 1'b1;
              end
              pad_end_q <= pad_end - 8'sd8;
              if (term_here) begin
                state_q   <= ST_IDLE;
                gap_q     <= $signed({1'b0, gap_start}) - 6'sd8;
                deficit_q <= deficit_next;
              end
            end
          end
          default: begin
            if (pop && head_eof) begin
              state_q <= ST_IDLE;
            end
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Stage two: lane shift and pins
  // ==========================================================================
  reg carry_valid_q;
  reg [31:0] carry_word_q;
  reg [3:0] carry_ctrl_q;
  reg carry_sfd_q;

  wire [31:0] low_word = carry_valid_q ? carry_word_q :
                         (s1_valid_q && s1_shift_q) ? {4{IDLE_CHAR}} : s1_word_q[31:0];
  wire [ 3:0] low_ctrl = carry_valid_q ? carry_ctrl_q :
                         (s1_valid_q && s1_shift_q) ? 4'hF : s1_ctrl_q[3:0];
  wire [31:0] high_word = (s1_valid_q && s1_shift_q) ? s1_word_q[31:0] : s1_word_q[63:32];
  wire [3:0] high_ctrl = (s1_valid_q && s1_shift_q) ? s1_ctrl_q[3:0] : s1_ctrl_q[7:4];

  assign sfd_pulse = (s1_preamble_q && !s1_shift_q) || carry_sfd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_valid_q <= 1'b0;
      carry_word_q  <= {4{IDLE_CHAR}};
      carry_ctrl_q  <= 4'hF;
      carry_sfd_q   <= 1'b0;
      xgmii_txd     <= IDLE_WORD;
      xgmii_txc     <= 8'hFF;
      sfd_lane      <= 3'd0;
    end else begin
      xgmii_txd     <= {high_word, low_word};
      xgmii_txc     <= {high_ctrl, low_ctrl};
      carry_valid_q <= s1_valid_q && s1_shift_q;
      carry_word_q  <= s1_word_q[63:32];
      carry_ctrl_q  <= s1_ctrl_q[7:4];
      carry_sfd_q   <= s1_preamble_q && s1_shift_q;
      if (sfd_pulse) begin
        sfd_lane <= carry_sfd_q ? 3'd3 : 3'd7;
      end
    end
  end

endmodule
