// ============================================================================
// lq_mac_xgmii_rx.v : XGMII receive framing in the rx clock
// ============================================================================

module lq_mac_xgmii_rx #(
    parameter integer FIFO_W = 79
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [      63:0] xgmii_rxd,
    input  wire [       7:0] xgmii_rxc,
    input  wire [      10:0] maxlen,
    input  wire              link_ready,
    output wire              sfd_pulse,
    output reg  [       2:0] sfd_lane,
    output wire              preamble_error,
    output wire              fifo_wr_en,
    output wire [FIFO_W-1:0] fifo_wr_data,
    input  wire              fifo_wr_full
);

  `include "lq_defs.vh"

  // rx FIFO word
  localparam integer W_SOF = 64;
  localparam integer W_EOF = 65;
  localparam integer W_NBYTES = 66;
  localparam integer W_STATUS = 70;
  localparam integer W_SEQ = 73;
  localparam integer W_LOST = 75;
  localparam integer SEQ_W = 2;
  localparam integer LOST_W = 4;

  localparam [7:0] START_CHAR = 8'hFB;
  localparam [7:0] TERM_CHAR = 8'hFD;
  localparam [7:0] ERROR_CHAR = 8'hFE;
  localparam [7:0] PREAMBLE_BYTE = 8'h55;
  localparam [7:0] SFD_BYTE = 8'hD5;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [31:0] CRC_RESIDUE = 32'hDEBB20E3;

  localparam integer COUNT_W = 12;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PRE4 = 2'd1;
  localparam [1:0] ST_DATA = 2'd2;
  localparam [1:0] ST_SKIP = 2'd3;

  // ==========================================================================
  // Input flops and lane decode
  // ==========================================================================
  reg [63:0] rxd_q;
  reg [ 7:0] rxc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_q <= 64'h0707070707070707;
      rxc_q <= 8'hFF;
    end else begin
      rxd_q <= xgmii_rxd;
      rxc_q <= xgmii_rxc;
    end
  end

  reg [7:0] is_pre;
  reg [7:0] is_error;
  reg [7:0] is_end;

  integer lane;
  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      is_pre[lane]   = !rxc_q[lane] && (rxd_q[lane*8+:8] == PREAMBLE_BYTE);
      is_error[lane] = rxc_q[lane] && (rxd_q[lane*8+:8] == ERROR_CHAR);
      // any other control character ends the data
      is_end[lane]   = rxc_q[lane] && (rxd_q[lane*8+:8] != ERROR_CHAR);
    end
  end

  wire              start_lane0 = rxc_q[0] && (rxd_q[7:0] == START_CHAR);
  wire              start_lane4 = rxc_q[4] && (rxd_q[39:32] == START_CHAR);
  wire              sfd_lane3 = !rxc_q[3] && (rxd_q[31:24] == SFD_BYTE);
  wire              sfd_lane7 = !rxc_q[7] && (rxd_q[63:56] == SFD_BYTE);

  // ==========================================================================
  // Start, preamble and SFD
  // ==========================================================================
  reg  [       1:0] state_q;
  reg  [ SEQ_W-1:0] seq_q;
  reg               pend_q;
  reg  [FIFO_W-1:0] pend_word_q;

  wire              start0 = (state_q == ST_IDLE) && start_lane0;
  wire              start4 = (state_q == ST_IDLE) && !start_lane0 && start_lane4;
  wire              pre0_ok = (&is_pre[6:1]) && sfd_lane7;
  wire              pre4_ok = &is_pre[7:5];
  wire              sfd4_ok = (&is_pre[2:0]) && sfd_lane3;
  wire              sfd0_seen = start0 && pre0_ok;
  wire              sfd4_seen = (state_q == ST_PRE4) && sfd4_ok;
  wire              sfd_seen = sfd0_seen || sfd4_seen;
  wire              frame_start = sfd_seen && link_ready && !pend_q;
  wire              frame_lost = sfd_seen && link_ready && pend_q;

  assign sfd_pulse = frame_start;
  assign preamble_error = (start0 && !pre0_ok) || (start4 && !pre4_ok) ||
                          ((state_q == ST_PRE4) && !sfd4_ok);

  // ==========================================================================
  // Data lanes of this cycle
  // ==========================================================================
  // The first data lane is 4 in the SFD cycle of a frame started in lane 4.
  wire    [7:0] considered = sfd4_seen ? 8'hF0 : 8'hFF;
  wire    [7:0] end_lanes = is_end & considered;
  wire          end_found = |end_lanes;
  reg     [3:0] end_lane;
  integer       bit_index;

  always @(*) begin
    end_lane = 4'd8;
    for (bit_index = 7; bit_index >= 0; bit_index = bit_index - 1) begin
      if (end_lanes[bit_index]) begin
        end_lane = bit_index[3:0];
      end
    end
  end

  wire [      7:0] below_end = end_found ? ((8'd1 << end_lane[2:0]) - 8'd1) : 8'hFF;
  wire             end_is_term = !end_found || (rxd_q[{end_lane[2:0], 3'b000}+:8] == TERM_CHAR);
  wire             error_now = (|(is_error & considered & below_end)) || !end_is_term;
  wire [      3:0] first_lane = sfd4_seen ? 4'd4 : 4'd0;
  wire [      3:0] lane_count = end_lane - first_lane;

  // ==========================================================================
  // Word alignment
  // ==========================================================================
  reg              phase4_q;
  reg  [     31:0] part_q;
  reg              first_q;
  reg              tail_q;
  reg  [      3:0] tail_count_q;

  reg              a_valid_q;
  reg  [     63:0] a_word_q;
  reg  [      3:0] a_count_q;
  reg              a_first_q;
  reg              a_last_q;
  reg              a_error_q;
  reg  [SEQ_W-1:0] a_seq_q;

  wire             in_data = (state_q == ST_DATA);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // a frame already under way at reset is skipped
      state_q      <= ST_SKIP;
      seq_q        <= {SEQ_W{1'b0}};
      sfd_lane     <= 3'd0;
      phase4_q     <= 1'b0;
      part_q       <= 32'd0;
      first_q      <= 1'b0;
      tail_q       <= 1'b0;
      tail_count_q <= 4'd0;
      a_valid_q    <= 1'b0;
      a_word_q     <= 64'd0;
      a_count_q    <= 4'd0;
      a_first_q    <= 1'b0;
      a_last_q     <= 1'b0;
      a_error_q    <= 1'b0;
      a_seq_q      <= {SEQ_W{1'b0}};
    end else begin
      a_valid_q <= 1'b0;
      a_first_q <= 1'b0;
      a_last_q  <= 1'b0;
      a_error_q <= 1'b0;
      tail_q    <= 1'b0;

      // state
      case (state_q)
        ST_IDLE: begin
          if (frame_start) begin
            state_q <= ST_DATA;
          end else if (start4 && pre4_ok) begin
            state_q <= ST_PRE4;
          end else if (start0 || start4) begin
            state_q <= ST_SKIP;
          end
        end
        ST_PRE4: begin
          if (frame_start && !end_found) begin
            state_q <= ST_DATA;
          end else if (frame_start) begin
            state_q <= ST_IDLE;
          end else begin
            state_q <= ST_SKIP;
          end
        end
        ST_DATA: begin
          if (end_found) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          if (|rxc_q) begin
            state_q <= ST_IDLE;
          end
        end
      endcase

      // frame start
      if (frame_start) begin
        seq_q    <= seq_q + 1'b1;
        a_seq_q  <= seq_q;
        sfd_lane <= sfd4_seen ? 3'd3 : 3'd7;
        phase4_q <= sfd4_seen;
        first_q  <= 1'b1;
      end

      // words
      if (frame_start && sfd4_seen) begin
        part_q <= rxd_q[63:32];
        if (end_found) begin
          a_valid_q <= 1'b1;
          a_word_q  <= {32'd0, rxd_q[63:32]};
          a_count_q <= lane_count;
          a_first_q <= 1'b1;
          a_last_q  <= 1'b1;
          a_error_q <= error_now;
        end
      end else if (in_data && !phase4_q) begin
        a_valid_q <= 1'b1;
        a_word_q  <= rxd_q;
        a_count_q <= lane_count;
        a_first_q <= first_q;
        a_last_q  <= end_found;
        a_error_q <= error_now;
        first_q   <= 1'b0;
      end else if (in_data) begin
        a_valid_q <= 1'b1;
        a_word_q  <= {rxd_q[31:0], part_q};
        a_first_q <= first_q;
        a_error_q <= error_now;
        first_q   <= 1'b0;
        part_q    <= rxd_q[63:32];
        if (!end_found || (lane_count > 4'd4)) begin
          a_count_q <= 4'd8;
          a_last_q  <= 1'b0;
          tail_q    <= end_found;
        end else begin
          a_count_q <= lane_count + 4'd4;
          a_last_q  <= 1'b1;
        end
        tail_count_q <= lane_count - 4'd4;
      end else if (tail_q) begin
        a_valid_q <= 1'b1;
        a_word_q  <= {32'd0, part_q};
        a_count_q <= tail_count_q;
        a_last_q  <= 1'b1;
      end

      // crossing held in reset
      if (!link_ready) begin
        seq_q <= {SEQ_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // FCS check and strip
  // ==========================================================================
  // The last four bytes are the FCS. The word before the last is held, so
  // the FCS can straddle two words. The end word is written one cycle after
  // the last word, from the registered CRC, and a remainder after that.
  reg [31:0] crc_q;
  wire [31:0] crc_base = a_first_q ? CRC_INIT : crc_q;
  wire [31:0] crc_byte[0:8];

  assign crc_byte[0] = crc_base;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_crc
      lq_mac_crc8 u_crc (
          .crc_in (crc_byte[byte_index]),
          .data   (a_word_q[byte_index*8+:8]),
          .crc_out(crc_byte[byte_index+1])
      );
    end
  endgenerate

  reg  [  COUNT_W-1:0] count_q;
  reg                  error_q;
  reg                  trunc_q;
  reg  [         63:0] held_q;
  reg                  held_valid_q;
  reg                  held_sof_q;
  reg                  end_q;
  reg  [         63:0] last_q;
  reg  [          3:0] last_count_q;
  reg                  rest_q;
  reg  [    SEQ_W-1:0] word_seq_q;
  reg  [LQ_RXST_W-1:0] rest_status_q;

  wire [  COUNT_W-1:0] count_base = a_first_q ? {COUNT_W{1'b0}} : count_q;
  wire [    COUNT_W:0] count_sum = {1'b0, count_base} + {{(COUNT_W - 3) {1'b0}}, a_count_q};
  wire [  COUNT_W-1:0] count_next = count_sum[COUNT_W] ? COUNT_MAX : count_sum[COUNT_W-1:0];

  // middle words past MAXLEN are not stored
  wire                 keep_middle = ({1'b0, count_q} + 13'd8) <= {2'b00, maxlen};

  reg  [LQ_RXST_W-1:0] end_status;
  always @(*) begin
    if (error_q) begin
      end_status = LQ_RXST_PHY;
    end else if (count_q > {1'b0, maxlen}) begin
      end_status = LQ_RXST_OVER;
    end else if (count_q < LQ_MINLEN[COUNT_W-1:0]) begin
      end_status = LQ_RXST_RUNT;
    end else if (crc_q != CRC_RESIDUE) begin
      end_status = LQ_RXST_FCS;
    end else begin
      end_status = LQ_RXST_OK;
    end
  end

  // Write selection
  reg              write_want;
  reg [FIFO_W-1:0] write_word;
  reg              write_rest_next;

  always @(*) begin
    write_want               = 1'b0;
    write_rest_next          = 1'b0;
    write_word               = {FIFO_W{1'b0}};
    write_word[W_SEQ+:SEQ_W] = word_seq_q;
    if (rest_q) begin
      write_want                        = !trunc_q;
      write_word[63:0]                  = last_q;
      write_word[W_EOF]                 = 1'b1;
      write_word[W_NBYTES+:LQ_NBYTES_W] = last_count_q - 4'd4;
      write_word[W_STATUS+:LQ_RXST_W]   = rest_status_q;
    end else if (end_q) begin
      write_want                      = !trunc_q;
      write_word[W_STATUS+:LQ_RXST_W] = end_status;
      if ((last_count_q > 4'd4) && held_valid_q) begin
        write_word[63:0]                  = held_q;
        write_word[W_SOF]                 = held_sof_q;
        write_word[W_STATUS+:LQ_RXST_W]   = LQ_RXST_OK;
        write_word[W_NBYTES+:LQ_NBYTES_W] = 4'd8;
        write_rest_next                   = 1'b1;
      end else if (last_count_q > 4'd4) begin
        write_word[63:0]                  = last_q;
        write_word[W_SOF]                 = 1'b1;
        write_word[W_EOF]                 = 1'b1;
        write_word[W_NBYTES+:LQ_NBYTES_W] = last_count_q - 4'd4;
      end else if (held_valid_q) begin
        write_word[63:0]                  = held_q;
        write_word[W_SOF]                 = held_sof_q;
        write_word[W_EOF]                 = 1'b1;
        write_word[W_NBYTES+:LQ_NBYTES_W] = last_count_q + 4'd4;
      end else begin
        // four bytes or fewer after the SFD, one zero byte stands in
        write_word[W_SOF]                 = 1'b1;
        write_word[W_EOF]                 = 1'b1;
        write_word[W_NBYTES+:LQ_NBYTES_W] = 4'd1;
      end
    end else if (a_valid_q && !a_last_q && held_valid_q) begin
      write_want                        = !trunc_q && keep_middle;
      write_word[63:0]                  = held_q;
      write_word[W_SOF]                 = held_sof_q;
      write_word[W_NBYTES+:LQ_NBYTES_W] = 4'd8;
    end
  end

  wire pend_write = pend_q && link_ready && !fifo_wr_full;
  wire write_fail = write_want && fifo_wr_full;

  assign fifo_wr_en   = pend_write || (write_want && !fifo_wr_full);
  assign fifo_wr_data = pend_q ? pend_word_q : write_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q         <= CRC_INIT;
      count_q       <= {COUNT_W{1'b0}};
      error_q       <= 1'b0;
      trunc_q       <= 1'b1;
      held_q        <= 64'd0;
      held_valid_q  <= 1'b0;
      held_sof_q    <= 1'b0;
      end_q         <= 1'b0;
      last_q        <= 64'd0;
      last_count_q  <= 4'd0;
      rest_q        <= 1'b0;
      rest_status_q <= LQ_RXST_OK;
      word_seq_q    <= {SEQ_W{1'b0}};
      pend_q        <= 1'b0;
      pend_word_q   <= {FIFO_W{1'b0}};
    end else begin
      end_q  <= 1'b0;
      rest_q <= write_rest_next;
      if (write_rest_next) begin
        rest_status_q <= end_status;
      end

      if (a_valid_q) begin
        // a_count_q never exceeds 8, so bit 3 alone selects the last stage
        crc_q   <= a_count_q[3] ? crc_byte[8] : crc_byte[{1'b0, a_count_q[2:0]}];
        count_q <= count_next;
        error_q <= (a_first_q ? 1'b0 : error_q) | a_error_q;
        // A frame whose first word finds an end word still pending is lost
        // and counted with that end word.
        if (a_first_q) begin
          trunc_q      <= pend_q;
          held_valid_q <= 1'b0;
          word_seq_q   <= a_seq_q;
        end
        if (a_last_q) begin
          end_q        <= 1'b1;
          last_q       <= a_word_q;
          last_count_q <= a_count_q;
        end else begin
          held_q       <= a_word_q;
          held_valid_q <= 1'b1;
          held_sof_q   <= a_first_q;
        end
      end
      if (end_q) begin
        held_valid_q <= 1'b0;
      end

      // truncation
      if (write_fail) begin
        trunc_q                          <= 1'b1;
        pend_q                           <= 1'b1;
        pend_word_q                      <= write_word;
        pend_word_q[W_EOF]               <= 1'b1;
        pend_word_q[W_STATUS+:LQ_RXST_W] <= LQ_RXST_OFLOW;
        pend_word_q[W_LOST+:LOST_W]      <= {LOST_W{1'b0}};
      end else if (pend_write) begin
        pend_q <= 1'b0;
      end

      if ((frame_lost || (a_valid_q && a_first_q && pend_q)) &&
          (pend_word_q[W_LOST+:LOST_W] != {LOST_W{1'b1}})) begin
        pend_word_q[W_LOST+:LOST_W] <= pend_word_q[W_LOST+:LOST_W] + 1'b1;
      end

      if (!link_ready) begin
        pend_q  <= 1'b0;
        trunc_q <= 1'b1;
      end
    end
  end

endmodule
