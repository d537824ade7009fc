// ============================================================================
// lq_parse_capture.v : per-port header capture and header FIFO
// ============================================================================

module lq_parse_capture #(
    parameter integer DEPTH   = 2,
    parameter integer ENTRY_W = 340
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               rx_fire,
    input  wire [       63:0] rx_data,
    input  wire               rx_sof,
    input  wire               rx_eof,
    input  wire [        3:0] rx_nbytes,
    input  wire [      109:0] rx_stamp,
    input  wire [       15:0] rx_meta,
    input  wire [       15:0] stag_tpid,
    input  wire [       15:0] ptp_etype,
    input  wire               pop,
    output wire               head_valid,
    output wire [ENTRY_W-1:0] head_entry,
    output wire               overflow
);

  `include "lq_defs.vh"

  // Entry, LSB first: header bytes 0 to 23, PTP sequence id, bytes seen
  // (saturating at 63), stamp, meta. ENTRY_W is 340.
  localparam integer HEADER_W = 192;
  localparam integer COUNT_W = 6;
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [15:0] CTAG_TPID = 16'h8100;
  localparam [2:0] WORD_LAST = 3'd7;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // ==========================================================================
  // Frame state
  // ==========================================================================
  reg     [           2:0] word_q;
  reg                      active_q;
  reg     [   COUNT_W-1:0] count_q;
  reg     [           1:0] ntags_q;
  reg                      ptp_q;
  reg     [  HEADER_W-1:0] header_q;
  reg     [          15:0] seq_q;
  reg     [LQ_STAMP_W-1:0] stamp_q;
  reg     [ LQ_META_W-1:0] meta_q;

  // bytes past the frame end read as zero
  reg     [          63:0] byte_mask;
  integer                  lane;
  always @(*) begin
    for (lane = 0; lane < LQ_WORD_BYTES; lane = lane + 1) begin
      byte_mask[lane*8+:8] = (!rx_eof || lane < rx_nbytes) ? 8'hFF : 8'h00;
    end
  end
  wire [        63:0] word_data = rx_data & byte_mask;

  wire [         2:0] word_index = rx_sof ? 3'd0 : word_q;
  wire                active = rx_sof | active_q;
  wire [ COUNT_W-1:0] count_base = rx_sof ? {COUNT_W{1'b0}} : count_q;
  wire [   COUNT_W:0] count_sum = {1'b0, count_base} + {{(COUNT_W - 3) {1'b0}}, rx_nbytes};
  wire [ COUNT_W-1:0] count_next = count_sum[COUNT_W] ? COUNT_MAX : count_sum[COUNT_W-1:0];

  // header bytes with this word merged in
  reg  [HEADER_W-1:0] header_next;
  always @(*) begin
    header_next = header_q;
    if (rx_sof) begin
      header_next = {{(HEADER_W - 64) {1'b0}}, word_data};
    end else if (word_index == 3'd1) begin
      header_next[127:64] = word_data;
    end else if (word_index == 3'd2) begin
      header_next[191:128] = word_data;
    end
  end

  // tag count and PTP decision, taken on word 2 (bytes 16 to 23)
  wire [15:0] tpid_outer = {header_q[12*8+:8], header_q[13*8+:8]};
  wire [15:0] tpid_inner = {word_data[7:0], word_data[15:8]};
  wire outer_tag = (tpid_outer == CTAG_TPID) || (tpid_outer == stag_tpid);
  wire inner_tag = outer_tag && (tpid_inner == CTAG_TPID);
  wire [1:0] ntags_now = {1'b0, outer_tag} + {1'b0, inner_tag};
  wire [15:0] etype_now = !outer_tag ? tpid_outer :
                          !inner_tag ? tpid_inner : {word_data[39:32], word_data[47:40]};
  wire ptp_now = (etype_now == ptp_etype);
  wire ptp_frame = (word_index == 3'd2) ? ptp_now : ptp_q;

  // sequence id, bytes 30 and 31 after the EtherType
  reg [15:0] seq_next;
  always @(*) begin
    seq_next = rx_sof ? 16'd0 : seq_q;
    if (word_index == 3'd5 && ntags_q == 2'd0) begin
      seq_next = {word_data[39:32], word_data[47:40]};
    end else if (word_index == 3'd6 && ntags_q == 2'd1) begin
      seq_next = {word_data[7:0], word_data[15:8]};
    end else if (word_index == 3'd6 && ntags_q == 2'd2) begin
      seq_next = {word_data[39:32], word_data[47:40]};
    end
  end

  // A header leaves once the tags and EtherType are in, or for PTP frames
  // once the sequence id is in, or at the frame end.
  wire push = rx_fire && active &&
              (rx_eof || (word_index == 3'd2 && !ptp_now) || (word_index == 3'd6 && ptp_frame));

  wire [LQ_STAMP_W-1:0] stamp_next = rx_sof ? rx_stamp : stamp_q;
  wire [LQ_META_W-1:0] meta_next = rx_sof ? rx_meta : meta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q   <= 3'd0;
      active_q <= 1'b0;
      count_q  <= {COUNT_W{1'b0}};
      ntags_q  <= 2'd0;
      ptp_q    <= 1'b0;
    end else if (rx_fire) begin
      word_q   <= (word_index == WORD_LAST) ? WORD_LAST : word_index + 3'd1;
      active_q <= active && !push;
      count_q  <= count_next;
      if (word_index == 3'd2) begin
        ntags_q <= ntags_now;
        ptp_q   <= ptp_now;
      end else if (rx_sof) begin
        ntags_q <= 2'd0;
        ptp_q   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rx_fire) begin
      header_q <= header_next;
      seq_q <= seq_next;
      stamp_q <= stamp_next;
      meta_q <= meta_next;
    end
  end

  // ==========================================================================
  // Header FIFO
  // ==========================================================================
  wire [ENTRY_W-1:0] push_entry = {meta_next, stamp_next, count_next, seq_next, header_next};

  reg [ENTRY_W-1:0] fifo_q[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W:0] fill_q;

  wire full = (fill_q == DEPTH[PTR_W:0]);
  wire do_pop = pop && (fill_q != {(PTR_W + 1) {1'b0}});
  wire do_push = push && (!full || do_pop);

  function [PTR_W-1:0] ptr_inc;
    input [PTR_W-1:0] ptr;
    begin
      ptr_inc = (ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      fill_q   <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= ptr_inc(wr_ptr_q);
      end
      if (do_pop) begin
        rd_ptr_q <= ptr_inc(rd_ptr_q);
      end
      if (do_push && !do_pop) begin
        fill_q <= fill_q + 1'b1;
      end else if (do_pop && !do_push) begin
        fill_q <= fill_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (do_push) begin
      fifo_q[wr_ptr_q] <= push_entry;
    end
  end

  assign head_valid = (fill_q != {(PTR_W + 1) {1'b0}});
  assign head_entry = fifo_q[rd_ptr_q];
  assign overflow   = push && !do_push;

endmodule
