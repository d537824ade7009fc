// ============================================================================
// lq_oq.v : output queues of all eleven ports
// ============================================================================

module lq_oq (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [      31:0] time_mono,
    input  wire              enq_valid,
    input  wire [      10:0] enq_mask,
    input  wire [     129:0] enq_rec,
    output wire [      87:0] head_valid,
    output wire [88*143-1:0] head_rec,
    input  wire [      87:0] lock,
    input  wire [      10:0] deq_valid,
    input  wire [  11*3-1:0] deq_class,
    input  wire [ 11*11-1:0] deq_desc,
    output wire [      10:0] deq_ack,
    output wire [      10:0] deq_nak,
    output wire [      10:0] free_valid,
    output wire [  11*3-1:0] free_class,
    output wire [      10:0] disc_valid,
    input  wire [      10:0] disc_ready,
    output wire [ 11*28-1:0] disc_rec,
    input  wire              rb_req,
    input  wire              rb_wr,
    input  wire [      11:0] rb_addr,
    input  wire [      31:0] rb_wdata,
    output wire              rb_ack,
    output wire              rb_err,
    output wire [      31:0] rb_rdata,
    output wire [      15:0] irq_evt,
    output wire              init_done
);

  `include "lq_defs.vh"

  localparam integer NP = LQ_NPORT;
  localparam integer NQ = LQ_NQUEUE;
  localparam integer AW = LQ_ARRIVAL_W;
  localparam integer CW = 12;

  wire [   AW-1:0] now;
  wire [NQ*AW-1:0] bound;
  wire [NQ*32-1:0] drops;
  wire [NQ*CW-1:0] depth;
  wire [   NP-1:0] drop_event;

  // ==========================================================================
  // Ports
  // ==========================================================================
  genvar p;
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_port
      localparam integer DEPTH = ((p == LQ_PORT_10G0) || (p == LQ_PORT_10G1)) ?
                                 LQ_DESC_10G : LQ_DESC_1G;

      lq_oq_port #(
          .PORT (p),
          .DEPTH(DEPTH)
      ) u_port (
          .clk       (clk),
          .rst_n     (rst_n),
          .now       (now),
          .bound     (bound[p*8*AW+:8*AW]),
          .enq_offer (enq_valid),
          .enq_select(enq_mask[p]),
          .enq_rec   (enq_rec),
          .head_valid(head_valid[p*8+:8]),
          .head_rec  (head_rec[p*8*LQ_DREC_W+:8*LQ_DREC_W]),
          .lock      (lock[p*8+:8]),
          .deq_valid (deq_valid[p]),
          .deq_class (deq_class[p*3+:3]),
          .deq_desc  (deq_desc[p*LQ_DESC_W+:LQ_DESC_W]),
          .deq_ack   (deq_ack[p]),
          .deq_nak   (deq_nak[p]),
          .free_valid(free_valid[p]),
          .free_class(free_class[p*3+:3]),
          .disc_valid(disc_valid[p]),
          .disc_ready(disc_ready[p]),
          .disc_rec  (disc_rec[p*LQ_DISC_W+:LQ_DISC_W]),
          .depth     (depth[p*8*CW+:8*CW]),
          .drops     (drops[p*8*32+:8*32]),
          .drop_event(drop_event[p])
      );
    end
  endgenerate

  // ==========================================================================
  // Bounds, time and register bus
  // ==========================================================================
  lq_oq_regs u_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .time_mono (time_mono),
      .now       (now),
      .bound     (bound),
      .drops     (drops),
      .depth     (depth),
      .drop_event(drop_event),
      .rb_req    (rb_req),
      .rb_wr     (rb_wr),
      .rb_addr   (rb_addr),
      .rb_wdata  (rb_wdata),
      .rb_ack    (rb_ack),
      .rb_err    (rb_err),
      .rb_rdata  (rb_rdata),
      .irq_evt   (irq_evt),
      .init_done (init_done)
  );

endmodule
