// ============================================================================
// lq_mac_gmii_tx.v : GMII transmit framing in the tx clock
// ============================================================================

module lq_mac_gmii_tx #(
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
    output reg  [       7:0] gmii_txd,
    output reg               gmii_tx_en,
    output reg               gmii_tx_er,
    output wire              sfd_pulse,
    output wire              done_pulse,
    output wire              underrun
);

  `include "lq_defs.vh"

  localparam integer FIELD_SOF = 64;
  localparam integer FIELD_EOF = 65;
  localparam integer FIELD_BYTE_COUNT = 66;
  localparam integer FIELD_HOLD = 70;

  localparam [7:0] PREAMBLE_BYTE = 8'h55;
  localparam [7:0] SFD_BYTE = 8'hD5;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;

  localparam integer QUEUE_DEPTH = 4;
  localparam integer COUNT_W = 12;
  localparam [3:0] GAP_BYTES = LQ_IFG_BYTES[3:0];
  localparam [2:0] PREAMBLE_BYTES = 3'd7;
  localparam [COUNT_W-1:0] PAD_LAST_COUNT = LQ_MIN_STORE[COUNT_W-1:0] - 1'b1;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_PREAMBLE = 3'd1;
  localparam [2:0] STATE_DATA = 3'd2;
  localparam [2:0] STATE_PAD = 3'd3;
  localparam [2:0] STATE_FCS = 3'd4;
  localparam [2:0] STATE_DROP = 3'd5;

  // ==========================================================================
  // Prefetch queue
  // ==========================================================================
  // Four words are taken ahead of the wire. A frame starts on its first
  // word, because the egress hands a 1G frame over only once chunk 0 is
  // written. Its words follow at core rate (three when the outer tag is
  // removed), and chunk 1 has at least 32 byte times to arrive.
  reg [FIFO_W-1:0] queue_q[0:QUEUE_DEPTH-1];
  reg [3:0] slot_valid_q;
  reg [1:0] queue_write_q;
  reg [1:0] queue_read_q;
  wire [FIFO_W-1:0] head = queue_q[queue_read_q];
  wire head_valid = slot_valid_q[queue_read_q];
  wire head_sof = head[FIELD_SOF];
  wire head_eof = head[FIELD_EOF];
  wire head_hold = head[FIELD_HOLD];
  wire [2:0] head_last_byte = head[FIELD_BYTE_COUNT+:3] - 3'd1;
  // an end word without bytes ends a frame that the core cut off
  wire head_abort = head_eof && (head[FIELD_BYTE_COUNT+:4] == 4'd0);
  wire queue_full = &slot_valid_q;
  reg [3:0] slot_eof;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_has_end = |(slot_valid_q & slot_eof);
  /* verilator lint_on UNUSEDSIGNAL */
  reg pop;

  integer slot;
  always @(*) begin
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      slot_eof[slot] = queue_q[slot][FIELD_EOF];
    end
  end

  assign fifo_rd_ready = link_ready && !queue_full;
  wire push = fifo_rd_valid && fifo_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q  <= 4'd0;
      queue_write_q <= 2'd0;
      queue_read_q  <= 2'd0;
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
        queue_q[slot] <= {FIFO_W{1'b0}};
      end
    end else if (!link_ready) begin
      slot_valid_q  <= 4'd0;
      queue_write_q <= 2'd0;
      queue_read_q  <= 2'd0;
    end else begin
      if (push) begin
        queue_q[queue_write_q] <= fifo_rd_data;
        queue_write_q          <= queue_write_q + 1'b1;
      end
      if (pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      slot_valid_q <= (slot_valid_q & ~(pop ? (4'd1 << queue_read_q) : 4'd0)) |
                      (push ? (4'd1 << queue_write_q) : 4'd0);
    end
  end

  // ==========================================================================
  // Framing
  // ==========================================================================
  reg [2:0] state_q;
  reg [3:0] gap_count_q;
  reg [2:0] preamble_count_q;
  reg [2:0] byte_index_q;
  reg [COUNT_W-1:0] data_count_q;
  reg [1:0] fcs_index_q;
  reg [31:0] crc_q;
  reg [1:0] launch_count_q;
  wire [31:0] crc_next;
  reg [7:0] out_byte;
  reg output_enable;
  reg output_error;
  reg crc_step;
  reg start;
  reg sfd_now;
  reg underrun_now;
  reg abort_now;
  reg done_now;

  // A launch can arrive before its frame's first word and a second one
  // before that frame starts, so launches are counted rather than flagged.
  wire launch_seen = (launch_count_q != 2'd0) || launch;
  wire launch_taken = start && head_hold;
  wire frame_ready = head_valid && head_sof;
  wire may_start = (gap_count_q == 4'd0) && frame_ready && (!head_hold || launch_seen);
  wire [7:0] head_byte = head[{1'b0, byte_index_q, 3'b000}+:8];
  wire [31:0] fcs_word = ~crc_q;

  lq_mac_crc8 u_crc (
      .crc_in (crc_q),
      .data   (out_byte),
      .crc_out(crc_next)
  );

  always @(*) begin
    out_byte      = 8'h00;
    output_enable = 1'b0;
    output_error  = 1'b0;
    crc_step      = 1'b0;
    start         = 1'b0;
    sfd_now       = 1'b0;
    underrun_now  = 1'b0;
    abort_now     = 1'b0;
    done_now      = 1'b0;
    pop           = 1'b0;
    if (!link_ready) begin
      // cut off a frame in progress
      output_enable = (state_q != STATE_IDLE) && (state_q != STATE_DROP);
      output_error  = output_enable;
    end else begin
      case (state_q)
        STATE_IDLE: begin
          if (head_valid && !head_sof) begin
            pop = 1'b1;
          end else if (may_start) begin
            start    = 1'b1;
            output_enable  = 1'b1;
            out_byte = PREAMBLE_BYTE;
          end
        end
        STATE_PREAMBLE: begin
          output_enable = 1'b1;
          out_byte = (preamble_count_q == PREAMBLE_BYTES) ? SFD_BYTE : PREAMBLE_BYTE;
          sfd_now = (preamble_count_q == PREAMBLE_BYTES);
        end
        STATE_DATA: begin
          output_enable = 1'b1;
          if (head_valid && head_abort) begin
            abort_now    = 1'b1;
            output_error = 1'b1;
            pop          = 1'b1;
          end else if (head_valid) begin
            out_byte = head_byte;
            crc_step = 1'b1;
            pop      = (byte_index_q == head_last_byte);
          end else begin
            underrun_now = 1'b1;
            output_error = 1'b1;
          end
        end
        STATE_PAD: begin
          output_enable = 1'b1;
          crc_step = 1'b1;
        end
        STATE_FCS: begin
          output_enable = 1'b1;
          out_byte = fcs_word[{fcs_index_q, 3'b000}+:8];
          done_now = (fcs_index_q == 2'd3);
        end
        default: begin
          pop      = head_valid;
          done_now = head_valid && head_eof && !head_abort;
        end
      endcase
    end
  end

  assign sfd_pulse  = sfd_now;
  assign done_pulse = done_now;
  assign underrun   = underrun_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= STATE_IDLE;
      gap_count_q      <= 4'd0;
      preamble_count_q <= 3'd0;
      byte_index_q     <= 3'd0;
      data_count_q     <= {COUNT_W{1'b0}};
      fcs_index_q      <= 2'd0;
      crc_q            <= CRC_INIT;
      launch_count_q   <= 2'd0;
      gmii_txd         <= 8'h00;
      gmii_tx_en       <= 1'b0;
      gmii_tx_er       <= 1'b0;
    end else begin
      gmii_txd   <= out_byte;
      gmii_tx_en <= output_enable;
      gmii_tx_er <= output_error;

      if (crc_step) begin
        crc_q <= crc_next;
        data_count_q <= data_count_q + 1'b1;
      end

      if (!link_ready) begin
        launch_count_q <= 2'd0;
      end else if (launch && !launch_taken) begin
        launch_count_q <= launch_count_q + 2'd1;
      end else if (!launch && launch_taken) begin
        launch_count_q <= launch_count_q - 2'd1;
      end

      if (!link_ready) begin
        if ((state_q != STATE_IDLE) && (state_q != STATE_DROP)) begin
          gap_count_q <= GAP_BYTES;
        end
        state_q <= STATE_IDLE;
      end else begin
        case (state_q)
          STATE_IDLE: begin
            if (start) begin
              state_q <= STATE_PREAMBLE;
              preamble_count_q <= 3'd1;
            end else if (gap_count_q != 4'd0) begin
              gap_count_q <= gap_count_q - 1'b1;
            end
          end
          STATE_PREAMBLE: begin
            if (sfd_now) begin
              state_q <= STATE_DATA;
              byte_index_q <= 3'd0;
              data_count_q <= {COUNT_W{1'b0}};
              crc_q <= CRC_INIT;
            end else begin
              preamble_count_q <= preamble_count_q + 1'b1;
            end
          end
          STATE_DATA: begin
            if (abort_now) begin
              state_q <= STATE_IDLE;
              gap_count_q <= GAP_BYTES;
            end else if (underrun_now) begin
              state_q <= STATE_DROP;
              gap_count_q <= GAP_BYTES;
            end else if (pop) begin
              byte_index_q <= 3'd0;
              if (head_eof) begin
                state_q <= (data_count_q < PAD_LAST_COUNT) ? STATE_PAD : STATE_FCS;
                fcs_index_q <= 2'd0;
              end
            end else begin
              byte_index_q <= byte_index_q + 1'b1;
            end
          end
          STATE_PAD: begin
            if (data_count_q == PAD_LAST_COUNT) begin
              state_q <= STATE_FCS;
              fcs_index_q <= 2'd0;
            end
          end
          STATE_FCS: begin
            fcs_index_q <= fcs_index_q + 1'b1;
            if (fcs_index_q == 2'd3) begin
              state_q <= STATE_IDLE;
              gap_count_q <= GAP_BYTES;
            end
          end
          default: begin
            if (gap_count_q != 4'd0) begin
              gap_count_q <= gap_count_q - 1'b1;
            end
            if (pop && head_eof) begin
              state_q <= STATE_IDLE;
            end
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Checker view
  // ==========================================================================
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire word_start = (state_q == STATE_DATA) && (byte_index_q == 3'd0) && head_valid && !head_eof;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
