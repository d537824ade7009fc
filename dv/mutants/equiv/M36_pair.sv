// ============================================================================
// M36_pair.sv : selection registers seen through read answers only
// ============================================================================

// The register bus reads rb_rdata only with the answer to a read, so the
// view shows it there and nowhere else. Every other output is compared as
// it is.

module lq_m36_original (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             rb_req,
    input  wire             rb_wr,
    input  wire [     11:0] rb_addr,
    input  wire [     31:0] rb_wdata,
    output wire             rb_ack,
    output wire             rb_err,
    output wire [     31:0] read_view,
    output wire [11*32-1:0] lead,
    output wire [ 11*8-1:0] shaper_enable,
    output wire [88*32-1:0] shaper_avg,
    output wire [88*32-1:0] shaper_peak,
    output wire [88*32-1:0] shaper_burst,
    input  wire             cal_run,
    output wire [      5:0] cal_slot,
    input  wire [     21:0] mark_held_valid,
    input  wire [22*14-1:0] mark_held_chunk,
    input  wire [     21:0] mark_open_valid,
    input  wire [22*14-1:0] mark_open_first,
    output wire [     21:0] held_valid,
    output wire [22*14-1:0] held_chunk,
    output wire [     21:0] open_valid,
    output wire [22*14-1:0] open_first
);

  wire [31:0] rb_rdata;
  reg         read_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else if (rb_req) begin
      read_q <= !rb_wr;
    end
  end

  lq_tsel_regs #(
      .LQ_HAS_CBS(1)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .rb_req         (rb_req),
      .rb_wr          (rb_wr),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_ack         (rb_ack),
      .rb_err         (rb_err),
      .rb_rdata       (rb_rdata),
      .lead           (lead),
      .shaper_enable  (shaper_enable),
      .shaper_avg     (shaper_avg),
      .shaper_peak    (shaper_peak),
      .shaper_burst   (shaper_burst),
      .cal_run        (cal_run),
      .cal_slot       (cal_slot),
      .mark_held_valid(mark_held_valid),
      .mark_held_chunk(mark_held_chunk),
      .mark_open_valid(mark_open_valid),
      .mark_open_first(mark_open_first),
      .held_valid     (held_valid),
      .held_chunk     (held_chunk),
      .open_valid     (open_valid),
      .open_first     (open_first)
  );

  assign read_view = (rb_ack && read_q) ? rb_rdata : 32'd0;

endmodule

module lq_m36_mutant (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             rb_req,
    input  wire             rb_wr,
    input  wire [     11:0] rb_addr,
    input  wire [     31:0] rb_wdata,
    output wire             rb_ack,
    output wire             rb_err,
    output wire [     31:0] read_view,
    output wire [11*32-1:0] lead,
    output wire [ 11*8-1:0] shaper_enable,
    output wire [88*32-1:0] shaper_avg,
    output wire [88*32-1:0] shaper_peak,
    output wire [88*32-1:0] shaper_burst,
    input  wire             cal_run,
    output wire [      5:0] cal_slot,
    input  wire [     21:0] mark_held_valid,
    input  wire [22*14-1:0] mark_held_chunk,
    input  wire [     21:0] mark_open_valid,
    input  wire [22*14-1:0] mark_open_first,
    output wire [     21:0] held_valid,
    output wire [22*14-1:0] held_chunk,
    output wire [     21:0] open_valid,
    output wire [22*14-1:0] open_first
);

  wire [31:0] rb_rdata;
  reg         read_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else if (rb_req) begin
      read_q <= !rb_wr;
    end
  end

  lq_tsel_regs_mutant #(
      .LQ_HAS_CBS(1)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .rb_req         (rb_req),
      .rb_wr          (rb_wr),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_ack         (rb_ack),
      .rb_err         (rb_err),
      .rb_rdata       (rb_rdata),
      .lead           (lead),
      .shaper_enable  (shaper_enable),
      .shaper_avg     (shaper_avg),
      .shaper_peak    (shaper_peak),
      .shaper_burst   (shaper_burst),
      .cal_run        (cal_run),
      .cal_slot       (cal_slot),
      .mark_held_valid(mark_held_valid),
      .mark_held_chunk(mark_held_chunk),
      .mark_open_valid(mark_open_valid),
      .mark_open_first(mark_open_first),
      .held_valid     (held_valid),
      .held_chunk     (held_chunk),
      .open_valid     (open_valid),
      .open_first     (open_first)
  );

  assign read_view = (rb_ack && read_q) ? rb_rdata : 32'd0;

endmodule
