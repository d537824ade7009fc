// ============================================================================
// lq_buf_rdeng.v : per-port frame read engine with chunk credit
// ============================================================================

module lq_buf_rdeng (
    clk,
    rst_n,
    rreq_valid,
    rreq_ready,
    rreq_rec,
    rd_credit,
    cand_valid,
    cand_chunk,
    cand_start,
    cand_last,
    cand_copies,
    cand_class,
    grant,
    link_valid,
    link_chunk
);

  `include "lq_defs.vh"

  localparam integer CREDIT_W = 2;
  localparam [CREDIT_W-1:0] CREDIT_INIT = LQ_RD_CREDITS[CREDIT_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire rreq_valid;
  output wire rreq_ready;
  // the frame length in the request is for lq_egr's own use
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LQ_RREQ_W-1:0] rreq_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rd_credit;

  output wire cand_valid;
  output wire [LQ_CHUNK_W-1:0] cand_chunk;
  output wire cand_start;
  output wire cand_last;
  output wire [LQ_COPIES_W-1:0] cand_copies;
  output wire [LQ_CLASS_W-1:0] cand_class;
  input wire grant;
  input wire link_valid;
  input wire [LQ_CHUNK_W-1:0] link_chunk;

  // ==========================================================================
  // Request holding register
  // ==========================================================================
  reg                    pend_valid_q;
  reg  [ LQ_CHUNK_W-1:0] pend_first_q;
  reg  [  LQ_CCNT_W-1:0] pend_ccnt_q;
  reg  [LQ_COPIES_W-1:0] pend_copies_q;
  reg  [ LQ_CLASS_W-1:0] pend_class_q;

  // frame being read
  reg                    active_q;
  reg                    known_q;
  reg  [ LQ_CHUNK_W-1:0] chunk_q;
  reg  [  LQ_CCNT_W-1:0] index_q;
  reg  [  LQ_CCNT_W-1:0] ccnt_q;
  reg  [LQ_COPIES_W-1:0] copies_q;
  reg  [ LQ_CLASS_W-1:0] class_q;
  reg  [   CREDIT_W-1:0] credit_q;

  wire                   accept = rreq_valid && rreq_ready;
  wire                   last_grant = grant && cand_last;
  wire                   load = pend_valid_q && (!active_q || last_grant);

  // no request is taken while the engine is in reset
  reg live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign rreq_ready  = live_q && !pend_valid_q;
  assign cand_valid  = active_q && known_q && (credit_q != {CREDIT_W{1'b0}});
  assign cand_chunk  = chunk_q;
  assign cand_start  = (index_q == {LQ_CCNT_W{1'b0}});
  assign cand_last   = (index_q + 1'b1 == ccnt_q);
  assign cand_copies = copies_q;
  assign cand_class  = class_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      active_q     <= 1'b0;
      known_q      <= 1'b0;
      index_q      <= {LQ_CCNT_W{1'b0}};
      ccnt_q       <= {LQ_CCNT_W{1'b0}};
      credit_q     <= CREDIT_INIT;
    end else begin
      // credit
      credit_q <= credit_q - {{(CREDIT_W - 1) {1'b0}}, grant} + {{(CREDIT_W - 1) {1'b0}}, rd_credit};

      // request
      if (accept) begin
        pend_valid_q  <= 1'b1;
        pend_first_q  <= rreq_rec[LQ_RREQ_FIRST_LSB+:LQ_CHUNK_W];
        pend_ccnt_q   <= rreq_rec[LQ_RREQ_CCNT_LSB+:LQ_CCNT_W];
        pend_copies_q <= rreq_rec[LQ_RREQ_COPIES_LSB+:LQ_COPIES_W];
        pend_class_q  <= rreq_rec[LQ_RREQ_CLASS_LSB+:LQ_CLASS_W];
      end else if (load) begin
        pend_valid_q <= 1'b0;
      end

      // chunk walk
      if (load) begin
        active_q <= (pend_ccnt_q != {LQ_CCNT_W{1'b0}});
        known_q  <= 1'b1;
        chunk_q  <= pend_first_q;
        index_q  <= {LQ_CCNT_W{1'b0}};
        ccnt_q   <= pend_ccnt_q;
        copies_q <= pend_copies_q;
        class_q  <= pend_class_q;
      end else if (grant) begin
        index_q <= index_q + 1'b1;
        known_q <= 1'b0;
        if (cand_last) begin
          active_q <= 1'b0;
        end
      end else if (link_valid && active_q) begin
        known_q <= 1'b1;
        chunk_q <= link_chunk;
      end
    end
  end

endmodule
