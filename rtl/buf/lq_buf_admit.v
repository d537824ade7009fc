// ============================================================================
// lq_buf_admit.v : admission decision and descriptor accounting
// ============================================================================

module lq_buf_admit (
    clk,
    rst_n,
    hdr_valid,
    hdr_rec,
    room_flat,
    shared_flat,
    threshold,
    free_valid,
    free_class,
    rel_valid,
    rel_mask,
    rel_class,
    cfg_valid,
    cfg_queue,
    cfg_value,
    res_desc_flat,
    dec_valid,
    dec_port,
    dec_mask,
    dec_drop,
    dec_class,
    dec_info,
    copy_thresh,
    copy_desc
);

  `include "lq_defs.vh"
  `include "lq_buf_info.vh"

  localparam integer NP = LQ_NPORT;
  localparam integer NQ = LQ_NQUEUE;
  localparam integer T_W = 23;
  localparam integer DPOOL_W = 12;

  input wire clk;
  input wire rst_n;

  input wire hdr_valid;
  input wire [LQ_PREC_W-1:0] hdr_rec;
  input wire [NQ*LQ_CNT_W-1:0] room_flat;
  input wire [NQ*LQ_CNT_W-1:0] shared_flat;
  input wire [T_W-1:0] threshold;

  input wire [NP-1:0] free_valid;
  input wire [NP*LQ_CLASS_W-1:0] free_class;
  input wire rel_valid;
  input wire [LQ_PMASK_W-1:0] rel_mask;
  input wire [LQ_CLASS_W-1:0] rel_class;

  input wire cfg_valid;
  input wire [LQ_QUEUE_W-1:0] cfg_queue;
  input wire [LQ_DESC_W-1:0] cfg_value;
  output wire [NQ*LQ_DESC_W-1:0] res_desc_flat;

  output reg dec_valid;
  output reg [LQ_PORT_W-1:0] dec_port;
  output reg [LQ_PMASK_W-1:0] dec_mask;
  output reg [LQ_DROP_W-1:0] dec_drop;
  output reg [LQ_CLASS_W-1:0] dec_class;
  output reg [LQ_BINFO_W-1:0] dec_info;
  output reg [NP-1:0] copy_thresh;
  output reg [NP-1:0] copy_desc;

  // ==========================================================================
  // Descriptor state
  // ==========================================================================
  reg [LQ_DESC_W-1:0] rdesc_q  [0:NQ-1];
  reg [LQ_DESC_W-1:0] droom_q  [0:NQ-1];
  reg [LQ_DESC_W-1:0] dshared_q[0:NQ-1];
  reg [  DPOOL_W-1:0] dused_q  [0:NP-1];
  reg [  DPOOL_W-1:0] dpool_q  [0:NP-1];

  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_flat
      assign res_desc_flat[gq*LQ_DESC_W+:LQ_DESC_W] = rdesc_q[gq];
    end
  endgenerate

  // ==========================================================================
  // D0: header record
  // ==========================================================================
  reg                   d0_valid_q;
  reg  [ LQ_PORT_W-1:0] d0_port_q;
  reg  [LQ_PMASK_W-1:0] d0_dmask_q;
  reg  [LQ_CLASS_W-1:0] d0_class_q;
  reg  [ LQ_DROP_W-1:0] d0_drop_q;
  reg  [LQ_BINFO_W-1:0] d0_info_q;

  // The stamp's upper seconds and low monotonic bits are not carried
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LQ_STAMP_W-1:0] stamp = hdr_rec[LQ_PREC_STAMP_LSB+:LQ_PREC_STAMP_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LQ_BINFO_W-1:0] info;
  assign info[LQ_BINFO_LEARN_BIT] = hdr_rec[LQ_PREC_LEARN_BIT];
  assign info[LQ_BINFO_SA_LSB+:48] = hdr_rec[LQ_PREC_SA_LSB+:LQ_PREC_SA_W];
  assign info[LQ_BINFO_VID_LSB+:LQ_VID_W] = hdr_rec[LQ_PREC_VID_LSB+:LQ_PREC_VID_W];
  assign info[LQ_BINFO_PCP_LSB+:3] = hdr_rec[LQ_PREC_PCP_LSB+:LQ_PREC_PCP_W];
  assign info[LQ_BINFO_DEI_BIT] = hdr_rec[LQ_PREC_DEI_BIT];
  assign info[LQ_BINFO_NTAGS_LSB+:2] = hdr_rec[LQ_PREC_NTAGS_LSB+:LQ_PREC_NTAGS_W];
  assign info[LQ_BINFO_PTP_BIT] = hdr_rec[LQ_PREC_PTP_BIT];
  assign info[LQ_BINFO_UNTAG_LSB+:LQ_PMASK_W] = hdr_rec[LQ_PREC_UNTAG_LSB+:LQ_PREC_UNTAG_W];
  assign info[LQ_BINFO_ARRIVAL_LSB+:LQ_ARRIVAL_W] =
      stamp[LQ_STAMP_MONO_LSB+LQ_ARRIVAL_SH+:LQ_ARRIVAL_W];
  assign info[LQ_BINFO_ITIME_LSB+:LQ_ITIME_W] = {
    stamp[LQ_STAMP_SEC_LSB+:2], stamp[LQ_STAMP_NS_LSB+:LQ_NS_W]
  };
  assign info[LQ_BINFO_METV_BIT] = hdr_rec[LQ_PREC_METV_BIT];
  assign info[LQ_BINFO_METER_LSB+:LQ_METER_W] = hdr_rec[LQ_PREC_METER_LSB+:LQ_PREC_METER_W];
  assign info[LQ_BINFO_FILTV_BIT] = hdr_rec[LQ_PREC_FILTV_BIT];
  assign info[LQ_BINFO_FILTER_LSB+:LQ_FILTER_W] = hdr_rec[LQ_PREC_FILTER_LSB+:LQ_PREC_FILTER_W];
  assign info[LQ_BINFO_MAXSDU_LSB+:LQ_LEN_W] = hdr_rec[LQ_PREC_MAXSDU_LSB+:LQ_PREC_MAXSDU_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d0_valid_q <= 1'b0;
    end else begin
      d0_valid_q <= hdr_valid;
    end
  end

  always @(posedge clk) begin
    if (hdr_valid) begin
      d0_port_q  <= hdr_rec[LQ_PREC_PORT_LSB+:LQ_PREC_PORT_W];
      d0_dmask_q <= hdr_rec[LQ_PREC_DMASK_LSB+:LQ_PREC_DMASK_W];
      d0_class_q <= hdr_rec[LQ_PREC_CLASS_LSB+:LQ_PREC_CLASS_W];
      d0_drop_q  <= hdr_rec[LQ_PREC_DROP_LSB+:LQ_PREC_DROP_W];
      d0_info_q  <= info;
    end
  end

  // ==========================================================================
  // D1: per-destination checks
  // ==========================================================================
  reg                      d1_valid_q;
  reg     [ LQ_PORT_W-1:0] d1_port_q;
  reg     [LQ_PMASK_W-1:0] d1_dmask_q;
  reg     [LQ_CLASS_W-1:0] d1_class_q;
  reg     [ LQ_DROP_W-1:0] d1_drop_q;
  reg     [LQ_BINFO_W-1:0] d1_info_q;
  reg     [        NP-1:0] d1_thr_ok_q;
  reg     [        NP-1:0] d1_desc_ok_q;

  reg     [        NP-1:0] thr_ok;
  reg     [        NP-1:0] desc_ok;
  reg     [LQ_QUEUE_W-1:0] check_queue;
  integer                  p;
  always @(*) begin
    check_queue = {LQ_QUEUE_W{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      check_queue = {p[LQ_PORT_W-1:0], d0_class_q};
      thr_ok[p] = (room_flat[check_queue*LQ_CNT_W+:LQ_CNT_W] != {LQ_CNT_W{1'b0}}) ||
          ({{(T_W - LQ_CNT_W) {1'b0}}, shared_flat[check_queue*LQ_CNT_W+:LQ_CNT_W]} < threshold);
      desc_ok[p] = (droom_q[check_queue] != {LQ_DESC_W{1'b0}}) || (dused_q[p] < dpool_q[p]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= d0_valid_q;
    end
  end

  always @(posedge clk) begin
    d1_port_q    <= d0_port_q;
    d1_dmask_q   <= d0_dmask_q;
    d1_class_q   <= d0_class_q;
    d1_drop_q    <= d0_drop_q;
    d1_info_q    <= d0_info_q;
    d1_thr_ok_q  <= thr_ok;
    d1_desc_ok_q <= desc_ok;
  end

  // ==========================================================================
  // D2: admission
  // ==========================================================================
  wire          d1_clean = (d1_drop_q == LQ_DROP_NONE);
  wire [NP-1:0] refused_thr = d1_dmask_q & ~d1_thr_ok_q;
  wire [NP-1:0] refused_desc = d1_dmask_q & d1_thr_ok_q & ~d1_desc_ok_q;
  wire [NP-1:0] admitted = d1_clean ? (d1_dmask_q & d1_thr_ok_q & d1_desc_ok_q) : {NP{1'b0}};

  // the highest-numbered refused destination names the reason
  reg           last_is_desc;
  always @(*) begin
    last_is_desc = 1'b0;
    for (p = 0; p < NP; p = p + 1) begin
      if (refused_thr[p]) begin
        last_is_desc = 1'b0;
      end
      if (refused_desc[p]) begin
        last_is_desc = 1'b1;
      end
    end
  end

  reg [LQ_DROP_W-1:0] frame_drop;
  always @(*) begin
    if (!d1_clean) begin
      frame_drop = d1_drop_q;
    end else if (d1_dmask_q == {NP{1'b0}}) begin
      frame_drop = LQ_DROP_NO_DEST;
    end else if (admitted == {NP{1'b0}}) begin
      frame_drop = last_is_desc ? LQ_DROP_DESC : LQ_DROP_THRESH;
    end else begin
      frame_drop = LQ_DROP_NONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid   <= 1'b0;
      dec_port    <= {LQ_PORT_W{1'b0}};
      dec_mask    <= {NP{1'b0}};
      dec_drop    <= LQ_DROP_NONE;
      dec_class   <= {LQ_CLASS_W{1'b0}};
      copy_thresh <= {NP{1'b0}};
      copy_desc   <= {NP{1'b0}};
    end else begin
      dec_valid   <= d1_valid_q;
      dec_port    <= d1_port_q;
      dec_mask    <= admitted;
      dec_drop    <= frame_drop;
      dec_class   <= d1_class_q;
      copy_thresh <= (d1_valid_q && d1_clean) ? refused_thr : {NP{1'b0}};
      copy_desc   <= (d1_valid_q && d1_clean) ? refused_desc : {NP{1'b0}};
    end
  end

  always @(posedge clk) begin
    dec_info <= d1_info_q;
  end

  // ==========================================================================
  // Descriptor counts
  // ==========================================================================
  // A descriptor is taken from the queue's reserve first and returned to the
  // port's shared count first, so dused stays the sum over the port's queues
  // of the descriptors held above their reserves.
  //
  // Every queue's next counts are formed both without and with a free from
  // lq_oq, from registers alone, and the free input only picks. A free moves
  // a port's shared count by at most one more descriptor, so dused is
  // formed likewise. The keep attributes hold the picks behind the sums.
  function [2*LQ_DESC_W+2:0] desc_step;
    input take_now;
    input [1:0] give_now;
    input [LQ_DESC_W-1:0] room_now;
    input [LQ_DESC_W-1:0] shared_now;
    reg [LQ_DESC_W-1:0] room_next;
    reg [LQ_DESC_W-1:0] shared_next;
    reg up;
    reg [1:0] down;
    begin
      room_next   = room_now;
      shared_next = shared_now;
      up          = 1'b0;
      down        = 2'd0;
      if (take_now && (give_now == 2'd0)) begin
        if (room_now != {LQ_DESC_W{1'b0}}) begin
          room_next = room_now - 1'b1;
        end else begin
          shared_next = shared_now + 1'b1;
          up          = 1'b1;
        end
      end else if ((take_now && (give_now == 2'd2)) || (!take_now && (give_now == 2'd1))) begin
        if (shared_now != {LQ_DESC_W{1'b0}}) begin
          shared_next = shared_now - 1'b1;
          down        = 2'd1;
        end else begin
          room_next = room_now + 1'b1;
        end
      end else if (!take_now && (give_now == 2'd2)) begin
        if (shared_now > {{(LQ_DESC_W - 1) {1'b0}}, 1'b1}) begin
          shared_next = shared_now - {{(LQ_DESC_W - 2) {1'b0}}, 2'd2};
          down        = 2'd2;
        end else if (shared_now != {LQ_DESC_W{1'b0}}) begin
          shared_next = shared_now - 1'b1;
          room_next   = room_now + 1'b1;
          down        = 2'd1;
        end else begin
          room_next = room_now + {{(LQ_DESC_W - 2) {1'b0}}, 2'd2};
        end
      end
      desc_step = {room_next, shared_next, up, down};
    end
  endfunction

  reg [NQ-1:0] take;
  reg [NQ-1:0] rel_give;
  reg [NQ-1:0] free_give;
  reg [NQ-1:0] freed_less;
  (* keep *) reg [LQ_DESC_W-1:0] droom_idle[0:NQ-1];
  (* keep *) reg [LQ_DESC_W-1:0] dshared_idle[0:NQ-1];
  (* keep *) reg [LQ_DESC_W-1:0] droom_freed[0:NQ-1];
  (* keep *) reg [LQ_DESC_W-1:0] dshared_freed[0:NQ-1];
  reg idle_up;
  reg freed_up;
  reg [1:0] idle_down;
  reg [1:0] freed_down;
  reg [2:0] port_shared_up[0:NP-1];
  reg [2:0] port_shared_down[0:NP-1];
  reg [NP-1:0] port_freed_less;
  (* keep *) reg [DPOOL_W-1:0] dused_idle[0:NP-1];
  (* keep *) reg [DPOOL_W-1:0] dused_freed[0:NP-1];
  integer q;
  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      port_shared_up[p]   = 3'd0;
      port_shared_down[p] = 3'd0;
      port_freed_less[p]  = 1'b0;
    end
    for (q = 0; q < NQ; q = q + 1) begin
      take[q] = d1_valid_q && admitted[q>>LQ_CLASS_W] && (d1_class_q == q[LQ_CLASS_W-1:0]);
      rel_give[q] = rel_valid && rel_mask[q>>LQ_CLASS_W] && (rel_class == q[LQ_CLASS_W-1:0]);
      free_give[q] = free_valid[q>>LQ_CLASS_W] &&
          (free_class[(q>>LQ_CLASS_W)*LQ_CLASS_W+:LQ_CLASS_W] == q[LQ_CLASS_W-1:0]);

      {droom_idle[q], dshared_idle[q], idle_up, idle_down} =
          desc_step(take[q], {1'b0, rel_give[q]}, droom_q[q], dshared_q[q]);
      {droom_freed[q], dshared_freed[q], freed_up, freed_down} =
          desc_step(take[q], {1'b0, rel_give[q]} + 2'd1, droom_q[q], dshared_q[q]);
      freed_less[q] = (idle_up != freed_up) || (idle_down != freed_down);

      port_shared_up[q>>LQ_CLASS_W] = port_shared_up[q>>LQ_CLASS_W] + {2'd0, idle_up};
      port_shared_down[q>>LQ_CLASS_W] = port_shared_down[q>>LQ_CLASS_W] + {1'b0, idle_down};
      port_freed_less[q>>LQ_CLASS_W] = port_freed_less[q>>LQ_CLASS_W] ||
          (free_give[q] && freed_less[q]);
    end
    for (p = 0; p < NP; p = p + 1) begin
      dused_idle[p] = dused_q[p] + {{(DPOOL_W - 3) {1'b0}}, port_shared_up[p]} -
          {{(DPOOL_W - 3) {1'b0}}, port_shared_down[p]};
      dused_freed[p] = dused_idle[p] - 1'b1;
    end
  end

  // reserve write
  wire [LQ_PORT_W-1:0] cfg_port = cfg_queue[LQ_QUEUE_W-1:LQ_CLASS_W];
  reg  [LQ_DESC_W-1:0] cfg_old_room;
  reg  [LQ_DESC_W-1:0] cfg_old_res;
  reg  [  DPOOL_W-1:0] cfg_old_pool;
  always @(*) begin
    cfg_old_room = {LQ_DESC_W{1'b0}};
    cfg_old_res  = {LQ_DESC_W{1'b0}};
    cfg_old_pool = {DPOOL_W{1'b0}};
    for (q = 0; q < NQ; q = q + 1) begin
      if (cfg_queue == q[LQ_QUEUE_W-1:0]) begin
        cfg_old_room = droom_q[q];
        cfg_old_res  = rdesc_q[q];
      end
    end
    for (p = 0; p < NP; p = p + 1) begin
      if (cfg_port == p[LQ_PORT_W-1:0]) begin
        cfg_old_pool = dpool_q[p];
      end
    end
  end
  wire [DPOOL_W:0] cfg_room = {2'b00, cfg_old_room} + {2'b00, cfg_value} - {2'b00, cfg_old_res};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < NQ; q = q + 1) begin
        rdesc_q[q]   <= {LQ_DESC_W{1'b0}};
        droom_q[q]   <= {LQ_DESC_W{1'b0}};
        dshared_q[q] <= {LQ_DESC_W{1'b0}};
      end
      for (p = 0; p < NP; p = p + 1) begin
        dused_q[p] <= {DPOOL_W{1'b0}};
        if (p == LQ_PORT_10G0 || p == LQ_PORT_10G1) begin
          dpool_q[p] <= LQ_DESC_10G[DPOOL_W-1:0];
        end else begin
          dpool_q[p] <= LQ_DESC_1G[DPOOL_W-1:0];
        end
      end
    end else begin
      for (q = 0; q < NQ; q = q + 1) begin
        droom_q[q]   <= free_give[q] ? droom_freed[q] : droom_idle[q];
        dshared_q[q] <= free_give[q] ? dshared_freed[q] : dshared_idle[q];
      end
      for (p = 0; p < NP; p = p + 1) begin
        dused_q[p] <= port_freed_less[p] ? dused_freed[p] : dused_idle[p];
      end
      if (cfg_valid) begin
        rdesc_q[cfg_queue] <= cfg_value;
        droom_q[cfg_queue] <= cfg_room[DPOOL_W] ? {LQ_DESC_W{1'b0}} : cfg_room[LQ_DESC_W-1:0];
        dpool_q[cfg_port]  <= cfg_old_pool + {1'b0, cfg_old_res} - {1'b0, cfg_value};
      end
    end
  end

endmodule
