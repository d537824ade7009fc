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
    output reg               rb_ack,
    output reg               rb_err,
    output reg  [      31:0] rb_rdata,
    output reg  [      15:0] irq_evt,
    output reg               init_done
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam integer NP = LQ_NPORT;
  localparam integer NQ = LQ_NQUEUE;
  localparam integer AW = LQ_ARRIVAL_W;
  localparam integer CW = 12;

  // register regions, 512 bytes each
  localparam [2:0] REGION_BOUND = LQ_OQ_BOUND_BASE[11:9];
  localparam [2:0] REGION_DROPS = LQ_OQ_RES_DROPS_BASE[11:9];
  localparam [2:0] REGION_DEPTH = LQ_OQ_DEPTH_BASE[11:9];

  // ==========================================================================
  // Time and registers held here
  // ==========================================================================
  reg  [   AW-1:0] now_q;
  reg  [NQ*AW-1:0] bound_q;
  reg  [NQ*32-1:0] drops_q;
  wire [NQ*CW-1:0] depth;
  wire [   NQ-1:0] res_drop;

  // verilator lint_off UNUSEDSIGNAL
  // Arrival times keep bits 29:6 of the monotonic count only
  wire [     31:0] time_full = time_mono;
  // verilator lint_on UNUSEDSIGNAL
  wire [   AW-1:0] time_arrival = time_full[LQ_ARRIVAL_SH+:AW];

  // verilator lint_off UNUSEDSIGNAL
  // Bounds are 24 bits wide, the upper write data bits are dropped
  wire [     31:0] bus_wdata = rb_wdata;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {AW{1'b0}};
    end else begin
      now_q <= time_arrival;
    end
  end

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
          .now       (now_q),
          .bound     (bound_q[p*8*AW+:8*AW]),
          .enq_valid (enq_valid && enq_mask[p]),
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
          .res_drop  (res_drop[p*8+:8])
      );
    end
  endgenerate

  // ==========================================================================
  // Residence drop counters and interrupt
  // ==========================================================================
  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_q   <= {(NQ * 32) {1'b0}};
      irq_evt   <= {LQ_IRQ_W{1'b0}};
      init_done <= 1'b0;
    end else begin
      for (q = 0; q < NQ; q = q + 1) begin
        if (res_drop[q]) begin
          drops_q[q*32+:32] <= drops_q[q*32+:32] + 32'd1;
        end
      end
      irq_evt <= {LQ_IRQ_W{1'b0}};
      irq_evt[LQ_IRQB_RESIDENCE] <= (res_drop != {NQ{1'b0}});
      init_done <= 1'b1;
    end
  end

  // ==========================================================================
  // Register bus
  // ==========================================================================
  // Request registered first, answer one cycle later. Writes to the read-only
  // counters are acknowledged and ignored.
  reg           req_q;
  reg           wr_q;
  reg  [  11:0] addr_q;
  reg  [AW-1:0] wdata_q;

  wire [   2:0] region = addr_q[11:9];
  wire [   6:0] index = addr_q[8:2];
  wire          in_range = (index < NQ[6:0]) && (addr_q[1:0] == 2'b00);
  wire          hit_bound = in_range && (region == REGION_BOUND);
  wire          hit_drops = in_range && (region == REGION_DROPS);
  wire          hit_depth = in_range && (region == REGION_DEPTH);
  wire          hit = hit_bound || hit_drops || hit_depth;

  reg  [  31:0] read_value;

  always @* begin
    read_value = 32'd0;
    for (q = 0; q < NQ; q = q + 1) begin
      if (index == q[6:0]) begin
        if (hit_bound) begin
          read_value = {{(32 - AW) {1'b0}}, bound_q[q*AW+:AW]};
        end else if (hit_drops) begin
          read_value = drops_q[q*32+:32];
        end else if (hit_depth) begin
          read_value = {{(32 - CW) {1'b0}}, depth[q*CW+:CW]};
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q    <= 1'b0;
      wr_q     <= 1'b0;
      addr_q   <= 12'd0;
      wdata_q  <= {AW{1'b0}};
      rb_ack   <= 1'b0;
      rb_err   <= 1'b0;
      rb_rdata <= 32'd0;
      bound_q  <= {(NQ * AW) {1'b0}};
    end else begin
      req_q  <= rb_req;
      rb_ack <= req_q;
      rb_err <= req_q && !hit;
      if (rb_req) begin
        wr_q    <= rb_wr;
        addr_q  <= rb_addr;
        wdata_q <= bus_wdata[AW-1:0];
      end
      if (req_q) begin
        rb_rdata <= (wr_q || !hit) ? 32'd0 : read_value;
      end
      if (req_q && wr_q && hit_bound) begin
        for (q = 0; q < NQ; q = q + 1) begin
          if (index == q[6:0]) begin
            bound_q[q*AW+:AW] <= wdata_q;
          end
        end
      end
    end
  end

endmodule
