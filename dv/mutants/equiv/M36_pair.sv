// ============================================================================
// M36_pair.sv : selection registers seen through read answers only
// ============================================================================

// The register bus reads rb_rdata only with the answer to a read, so the
// view shows it there and nowhere else. Every other output is compared as
// it is.

module lq_m36_original (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [      63:0] time_sched,
    input  wire [      31:0] time_mono,
    input  wire              time_step,
    input  wire [      63:0] time_step_delta,
    input  wire [      87:0] head_valid,
    input  wire [88*143-1:0] head_rec,
    output wire [      87:0] lock,
    output wire [      10:0] deq_valid,
    output wire [      32:0] deq_class,
    output wire [     120:0] deq_desc,
    input  wire [      10:0] deq_ack,
    input  wire [      10:0] deq_nak,
    input  wire [      87:0] win_valid,
    input  wire [ 88*64-1:0] win_open,
    input  wire [ 88*64-1:0] win_close,
    input  wire [      87:0] win_next_valid,
    input  wire [ 88*64-1:0] win_next_open,
    input  wire [ 88*64-1:0] win_next_close,
    input  wire [       9:0] tx_stamp_valid,
    input  wire [10*110-1:0] tx_stamp,
    input  wire [       9:0] tx_up,
    input  wire              cal_run,
    input  wire [      21:0] mark_held_valid,
    input  wire [ 22*14-1:0] mark_held_chunk,
    input  wire [      21:0] mark_open_valid,
    input  wire [ 22*14-1:0] mark_open_first,
    output wire [      10:0] sel_valid,
    input  wire [      10:0] sel_ready,
    output wire [11*143-1:0] sel_rec,
    output wire [ 11*64-1:0] sel_start,
    output wire [      10:0] sel_hold,
    input  wire              rb_req,
    input  wire              rb_wr,
    input  wire [      11:0] rb_addr,
    input  wire [      31:0] rb_wdata,
    output wire              rb_ack,
    output wire              rb_err,
    output wire [      31:0] read_view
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

  lq_tsel #(
      .LQ_HAS_CBS(1)
  ) u_tsel (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_sched     (time_sched),
      .time_mono      (time_mono),
      .time_step      (time_step),
      .time_step_delta(time_step_delta),
      .head_valid     (head_valid),
      .head_rec       (head_rec),
      .lock           (lock),
      .deq_valid      (deq_valid),
      .deq_class      (deq_class),
      .deq_desc       (deq_desc),
      .deq_ack        (deq_ack),
      .deq_nak        (deq_nak),
      .win_valid      (win_valid),
      .win_open       (win_open),
      .win_close      (win_close),
      .win_next_valid (win_next_valid),
      .win_next_open  (win_next_open),
      .win_next_close (win_next_close),
      .tx_stamp_valid (tx_stamp_valid),
      .tx_stamp       (tx_stamp),
      .tx_up          (tx_up),
      .cal_run        (cal_run),
      .mark_held_valid(mark_held_valid),
      .mark_held_chunk(mark_held_chunk),
      .mark_open_valid(mark_open_valid),
      .mark_open_first(mark_open_first),
      .sel_valid      (sel_valid),
      .sel_ready      (sel_ready),
      .sel_rec        (sel_rec),
      .sel_start      (sel_start),
      .sel_hold       (sel_hold),
      .rb_req         (rb_req),
      .rb_wr          (rb_wr),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_ack         (rb_ack),
      .rb_err         (rb_err),
      .rb_rdata       (rb_rdata)
  );

  assign read_view = (rb_ack && read_q) ? rb_rdata : 32'd0;

endmodule

module lq_m36_mutant (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [      63:0] time_sched,
    input  wire [      31:0] time_mono,
    input  wire              time_step,
    input  wire [      63:0] time_step_delta,
    input  wire [      87:0] head_valid,
    input  wire [88*143-1:0] head_rec,
    output wire [      87:0] lock,
    output wire [      10:0] deq_valid,
    output wire [      32:0] deq_class,
    output wire [     120:0] deq_desc,
    input  wire [      10:0] deq_ack,
    input  wire [      10:0] deq_nak,
    input  wire [      87:0] win_valid,
    input  wire [ 88*64-1:0] win_open,
    input  wire [ 88*64-1:0] win_close,
    input  wire [      87:0] win_next_valid,
    input  wire [ 88*64-1:0] win_next_open,
    input  wire [ 88*64-1:0] win_next_close,
    input  wire [       9:0] tx_stamp_valid,
    input  wire [10*110-1:0] tx_stamp,
    input  wire [       9:0] tx_up,
    input  wire              cal_run,
    input  wire [      21:0] mark_held_valid,
    input  wire [ 22*14-1:0] mark_held_chunk,
    input  wire [      21:0] mark_open_valid,
    input  wire [ 22*14-1:0] mark_open_first,
    output wire [      10:0] sel_valid,
    input  wire [      10:0] sel_ready,
    output wire [11*143-1:0] sel_rec,
    output wire [ 11*64-1:0] sel_start,
    output wire [      10:0] sel_hold,
    input  wire              rb_req,
    input  wire              rb_wr,
    input  wire [      11:0] rb_addr,
    input  wire [      31:0] rb_wdata,
    output wire              rb_ack,
    output wire              rb_err,
    output wire [      31:0] read_view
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

  lq_tsel_mutant #(
      .LQ_HAS_CBS(1)
  ) u_tsel (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_sched     (time_sched),
      .time_mono      (time_mono),
      .time_step      (time_step),
      .time_step_delta(time_step_delta),
      .head_valid     (head_valid),
      .head_rec       (head_rec),
      .lock           (lock),
      .deq_valid      (deq_valid),
      .deq_class      (deq_class),
      .deq_desc       (deq_desc),
      .deq_ack        (deq_ack),
      .deq_nak        (deq_nak),
      .win_valid      (win_valid),
      .win_open       (win_open),
      .win_close      (win_close),
      .win_next_valid (win_next_valid),
      .win_next_open  (win_next_open),
      .win_next_close (win_next_close),
      .tx_stamp_valid (tx_stamp_valid),
      .tx_stamp       (tx_stamp),
      .tx_up          (tx_up),
      .cal_run        (cal_run),
      .mark_held_valid(mark_held_valid),
      .mark_held_chunk(mark_held_chunk),
      .mark_open_valid(mark_open_valid),
      .mark_open_first(mark_open_first),
      .sel_valid      (sel_valid),
      .sel_ready      (sel_ready),
      .sel_rec        (sel_rec),
      .sel_start      (sel_start),
      .sel_hold       (sel_hold),
      .rb_req         (rb_req),
      .rb_wr          (rb_wr),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_ack         (rb_ack),
      .rb_err         (rb_err),
      .rb_rdata       (rb_rdata)
  );

  assign read_view = (rb_ack && read_q) ? rb_rdata : 32'd0;

endmodule
