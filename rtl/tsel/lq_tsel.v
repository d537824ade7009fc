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
    output reg               rb_ack,
    output reg               rb_err,
    output reg  [      31:0] rb_rdata
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam integer NP = LQ_NPORT;
  localparam integer SH_COUNT = NP * 8;

  // The PTP fields of the stamps are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10*110-1:0] stamp_all = tx_stamp;
  /* verilator lint_on UNUSEDSIGNAL */
  localparam [31:0] LEAD_RESET = 32'd2000;

  // ==========================================================================
  // Registers
  // ==========================================================================
  // Without the shaper its control and rate registers answer as unmapped
  reg [31:0] lead_q[0:NP-1];
  reg [7:0] sh_en_q[0:NP-1];
  reg [31:0] sh_avg_q[0:NP*8-1];
  reg [31:0] sh_peak_q[0:NP*8-1];
  reg [31:0] sh_burst_q[0:NP*8-1];

  wire [3:0] rb_port = rb_addr[11:8];
  wire [7:0] rb_off = rb_addr[7:0];
  wire port_ok = (rb_port < NP[3:0]);
  wire hit_lead = port_ok && (rb_off == LQ_TSEL_LEAD[7:0]);
  wire hit_ctrl = port_ok && (LQ_HAS_CBS != 0) && (rb_off == LQ_TSEL_CTRL[7:0]);
  wire [2:0] sh_class = rb_off[6:4] - 3'd1;
  wire [6:0] sh_index = {rb_port, sh_class};
  wire        hit_sh = port_ok && (LQ_HAS_CBS != 0) && (rb_off >= 8'h10) && (rb_off < 8'h90) &&
                       (rb_off[3:0] == 4'h0 || rb_off[3:0] == 4'h4 || rb_off[3:0] == 4'h8);
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NP; k = k + 1) begin
        lead_q[k]  <= LEAD_RESET;
        sh_en_q[k] <= 8'd0;
      end
      for (k = 0; k < NP * 8; k = k + 1) begin
        sh_avg_q[k]   <= 32'd0;
        sh_peak_q[k]  <= 32'd0;
        sh_burst_q[k] <= 32'd0;
      end
      rb_ack   <= 1'b0;
      rb_err   <= 1'b0;
      rb_rdata <= 32'd0;
    end else begin
      rb_ack   <= rb_req;
      rb_err   <= rb_req && !(hit_lead || hit_ctrl || hit_sh);
      rb_rdata <= 32'd0;
      if (rb_req && rb_wr) begin
        if (hit_lead) lead_q[rb_port] <= rb_wdata;
        if (hit_ctrl) sh_en_q[rb_port] <= rb_wdata[7:0];
        if (hit_sh && rb_off[3:0] == LQ_TSEL_SH_TA[3:0]) sh_avg_q[sh_index] <= rb_wdata;
        if (hit_sh && rb_off[3:0] == LQ_TSEL_SH_TP[3:0]) sh_peak_q[sh_index] <= rb_wdata;
        if (hit_sh && rb_off[3:0] == LQ_TSEL_SH_M[3:0]) sh_burst_q[sh_index] <= rb_wdata;
      end
      // The port field can name ports 11 to 15. Every hit already requires
      // port_ok, and the range checks are repeated around the reads to keep
      // the indexes visibly inside the arrays.
      if (rb_req && !rb_wr) begin
        if (rb_port < NP[3:0]) begin
          if (hit_lead) rb_rdata <= lead_q[rb_port];
          if (hit_ctrl) rb_rdata <= {24'd0, sh_en_q[rb_port]};
        end
        if (sh_index < SH_COUNT[6:0]) begin
          if (hit_sh && rb_off[3:0] == LQ_TSEL_SH_TA[3:0]) rb_rdata <= sh_avg_q[sh_index];
          if (hit_sh && rb_off[3:0] == LQ_TSEL_SH_TP[3:0]) rb_rdata <= sh_peak_q[sh_index];
          if (hit_sh && rb_off[3:0] == LQ_TSEL_SH_M[3:0]) rb_rdata <= sh_burst_q[sh_index];
        end
      end
    end
  end

  // ==========================================================================
  // Calendar position
  // ==========================================================================
  // A copy of the buffer's slot counter, which also starts at reset and steps
  // in every cycle of cal_run, so it runs three slots ahead of the bus
  localparam [LQ_CAL_SLOT_W-1:0] LAST_SLOT = LQ_CAL_SLOTS[LQ_CAL_SLOT_W-1:0] - 1'b1;

  reg [LQ_CAL_SLOT_W-1:0] cal_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_slot_q <= {LQ_CAL_SLOT_W{1'b0}};
    end else if (cal_run) begin
      cal_slot_q <= (cal_slot_q == LAST_SLOT) ? {LQ_CAL_SLOT_W{1'b0}} : cal_slot_q + 1'b1;
    end
  end

  // ==========================================================================
  // Written-up-to marks
  // ==========================================================================
  // A 10G egress needs the whole frame written, so it looks at the open
  // marks, a 1G or host egress only at chunk 0, so at the held numbers
  reg [           2*NP-1:0] held_valid_q;
  reg [2*NP*LQ_CHUNK_W-1:0] held_chunk_q;
  reg [           2*NP-1:0] open_valid_q;
  reg [2*NP*LQ_CHUNK_W-1:0] open_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= {(2 * NP) {1'b0}};
      held_chunk_q <= {(2 * NP * LQ_CHUNK_W) {1'b0}};
      open_valid_q <= {(2 * NP) {1'b0}};
      open_first_q <= {(2 * NP * LQ_CHUNK_W) {1'b0}};
    end else begin
      held_valid_q <= mark_held_valid;
      held_chunk_q <= mark_held_chunk;
      open_valid_q <= mark_open_valid;
      open_first_q <= mark_open_first;
    end
  end

  // ==========================================================================
  // Ports
  // ==========================================================================
  genvar p;
  genvar c;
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

      wire [255:0] sh_avg;
      wire [255:0] sh_peak;
      wire [255:0] sh_burst;

      wire is_fast = (p == LQ_PORT_10G0) || (p == LQ_PORT_10G0 + 1);
      wire [2*NP-1:0] mark_valid = is_fast ? open_valid_q : held_valid_q;
      wire [2*NP*LQ_CHUNK_W-1:0] mark_chunk = is_fast ? open_first_q : held_chunk_q;

      for (c = 0; c < 8; c = c + 1) begin : g_class
        assign sh_avg[c*32+:32]   = sh_avg_q[p*8+c];
        assign sh_peak[c*32+:32]  = sh_peak_q[p*8+c];
        assign sh_burst[c*32+:32] = sh_burst_q[p*8+c];
      end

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
          .cal_slot       (cal_slot_q),
          .mark_valid     (mark_valid),
          .mark_chunk     (mark_chunk),
          .sel_valid      (sel_valid[p]),
          .sel_ready      (sel_ready[p]),
          .sel_rec        (sel_rec[p*LQ_DREC_W+:LQ_DREC_W]),
          .sel_start      (sel_start[p*64+:64]),
          .sel_hold       (sel_hold[p]),
          .lead           (lead_q[p]),
          .shaper_enable  (sh_en_q[p]),
          .shaper_avg     (sh_avg),
          .shaper_peak    (sh_peak),
          .shaper_burst   (sh_burst)
      );
    end
  endgenerate

endmodule
