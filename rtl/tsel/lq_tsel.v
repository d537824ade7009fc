// ============================================================================
// lq_tsel.v : transmission selection of all ports
// ============================================================================

module lq_tsel #(
    parameter integer LQ_HAS_CBS = 1
) (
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
    output wire [      31:0] rb_rdata
);

  `include "lq_defs.vh"

  localparam integer NP = LQ_NPORT;

  // The PTP fields of the stamps are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10*110-1:0] stamp_all = tx_stamp;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Registers, calendar position and written-up-to marks
  // ==========================================================================
  wire [          NP*32-1:0] lead;
  wire [           NP*8-1:0] shaper_enable;
  wire [        NP*8*32-1:0] shaper_avg;
  wire [        NP*8*32-1:0] shaper_peak;
  wire [        NP*8*32-1:0] shaper_burst;
  wire [  LQ_CAL_SLOT_W-1:0] cal_slot;
  wire [           2*NP-1:0] held_valid;
  wire [2*NP*LQ_CHUNK_W-1:0] held_chunk;
  wire [           2*NP-1:0] open_valid;
  wire [2*NP*LQ_CHUNK_W-1:0] open_first;

  lq_tsel_regs #(
      .LQ_HAS_CBS(LQ_HAS_CBS)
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

  // ==========================================================================
  // Ports
  // ==========================================================================
  genvar p;
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_port
      wire        stamp_valid;
      wire [31:0] stamp_mono;
      wire        up;

      if (p < LQ_NETH) begin : g_eth
        assign stamp_valid = tx_stamp_valid[p];
        assign stamp_mono  = tx_stamp[p*LQ_STAMP_W+LQ_STAMP_MONO_LSB+:LQ_MONO_W];
        assign up          = tx_up[p];
      end else begin : g_host
        assign stamp_valid = 1'b0;
        assign stamp_mono  = 32'd0;
        assign up          = 1'b1;
      end

      // A 10G egress needs the whole frame written, so it looks at the open
      // marks, a 1G or host egress only at chunk 0, so at the held numbers
      wire is_fast = (p == LQ_PORT_10G0) || (p == LQ_PORT_10G0 + 1);
      wire [2*NP-1:0] mark_valid = is_fast ? open_valid : held_valid;
      wire [2*NP*LQ_CHUNK_W-1:0] mark_chunk = is_fast ? open_first : held_chunk;

      lq_tsel_port #(
          .PORT   (p),
          .HAS_CBS(LQ_HAS_CBS)
      ) u_port (
          .clk            (clk),
          .rst_n          (rst_n),
          .time_sched     (time_sched),
          .time_mono      (time_mono),
          .time_step      (time_step),
          .time_step_delta(time_step_delta),
          .head_valid     (head_valid[p*8+:8]),
          .head_rec       (head_rec[p*8*LQ_DREC_W+:8*LQ_DREC_W]),
          .lock           (lock[p*8+:8]),
          .deq_valid      (deq_valid[p]),
          .deq_class      (deq_class[p*3+:3]),
          .deq_desc       (deq_desc[p*11+:11]),
          .deq_ack        (deq_ack[p]),
          .deq_nak        (deq_nak[p]),
          .win_valid      (win_valid[p*8+:8]),
          .win_open       (win_open[p*512+:512]),
          .win_close      (win_close[p*512+:512]),
          .win_next_valid (win_next_valid[p*8+:8]),
          .win_next_open  (win_next_open[p*512+:512]),
          .win_next_close (win_next_close[p*512+:512]),
          .stamp_valid    (stamp_valid),
          .stamp_mono     (stamp_mono),
          .tx_up          (up),
          .cal_slot       (cal_slot),
          .mark_valid     (mark_valid),
          .mark_chunk     (mark_chunk),
          .sel_valid      (sel_valid[p]),
          .sel_ready      (sel_ready[p]),
          .sel_rec        (sel_rec[p*LQ_DREC_W+:LQ_DREC_W]),
          .sel_start      (sel_start[p*64+:64]),
          .sel_hold       (sel_hold[p]),
          .lead           (lead[p*32+:32]),
          .shaper_enable  (shaper_enable[p*8+:8]),
          .shaper_avg     (shaper_avg[p*256+:256]),
          .shaper_peak    (shaper_peak[p*256+:256]),
          .shaper_burst   (shaper_burst[p*256+:256])
      );
    end
  endgenerate

endmodule
