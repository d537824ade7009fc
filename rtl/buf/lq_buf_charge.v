// ============================================================================
// lq_buf_charge.v : queue chunk charges, shared pool and threshold
// ============================================================================

module lq_buf_charge (
    clk,
    rst_n,
    dt_shift,
    chg_req,
    chg_count,
    chg_final,
    chg_pool,
    chg_mask,
    chg_class,
    chg_ack,
    chg_ppd,
    unc_valid,
    unc_mask,
    unc_class,
    cfg_valid,
    cfg_queue,
    cfg_value,
    room_flat,
    shared_flat,
    res_flat,
    threshold,
    shared_used
);

  `include "lq_defs.vh"

  localparam integer NP = LQ_NPORT;
  localparam integer NQ = LQ_NQUEUE;
  localparam integer SUM_W = 11;
  localparam integer POOL_W = 18;
  localparam integer T_W = 23;
  // Chunks held back from the shared pool: up to 48 belong to no queue yet
  // (held numbers, chunks written before a decision) and up to 234 are
  // charged, unchecked, to frames being dropped and not yet walked.
  localparam integer HOLDBACK = 288;
  localparam integer POOL_SIZE = LQ_NCHUNK - HOLDBACK;
  localparam signed [POOL_W-1:0] POOL_INIT = POOL_SIZE[POOL_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [3:0] dt_shift;

  input wire [NP-1:0] chg_req;
  input wire [NP*LQ_CCNT_W-1:0] chg_count;
  input wire [NP-1:0] chg_final;
  input wire [NP-1:0] chg_pool;
  input wire [NP*LQ_PMASK_W-1:0] chg_mask;
  input wire [NP*LQ_CLASS_W-1:0] chg_class;
  output reg [NP-1:0] chg_ack;
  output reg chg_ppd;

  input wire unc_valid;
  input wire [LQ_PMASK_W-1:0] unc_mask;
  input wire [LQ_CLASS_W-1:0] unc_class;

  input wire cfg_valid;
  input wire [LQ_QUEUE_W-1:0] cfg_queue;
  input wire [LQ_CNT_W-1:0] cfg_value;

  output wire [NQ*LQ_CNT_W-1:0] room_flat;
  output wire [NQ*LQ_CNT_W-1:0] shared_flat;
  output wire [NQ*LQ_CNT_W-1:0] res_flat;
  output reg [T_W-1:0] threshold;
  output wire [LQ_CNT_W-1:0] shared_used;

  // ==========================================================================
  // Per-queue state
  // ==========================================================================
  reg        [LQ_CNT_W-1:0] res_q       [0:NQ-1];
  reg        [LQ_CNT_W-1:0] room_q      [0:NQ-1];
  reg        [LQ_CNT_W-1:0] shared_q    [0:NQ-1];
  reg        [  LQ_CNT_W:0] used_q;
  reg signed [  POOL_W-1:0] pool_left_q;

  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_flat
      assign room_flat[gq*LQ_CNT_W+:LQ_CNT_W]   = room_q[gq];
      assign shared_flat[gq*LQ_CNT_W+:LQ_CNT_W] = shared_q[gq];
      assign res_flat[gq*LQ_CNT_W+:LQ_CNT_W]    = res_q[gq];
    end
  endgenerate

  assign shared_used = used_q[LQ_CNT_W-1:0];

  // ==========================================================================
  // Request latches and arbitration
  // ==========================================================================
  reg [NP-1:0] pend_q;
  reg [LQ_CCNT_W-1:0] pend_count_q[0:NP-1];
  reg [NP-1:0] pend_final_q;
  reg [NP-1:0] pend_pool_q;
  reg [LQ_PMASK_W-1:0] pend_mask_q[0:NP-1];
  reg [LQ_CLASS_W-1:0] pend_class_q[0:NP-1];
  reg [NP-1:0] rr_q;

  wire [NP-1:0] finals = pend_q & pend_final_q;
  wire [NP-1:0] candidates = (finals != {NP{1'b0}}) ? finals : pend_q;

  // first candidate at or after the rotating pointer
  wire [2*NP-1:0] doubled = {candidates, candidates} & ~({{NP{1'b0}}, rr_q} - 1'b1);
  wire [2*NP-1:0] first_hot = doubled & ~(doubled - 1'b1);
  wire [NP-1:0] pick = first_hot[NP-1:0] | first_hot[2*NP-1:NP];

  // ==========================================================================
  // Two-cycle charge operation
  // ==========================================================================
  reg e1_valid_q;
  reg [NP-1:0] e1_port_q;
  reg [LQ_CCNT_W-1:0] e1_count_q;
  reg [LQ_PMASK_W-1:0] e1_mask_q;
  reg [LQ_CLASS_W-1:0] e1_class_q;
  reg e1_pool_q;
  reg e2_pool_q;
  reg [LQ_CCNT_W-1:0] e2_count_q;
  reg e2_valid_q;
  reg [NP-1:0] e2_port_q;
  reg [LQ_PMASK_W-1:0] e2_mask_q;
  reg [LQ_CLASS_W-1:0] e2_class_q;
  reg [LQ_CCNT_W-1:0] e2_to_res_q[0:NP-1];
  reg [LQ_CCNT_W-1:0] e2_to_sh_q[0:NP-1];

  reg cfg_apply_q;
  reg cfg_commit_q;
  wire start_op = (pend_q != {NP{1'b0}}) && !e1_valid_q && !cfg_valid && !cfg_apply_q &&
      !cfg_commit_q;

  integer p;
  reg [LQ_CCNT_W-1:0] sel_count;
  reg [LQ_PMASK_W-1:0] sel_mask;
  reg [LQ_CLASS_W-1:0] sel_class;
  wire sel_pool = (pick & pend_pool_q) != {NP{1'b0}};
  always @(*) begin
    sel_count = {LQ_CCNT_W{1'b0}};
    sel_mask  = {LQ_PMASK_W{1'b0}};
    sel_class = {LQ_CLASS_W{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      if (pick[p]) begin
        sel_count = sel_count | pend_count_q[p];
        sel_mask  = sel_mask | pend_mask_q[p];
        sel_class = sel_class | pend_class_q[p];
      end
    end
  end

  // E1: split each destination's charge into reserve and shared parts
  reg [LQ_CCNT_W-1:0] to_res[0:NP-1];
  reg [LQ_CCNT_W-1:0] to_sh[0:NP-1];
  reg [LQ_CNT_W-1:0] e1_room;
  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      e1_room = room_q[{p[LQ_PORT_W-1:0], e1_class_q}];
      if (!e1_mask_q[p]) begin
        to_res[p] = {LQ_CCNT_W{1'b0}};
        to_sh[p]  = {LQ_CCNT_W{1'b0}};
      end else if (e1_room >= {{(LQ_CNT_W - LQ_CCNT_W) {1'b0}}, e1_count_q}) begin
        to_res[p] = e1_count_q;
        to_sh[p]  = {LQ_CCNT_W{1'b0}};
      end else begin
        to_res[p] = e1_room[LQ_CCNT_W-1:0];
        to_sh[p]  = e1_count_q - e1_room[LQ_CCNT_W-1:0];
      end
    end
  end

  // E2: shared total and the partial packet discard check
  // a pool charge takes the chunks of a frame that will be dropped, unchecked
  reg [SUM_W-1:0] e2_total;
  always @(*) begin
    e2_total = {SUM_W{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      e2_total = e2_total + {{(SUM_W - LQ_CCNT_W) {1'b0}}, e2_to_sh_q[p]};
    end
    if (e2_pool_q) begin
      e2_total = {{(SUM_W - LQ_CCNT_W) {1'b0}}, e2_count_q};
    end
  end
  // a charge with no shared part is never refused, even with the pool overdrawn
  wire e2_ppd = e2_valid_q && !e2_pool_q && (e2_total != {SUM_W{1'b0}}) && ($signed(
      {{(POOL_W - SUM_W) {1'b0}}, e2_total}
  ) > pool_left_q);
  wire e2_apply = e2_valid_q && !e2_ppd;

  // ==========================================================================
  // Releases
  // ==========================================================================
  reg [NQ-1:0] rel_hit;
  reg [NQ-1:0] rel_from_shared;
  reg [NQ-1:0] chg_hit;
  integer q;
  always @(*) begin
    for (q = 0; q < NQ; q = q + 1) begin
      rel_hit[q] = unc_valid && unc_mask[q>>LQ_CLASS_W] && (unc_class == q[LQ_CLASS_W-1:0]);
      rel_from_shared[q] = rel_hit[q] && (shared_q[q] != {LQ_CNT_W{1'b0}});
      chg_hit[q] = e2_apply && e2_mask_q[q>>LQ_CLASS_W] && (e2_class_q == q[LQ_CLASS_W-1:0]);
    end
  end

  // a release with an empty mask returns a pool charge
  wire rel_pool = unc_valid && (unc_mask == {LQ_PMASK_W{1'b0}});
  reg [4:0] rel_shared_total;
  always @(*) begin
    rel_shared_total = {4'd0, rel_pool};
    for (q = 0; q < NQ; q = q + 1) begin
      rel_shared_total = rel_shared_total + {4'd0, rel_from_shared[q]};
    end
  end

  // ==========================================================================
  // Reserve writes
  // ==========================================================================
  // The old reserve is read in the request cycle, the difference is formed
  // in the next, and the write lands in the third against the room of that
  // cycle, so no table read and add share a cycle with the pool update.
  reg [LQ_CNT_W-1:0] cfg_old;
  always @(*) begin
    cfg_old = {LQ_CNT_W{1'b0}};
    for (q = 0; q < NQ; q = q + 1) begin
      if (cfg_queue == q[LQ_QUEUE_W-1:0]) begin
        cfg_old = res_q[q];
      end
    end
  end

  reg [LQ_QUEUE_W-1:0] cfg_queue_q;
  reg [LQ_CNT_W-1:0] cfg_value_q;
  reg [LQ_CNT_W-1:0] cfg_old_q;
  reg signed [POOL_W-1:0] cfg_delta_q;

  reg [LQ_CNT_W-1:0] cfg_old_room;
  always @(*) begin
    cfg_old_room = {LQ_CNT_W{1'b0}};
    for (q = 0; q < NQ; q = q + 1) begin
      if (cfg_queue_q == q[LQ_QUEUE_W-1:0]) begin
        cfg_old_room = room_q[q];
      end
    end
  end
  wire signed [POOL_W-1:0] cfg_room = $signed(
      {{(POOL_W - LQ_CNT_W) {1'b0}}, cfg_old_room}
  ) + cfg_delta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_apply_q  <= 1'b0;
      cfg_commit_q <= 1'b0;
      cfg_queue_q  <= {LQ_QUEUE_W{1'b0}};
      cfg_value_q  <= {LQ_CNT_W{1'b0}};
      cfg_old_q    <= {LQ_CNT_W{1'b0}};
      cfg_delta_q  <= {POOL_W{1'b0}};
    end else begin
      cfg_apply_q  <= cfg_valid;
      cfg_commit_q <= cfg_apply_q;
      if (cfg_valid) begin
        cfg_queue_q <= cfg_queue;
        cfg_value_q <= cfg_value;
        cfg_old_q   <= cfg_old;
      end
      if (cfg_apply_q) begin
        cfg_delta_q <= $signed({{(POOL_W - LQ_CNT_W) {1'b0}}, cfg_value_q}) -
            $signed({{(POOL_W - LQ_CNT_W) {1'b0}}, cfg_old_q});
      end
    end
  end

  // ==========================================================================
  // Next counts
  // ==========================================================================
  // Each count is formed both with and without the charge, from registers
  // alone, so the partial packet discard check only picks the result. A
  // charge reaches one class of each port, so the charged counts are formed
  // once per port. The keep attributes stop synthesis from sharing one
  // adder between the two results and putting the pick in front of it again.
  (* keep *) reg [LQ_CNT_W-1:0] room_idle[0:NQ-1];
  (* keep *) reg [LQ_CNT_W-1:0] shared_idle[0:NQ-1];
  (* keep *) reg [LQ_CNT_W-1:0] room_charged[0:NP-1];
  (* keep *) reg [LQ_CNT_W-1:0] shared_charged[0:NP-1];
  reg [NQ-1:0] rel_to_room;
  reg [LQ_QUEUE_W-1:0] charged_queue;
  always @(*) begin
    for (q = 0; q < NQ; q = q + 1) begin
      rel_to_room[q] = rel_hit[q] && !rel_from_shared[q];
      room_idle[q] = room_q[q] + {{(LQ_CNT_W - 1) {1'b0}}, rel_to_room[q]};
      shared_idle[q] = shared_q[q] - {{(LQ_CNT_W - 1) {1'b0}}, rel_from_shared[q]};
    end
    for (p = 0; p < NP; p = p + 1) begin
      charged_queue = {p[LQ_PORT_W-1:0], e2_class_q};
      room_charged[p] = room_q[charged_queue] -
          {{(LQ_CNT_W - LQ_CCNT_W) {1'b0}}, e2_to_res_q[p]} +
          {{(LQ_CNT_W - 1) {1'b0}}, rel_to_room[charged_queue]};
      shared_charged[p] = shared_q[charged_queue] +
          {{(LQ_CNT_W - LQ_CCNT_W) {1'b0}}, e2_to_sh_q[p]} -
          {{(LQ_CNT_W - 1) {1'b0}}, rel_from_shared[charged_queue]};
    end
  end

  (* keep *) wire [LQ_CNT_W:0] used_idle =
      used_q - {{(LQ_CNT_W - 4) {1'b0}}, rel_shared_total};
  (* keep *) wire [LQ_CNT_W:0] used_charged =
      used_idle + {{(LQ_CNT_W + 1 - SUM_W) {1'b0}}, e2_total};
  (* keep *) wire signed [POOL_W-1:0] pool_idle = pool_left_q + $signed(
      {{(POOL_W - 5) {1'b0}}, rel_shared_total}
  ) - (cfg_commit_q ? cfg_delta_q : {POOL_W{1'b0}});
  (* keep *) wire signed [POOL_W-1:0] pool_charged = pool_idle - $signed(
      {{(POOL_W - SUM_W) {1'b0}}, e2_total}
  );

  // ==========================================================================
  // State update
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q       <= {NP{1'b0}};
      pend_final_q <= {NP{1'b0}};
      pend_pool_q  <= {NP{1'b0}};
      rr_q         <= {{(NP - 1) {1'b0}}, 1'b1};
      e1_valid_q   <= 1'b0;
      e2_valid_q   <= 1'b0;
      chg_ack      <= {NP{1'b0}};
      chg_ppd      <= 1'b0;
      used_q       <= {(LQ_CNT_W + 1) {1'b0}};
      pool_left_q  <= POOL_INIT;
      for (q = 0; q < NQ; q = q + 1) begin
        res_q[q]    <= {LQ_CNT_W{1'b0}};
        room_q[q]   <= {LQ_CNT_W{1'b0}};
        shared_q[q] <= {LQ_CNT_W{1'b0}};
      end
    end else begin
      // latch requests
      for (p = 0; p < NP; p = p + 1) begin
        if (chg_req[p]) begin
          pend_q[p]       <= 1'b1;
          pend_final_q[p] <= chg_final[p];
          pend_pool_q[p]  <= chg_pool[p];
          pend_count_q[p] <= chg_count[p*LQ_CCNT_W+:LQ_CCNT_W];
          pend_mask_q[p]  <= chg_mask[p*LQ_PMASK_W+:LQ_PMASK_W];
          pend_class_q[p] <= chg_class[p*LQ_CLASS_W+:LQ_CLASS_W];
        end else if (start_op && pick[p]) begin
          pend_q[p] <= 1'b0;
        end
      end

      // operation stages
      e1_valid_q <= start_op;
      if (start_op) begin
        e1_port_q  <= pick;
        e1_count_q <= sel_count;
        e1_mask_q  <= sel_mask;
        e1_class_q <= sel_class;
        e1_pool_q  <= sel_pool;
        rr_q       <= {pick[NP-2:0], pick[NP-1]};
      end
      e2_valid_q <= e1_valid_q;
      e2_port_q  <= e1_port_q;
      e2_mask_q  <= e1_mask_q;
      e2_class_q <= e1_class_q;
      e2_pool_q  <= e1_pool_q;
      e2_count_q <= e1_count_q;
      for (p = 0; p < NP; p = p + 1) begin
        e2_to_res_q[p] <= to_res[p];
        e2_to_sh_q[p]  <= to_sh[p];
      end
      chg_ack <= e2_valid_q ? e2_port_q : {NP{1'b0}};
      chg_ppd <= e2_ppd;

      // queue counts
      for (q = 0; q < NQ; q = q + 1) begin
        room_q[q]   <= chg_hit[q] ? room_charged[q>>LQ_CLASS_W] : room_idle[q];
        shared_q[q] <= chg_hit[q] ? shared_charged[q>>LQ_CLASS_W] : shared_idle[q];
      end
      used_q      <= e2_apply ? used_charged : used_idle;
      pool_left_q <= e2_apply ? pool_charged : pool_idle;

      // A reserve write moves the reserve by the difference; a queue using
      // more reserve than the new value keeps it until it drains.
      if (cfg_commit_q) begin
        res_q[cfg_queue_q]  <= cfg_value_q;
        room_q[cfg_queue_q] <= cfg_room[POOL_W-1] ? {LQ_CNT_W{1'b0}} : cfg_room[LQ_CNT_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Dynamic threshold
  // ==========================================================================
  wire [T_W-1:0] pool_pos = pool_left_q[POOL_W-1] ? {T_W{1'b0}} :
      {{(T_W - POOL_W + 1) {1'b0}}, pool_left_q[POOL_W-2:0]};
  wire [2:0] shift_left = dt_shift[2:0];
  wire [3:0] shift_right = 4'd0 - dt_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold <= {T_W{1'b0}};
    end else if (dt_shift[3]) begin
      threshold <= pool_pos >> shift_right;
    end else begin
      threshold <= pool_pos << shift_left;
    end
  end

endmodule
