// ============================================================================
// lq_buf_commit.v : commit arbitration, drop decision and enqueue
// ============================================================================

module lq_buf_commit (
    clk,
    rst_n,
    cm_ready,
    cm_first,
    cm_ccnt,
    cm_len,
    cm_status,
    cm_trunc,
    cm_ppd,
    cm_mask,
    cm_drop,
    cm_class,
    cm_charged,
    cm_info,
    cm_ended,
    cm_end,
    cm_old,
    cm_pop,
    cd_free,
    max_sdu_flat,
    learn_valid,
    learn_mac,
    learn_vid,
    learn_port,
    pcm_valid,
    pcm_filtv,
    pcm_filter,
    pcm_metv,
    pcm_meter,
    pcm_len,
    pcm_drop,
    pcm_dei,
    pcm_late,
    pcm_rsp_valid,
    pcm_rsp_drop,
    pcm_rsp_de,
    pcm_hold,
    enq_valid,
    enq_mask,
    enq_rec,
    drop_valid,
    drop_port,
    drop_reason,
    copy_ppd,
    copy_queue_sdu,
    cd_valid,
    cd_first,
    cd_ccnt,
    cd_mask,
    cd_class,
    cd_charged,
    cd_copies,
    cd_count,
    desc_rel_valid,
    desc_rel_mask,
    desc_rel_class
);

  `include "lq_defs.vh"
  `include "lq_buf_info.vh"

  localparam integer NP = LQ_NPORT;
  localparam integer NQ = LQ_NQUEUE;
  localparam integer FIN = LQ_PSFP_CM_LAT - 1;
  localparam integer CDQ_W = 5;
  localparam [LQ_END_W-1:0] HOLD = LQ_ORDER_HOLD[LQ_END_W-1:0];
  localparam [LQ_END_W-1:0] HALF = 1 << (LQ_END_W - 1);
  localparam [LQ_END_W-1:0] NEG_HOLD = HALF + HALF - HOLD;

  // The stage count includes the output registers, so that a frame on its
  // way into the commit-drop queue still holds a place there.
  localparam integer STAGES = FIN + 2;

  input wire clk;
  input wire rst_n;

  input wire [NP-1:0] cm_ready;
  input wire [NP*LQ_CHUNK_W-1:0] cm_first;
  input wire [NP*LQ_CCNT_W-1:0] cm_ccnt;
  input wire [NP*LQ_LEN_W-1:0] cm_len;
  input wire [NP*LQ_RXST_W-1:0] cm_status;
  input wire [NP-1:0] cm_trunc;
  input wire [NP-1:0] cm_ppd;
  input wire [NP*LQ_PMASK_W-1:0] cm_mask;
  input wire [NP*LQ_DROP_W-1:0] cm_drop;
  input wire [NP*LQ_CLASS_W-1:0] cm_class;
  input wire [NP*LQ_CCNT_W-1:0] cm_charged;
  input wire [NP*LQ_BINFO_W-1:0] cm_info;
  input wire [NP-1:0] cm_ended;
  input wire [NP*LQ_END_W-1:0] cm_end;
  input wire [NP-1:0] cm_old;
  output wire [NP-1:0] cm_pop;
  input wire [CDQ_W-1:0] cd_free;
  input wire [NQ*LQ_LEN_W-1:0] max_sdu_flat;

  output reg learn_valid;
  output reg [47:0] learn_mac;
  output reg [LQ_VID_W-1:0] learn_vid;
  output reg [LQ_PORT_W-1:0] learn_port;

  output wire pcm_valid;
  output wire pcm_filtv;
  output wire [LQ_FILTER_W-1:0] pcm_filter;
  output wire pcm_metv;
  output wire [LQ_METER_W-1:0] pcm_meter;
  output wire [LQ_LEN_W-1:0] pcm_len;
  output wire [LQ_DROP_W-1:0] pcm_drop;
  output wire pcm_dei;
  output wire pcm_late;
  input wire pcm_rsp_valid;
  input wire pcm_rsp_drop;
  input wire pcm_rsp_de;
  input wire pcm_hold;

  output reg enq_valid;
  output reg [LQ_PMASK_W-1:0] enq_mask;
  output reg [LQ_EREC_W-1:0] enq_rec;

  output reg drop_valid;
  output reg [LQ_PORT_W-1:0] drop_port;
  output reg [LQ_DROP_W-1:0] drop_reason;
  output reg [NP-1:0] copy_ppd;
  output reg [NP-1:0] copy_queue_sdu;

  output reg cd_valid;
  output reg [LQ_CHUNK_W-1:0] cd_first;
  output reg [LQ_CCNT_W-1:0] cd_ccnt;
  output reg [LQ_PMASK_W-1:0] cd_mask;
  output reg [LQ_CLASS_W-1:0] cd_class;
  output reg [LQ_CCNT_W-1:0] cd_charged;
  output reg [LQ_COPIES_W-1:0] cd_copies;
  output reg [LQ_COPIES_W-1:0] cd_count;

  output reg desc_rel_valid;
  output reg [LQ_PMASK_W-1:0] desc_rel_mask;
  output reg [LQ_CLASS_W-1:0] desc_rel_class;

  // ==========================================================================
  // Arbitration
  // ==========================================================================
  reg     [    STAGES-1:0] stage_valid;
  reg                      last_metv_q;
  reg     [LQ_METER_W-1:0] last_meter_q;
  reg     [           2:0] fast_rr_q;
  reg     [    LQ_N1G-1:0] slow_rr_q;

  reg     [        NP-1:0] order_ok_q;

  reg     [        NP-1:0] eligible;
  integer                  p;
  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      eligible[p] = cm_ready[p] && order_ok_q[p] && !(last_metv_q &&
          cm_info[p*LQ_BINFO_W+LQ_BINFO_METV_BIT] &&
          (cm_info[p*LQ_BINFO_W+LQ_BINFO_METER_LSB+:LQ_METER_W] == last_meter_q));
    end
  end

  reg [2:0] inflight;
  always @(*) begin
    inflight = 3'd0;
    for (p = 0; p < STAGES; p = p + 1) begin
      inflight = inflight + {2'd0, stage_valid[p]};
    end
  end
  wire room = (cd_free > {{(CDQ_W - 3) {1'b0}}, inflight});

  // host and 10G ports first, round-robin among them, then the 1G ports
  wire [2:0] fast_req = eligible[LQ_PORT_HOST:LQ_PORT_10G0];
  wire [LQ_N1G-1:0] slow_req = eligible[LQ_N1G-1:0];
  wire [5:0] fast_dbl = {fast_req, fast_req} & ~({3'd0, fast_rr_q} - 1'b1);
  wire [5:0] fast_hot = fast_dbl & ~(fast_dbl - 1'b1);
  wire [2:0] fast_pick = fast_hot[2:0] | fast_hot[5:3];
  wire [2*LQ_N1G-1:0] slow_dbl = {slow_req, slow_req} & ~({{LQ_N1G{1'b0}}, slow_rr_q} - 1'b1);
  wire [2*LQ_N1G-1:0] slow_hot = slow_dbl & ~(slow_dbl - 1'b1);
  wire [LQ_N1G-1:0] slow_pick = slow_hot[LQ_N1G-1:0] | slow_hot[2*LQ_N1G-1:LQ_N1G];
  wire [NP-1:0] pick_open = !room ? {NP{1'b0}} :
      (fast_req != 3'd0) ? {fast_pick, {LQ_N1G{1'b0}}} : {3'd0, slow_pick};
  wire [NP-1:0] pick = pcm_hold ? {NP{1'b0}} : pick_open;
  wire pick_any = !pcm_hold && (pick_open != {NP{1'b0}});

  assign cm_pop = pick;

  // ==========================================================================
  // Order hold
  // ==========================================================================
  // The compare is registered to keep it off the pick. A head picked now
  // still holds the others for one more cycle, and the next head of its
  // engine waits one cycle for its own compare.
  reg     [   NP*NP-1:0] behind;
  reg     [LQ_END_W-1:0] gap;
  integer                q;
  always @(*) begin
    behind = {(NP * NP) {1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      for (q = p + 1; q < NP; q = q + 1) begin
        gap = cm_end[p*LQ_END_W+:LQ_END_W] - cm_end[q*LQ_END_W+:LQ_END_W];
        behind[p*NP+q] = (gap > HOLD) && (gap < HALF);
        behind[q*NP+p] = (gap > HALF) && (gap < NEG_HOLD);
      end
    end
  end

  reg     [      NP-1:0] held;
  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      held[p] = 1'b0;
      for (q = 0; q < NP; q = q + 1) begin
        if ((q != p) && cm_ended[q] && !cm_old[p] && (cm_old[q] || behind[p*NP+q])) begin
          held[p] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_ok_q <= {NP{1'b0}};
    end else begin
      order_ok_q <= cm_ended & ~pick & ~held;
    end
  end

  // Reason so far for every head, in parallel with the arbitration: receive
  // status, truncated write, header reason, maximum SDU
  reg [LQ_DROP_W-1:0] head_pre    [0:NP-1];
  reg [       NP-1:0] head_pcm;
  reg [       NP-1:0] head_late;
  reg [ LQ_LEN_W-1:0] head_maxsdu;
  reg [LQ_DROP_W-1:0] head_drop;
  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      head_maxsdu = cm_info[p*LQ_BINFO_W+LQ_BINFO_MAXSDU_LSB+:LQ_LEN_W];
      head_drop   = cm_drop[p*LQ_DROP_W+:LQ_DROP_W];
      if (cm_status[p*LQ_RXST_W+:LQ_RXST_W] != LQ_RXST_OK) begin
        head_pre[p] = (cm_status[p*LQ_RXST_W+:LQ_RXST_W] == 3'd7) ? LQ_DROP_RX_ABORT :
            {2'b00, cm_status[p*LQ_RXST_W+:LQ_RXST_W]};
      end else if (cm_trunc[p]) begin
        head_pre[p] = LQ_DROP_OVERSIZE;
      end else if ((head_drop != LQ_DROP_NONE) && (head_drop != LQ_DROP_THRESH) &&
                   (head_drop != LQ_DROP_DESC)) begin
        head_pre[p] = head_drop;
      end else if ((head_maxsdu != {LQ_LEN_W{1'b0}}) &&
                   (cm_len[p*LQ_LEN_W+:LQ_LEN_W] > head_maxsdu)) begin
        head_pre[p] = LQ_DROP_SDU;
      end else begin
        head_pre[p] = LQ_DROP_NONE;
      end
      head_late[p] = (head_drop == LQ_DROP_THRESH) || (head_drop == LQ_DROP_DESC) || cm_ppd[p];
      head_pcm[p] = (cm_info[p*LQ_BINFO_W+LQ_BINFO_METV_BIT] ||
                     cm_info[p*LQ_BINFO_W+LQ_BINFO_FILTV_BIT]) &&
          ((head_pre[p] == LQ_DROP_NONE) || (head_pre[p] == LQ_DROP_SDU) ||
           (head_pre[p] == LQ_DROP_SGATE));
    end
  end

  // Picked fields. They are selected by the pick before the policing hold
  // and cleared by the hold last, so the hold input only passes one gate on
  // its way to the policing request.
  reg [ LQ_PORT_W-1:0] open_port;
  reg [LQ_CHUNK_W-1:0] open_first;
  reg [ LQ_CCNT_W-1:0] open_ccnt;
  reg [  LQ_LEN_W-1:0] open_len;
  reg [ LQ_RXST_W-1:0] open_status;
  reg                  open_ppd;
  reg [LQ_PMASK_W-1:0] open_mask;
  reg [ LQ_DROP_W-1:0] open_drop;
  reg [LQ_CLASS_W-1:0] open_class;
  reg [ LQ_CCNT_W-1:0] open_charged;
  reg [LQ_BINFO_W-1:0] open_info;
  reg [ LQ_DROP_W-1:0] open_pre;
  reg                  open_pcm;
  reg                  open_late;
  reg [ LQ_PORT_W-1:0] sel_port;
  reg [LQ_CHUNK_W-1:0] sel_first;
  reg [ LQ_CCNT_W-1:0] sel_ccnt;
  reg [  LQ_LEN_W-1:0] sel_len;
  reg [ LQ_RXST_W-1:0] sel_status;
  reg                  sel_ppd;
  reg [LQ_PMASK_W-1:0] sel_mask;
  reg [ LQ_DROP_W-1:0] sel_drop;
  reg [LQ_CLASS_W-1:0] sel_class;
  reg [ LQ_CCNT_W-1:0] sel_charged;
  reg [LQ_BINFO_W-1:0] sel_info;
  reg [ LQ_DROP_W-1:0] sel_pre;
  reg                  sel_pcm;
  always @(*) begin
    open_port    = {LQ_PORT_W{1'b0}};
    open_first   = {LQ_CHUNK_W{1'b0}};
    open_ccnt    = {LQ_CCNT_W{1'b0}};
    open_len     = {LQ_LEN_W{1'b0}};
    open_status  = {LQ_RXST_W{1'b0}};
    open_ppd     = 1'b0;
    open_mask    = {LQ_PMASK_W{1'b0}};
    open_drop    = {LQ_DROP_W{1'b0}};
    open_class   = {LQ_CLASS_W{1'b0}};
    open_charged = {LQ_CCNT_W{1'b0}};
    open_info    = {LQ_BINFO_W{1'b0}};
    open_pre     = {LQ_DROP_W{1'b0}};
    open_pcm     = 1'b0;
    open_late    = 1'b0;
    for (p = 0; p < NP; p = p + 1) begin
      if (pick_open[p]) begin
        open_pre     = open_pre | head_pre[p];
        open_pcm     = open_pcm | head_pcm[p];
        open_late    = open_late | head_late[p];
        open_port    = open_port | p[LQ_PORT_W-1:0];
        open_first   = open_first | cm_first[p*LQ_CHUNK_W+:LQ_CHUNK_W];
        open_ccnt    = open_ccnt | cm_ccnt[p*LQ_CCNT_W+:LQ_CCNT_W];
        open_len     = open_len | cm_len[p*LQ_LEN_W+:LQ_LEN_W];
        open_status  = open_status | cm_status[p*LQ_RXST_W+:LQ_RXST_W];
        open_ppd     = open_ppd | cm_ppd[p];
        open_mask    = open_mask | cm_mask[p*LQ_PMASK_W+:LQ_PMASK_W];
        open_drop    = open_drop | cm_drop[p*LQ_DROP_W+:LQ_DROP_W];
        open_class   = open_class | cm_class[p*LQ_CLASS_W+:LQ_CLASS_W];
        open_charged = open_charged | cm_charged[p*LQ_CCNT_W+:LQ_CCNT_W];
        open_info    = open_info | cm_info[p*LQ_BINFO_W+:LQ_BINFO_W];
      end
    end
  end

  always @(*) begin
    sel_port    = pcm_hold ? {LQ_PORT_W{1'b0}} : open_port;
    sel_first   = pcm_hold ? {LQ_CHUNK_W{1'b0}} : open_first;
    sel_ccnt    = pcm_hold ? {LQ_CCNT_W{1'b0}} : open_ccnt;
    sel_len     = pcm_hold ? {LQ_LEN_W{1'b0}} : open_len;
    sel_status  = pcm_hold ? {LQ_RXST_W{1'b0}} : open_status;
    sel_ppd     = !pcm_hold && open_ppd;
    sel_mask    = pcm_hold ? {LQ_PMASK_W{1'b0}} : open_mask;
    sel_drop    = pcm_hold ? {LQ_DROP_W{1'b0}} : open_drop;
    sel_class   = pcm_hold ? {LQ_CLASS_W{1'b0}} : open_class;
    sel_charged = pcm_hold ? {LQ_CCNT_W{1'b0}} : open_charged;
    sel_info    = pcm_hold ? {LQ_BINFO_W{1'b0}} : open_info;
    sel_pre     = pcm_hold ? {LQ_DROP_W{1'b0}} : open_pre;
    sel_pcm     = !pcm_hold && open_pcm;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_metv_q  <= 1'b0;
      last_meter_q <= {LQ_METER_W{1'b0}};
      fast_rr_q    <= 3'd1;
      slow_rr_q    <= {{(LQ_N1G - 1) {1'b0}}, 1'b1};
    end else begin
      last_metv_q  <= pick_any && sel_info[LQ_BINFO_METV_BIT];
      last_meter_q <= sel_info[LQ_BINFO_METER_LSB+:LQ_METER_W];
      if (pick_any && (fast_req != 3'd0)) begin
        fast_rr_q <= {fast_pick[1:0], fast_pick[2]};
      end
      if (pick_any && (fast_req == 3'd0)) begin
        slow_rr_q <= {slow_pick[LQ_N1G-2:0], slow_pick[LQ_N1G-1]};
      end
    end
  end

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  reg [LQ_PORT_W-1:0] st_port[0:STAGES-1];
  reg [LQ_CHUNK_W-1:0] st_first[0:STAGES-1];
  reg [LQ_CCNT_W-1:0] st_ccnt[0:STAGES-1];
  reg [LQ_LEN_W-1:0] st_len[0:STAGES-1];
  reg [LQ_RXST_W-1:0] st_status[0:STAGES-1];
  reg [LQ_PMASK_W-1:0] st_mask[0:STAGES-1];
  reg [LQ_DROP_W-1:0] st_adm[0:STAGES-1];
  reg [LQ_DROP_W-1:0] st_pre[0:STAGES-1];
  reg st_ppd[0:STAGES-1];
  reg st_pcm[0:STAGES-1];
  reg [LQ_CLASS_W-1:0] st_class[0:STAGES-1];
  reg [LQ_CCNT_W-1:0] st_charged[0:STAGES-1];
  reg [LQ_BINFO_W-1:0] st_info[0:STAGES-1];

  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= {STAGES{1'b0}};
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], pick_any};
    end
  end

  always @(posedge clk) begin
    st_port[0]    <= sel_port;
    st_first[0]   <= sel_first;
    st_ccnt[0]    <= sel_ccnt;
    st_len[0]     <= sel_len;
    st_status[0]  <= sel_status;
    st_mask[0]    <= sel_mask;
    st_adm[0]     <= sel_drop;
    st_pre[0]     <= sel_pre;
    st_ppd[0]     <= sel_ppd;
    st_pcm[0]     <= pick_any && sel_pcm;
    st_class[0]   <= sel_class;
    st_charged[0] <= sel_charged;
    st_info[0]    <= sel_info;
    for (s = 1; s < STAGES; s = s + 1) begin
      st_port[s]    <= st_port[s-1];
      st_first[s]   <= st_first[s-1];
      st_ccnt[s]    <= st_ccnt[s-1];
      st_len[s]     <= st_len[s-1];
      st_status[s]  <= st_status[s-1];
      st_mask[s]    <= st_mask[s-1];
      st_adm[s]     <= st_adm[s-1];
      st_pre[s]     <= st_pre[s-1];
      st_ppd[s]     <= st_ppd[s-1];
      st_pcm[s]     <= st_pcm[s-1];
      st_class[s]   <= st_class[s-1];
      st_charged[s] <= st_charged[s-1];
      st_info[s]    <= st_info[s-1];
    end
  end

  // ==========================================================================
  // Queue maximum SDU, one stage after the pick
  // ==========================================================================
  // The limit is compared with the egress length of each copy, which is the
  // stored length after the tag edit its egress port will make.
  localparam integer ELEN_W = LQ_LEN_W + 1;

  wire [ELEN_W-1:0] len_kept_s0 = {1'b0, st_len[0]};
  wire [ELEN_W-1:0] len_inserted_s0 = len_kept_s0 + LQ_TAG_BYTES[ELEN_W-1:0];
  wire [ELEN_W-1:0] len_removed_s0 = len_kept_s0 - LQ_TAG_BYTES[ELEN_W-1:0];
  wire tagged_s0 = (st_info[0][LQ_BINFO_NTAGS_LSB+:2] != 2'd0);

  reg [LQ_LEN_W-1:0] limit_s0;
  reg [ELEN_W-1:0] egress_len_s0;
  reg [NP-1:0] over_s0;
  integer c;
  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      limit_s0 = {LQ_LEN_W{1'b0}};
      for (c = 0; c < LQ_NCLASS; c = c + 1) begin
        if (st_class[0] == c[LQ_CLASS_W-1:0]) begin
          limit_s0 = limit_s0 | max_sdu_flat[(p*LQ_NCLASS+c)*LQ_LEN_W+:LQ_LEN_W];
        end
      end
      if (st_info[0][LQ_BINFO_UNTAG_LSB+p] && tagged_s0) begin
        egress_len_s0 = len_removed_s0;
      end else if (!st_info[0][LQ_BINFO_UNTAG_LSB+p] && !tagged_s0) begin
        egress_len_s0 = len_inserted_s0;
      end else begin
        egress_len_s0 = len_kept_s0;
      end
      over_s0[p] = (limit_s0 != {LQ_LEN_W{1'b0}}) && (egress_len_s0 > {1'b0, limit_s0});
    end
  end

  reg [NP-1:0] over_q[1:FIN];
  always @(posedge clk) begin
    over_q[1] <= over_s0;
    for (s = 2; s <= FIN; s = s + 1) begin
      over_q[s] <= over_q[s-1];
    end
  end

  // ==========================================================================
  // Policing request
  // ==========================================================================
  // The request leaves in the pick cycle, unregistered, because the meter
  // reads its state RAM in the request cycle and needs four cycles. A
  // registered request would make commit a cycle longer than its budget.
  assign pcm_valid  = pick_any && sel_pcm;
  assign pcm_filtv  = sel_info[LQ_BINFO_FILTV_BIT];
  assign pcm_filter = sel_info[LQ_BINFO_FILTER_LSB+:LQ_FILTER_W];
  assign pcm_metv   = sel_info[LQ_BINFO_METV_BIT];
  assign pcm_meter  = sel_info[LQ_BINFO_METER_LSB+:LQ_METER_W];
  assign pcm_len    = sel_len;
  assign pcm_drop   = sel_pre;
  assign pcm_dei    = sel_info[LQ_BINFO_DEI_BIT];
  assign pcm_late   = !pcm_hold && open_late;

  // ==========================================================================
  // Final decision, LQ_PSFP_CM_LAT cycles after the pick
  // ==========================================================================
  wire fin_valid = stage_valid[FIN];
  wire fin_meter = st_pcm[FIN] && pcm_rsp_valid && pcm_rsp_drop;
  wire fin_de = st_pcm[FIN] && pcm_rsp_valid && pcm_rsp_de;
  wire fin_adm = (st_adm[FIN] == LQ_DROP_THRESH) || (st_adm[FIN] == LQ_DROP_DESC);
  wire [NP-1:0] fin_over = over_q[FIN] & st_mask[FIN];
  wire [NP-1:0] fin_keep = st_mask[FIN] & ~fin_over;
  wire fin_none_kept = (fin_over != {NP{1'b0}}) && (fin_keep == {NP{1'b0}});
  reg [LQ_DROP_W-1:0] fin_drop;
  always @(*) begin
    if (st_pre[FIN] != LQ_DROP_NONE) begin
      fin_drop = st_pre[FIN];
    end else if (fin_meter) begin
      fin_drop = LQ_DROP_METER;
    end else if (fin_adm) begin
      fin_drop = st_adm[FIN];
    end else if (st_ppd[FIN]) begin
      fin_drop = LQ_DROP_PPD;
    end else if (fin_none_kept) begin
      fin_drop = LQ_DROP_QUEUE_SDU;
    end else begin
      fin_drop = LQ_DROP_NONE;
    end
  end

  wire fin_pass = fin_valid && (fin_drop == LQ_DROP_NONE);
  wire fin_fail = fin_valid && (fin_drop != LQ_DROP_NONE);
  wire fin_part = fin_pass && (fin_over != {NP{1'b0}});
  wire fin_counted = fin_pass || (fin_drop == LQ_DROP_QUEUE_SDU);
  wire [LQ_BINFO_W-1:0] fin_info = st_info[FIN];

  // Refused copies stay in the copy count, and the walker releases their
  // share of every chunk as a residence removal does.
  reg [LQ_COPIES_W-1:0] copies;
  reg [LQ_COPIES_W-1:0] refused;
  always @(*) begin
    copies  = {LQ_COPIES_W{1'b0}};
    refused = {LQ_COPIES_W{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      copies  = copies + {{(LQ_COPIES_W - 1) {1'b0}}, st_mask[FIN][p]};
      refused = refused + {{(LQ_COPIES_W - 1) {1'b0}}, fin_over[p]};
    end
  end

  wire [LQ_EREC_W-1:0] rec;
  assign rec[LQ_EREC_FIRST_LSB+:LQ_CHUNK_W] = st_first[FIN];
  assign rec[LQ_EREC_CCNT_LSB+:LQ_CCNT_W] = st_ccnt[FIN];
  assign rec[LQ_EREC_LEN_LSB+:LQ_LEN_W] = st_len[FIN];
  assign rec[LQ_EREC_COPIES_LSB+:LQ_COPIES_W] = copies;
  assign rec[LQ_EREC_CLASS_LSB+:LQ_CLASS_W] = st_class[FIN];
  assign rec[LQ_EREC_INPORT_LSB+:LQ_PORT_W] = st_port[FIN];
  assign rec[LQ_EREC_ARRIVAL_LSB+:LQ_ARRIVAL_W] = fin_info[LQ_BINFO_ARRIVAL_LSB+:LQ_ARRIVAL_W];
  assign rec[LQ_EREC_NTAGS_LSB+:2] = fin_info[LQ_BINFO_NTAGS_LSB+:2];
  assign rec[LQ_EREC_VID_LSB+:LQ_VID_W] = fin_info[LQ_BINFO_VID_LSB+:LQ_VID_W];
  assign rec[LQ_EREC_PCP_LSB+:3] = fin_info[LQ_BINFO_PCP_LSB+:3];
  assign rec[LQ_EREC_DEI_BIT] = fin_info[LQ_BINFO_DEI_BIT];
  assign rec[LQ_EREC_PTP_BIT] = fin_info[LQ_BINFO_PTP_BIT];
  assign rec[LQ_EREC_ITIME_LSB+:LQ_ITIME_W] = fin_info[LQ_BINFO_ITIME_LSB+:LQ_ITIME_W];
  assign rec[LQ_EREC_UNTAG_LSB+:LQ_PMASK_W] = fin_info[LQ_BINFO_UNTAG_LSB+:LQ_PMASK_W];
  assign rec[LQ_EREC_DE_BIT] = fin_de;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid      <= 1'b0;
      learn_valid    <= 1'b0;
      drop_valid     <= 1'b0;
      copy_ppd       <= {NP{1'b0}};
      copy_queue_sdu <= {NP{1'b0}};
      cd_valid       <= 1'b0;
      desc_rel_valid <= 1'b0;
    end else begin
      enq_valid      <= fin_pass;
      learn_valid    <= fin_valid && fin_info[LQ_BINFO_LEARN_BIT] && (st_status[FIN] == LQ_RXST_OK);
      drop_valid     <= fin_fail;
      copy_ppd       <= (fin_fail && (fin_drop == LQ_DROP_PPD)) ? st_mask[FIN] : {NP{1'b0}};
      copy_queue_sdu <= (fin_valid && fin_counted) ? fin_over : {NP{1'b0}};
      cd_valid       <= (fin_fail || fin_part) && (st_ccnt[FIN] != {LQ_CCNT_W{1'b0}});
      desc_rel_valid <= (fin_fail && (st_mask[FIN] != {LQ_PMASK_W{1'b0}})) || fin_part;
    end
  end

  always @(posedge clk) begin
    enq_mask       <= fin_keep;
    enq_rec        <= rec;
    learn_mac      <= fin_info[LQ_BINFO_SA_LSB+:48];
    learn_vid      <= fin_info[LQ_BINFO_VID_LSB+:LQ_VID_W];
    learn_port     <= st_port[FIN];
    drop_port      <= st_port[FIN];
    drop_reason    <= fin_drop;
    cd_first       <= st_first[FIN];
    cd_ccnt        <= st_ccnt[FIN];
    cd_mask        <= fin_fail ? st_mask[FIN] : fin_over;
    cd_class       <= st_class[FIN];
    cd_charged     <= st_charged[FIN];
    cd_copies      <= fin_fail ? {{(LQ_COPIES_W - 1) {1'b0}}, 1'b1} : copies;
    cd_count       <= fin_fail ? {{(LQ_COPIES_W - 1) {1'b0}}, 1'b1} : refused;
    desc_rel_mask  <= fin_fail ? st_mask[FIN] : fin_over;
    desc_rel_class <= st_class[FIN];
  end

endmodule
