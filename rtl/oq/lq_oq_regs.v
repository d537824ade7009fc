// ============================================================================
// lq_oq_regs.v : residence bounds, time and register bus
// ============================================================================

module lq_oq_regs (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [      31:0] time_mono,
    output wire [      23:0] now,
    output wire [ 88*24-1:0] bound,
    input  wire [ 88*32-1:0] drops,
    input  wire [ 88*12-1:0] depth,
    input  wire [      10:0] drop_event,
    input  wire              rb_req,
    input  wire              rb_wr,
    input  wire [      11:0] rb_addr,
    input  wire [      31:0] rb_wdata,
    output reg               rb_ack,
    output reg               rb_err,
    output reg  [      31:0] rb_rdata,
    output wire [      15:0] irq_evt,
    output reg               init_done
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam integer NQ = LQ_NQUEUE;
  localparam integer AW = LQ_ARRIVAL_W;
  localparam integer CW = 12;

  // register regions, 512 bytes each
  localparam [2:0] REGION_BOUND = LQ_OQ_BOUND_BASE[11:9];
  localparam [2:0] REGION_DROPS = LQ_OQ_RES_DROPS_BASE[11:9];
  localparam [2:0] REGION_DEPTH = LQ_OQ_DEPTH_BASE[11:9];

  // ==========================================================================
  // Time
  // ==========================================================================
  reg  [   AW-1:0] now_q;
  reg  [NQ*AW-1:0] bound_q;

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

  assign now   = now_q;
  assign bound = bound_q;

  // ==========================================================================
  // Interrupt and start-up
  // ==========================================================================
  // Each port flags its drops of the last cycle in a register of its own, so
  // the event needs no register here.
  reg [LQ_IRQ_W-1:0] irq_value;

  always @* begin
    irq_value                    = {LQ_IRQ_W{1'b0}};
    irq_value[LQ_IRQB_RESIDENCE] = (drop_event != 11'd0);
  end

  assign irq_evt = irq_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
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
  integer       q;

  always @* begin
    read_value = 32'd0;
    for (q = 0; q < NQ; q = q + 1) begin
      if (index == q[6:0]) begin
        if (hit_bound) begin
          read_value = {{(32 - AW) {1'b0}}, bound_q[q*AW+:AW]};
        end else if (hit_drops) begin
          read_value = drops[q*32+:32];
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
