// ============================================================================
// lq_tsel_port.v : strict-priority selection and wire plan of one port
// ============================================================================

module lq_tsel_port #(
    parameter integer PORT    = 0,
    parameter integer HAS_CBS = 1,
    // Proofs build only the lowest classes, the rest are never eligible
    parameter integer CLASSES = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [     63:0] time_sched,
    input  wire [     31:0] time_mono,
    input  wire             time_step,
    input  wire [     63:0] time_step_delta,
    input  wire [      7:0] head_valid,
    input  wire [8*143-1:0] head_rec,
    output wire [      7:0] lock,
    output wire             deq_valid,
    output wire [      2:0] deq_class,
    output wire [     10:0] deq_desc,
    input  wire             deq_ack,
    input  wire             deq_nak,
    input  wire [      7:0] win_valid,
    input  wire [    511:0] win_open,
    input  wire [    511:0] win_close,
    input  wire [      7:0] win_next_valid,
    input  wire [    511:0] win_next_open,
    input  wire [    511:0] win_next_close,
    input  wire             stamp_valid,
    input  wire [     31:0] stamp_mono,
    input  wire             tx_up,
    input  wire [      5:0] cal_slot,
    input  wire [     21:0] mark_valid,
    input  wire [22*14-1:0] mark_chunk,
    output wire             sel_valid,
    input  wire             sel_ready,
    output reg  [    142:0] sel_rec,
    output wire [     63:0] sel_start,
    output wire             sel_hold,
    input  wire [     31:0] lead,
    input  wire [      7:0] shaper_enable,
    input  wire [    255:0] shaper_avg,
    input  wire [    255:0] shaper_peak,
    input  wire [    255:0] shaper_burst
);

  `include "lq_defs.vh"
  `include "lq_calendar.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam [1:0] KIND = (PORT < LQ_PORT_10G0) ? LQ_KIND_1G :
                          (PORT < LQ_PORT_HOST) ? LQ_KIND_10G : LQ_KIND_HOST;

  // ==========================================================================
  // Presentation times
  // ==========================================================================
  // A frame chosen on the time sample of cycle t is asked for in cycle t+5,
  // its read engine is loaded in t+6, and the first read slot of the port
  // from cycle t+8 on brings its first word into the transmit FIFO two
  // cycles after the slot. From there the MAC needs PRESENT_LO to PRESENT_HI
  // ns to the point that a launch at that time would give. EPT_MIN is the
  // earliest presentation, EPT_MAX the latest for a frame that is completely
  // written. Both are tables over the buffer calendar's position at t. A
  // head that may still wait for a chunk is planned WRITE_WAIT later.
  localparam integer PIPE_CYCLES = 10;
  localparam integer SLOT_LEAD = 5;
  localparam integer PRESENT_LO = (KIND == LQ_KIND_1G) ? 2 : (KIND == LQ_KIND_10G) ? 44 : 0;
  localparam integer PRESENT_HI = (KIND == LQ_KIND_1G) ? 11 : (KIND == LQ_KIND_10G) ? 56 : 6;
  localparam [31:0] WRITE_WAIT = (KIND == LQ_KIND_10G) ? 32'd270 : 32'd127;
  localparam integer EPT_W = 10;
  localparam integer EPT_ENTRIES = 64;

  // cycles from a slot to the next read slot of this port
  function automatic integer read_dist;
    input integer from;
    integer k;
    integer slot;
    integer found;
    begin
      read_dist = LQ_CAL_SLOTS;
      found = 0;
      for (k = 0; k < LQ_CAL_SLOTS; k = k + 1) begin
        slot = from + k;
        if (slot >= LQ_CAL_SLOTS) slot = slot - LQ_CAL_SLOTS;
        if (found == 0 && LQ_CAL_TABLE[slot*LQ_CAL_W+LQ_CAL_WRITE_BIT] == 1'b0 &&
            LQ_CAL_TABLE[slot*LQ_CAL_W+:LQ_PORT_W] == PORT[LQ_PORT_W-1:0]) begin
          read_dist = k;
          found = 1;
        end
      end
    end
  endfunction

  // presentation in ns for every calendar position at the time sample, all
  // below 2^EPT_W. The table is padded to 64 entries so that no counter
  // value reads past it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [EPT_ENTRIES*EPT_W-1:0] ept_table;
    input integer latest;
    integer c;
    integer from;
    integer cycles;
    integer value;
    begin
      ept_table = {EPT_ENTRIES * EPT_W{1'b0}};
      for (c = 0; c < LQ_CAL_SLOTS; c = c + 1) begin
        from = c + SLOT_LEAD;
        if (from >= LQ_CAL_SLOTS) from = from - LQ_CAL_SLOTS;
        cycles = PIPE_CYCLES + read_dist(from);
        if (latest != 0) begin
          value = (cycles * 3003 + 999) / 1000 + PRESENT_HI;
        end else begin
          value = (cycles * 3003) / 1000 + PRESENT_LO;
        end
        ept_table[c*EPT_W+:EPT_W] = value[EPT_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [EPT_ENTRIES*EPT_W-1:0] EPT_MIN_TABLE = ept_table(0);
  localparam [EPT_ENTRIES*EPT_W-1:0] EPT_MAX_TABLE = ept_table(1);

  // A frame starts STAMP_LAG to STAMP_LATEST ns before its stamp
  localparam [15:0] STAMP_LAG = (KIND == LQ_KIND_1G) ? 16'd77 : (KIND == LQ_KIND_10G) ? 16'd28 : 16'd0;
  localparam [15:0] STAMP_LATEST = (KIND == LQ_KIND_1G) ? 16'd94 : (KIND == LQ_KIND_10G) ? 16'd44 : 16'd0;
  localparam HAS_STAMP = (KIND != LQ_KIND_HOST);

  localparam [31:0] REL_MAX = 32'h7FFF_FFFF;
  localparam [63:0] QUIET = 64'd2048;
  localparam [3:0] SETTLE_PLAN = 4'd7;
  localparam [3:0] SETTLE_STEP = 4'd10;
  localparam integer FIFO_DEPTH = 8;

  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_DEQ = 2'd1;
  localparam [1:0] T_ANS = 2'd2;
  localparam [1:0] T_HAND = 2'd3;

  localparam [1:0] W_IDLE = 2'd0;
  localparam [1:0] W_CMP = 2'd1;
  localparam [1:0] W_ADD = 2'd2;

  // The sign of a - b, written as a compare of the lower 63 bits so that it
  // is built as a comparator and not as a subtract
  function automatic sched_before;
    input [63:0] a;
    input [63:0] b;
    begin
      sched_before = a[63] ^ b[63] ^ (a[62:0] < b[62:0]);
    end
  endfunction

  // ==========================================================================
  // Queue eligibility
  // ==========================================================================
  reg [63:0] wire_free_q;
  reg [63:0] p1_dwire;
  reg [31:0] p2_base;
  reg [EPT_W-1:0] p1_ept_min;
  reg [EPT_W-1:0] p1_ept_max;
  reg [EPT_W-1:0] p2_ept_min;
  reg [EPT_W-1:0] ept_max_d2;
  reg [EPT_W-1:0] ept_max_d3;

  wire [EPT_W-1:0] slot_ept_min = EPT_MIN_TABLE[cal_slot*EPT_W+:EPT_W];
  wire [EPT_W-1:0] slot_ept_max = EPT_MAX_TABLE[cal_slot*EPT_W+:EPT_W];
  wire [31:0] p1_ept_max_w = {{(32 - EPT_W) {1'b0}}, p1_ept_max};

  reg  [7:0] pending_d;

  wire [7:0] q_elig;
  wire [87:0] q_desc;
  wire [7:0] q_hold;
  wire [255:0] q_fit;
  wire [127:0] q_occ;
  wire [7:0] q_unwritten;
  wire [7:0] shaper_ok;

  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_queue
      lq_tsel_queue #(
          .KIND      (KIND),
          .WRITE_WAIT(WRITE_WAIT[15:0])
      ) u_queue (
          .clk            (clk),
          .rst_n          (rst_n),
          .time_sched     (time_sched),
          .head_valid     (head_valid[c]),
          .head_elen      (head_rec[c*LQ_DREC_W+LQ_DREC_ELEN_LSB+:LQ_LEN_W]),
          .head_desc      (head_rec[c*LQ_DREC_W+LQ_DREC_DESC_LSB+:LQ_DESC_W]),
          .head_pending   (pending_d[c]),
          .win_valid      (win_valid[c]),
          .win_open       (win_open[c*64+:64]),
          .win_close      (win_close[c*64+:64]),
          .next_valid     (win_next_valid[c]),
          .next_open      (win_next_open[c*64+:64]),
          .next_close     (win_next_close[c*64+:64]),
          .lead           (lead),
          .base_rel       (p2_base),
          .present_rel    ({{(32 - EPT_W) {1'b0}}, p2_ept_min}),
          .present_max_rel({{(32 - EPT_W) {1'b0}}, ept_max_d2}),
          .shaper_ok      (shaper_ok[c]),
          .elig           (q_elig[c]),
          .desc           (q_desc[c*11+:11]),
          .hold           (q_hold[c]),
          .fit_rel        (q_fit[c*32+:32]),
          .occ            (q_occ[c*16+:16]),
          .unwritten      (q_unwritten[c])
      );
    end

    for (c = CLASSES; c < LQ_NCLASS; c = c + 1) begin : g_no_queue
      assign q_elig[c]        = 1'b0;
      assign q_desc[c*11+:11] = 11'd0;
      assign q_hold[c]        = 1'b0;
      assign q_fit[c*32+:32]  = 32'd0;
      assign q_occ[c*16+:16]  = 16'd0;
      assign q_unwritten[c]   = 1'b0;
    end
  endgenerate

  // ==========================================================================
  // Heads still being written
  // ==========================================================================
  // A head is pending while its first chunk is one of the marks of its
  // ingress port's write engine, and only a pending head is planned with
  // the write wait. The marks only lose members of frames, so a stale
  // compare can only keep a head pending a cycle longer. The queues
  // register the flag in their head stage.
  integer cls;
  integer n;
  integer j;
  always @(*) begin
    pending_d = 8'd0;
    for (cls = 0; cls < LQ_NCLASS; cls = cls + 1) begin
      for (n = 0; n < LQ_NPORT; n = n + 1) begin
        for (j = 0; j < 2; j = j + 1) begin
          if (head_rec[cls*LQ_DREC_W+LQ_DREC_INPORT_LSB+:LQ_PORT_W] == n[LQ_PORT_W-1:0] &&
              mark_valid[2*n+j] &&
              mark_chunk[(2*n+j)*LQ_CHUNK_W+:LQ_CHUNK_W] ==
              head_rec[cls*LQ_DREC_W+LQ_DREC_FIRST_LSB+:LQ_CHUNK_W]) begin
            pending_d[cls] = 1'b1;
          end
        end
      end
    end
  end

  // Wire-free distance, sampled with the queues' stage 1
  wire        dwire_neg = p1_dwire[63];
  wire        dwire_big = !p1_dwire[63] && (p1_dwire[62:31] != 32'd0);
  wire [31:0] dwire_rel = dwire_neg ? 32'd0 : (dwire_big ? REL_MAX : p1_dwire[31:0]);

  // Time of the queues' stage 1, aligned with their results
  reg  [63:0] now_d1;
  reg  [63:0] now_d2;
  reg  [63:0] now_d3;
  reg  [31:0] now_hi_inc_d3;

  // ==========================================================================
  // Choice
  // ==========================================================================
  reg  [ 1:0] t_state_q;
  reg  [ 3:0] settle_q;
  reg  [ 2:0] ch_class_q;
  reg  [10:0] ch_desc_q;
  reg         ch_hold_q;
  reg  [31:0] ch_start_rel_q;
  reg  [31:0] ch_floor_rel_q;
  reg  [31:0] ch_fit_rel_q;
  reg  [15:0] ch_occ_q;
  reg  [15:0] ch_late_q;
  reg  [63:0] ch_now_q;
  reg  [31:0] ch_now_hi_inc_q;
  reg  [63:0] floor_abs_q;
  reg  [31:0] end_low_q;
  reg         end_carry_q;
  reg  [63:0] step_acc_q;
  reg         step_acc_carry_q;

  reg  [ 1:0] w_state_q;

  wire [ 7:0] head_match;
  generate
    for (c = 0; c < LQ_NCLASS; c = c + 1) begin : g_match
      assign head_match[c] = head_valid[c] &&
                             (q_desc[c*11+:11] == head_rec[c*LQ_DREC_W+LQ_DREC_DESC_LSB+:LQ_DESC_W]);
    end
  endgenerate

  wire [7:0] ready_q = q_elig & head_match;

  // Strict priority among the heads that can start, and only when none can,
  // among the rest. A held head can always start, because its window and
  // not its data sets its start.
  wire [7:0] ready_start = ready_q & (~q_unwritten | q_hold);
  wire [7:0] ready_pick = (ready_start != 8'd0) ? ready_start : ready_q;

  reg [2:0] pick;
  integer k;
  always @(*) begin
    pick = 3'd0;
    for (k = 0; k < LQ_NCLASS; k = k + 1) begin
      if (ready_pick[k]) begin
        pick = k[2:0];
      end
    end
  end

  reg stamp_pend_q;
  reg resync_q;

  // A choice needs the egress ready now, because the presentation budget
  // counts from the choice
  wire choose = (t_state_q == T_IDLE) && (settle_q == 4'd0) && tx_up && sel_ready &&
                (w_state_q == W_IDLE) && !stamp_pend_q && (ready_q != 8'd0) && !time_step;

  // The offer goes out in the cycle of the dequeue answer, so the egress
  // issues its read request one cycle earlier than from a register. The
  // start is offered as planned, without the steps since the choice. The
  // egress uses the start of held frames only, and it discards every held
  // frame offered within a microsecond of a step or while such an offer
  // waits.
  reg [63:0] start_q;
  reg hold_q;
  wire offer_now = (t_state_q == T_ANS) && deq_ack;

  assign sel_valid = offer_now || (t_state_q == T_HAND);
  assign sel_start = start_q;
  assign sel_hold  = (t_state_q == T_ANS) ? ch_hold_q : hold_q;

  // Steps since the choice, for the wire-free time of the answer, as two
  // halves with the lower half's carry taken into the upper half a cycle
  // later
  wire [63:0] acc_delta = (time_step && t_state_q != T_IDLE) ? time_step_delta : 64'd0;
  wire [32:0] acc_low = {1'b0, step_acc_q[31:0]} + {1'b0, acc_delta[31:0]};
  wire [31:0] acc_high = step_acc_q[63:32] + acc_delta[63:32] + {31'd0, step_acc_carry_q};

  assign deq_valid = (t_state_q == T_DEQ);
  assign deq_class = ch_class_q;
  assign deq_desc  = ch_desc_q;

  generate
    for (c = 0; c < LQ_NCLASS; c = c + 1) begin : g_lock
      assign lock[c] = ((t_state_q == T_DEQ) || (t_state_q == T_ANS)) && (ch_class_q == c);
    end
  endgenerate

  // ==========================================================================
  // Planned times of the choice
  // ==========================================================================
  // Each sum is a 32-bit add on the lower half, and the carry picks the upper
  // half of the sampled time or that half plus one, registered with it. The
  // fit start is at most 2^31 - 1, so the end's lower sum carries at most
  // once. The end's carry is registered and picks its upper half on the
  // answer.
  wire [32:0] start_low = {1'b0, ch_now_q[31:0]} + {1'b0, ch_start_rel_q};
  wire [32:0] floor_low = {1'b0, ch_now_q[31:0]} + {1'b0, ch_floor_rel_q};
  wire [32:0] end_low = {1'b0, ch_now_q[31:0]} + {1'b0, ch_fit_rel_q} + {17'd0, ch_occ_q} +
                        {17'd0, ch_hold_q ? 16'd0 : ch_late_q};
  wire [31:0] start_high = start_low[32] ? ch_now_hi_inc_q : ch_now_q[63:32];
  wire [31:0] floor_high = floor_low[32] ? ch_now_hi_inc_q : ch_now_q[63:32];
  wire [63:0] end_abs = {end_carry_q ? ch_now_hi_inc_q : ch_now_q[63:32], end_low_q};

  // ==========================================================================
  // Credit shaper
  // ==========================================================================
  generate
    if (HAS_CBS != 0) begin : g_shaper
      wire [10:0] dep_elen = sel_rec[LQ_DREC_ELEN_LSB+:LQ_LEN_W];
      wire [11:0] dep_bytes = ((dep_elen < 11'd60) ? 12'd60 : {1'b0, dep_elen}) + 12'd24;

      lq_tsel_shaper u_shaper (
          .clk      (clk),
          .rst_n    (rst_n),
          .time_mono(time_mono),
          .enable   (shaper_enable),
          .rate_avg (shaper_avg),
          .rate_peak(shaper_peak),
          .burst    (shaper_burst),
          .dep_valid((t_state_q == T_ANS) && deq_ack),
          .dep_class(ch_class_q),
          .dep_bytes(dep_bytes),
          .ok       (shaper_ok)
      );
    end else begin : g_no_shaper
      // Unused without the shaper
      /* verilator lint_off UNUSEDSIGNAL */
      wire [775:0] shaper_unused = {shaper_enable, shaper_avg, shaper_peak, shaper_burst};
      /* verilator lint_on UNUSEDSIGNAL */
      assign shaper_ok = 8'hFF;
    end
  endgenerate

  // ==========================================================================
  // Wire plan FIFO and stamps
  // ==========================================================================
  reg [63:0] fifo_floor_q[0:FIFO_DEPTH-1];
  reg [15:0] fifo_occ_q[0:FIFO_DEPTH-1];
  reg [2:0] fifo_rd_q;
  reg [2:0] fifo_wr_q;
  reg [3:0] fifo_cnt_q;
  reg [2:0] w_idx_q;
  reg [63:0] w_end_q;
  reg [31:0] w_end_inc_q;
  reg [63:0] w_start_q;
  reg [31:0] w_start_inc_q;
  reg [15:0] w_occ_q;
  reg [63:0] w_floor_q;
  reg [63:0] last_end_q;
  reg [63:0] head_floor_q;
  reg [63:0] head_start_q;
  reg [31:0] head_start_inc_q;
  reg [1:0] head_moved_q;
  reg w_keep_q;

  reg stamp_r1_q;
  reg stamp_r2_q;
  reg [31:0] stamp_age_q;
  reg [63:0] stamp_lag_now_q;
  reg [63:0] stamp_latest_now_q;
  reg [63:0] stamp_end_q;
  reg [31:0] stamp_end_inc_q;
  reg [63:0] stamp_low_q;

  // ==========================================================================
  // Wire-free time and steps
  // ==========================================================================
  // wire_free_q and the step not yet added to it (wire_step_q) are kept as
  // two halves with the lower half's carry taken into the upper half a
  // cycle later. A step reaches wire_free_q in the next cycle and its carry
  // one cycle after that. The answer takes the steps since the choice from
  // step_acc_q. Until then the settle count holds off the choice, and
  // pairing may not resume.
  reg wire_free_carry_q;
  reg [63:0] wire_step_q;
  reg wire_step_carry_q;
  reg wire_step_pend_q;
  reg step_seen_q;

  wire [63:0] wire_add = wire_step_pend_q ? wire_step_q : 64'd0;
  wire wire_add_carry = wire_step_pend_q && wire_step_carry_q;
  wire [32:0] wire_low = {1'b0, wire_free_q[31:0]} + {1'b0, wire_add[31:0]};
  wire [31:0] wire_high = wire_free_q[63:32] + wire_add[63:32] + {31'd0, wire_add_carry} +
                          {31'd0, wire_free_carry_q};

  wire [63:0] step_delta = time_step ? time_step_delta : 64'd0;
  wire [63:0] step_base = wire_step_pend_q ? 64'd0 : wire_step_q;
  wire step_base_carry = !wire_step_pend_q && wire_step_carry_q;
  wire [32:0] step_low = {1'b0, step_base[31:0]} + {1'b0, step_delta[31:0]};
  wire [31:0] step_high = step_base[63:32] + step_delta[63:32] + {31'd0, step_base_carry};

  wire quiet = !wire_step_pend_q && !wire_free_carry_q &&
               !sched_before(time_sched, wire_free_q + QUIET);

  // ==========================================================================
  // Plan queue head and replay operands
  // ==========================================================================
  wire ack_push = (t_state_q == T_ANS) && deq_ack && !resync_q && !time_step;
  wire fifo_full = (fifo_cnt_q == FIFO_DEPTH[3:0]);
  wire lose_plan = resync_q || !tx_up || time_step;

  // The anchor follows the plan queue's head two cycles late
  wire w_go = (w_state_q == W_IDLE) && stamp_pend_q && (t_state_q == T_IDLE || t_state_q == T_HAND) &&
              !resync_q && (head_moved_q == 2'b00) && (fifo_cnt_q != 4'd0);
  wire head_moved = w_go || ((w_state_q == W_CMP) && w_keep_q) || (ack_push && fifo_cnt_q == 4'd0) ||
                    lose_plan;

  // Head after this cycle's push and pop, copied so that the planned start
  // is one compare from registers
  wire [2:0] head_rd = lose_plan ? 3'd0 : (w_go ? fifo_rd_q + 3'd1 : fifo_rd_q);
  wire head_push = ack_push && !fifo_full && (fifo_wr_q == head_rd);
  wire head_late = sched_before(last_end_q, head_floor_q);

  // Both increments are formed before the compare picks one, and the pick is
  // written as gates, because a select of two sums is built as one adder
  // behind the select
  wire [31:0] head_floor_inc = head_floor_q[63:32] + 32'd1;
  wire [31:0] last_end_inc = last_end_q[63:32] + 32'd1;
  wire [31:0] head_start_inc = ({32{head_late}} & head_floor_inc) | ({32{!head_late}} & last_end_inc);

  // The stamped frame is replayed from the earlier of its planned start and
  // the stamp less STAMP_LAG. Neither lies before its real start, and a held
  // frame starts exactly at its plan. A planned start before the stamp less
  // STAMP_LATEST shows a late wire, and the stamp alone is used then.
  wire anchor_plan = sched_before(head_start_q, stamp_end_q) && !sched_before(head_start_q, stamp_low_q);
  wire [63:0] anchor = anchor_plan ? head_start_q : stamp_end_q;
  wire [31:0] anchor_inc = anchor_plan ? head_start_inc_q : stamp_end_inc_q;

  // Each replay start carries its upper half plus one, so that the end's
  // upper half is picked by the carry of a 32-bit add
  wire [2:0] w_idx_next = (w_state_q == W_IDLE) ? fifo_rd_q + 3'd1 :
                          w_idx_q + 3'd1;
  wire w_last = (w_idx_q == fifo_wr_q);
  wire w_wait = sched_before(w_end_q, w_floor_q);
  wire [63:0] w_next_start = w_wait ? w_floor_q : w_end_q;
  wire [31:0] w_next_start_inc = w_wait ? w_floor_q[63:32] + 32'd1 : w_end_inc_q;
  // The occupancy has 16 bits, so the lower half carries out only when its
  // own carry meets bits 31 to 16 all set, which is found without the
  // increment chain
  wire [16:0] w_end_occ = {1'b0, w_start_q[15:0]} + {1'b0, w_occ_q};
  wire [15:0] w_end_mid = w_start_q[31:16] + {15'd0, w_end_occ[16]};
  wire w_end_carry = w_end_occ[16] && (&w_start_q[31:16]);

  // Stamp less the least delay, its upper half plus one alongside
  wire [32:0] stamp_end_low = {1'b0, stamp_lag_now_q[31:0]} - {1'b0, stamp_age_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_free_q        <= 64'd0;
      p1_dwire           <= 64'd0;
      p2_base            <= 32'd0;
      p1_ept_min         <= {EPT_W{1'b0}};
      p1_ept_max         <= {EPT_W{1'b0}};
      p2_ept_min         <= {EPT_W{1'b0}};
      ept_max_d2         <= {EPT_W{1'b0}};
      ept_max_d3         <= {EPT_W{1'b0}};
      now_d1             <= 64'd0;
      now_d2             <= 64'd0;
      now_d3             <= 64'd0;
      now_hi_inc_d3      <= 32'd1;
      t_state_q          <= T_IDLE;
      settle_q           <= SETTLE_STEP;
      ch_class_q         <= 3'd0;
      ch_desc_q          <= 11'd0;
      ch_hold_q          <= 1'b0;
      ch_start_rel_q     <= 32'd0;
      ch_floor_rel_q     <= 32'd0;
      ch_fit_rel_q       <= 32'd0;
      ch_occ_q           <= 16'd0;
      ch_late_q          <= 16'd0;
      ch_now_q           <= 64'd0;
      ch_now_hi_inc_q    <= 32'd1;
      floor_abs_q        <= 64'd0;
      end_low_q          <= 32'd0;
      end_carry_q        <= 1'b0;
      step_acc_q         <= 64'd0;
      step_acc_carry_q   <= 1'b0;
      sel_rec            <= {LQ_DREC_W{1'b0}};
      start_q            <= 64'd0;
      hold_q             <= 1'b0;
      w_state_q          <= W_IDLE;
      fifo_rd_q          <= 3'd0;
      fifo_wr_q          <= 3'd0;
      fifo_cnt_q         <= 4'd0;
      w_idx_q            <= 3'd0;
      w_end_q            <= 64'd0;
      w_end_inc_q        <= 32'd1;
      w_start_q          <= 64'd0;
      w_start_inc_q      <= 32'd1;
      w_occ_q            <= 16'd0;
      w_floor_q          <= 64'd0;
      last_end_q         <= 64'd0;
      head_floor_q       <= 64'd0;
      head_start_q       <= 64'd0;
      head_start_inc_q   <= 32'd1;
      head_moved_q       <= 2'b11;
      w_keep_q           <= 1'b0;
      stamp_r1_q         <= 1'b0;
      stamp_r2_q         <= 1'b0;
      stamp_age_q        <= 32'd0;
      stamp_lag_now_q    <= 64'd0;
      stamp_latest_now_q <= 64'd0;
      stamp_end_q        <= 64'd0;
      stamp_end_inc_q    <= 32'd1;
      stamp_low_q        <= 64'd0;
      stamp_pend_q       <= 1'b0;
      resync_q           <= 1'b1;
      wire_free_carry_q  <= 1'b0;
      wire_step_q        <= 64'd0;
      wire_step_carry_q  <= 1'b0;
      wire_step_pend_q   <= 1'b0;
      step_seen_q        <= 1'b0;
    end else begin
      // ----------------------------------------------------------------------
      // Base of the fit start: presentation or wire, whichever is later
      // ----------------------------------------------------------------------
      p1_dwire <= wire_free_q - time_sched;
      p2_base <= (dwire_rel > p1_ept_max_w) ? dwire_rel : p1_ept_max_w;
      p1_ept_min <= slot_ept_min;
      p1_ept_max <= slot_ept_max;
      p2_ept_min <= p1_ept_min;
      ept_max_d2 <= p1_ept_max;
      ept_max_d3 <= ept_max_d2;
      now_d1 <= time_sched;
      now_d2 <= now_d1;
      now_d3 <= now_d2;
      now_hi_inc_d3 <= now_d2[63:32] + 32'd1;

      if (settle_q != 4'd0) begin
        settle_q <= settle_q - 4'd1;
      end

      // Every cycle moves the pending carries up and adds this cycle's step
      {wire_free_carry_q, wire_free_q[31:0]} <= wire_low;
      wire_free_q[63:32]                     <= wire_high;
      {wire_step_carry_q, wire_step_q[31:0]} <= step_low;
      wire_step_q[63:32]                     <= step_high;
      {step_acc_carry_q, step_acc_q[31:0]}   <= acc_low;
      step_acc_q[63:32]                      <= acc_high;
      wire_step_pend_q                       <= time_step;
      if (time_step && t_state_q != T_IDLE) begin
        step_seen_q <= 1'b1;
      end

      // ----------------------------------------------------------------------
      // Selection and dequeue
      // ----------------------------------------------------------------------
      case (t_state_q)
        T_IDLE: begin
          if (choose) begin
            ch_class_q <= pick;
            ch_desc_q <= q_desc[pick*11+:11];
            ch_hold_q <= q_hold[pick];
            // A held frame launches at its fit start, not at the window
            // open, because the wire may still be busy then. Two frames
            // held for one open would otherwise get the same launch time.
            ch_start_rel_q <= q_fit[pick*32+:32];
            ch_floor_rel_q <= q_hold[pick] ? q_fit[pick*32+:32] :
                              {{(32 - EPT_W) {1'b0}}, ept_max_d3} + (q_unwritten[pick] ? WRITE_WAIT : 32'd0);
            ch_late_q <= q_unwritten[pick] ? WRITE_WAIT[15:0] : 16'd0;
            ch_fit_rel_q <= q_fit[pick*32+:32];
            ch_occ_q <= q_occ[pick*16+:16];
            ch_now_q <= now_d3;
            ch_now_hi_inc_q <= now_hi_inc_d3;
            sel_rec <= head_rec[pick*LQ_DREC_W+:LQ_DREC_W];
            step_acc_q <= 64'd0;
            step_acc_carry_q <= 1'b0;
            step_seen_q <= 1'b0;
            t_state_q <= T_DEQ;
          end
        end

        T_DEQ: begin
          // A held frame starts at its fit start whether or not it was
          // written at the choice, so its planned end takes no write wait
          start_q     <= {start_high, start_low[31:0]};
          floor_abs_q <= {floor_high, floor_low[31:0]};
          end_low_q   <= end_low[31:0];
          end_carry_q <= end_low[32];
          t_state_q   <= T_ANS;
        end

        T_ANS: begin
          if (deq_ack) begin
            hold_q      <= ch_hold_q;
            wire_free_q       <= end_abs;
            wire_free_carry_q <= 1'b0;
            wire_step_q       <= {acc_high, acc_low[31:0]};
            wire_step_carry_q <= acc_low[32];
            wire_step_pend_q  <= step_seen_q || time_step;
            settle_q    <= SETTLE_PLAN;
            t_state_q   <= sel_ready ? T_IDLE : T_HAND;
          end else if (deq_nak) begin
            settle_q  <= SETTLE_PLAN;
            t_state_q <= T_IDLE;
          end
        end

        default: begin
          if (sel_ready) begin
            t_state_q <= T_IDLE;
          end
        end
      endcase

      // ----------------------------------------------------------------------
      // Stamp in the schedule count, time_sched - (time_mono - stamp_mono)
      // ----------------------------------------------------------------------
      stamp_r1_q  <= HAS_STAMP && stamp_valid;
      stamp_r2_q  <= stamp_r1_q;
      stamp_age_q <= time_mono - stamp_mono;
      stamp_lag_now_q <= time_sched - {48'd0, STAMP_LAG};
      stamp_latest_now_q <= time_sched - {48'd0, STAMP_LATEST};
      if (stamp_r1_q) begin
        stamp_end_q[31:0]  <= stamp_end_low[31:0];
        stamp_end_q[63:32] <= stamp_end_low[32] ? stamp_lag_now_q[63:32] - 32'd1 : stamp_lag_now_q[63:32];
        stamp_end_inc_q    <= stamp_end_low[32] ? stamp_lag_now_q[63:32] : stamp_lag_now_q[63:32] + 32'd1;
        stamp_low_q        <= stamp_latest_now_q - {32'd0, stamp_age_q};
      end
      // The anchor takes a cycle more than the stamp
      if (stamp_r2_q) begin
        if (stamp_pend_q) begin
          // A second stamp before the first is used loses the pairing
          resync_q <= 1'b1;
        end
        stamp_pend_q <= 1'b1;
      end

      // ----------------------------------------------------------------------
      // Re-anchor by replaying the unstamped frames from the stamped one's end
      // ----------------------------------------------------------------------
      head_floor_q <= head_push ? floor_abs_q : fifo_floor_q[head_rd];
      head_start_q <= head_late ? head_floor_q : last_end_q;
      head_start_inc_q <= head_start_inc;
      head_moved_q <= {head_moved_q[0], head_moved};

      // Both replay adds take w_start_q and w_occ_q. Outside a replay they
      // hold the anchor and the head's occupancy, which are current once the
      // head has been still for two cycles.
      if (w_state_q == W_CMP && !w_last) begin
        w_start_q     <= w_next_start;
        w_start_inc_q <= w_next_start_inc;
        w_occ_q       <= fifo_occ_q[w_idx_q];
      end else begin
        w_start_q     <= anchor;
        w_start_inc_q <= anchor_inc;
        w_occ_q       <= fifo_occ_q[fifo_rd_q];
      end
      if (w_go || w_state_q == W_ADD) begin
        w_end_q     <= {w_end_carry ? w_start_inc_q : w_start_q[63:32], w_end_mid, w_end_occ[15:0]};
        w_end_inc_q <= w_end_carry ? w_start_inc_q + 32'd1 : w_start_inc_q;
        w_idx_q     <= w_idx_next;
        w_floor_q   <= fifo_floor_q[w_idx_next];
      end

      case (w_state_q)
        W_IDLE: begin
          // Plan writes happen only on a dequeue answer, so the replay may
          // run while idle or while the hand-off waits
          if (stamp_pend_q && (t_state_q == T_IDLE || t_state_q == T_HAND) &&
              (resync_q || head_moved_q == 2'b00)) begin
            stamp_pend_q <= 1'b0;
          end
          if (w_go) begin
            w_keep_q   <= 1'b1;
            fifo_rd_q  <= fifo_rd_q + 3'd1;
            fifo_cnt_q <= fifo_cnt_q - 4'd1;
            w_state_q  <= W_CMP;
          end
        end

        W_CMP: begin
          if (w_keep_q) begin
            last_end_q <= w_end_q;
            w_keep_q   <= 1'b0;
          end
          if (w_last) begin
            // a step in this cycle keeps the old end and its own delta
            if (!time_step) begin
              wire_free_q       <= w_end_q;
              wire_free_carry_q <= 1'b0;
            end
            settle_q  <= SETTLE_PLAN;
            w_state_q <= W_IDLE;
          end else begin
            w_state_q <= W_ADD;
          end
        end

        default: begin
          w_state_q <= W_CMP;
        end
      endcase

      // ----------------------------------------------------------------------
      // Plan append
      // ----------------------------------------------------------------------
      if (ack_push) begin
        if (fifo_full) begin
          resync_q <= 1'b1;
        end else begin
          // No step has come since the choice, or the pairing would be off
          fifo_floor_q[fifo_wr_q] <= floor_abs_q;
          fifo_occ_q[fifo_wr_q]   <= ch_occ_q;
          fifo_wr_q               <= fifo_wr_q + 3'd1;
          fifo_cnt_q              <= fifo_cnt_q + 4'd1;
        end
      end

      // Pairing resumes once everything planned has long left the wire
      if (resync_q && t_state_q == T_IDLE && quiet && !stamp_pend_q && w_state_q == W_IDLE) begin
        resync_q <= 1'b0;
      end

      // ----------------------------------------------------------------------
      // Losing the plan: time step, transmit down, FIFO overrun
      // ----------------------------------------------------------------------
      if (lose_plan) begin
        fifo_rd_q  <= 3'd0;
        fifo_wr_q  <= 3'd0;
        fifo_cnt_q <= 4'd0;
        w_state_q  <= W_IDLE;
        w_keep_q   <= 1'b0;
      end

      // The first frame planned after pairing resumes starts from the plan's end
      if (resync_q) begin
        last_end_q <= wire_free_q;
      end
      if (!tx_up || time_step) begin
        resync_q     <= 1'b1;
        stamp_pend_q <= 1'b0;
      end
      if (time_step) begin
        settle_q <= SETTLE_STEP;
      end
    end
  end

endmodule
