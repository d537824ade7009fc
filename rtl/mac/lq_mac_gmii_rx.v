// ============================================================================
// lq_mac_gmii_rx.v : GMII receive framing in the rx clock
// ============================================================================

module lq_mac_gmii_rx #(
    parameter integer FIFO_W = 79
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [       7:0] gmii_rxd,
    input  wire              gmii_rx_dv,
    input  wire              gmii_rx_er,
    input  wire [      10:0] maxlen,
    input  wire              link_ready,
    output wire              sfd_pulse,
    output wire              preamble_error,
    output wire              fifo_wr_en,
    output wire [FIFO_W-1:0] fifo_wr_data,
    input  wire              fifo_wr_full
);

  `include "lq_defs.vh"

  // rx FIFO word
  localparam integer FIELD_SOF = 64;
  localparam integer FIELD_EOF = 65;
  localparam integer FIELD_NBYTES = 66;
  localparam integer FIELD_STATUS = 70;
  localparam integer FIELD_SEQ = 73;
  localparam integer FIELD_LOST = 75;
  localparam integer SEQ_W = 2;
  localparam integer LOST_W = 4;

  localparam [7:0] PREAMBLE_BYTE = 8'h55;
  localparam [7:0] SFD_BYTE = 8'hD5;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [31:0] CRC_RESIDUE = 32'hDEBB20E3;

  localparam integer COUNT_W = 12;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_PREAMBLE = 2'd1;
  localparam [1:0] STATE_DATA = 2'd2;
  localparam [1:0] STATE_SKIP = 2'd3;

  // ==========================================================================
  // Input flops
  // ==========================================================================
  reg [7:0] rxd_q;
  reg       dv_q;
  reg       er_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_q <= 8'h00;
      dv_q  <= 1'b0;
      er_q  <= 1'b0;
    end else begin
      rxd_q <= gmii_rxd;
      dv_q  <= gmii_rx_dv;
      er_q  <= gmii_rx_er;
    end
  end

  // ==========================================================================
  // Frame state
  // ==========================================================================
  reg  [        1:0] state_q;
  reg  [  SEQ_W-1:0] seq_q;
  reg  [  SEQ_W-1:0] frame_seq_q;
  reg  [       31:0] crc_q;
  wire [       31:0] crc_next;
  reg  [COUNT_W-1:0] count_q;
  reg                phy_error_q;
  reg                trunc_q;
  reg  [       31:0] delay_q;
  reg  [        2:0] delay_fill_q;
  reg  [       63:0] pack_q;
  reg  [        2:0] lane_q;
  reg                first_q;
  reg  [       63:0] held_q;
  reg                held_valid_q;
  reg                held_sof_q;

  // pending end word of a truncated frame
  reg                pending_q;
  reg  [ FIFO_W-1:0] pending_word_q;

  wire               is_preamble = dv_q && (rxd_q == PREAMBLE_BYTE);
  wire               is_sfd = dv_q && (rxd_q == SFD_BYTE);
  wire               hunting = (state_q == STATE_IDLE) || (state_q == STATE_PREAMBLE);
  wire               sfd_seen = hunting && is_sfd;
  wire               frame_start = sfd_seen && link_ready && !pending_q;
  wire               frame_lost = sfd_seen && link_ready && pending_q;

  assign sfd_pulse = frame_start;
  assign preamble_error = ((state_q == STATE_IDLE) && dv_q && !is_preamble && !is_sfd) ||
                          ((state_q == STATE_PREAMBLE) && (!dv_q || (!is_preamble && !is_sfd)));

  lq_mac_crc8 u_crc (
      .crc_in (crc_q),
      .data   (rxd_q),
      .crc_out(crc_next)
  );

  // Data byte path
  // The last four bytes sit in the delay line when the frame ends, so the FCS
  // never reaches the packer. Bytes past MAXLEN are dropped.
  wire in_data = (state_q == STATE_DATA) && dv_q;
  wire frame_end = (state_q == STATE_DATA) && !dv_q;
  wire emit_byte = in_data && (delay_fill_q == 3'd4) && !trunc_q && (count_q < {1'b0, maxlen});
  wire [7:0] out_byte = delay_q[7:0];

  wire [63:0] pack_with_byte = pack_q | ({56'd0, out_byte} << {lane_q, 3'b000});

  // End status
  reg [LQ_RXST_W-1:0] end_status;
  always @(*) begin
    if (phy_error_q) begin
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

  // ==========================================================================
  // FIFO write selection
  // ==========================================================================
  // A middle word leaves the held register when the next word gets its first
  // byte, so the word that ends a frame is known when it is written.
  reg              write_want;
  reg [FIFO_W-1:0] write_word;

  always @(*) begin
    write_want = 1'b0;
    write_word = {FIFO_W{1'b0}};
    write_word[FIELD_SEQ+:SEQ_W] = frame_seq_q;
    if (emit_byte && (lane_q == 3'd0) && held_valid_q) begin
      write_want                            = 1'b1;
      write_word[63:0]                      = held_q;
      write_word[FIELD_SOF]                 = held_sof_q;
      write_word[FIELD_NBYTES+:LQ_NBYTES_W] = 4'd8;
    end else if (frame_end && !trunc_q) begin
      write_want                          = 1'b1;
      write_word[FIELD_EOF]               = 1'b1;
      write_word[FIELD_STATUS+:LQ_RXST_W] = end_status;
      if (lane_q != 3'd0) begin
        write_word[63:0]                      = pack_q;
        write_word[FIELD_SOF]                 = first_q;
        write_word[FIELD_NBYTES+:LQ_NBYTES_W] = {1'b0, lane_q};
      end else if (held_valid_q) begin
        write_word[63:0]                      = held_q;
        write_word[FIELD_SOF]                 = held_sof_q;
        write_word[FIELD_NBYTES+:LQ_NBYTES_W] = 4'd8;
      end else begin
        // Four bytes or fewer after the SFD, one zero byte stands in
        write_word[FIELD_SOF]                 = 1'b1;
        write_word[FIELD_NBYTES+:LQ_NBYTES_W] = 4'd1;
      end
    end
  end

  wire pending_write = pending_q && link_ready && !fifo_wr_full;
  wire write_fail = write_want && fifo_wr_full;

  assign fifo_wr_en   = pending_write || (write_want && !fifo_wr_full);
  assign fifo_wr_data = pending_q ? pending_word_q : write_word;

  // ==========================================================================
  // Sequential state
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // a frame already under way at reset is skipped
      state_q        <= STATE_SKIP;
      seq_q          <= {SEQ_W{1'b0}};
      frame_seq_q    <= {SEQ_W{1'b0}};
      crc_q          <= CRC_INIT;
      count_q        <= {COUNT_W{1'b0}};
      phy_error_q    <= 1'b0;
      trunc_q        <= 1'b0;
      delay_q        <= 32'd0;
      delay_fill_q   <= 3'd0;
      pack_q         <= 64'd0;
      lane_q         <= 3'd0;
      first_q        <= 1'b0;
      held_q         <= 64'd0;
      held_valid_q   <= 1'b0;
      held_sof_q     <= 1'b0;
      pending_q      <= 1'b0;
      pending_word_q <= {FIFO_W{1'b0}};
    end else begin
      // state
      case (state_q)
        STATE_IDLE: begin
          if (frame_start) begin
            state_q <= STATE_DATA;
          end else if (is_sfd || (dv_q && !is_preamble)) begin
            state_q <= STATE_SKIP;
          end else if (is_preamble) begin
            state_q <= STATE_PREAMBLE;
          end
        end
        STATE_PREAMBLE: begin
          if (frame_start) begin
            state_q <= STATE_DATA;
          end else if (!dv_q) begin
            state_q <= STATE_IDLE;
          end else if (!is_preamble) begin
            state_q <= STATE_SKIP;
          end
        end
        STATE_DATA: begin
          if (!dv_q) begin
            state_q <= STATE_IDLE;
          end else if (!link_ready) begin
            state_q <= STATE_SKIP;
          end
        end
        default: begin
          if (!dv_q) begin
            state_q <= STATE_IDLE;
          end
        end
      endcase

      // frame start
      if (frame_start) begin
        seq_q        <= seq_q + 1'b1;
        frame_seq_q  <= seq_q;
        crc_q        <= CRC_INIT;
        count_q      <= {COUNT_W{1'b0}};
        phy_error_q  <= 1'b0;
        trunc_q      <= 1'b0;
        delay_fill_q <= 3'd0;
        pack_q       <= 64'd0;
        lane_q       <= 3'd0;
        first_q      <= 1'b1;
        held_valid_q <= 1'b0;
      end

      // bytes
      if (in_data) begin
        crc_q       <= crc_next;
        phy_error_q <= phy_error_q | er_q;
        if (count_q != COUNT_MAX) begin
          count_q <= count_q + 1'b1;
        end
        delay_q <= {rxd_q, delay_q[31:8]};
        if (delay_fill_q != 3'd4) begin
          delay_fill_q <= delay_fill_q + 1'b1;
        end
      end

      if (emit_byte) begin
        if (lane_q == 3'd7) begin
          held_q       <= pack_with_byte;
          held_valid_q <= 1'b1;
          held_sof_q   <= first_q;
          first_q      <= 1'b0;
          pack_q       <= 64'd0;
        end else begin
          pack_q <= pack_with_byte;
          if (lane_q == 3'd0) begin
            held_valid_q <= 1'b0;
          end
        end
        lane_q <= lane_q + 1'b1;
      end

      // truncation
      if (write_fail) begin
        trunc_q                                 <= 1'b1;
        pending_q                               <= 1'b1;
        pending_word_q                          <= write_word;
        pending_word_q[FIELD_EOF]               <= 1'b1;
        pending_word_q[FIELD_STATUS+:LQ_RXST_W] <= LQ_RXST_OFLOW;
        pending_word_q[FIELD_LOST+:LOST_W]      <= {LOST_W{1'b0}};
      end else if (pending_write) begin
        pending_q <= 1'b0;
      end

      if (frame_lost && (pending_word_q[FIELD_LOST+:LOST_W] != {LOST_W{1'b1}})) begin
        pending_word_q[FIELD_LOST+:LOST_W] <= pending_word_q[FIELD_LOST+:LOST_W] + 1'b1;
      end

      // crossing held in reset
      if (!link_ready) begin
        seq_q <= {SEQ_W{1'b0}};
        pending_q <= 1'b0;
        trunc_q <= 1'b1;
      end
    end
  end

endmodule
