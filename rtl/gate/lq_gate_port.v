// ============================================================================
// lq_gate_port.v : gate lists, switchover and look-ahead walker
// ============================================================================

module lq_gate_port #(
    parameter integer HORIZON_NS = 32768,
    parameter integer SETTLE_NS  = 8192,
    parameter integer LEAD_NS    = 36864,
    parameter integer PIECE_NS   = 512
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 63:0] time_sched,
    input  wire         time_step,
    // register access
    input  wire         rb_req,
    input  wire         rb_wr,
    input  wire [  6:0] rb_addr,
    input  wire [ 31:0] rb_wdata,
    output reg          rb_ack,
    output reg          rb_err,
    output reg  [ 31:0] rb_rdata,
    // cycle-start engine
    output wire         rem_req,
    output wire [ 63:0] rem_time,
    output wire [ 63:0] rem_base,
    output wire [ 31:0] rem_cycle,
    input  wire         rem_gnt,
    input  wire         rem_done,
    input  wire [ 63:0] rem_result,
    // windows
    output wire [  7:0] win_valid,
    output wire [511:0] win_open,
    output wire [511:0] win_close,
    output wire [  7:0] next_valid,
    output wire [511:0] next_open,
    output wire [511:0] next_close,
    output wire [  7:0] gate_state,
    output reg          evt_switch,
    output reg          evt_error
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam [63:0] HORIZON = {32'd0, HORIZON_NS[31:0]};
  localparam [63:0] SETTLE = {32'd0, SETTLE_NS[31:0]};
  localparam [63:0] LEAD = {32'd0, LEAD_NS[31:0]};
  localparam [31:0] PIECE = PIECE_NS[31:0];
  localparam integer ENTRY_W = LQ_NCLASS + LQ_GCL_IVL_W;

  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_WAIT = 3'd1;
  localparam [2:0] C_RUN = 3'd2;
  localparam [2:0] C_BND1 = 3'd3;
  localparam [2:0] C_BND2 = 3'd4;
  localparam [2:0] C_BND3 = 3'd5;
  localparam [2:0] C_EXT = 3'd6;

  localparam [3:0] P_IDLE = 4'd0;
  localparam [3:0] P_DRAIN = 4'd1;
  localparam [3:0] P_T1 = 4'd2;
  localparam [3:0] P_T2 = 4'd3;
  localparam [3:0] P_REQ = 4'd4;
  localparam [3:0] P_WAIT = 4'd5;
  localparam [3:0] P_ADJ1 = 4'd6;
  localparam [3:0] P_ADJ2 = 4'd7;
  localparam [3:0] P_T3 = 4'd8;

  localparam JOB_CHANGE = 1'b0;
  localparam JOB_RESTART = 1'b1;

  // Wrap-safe order of two schedule times
  function automatic sched_before;
    input [63:0] a;
    input [63:0] b;
    begin
      sched_before = $signed(a - b) < 64'sd0;
    end
  endfunction

  // Time plus a 32-bit offset, the upper half chosen by the lower carry
  function automatic [63:0] time_add;
    input [63:0] a;
    input [31:0] b;
    reg [32:0] low;
    begin
      low      = {1'b0, a[31:0]} + {1'b0, b};
      time_add = {low[32] ? a[63:32] + 32'd1 : a[63:32], low[31:0]};
    end
  endfunction

  // ==========================================================================
  // Time references
  // ==========================================================================
  reg [63:0] now_q;
  reg [63:0] now_h_q;
  reg [63:0] now_m_q;
  reg [63:0] now_l_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q   <= 64'd0;
      now_h_q <= HORIZON;
      now_m_q <= SETTLE;
      now_l_q <= LEAD;
    end else begin
      now_q   <= time_sched;
      now_h_q <= time_sched + HORIZON;
      now_m_q <= time_sched + SETTLE;
      now_l_q <= time_sched + LEAD;
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  // registers
  reg ctrl_en_q;
  reg [7:0] ctrl_static_q;
  reg [7:0] adm_len_q;
  reg [63:0] adm_base_q;
  reg [31:0] adm_cycle_q;
  reg [31:0] adm_ext_q;
  reg [63:0] chg_time_q;
  reg [7:0] oper_len_q;
  reg [63:0] oper_base_q;
  reg [31:0] oper_cycle_q;
  reg [31:0] oper_ext_q;
  reg [8:0] list_addr_q;
  reg [7:0] list_mask_q;
  reg [31:0] list_ivl_q;
  reg list_busy_q;
  reg list_we_q;
  reg list_cap_q;
  reg list_cap_bank_q;

  // pending change
  reg [7:0] pend_len_q;
  reg [63:0] pend_base_q;
  reg [31:0] pend_cycle_q;
  reg [31:0] pend_ext_q;
  reg [63:0] pend_time_q;
  reg [63:0] pend_floor_q;
  reg refloor_q;
  reg chg_pending_q;
  reg need_change_q;
  reg s_valid_q;
  reg [63:0] s_time_q;
  reg need_restart_q;
  reg r_valid_q;
  reg [63:0] r_time_q;
  reg running_q;
  reg sw_wait_q;
  reg [63:0] sw_time_q;

  // control sequencer
  reg [3:0] p_state_q;
  reg job_q;
  reg stale_q;
  reg freeze_q;
  reg [63:0] t1_q;
  reg [63:0] teff_q;
  reg [63:0] dm_q;

  // walker issue
  reg oper_sel_q;
  reg [2:0] gen_q;

  // walker core
  reg [2:0] c_state_q;
  reg [63:0] st_cyc_q;
  reg [31:0] st_off_q;
  reg [31:0] st_len_q;
  reg [31:0] room_q;
  reg [31:0] pos_q;
  reg [31:0] piece_end_q;
  reg [31:0] piece_lim_q;
  reg [63:0] st_b_q;
  reg [63:0] st_dlt_q;
  reg [7:0] last_mask_q;
  reg have_prev_q;
  reg brk_next_q;

  // absolute time stage and builder input
  reg d_valid_q;
  reg [63:0] d_cyc_q;
  reg [31:0] d_soff_q;
  reg [31:0] d_eoff_q;
  reg [7:0] d_mask_q;
  reg d_brk_q;
  reg e_valid_q;
  reg [63:0] e_start_q;
  reg [63:0] e_end_q;
  reg [7:0] e_mask_q;
  reg e_brk_q;
  reg [63:0] walk_pos_q;
  reg walk_ok_q;
  reg ahead_q;
  reg behind_q;

  // ==========================================================================
  // Gate list banks
  // ==========================================================================
  wire list_phys = list_addr_q[8] ? oper_sel_q : !oper_sel_q;
  wire list_go = list_busy_q && !list_cap_q;
  wire walker_on = (c_state_q != C_IDLE) && (c_state_q != C_WAIT);
  wire [ENTRY_W-1:0] list_rdata;
  wire fb_any;
  wire [2:0] fb_gen;
  wire fb_last;
  wire [7:0] fb_mask;
  wire [31:0] fb_ivl;
  wire fb_pop;

  lq_gate_fetch u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (walker_on),
      .oper_sel    (oper_sel_q),
      .oper_len    (oper_len_q),
      .gen         (gen_q),
      .head_valid  (fb_any),
      .head_gen    (fb_gen),
      .head_last   (fb_last),
      .head_mask   (fb_mask),
      .head_ivl    (fb_ivl),
      .pop         (fb_pop),
      .list_go     (list_go),
      .list_bank   (list_phys),
      .list_we     (list_we_q),
      .list_addr   (list_addr_q[6:0]),
      .list_wdata  ({list_ivl_q, list_mask_q}),
      .list_rd_bank(list_cap_bank_q),
      .list_rdata  (list_rdata)
  );

  // ==========================================================================
  // Walker core decode
  // ==========================================================================
  wire e_take;
  wire e_free = !e_valid_q || e_take;
  wire d_ready = !d_valid_q || e_free;

  wire fb_drop = fb_any && (fb_gen != gen_q);
  wire c_proc = (c_state_q == C_RUN) && fb_any && !fb_drop && !freeze_q && !ahead_q && d_ready;

  // The room left in the cycle (st_len_q - st_off_q) is kept in its own
  // register, so the entry's interval meets one compare before the cut.
  wire [31:0] end_raw = st_off_q + fb_ivl;
  wire [31:0] room_left = room_q - fb_ivl;
  wire end_cut = (fb_ivl >= room_q);
  wire [32:0] cut_room = {1'b0, dm_q[31:0]} - {1'b0, st_off_q};
  wire [31:0] oper_room = oper_cycle_q - st_off_q;
  wire cycle_fin = fb_last || end_cut;
  wire [31:0] seg_end = cycle_fin ? st_len_q : end_raw;
  wire seg_emit = cycle_fin ? (st_len_q != pos_q) : (fb_ivl != 32'd0);

  // A segment longer than PIECE is emitted in pieces of PIECE, so the scanned
  // range never runs more than three pieces past the horizon and a change
  // request can be placed beyond it at a fixed lead. Both compares are
  // against the piece limit from the entry start and run in parallel.
  wire piece_room = room_q > piece_lim_q;
  wire piece_ivl = fb_ivl > piece_lim_q;
  wire piece_cut = cycle_fin ? piece_room : piece_ivl;

  wire dlt_le0 = st_dlt_q[63] || (st_dlt_q == 64'd0);
  wire dlt_lt_cycle = (st_dlt_q[63:32] == 32'd0) && (st_dlt_q[31:0] < oper_cycle_q);
  wire dlt_lt_ext = (st_dlt_q[63:32] == 32'd0) && (st_dlt_q[31:0] < oper_ext_q);

  assign fb_pop = fb_drop || (c_proc && !piece_cut);

  wire before_horizon = sched_before(walk_pos_q, now_h_q);
  wire walk_behind = walk_ok_q && walker_on && sched_before(walk_pos_q, now_q);
  wire change_before_floor = sched_before(pend_time_q, pend_floor_q);
  wire t1_before_walk = sched_before(t1_q, walk_pos_q);
  wire t1_before_settle = sched_before(t1_q, now_m_q);
  wire switch_due = sw_wait_q && !sched_before(now_q, sw_time_q);
  wire abort_wait = (p_state_q == P_WAIT) || (p_state_q == P_REQ && rem_gnt);
  wire bad_config = (adm_len_q == 8'd0) || (adm_len_q > 8'd128) || (adm_cycle_q == 32'd0);
  wire drained = !d_valid_q &&
      ((c_state_q == C_RUN) || (c_state_q == C_BND2) || (c_state_q == C_EXT) || !walker_on);

  // register decode
  wire admin_lock = chg_pending_q || sw_wait_q;
  wire admin_addr = (rb_addr == LQ_GATE_ADMIN_LEN[6:0]) ||
      (rb_addr == LQ_GATE_ADMIN_BASE_LO[6:0]) || (rb_addr == LQ_GATE_ADMIN_BASE_HI[6:0]) ||
      (rb_addr == LQ_GATE_ADMIN_CYCLE[6:0]) || (rb_addr == LQ_GATE_ADMIN_EXT[6:0]) ||
      ((rb_addr == LQ_GATE_LIST_CMD[6:0]) && rb_wdata[0] && !list_addr_q[8]);
  wire rb_refused = rb_req && rb_wr && admin_lock && admin_addr;
  wire rb_write = rb_req && rb_wr && !rb_refused;
  wire wr_cmd = rb_write && (rb_addr == LQ_GATE_CMD[6:0]) && rb_wdata[0];
  wire wr_list_cmd = rb_write && (rb_addr == LQ_GATE_LIST_CMD[6:0]);

  // ==========================================================================
  // Walker, sequencer and registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_en_q       <= 1'b0;
      ctrl_static_q   <= 8'hFF;
      adm_len_q       <= 8'd0;
      adm_base_q      <= 64'd0;
      adm_cycle_q     <= 32'd0;
      adm_ext_q       <= 32'd0;
      chg_time_q      <= 64'd0;
      oper_len_q      <= 8'd0;
      oper_base_q     <= 64'd0;
      oper_cycle_q    <= 32'd0;
      oper_ext_q      <= 32'd0;
      list_addr_q     <= 9'd0;
      list_mask_q     <= 8'd0;
      list_ivl_q      <= 32'd0;
      list_busy_q     <= 1'b0;
      list_we_q       <= 1'b0;
      list_cap_q      <= 1'b0;
      list_cap_bank_q <= 1'b0;
      pend_len_q      <= 8'd0;
      pend_base_q     <= 64'd0;
      pend_cycle_q    <= 32'd0;
      pend_ext_q      <= 32'd0;
      pend_time_q     <= 64'd0;
      pend_floor_q    <= 64'd0;
      refloor_q       <= 1'b0;
      chg_pending_q   <= 1'b0;
      need_change_q   <= 1'b0;
      s_valid_q       <= 1'b0;
      s_time_q        <= 64'd0;
      need_restart_q  <= 1'b0;
      r_valid_q       <= 1'b0;
      r_time_q        <= 64'd0;
      running_q       <= 1'b0;
      sw_wait_q       <= 1'b0;
      sw_time_q       <= 64'd0;
      p_state_q       <= P_IDLE;
      job_q           <= JOB_CHANGE;
      stale_q         <= 1'b0;
      freeze_q        <= 1'b0;
      t1_q            <= 64'd0;
      teff_q          <= 64'd0;
      dm_q            <= 64'd0;
      oper_sel_q      <= 1'b0;
      gen_q           <= 3'd0;
      c_state_q       <= C_IDLE;
      st_cyc_q        <= 64'd0;
      st_off_q        <= 32'd0;
      st_len_q        <= 32'd0;
      room_q          <= 32'd0;
      pos_q           <= 32'd0;
      piece_end_q     <= PIECE;
      piece_lim_q     <= PIECE;
      st_b_q          <= 64'd0;
      st_dlt_q        <= 64'd0;
      last_mask_q     <= 8'd0;
      have_prev_q     <= 1'b0;
      brk_next_q      <= 1'b0;
      d_valid_q       <= 1'b0;
      d_cyc_q         <= 64'd0;
      d_soff_q        <= 32'd0;
      d_eoff_q        <= 32'd0;
      d_mask_q        <= 8'd0;
      d_brk_q         <= 1'b0;
      e_valid_q       <= 1'b0;
      e_start_q       <= 64'd0;
      e_end_q         <= 64'd0;
      e_mask_q        <= 8'd0;
      e_brk_q         <= 1'b0;
      walk_pos_q      <= 64'd0;
      walk_ok_q       <= 1'b0;
      ahead_q         <= 1'b0;
      behind_q        <= 1'b0;
      evt_switch      <= 1'b0;
      evt_error       <= 1'b0;
    end else begin
      evt_switch <= 1'b0;
      evt_error  <= 1'b0;

      // ----------------------------------------------------------------------
      // Register writes
      // ----------------------------------------------------------------------
      if (rb_write) begin
        case (rb_addr)
          LQ_GATE_CTRL[6:0]: begin
            ctrl_en_q     <= rb_wdata[0];
            ctrl_static_q <= rb_wdata[15:8];
          end
          LQ_GATE_ADMIN_LEN[6:0]:     adm_len_q <= rb_wdata[7:0];
          LQ_GATE_ADMIN_BASE_LO[6:0]: adm_base_q[31:0] <= rb_wdata;
          LQ_GATE_ADMIN_BASE_HI[6:0]: adm_base_q[63:32] <= rb_wdata;
          LQ_GATE_ADMIN_CYCLE[6:0]:   adm_cycle_q <= rb_wdata;
          LQ_GATE_ADMIN_EXT[6:0]:     adm_ext_q <= rb_wdata;
          LQ_GATE_CHANGE_LO[6:0]:     chg_time_q[31:0] <= rb_wdata;
          LQ_GATE_CHANGE_HI[6:0]:     chg_time_q[63:32] <= rb_wdata;
          LQ_GATE_LIST_ADDR[6:0]: begin
            if (!list_busy_q) begin
              list_addr_q <= {rb_wdata[8], 1'b0, rb_wdata[6:0]};
            end
          end
          LQ_GATE_LIST_MASK[6:0]: begin
            if (!list_busy_q) begin
              list_mask_q <= rb_wdata[7:0];
            end
          end
          LQ_GATE_LIST_IVL[6:0]: begin
            if (!list_busy_q) begin
              list_ivl_q <= rb_wdata;
            end
          end
          default:                    ;
        endcase
      end

      // ----------------------------------------------------------------------
      // List access
      // ----------------------------------------------------------------------
      // The operational bank is read only, so a write command naming it is
      // dropped without a RAM access
      if (wr_list_cmd && !list_busy_q && !(rb_wdata[0] && list_addr_q[8])) begin
        list_busy_q <= 1'b1;
        list_we_q   <= rb_wdata[0];
        list_cap_q  <= 1'b0;
      end
      if (list_go) begin
        list_cap_bank_q <= list_phys;
        if (list_we_q) begin
          list_busy_q <= 1'b0;
        end else begin
          list_cap_q <= 1'b1;
        end
      end
      if (list_cap_q) begin
        list_mask_q <= list_rdata[7:0];
        list_ivl_q  <= list_rdata[ENTRY_W-1:8];
        list_cap_q  <= 1'b0;
        list_busy_q <= 1'b0;
      end

      // ----------------------------------------------------------------------
      // Absolute time stage
      // ----------------------------------------------------------------------
      if (e_free) begin
        e_valid_q <= d_valid_q;
        if (d_valid_q) begin
          e_start_q  <= time_add(d_cyc_q, d_soff_q);
          e_end_q    <= time_add(d_cyc_q, d_eoff_q);
          e_mask_q   <= d_mask_q;
          e_brk_q    <= d_brk_q;
          walk_pos_q <= time_add(d_cyc_q, d_eoff_q);
          walk_ok_q  <= 1'b1;
        end
      end
      if (d_ready) begin
        d_valid_q <= 1'b0;
      end

      // Scan horizon and underrun
      ahead_q  <= walk_ok_q && !before_horizon;
      behind_q <= walk_behind;
      if (walk_behind && !behind_q) begin
        evt_error <= 1'b1;
      end

      // Switchover reported when the time reaches it
      if (switch_due) begin
        sw_wait_q  <= 1'b0;
        evt_switch <= 1'b1;
      end

      // ----------------------------------------------------------------------
      // Walker core
      // ----------------------------------------------------------------------
      case (c_state_q)
        C_IDLE: begin
          if (chg_pending_q && s_valid_q) begin
            oper_len_q    <= pend_len_q;
            oper_base_q   <= pend_base_q;
            oper_cycle_q  <= pend_cycle_q;
            oper_ext_q    <= pend_ext_q;
            oper_sel_q    <= !oper_sel_q;
            gen_q         <= gen_q + 3'd1;
            st_cyc_q      <= s_time_q;
            st_off_q      <= 32'd0;
            st_len_q      <= pend_cycle_q;
            room_q        <= pend_cycle_q;
            pos_q         <= 32'd0;
            piece_end_q   <= PIECE;
            piece_lim_q   <= PIECE;
            have_prev_q   <= 1'b0;
            brk_next_q    <= 1'b1;
            chg_pending_q <= 1'b0;
            s_valid_q     <= 1'b0;
            running_q     <= 1'b1;
            sw_wait_q     <= 1'b1;
            sw_time_q     <= s_time_q;
            c_state_q     <= C_RUN;
          end
        end

        C_WAIT: begin
          if (r_valid_q && (!chg_pending_q || s_valid_q)) begin
            st_cyc_q    <= r_time_q;
            st_len_q    <= 32'd0;
            st_off_q    <= 32'd0;
            room_q      <= 32'd0;
            pos_q       <= 32'd0;
            piece_end_q <= PIECE;
            piece_lim_q <= PIECE;
            have_prev_q <= 1'b0;
            brk_next_q  <= 1'b1;
            r_valid_q   <= 1'b0;
            c_state_q   <= C_BND1;
          end
        end

        C_RUN: begin
          // The segment fields load whenever the stage is free and only the
          // valid bit waits for the emit decision, to keep it off their enables.
          if (d_ready) begin
            d_cyc_q  <= st_cyc_q;
            d_soff_q <= pos_q;
            d_eoff_q <= piece_cut ? piece_end_q : seg_end;
            d_mask_q <= fb_mask;
            d_brk_q  <= brk_next_q;
          end
          if (c_proc && piece_cut) begin
            pos_q       <= piece_end_q;
            piece_end_q <= piece_end_q + PIECE;
            piece_lim_q <= piece_lim_q + PIECE;
            d_valid_q   <= 1'b1;
            brk_next_q  <= 1'b0;
            last_mask_q <= fb_mask;
          end
          if (c_proc && !piece_cut) begin
            st_off_q    <= seg_end;
            room_q      <= cycle_fin ? 32'd0 : room_left;
            pos_q       <= seg_end;
            piece_end_q <= seg_end + PIECE;
            piece_lim_q <= PIECE;
            if (seg_emit) begin
              d_valid_q   <= 1'b1;
              brk_next_q  <= 1'b0;
              last_mask_q <= fb_mask;
            end
            if (cycle_fin) begin
              gen_q       <= gen_q + 3'd1;
              have_prev_q <= 1'b1;
              c_state_q   <= C_BND1;
            end
          end
        end

        C_BND1: begin
          st_b_q    <= st_cyc_q + {32'd0, st_len_q};
          c_state_q <= C_BND2;
        end

        C_BND2: begin
          if (!freeze_q) begin
            if (chg_pending_q && s_valid_q) begin
              st_dlt_q  <= s_time_q - st_b_q;
              c_state_q <= C_BND3;
            end else begin
              st_cyc_q    <= st_b_q;
              st_off_q    <= 32'd0;
              st_len_q    <= oper_cycle_q;
              room_q      <= oper_cycle_q;
              pos_q       <= 32'd0;
              piece_end_q <= PIECE;
              piece_lim_q <= PIECE;
              c_state_q   <= C_RUN;
            end
          end
        end

        C_BND3: begin
          if (dlt_le0) begin
            oper_len_q    <= pend_len_q;
            oper_base_q   <= pend_base_q;
            oper_cycle_q  <= pend_cycle_q;
            oper_ext_q    <= pend_ext_q;
            oper_sel_q    <= !oper_sel_q;
            gen_q         <= gen_q + 3'd1;
            st_cyc_q      <= s_time_q;
            st_off_q      <= 32'd0;
            st_len_q      <= pend_cycle_q;
            room_q        <= pend_cycle_q;
            pos_q         <= 32'd0;
            piece_end_q   <= PIECE;
            piece_lim_q   <= PIECE;
            have_prev_q   <= 1'b0;
            brk_next_q    <= 1'b1;
            chg_pending_q <= 1'b0;
            s_valid_q     <= 1'b0;
            sw_wait_q     <= 1'b1;
            sw_time_q     <= s_time_q;
            c_state_q     <= C_RUN;
          end else begin
            st_cyc_q    <= st_b_q;
            st_off_q    <= 32'd0;
            pos_q       <= 32'd0;
            piece_end_q <= PIECE;
            piece_lim_q <= PIECE;
            if (dlt_lt_cycle) begin
              st_len_q <= st_dlt_q[31:0];
              room_q   <= st_dlt_q[31:0];
            end else begin
              st_len_q <= oper_cycle_q;
              room_q   <= oper_cycle_q;
            end
            if (dlt_lt_cycle && have_prev_q && dlt_lt_ext) begin
              c_state_q <= C_EXT;
            end else begin
              c_state_q <= C_RUN;
            end
          end
        end

        C_EXT: begin
          // Last old cycle ends within the extension, so its final state holds
          // from the boundary to the change, emitted in pieces like any segment
          if (d_ready && !freeze_q && !ahead_q) begin
            d_valid_q <= 1'b1;
            d_cyc_q   <= st_cyc_q;
            d_soff_q  <= pos_q;
            d_mask_q  <= last_mask_q;
            d_brk_q   <= 1'b0;
            if (piece_room) begin
              d_eoff_q    <= piece_end_q;
              pos_q       <= piece_end_q;
              piece_end_q <= piece_end_q + PIECE;
              piece_lim_q <= piece_lim_q + PIECE;
            end else begin
              d_eoff_q  <= st_len_q;
              st_off_q  <= st_len_q;
              pos_q     <= st_len_q;
              room_q    <= 32'd0;
              c_state_q <= C_BND1;
            end
          end
        end

        default: c_state_q <= C_IDLE;
      endcase

      // ----------------------------------------------------------------------
      // Change and restart sequencer
      // ----------------------------------------------------------------------
      case (p_state_q)
        P_IDLE: begin
          if (need_restart_q) begin
            job_q     <= JOB_RESTART;
            p_state_q <= P_T1;
          end else if (need_change_q) begin
            job_q <= JOB_CHANGE;
            if (walker_on) begin
              freeze_q  <= 1'b1;
              p_state_q <= P_DRAIN;
            end else begin
              p_state_q <= P_T1;
            end
          end
        end

        P_DRAIN: begin
          if (drained) begin
            p_state_q <= P_T1;
          end
        end

        // The change time is taken no earlier than the request plus LEAD.
        // The scanned end and now plus SETTLE lie before that point except
        // for a request that replaces one or follows a restart closely, and
        // stay in the maximum for those.
        P_T1: begin
          if (job_q == JOB_RESTART) begin
            t1_q      <= now_m_q;
            p_state_q <= P_T3;
          end else begin
            t1_q      <= change_before_floor ? pend_floor_q : pend_time_q;
            p_state_q <= P_T2;
          end
        end

        P_T2: begin
          if (walker_on && walk_ok_q && t1_before_walk) begin
            t1_q <= walk_pos_q;
          end
          p_state_q <= P_T3;
        end

        P_T3: begin
          teff_q    <= t1_before_settle ? now_m_q : t1_q;
          p_state_q <= P_REQ;
        end

        P_REQ: begin
          if (rem_gnt) begin
            p_state_q <= P_WAIT;
          end
        end

        P_WAIT: begin
          if (rem_done) begin
            if (stale_q) begin
              stale_q   <= 1'b0;
              p_state_q <= P_IDLE;
            end else if (job_q == JOB_RESTART) begin
              r_time_q       <= rem_result;
              r_valid_q      <= 1'b1;
              need_restart_q <= 1'b0;
              p_state_q      <= P_IDLE;
            end else begin
              s_time_q      <= rem_result;
              s_valid_q     <= 1'b1;
              need_change_q <= 1'b0;
              if ((c_state_q == C_RUN) || (c_state_q == C_EXT)) begin
                p_state_q <= P_ADJ1;
              end else begin
                freeze_q  <= 1'b0;
                p_state_q <= P_IDLE;
              end
            end
          end
        end

        P_ADJ1: begin
          dm_q      <= s_time_q - st_cyc_q;
          p_state_q <= P_ADJ2;
        end

        P_ADJ2: begin
          // Cut the walker's current cycle at a change that lands inside it.
          // A cycle cut for a request that this one replaced gets its full
          // length back when the new change lies beyond it. An extension in
          // progress is only shortened.
          if (c_state_q == C_EXT) begin
            if (dm_q[63:32] == 32'd0 && dm_q[31:0] < st_len_q) begin
              st_len_q <= (dm_q[31:0] < pos_q) ? pos_q : dm_q[31:0];
              room_q   <= (dm_q[31:0] < pos_q) ? pos_q : dm_q[31:0];
            end
          end else if (dm_q[63:32] == 32'd0 && dm_q[31:0] < oper_cycle_q) begin
            st_len_q <= (dm_q[31:0] < st_off_q) ? st_off_q : dm_q[31:0];
            room_q   <= cut_room[32] ? 32'd0 : cut_room[31:0];
          end else begin
            st_len_q <= oper_cycle_q;
            room_q   <= oper_room;
          end
          freeze_q  <= 1'b0;
          p_state_q <= P_IDLE;
        end

        default: p_state_q <= P_IDLE;
      endcase

      // ----------------------------------------------------------------------
      // Change request
      // ----------------------------------------------------------------------
      if (wr_cmd) begin
        if (bad_config) begin
          evt_error <= 1'b1;
        end else begin
          pend_len_q    <= adm_len_q;
          pend_base_q   <= adm_base_q;
          pend_cycle_q  <= adm_cycle_q;
          pend_ext_q    <= adm_ext_q;
          pend_time_q   <= chg_time_q;
          pend_floor_q  <= now_l_q;
          chg_pending_q <= 1'b1;
          need_change_q <= 1'b1;
          s_valid_q     <= 1'b0;
          if (job_q == JOB_CHANGE && p_state_q != P_IDLE) begin
            freeze_q <= 1'b0;
            if (abort_wait) begin
              stale_q   <= 1'b1;
              p_state_q <= P_WAIT;
            end else begin
              p_state_q <= P_IDLE;
            end
          end
        end
      end

      // ----------------------------------------------------------------------
      // Time step
      // ----------------------------------------------------------------------
      // A pending request counts from the cycle in which the step lands,
      // whose time reaches now_l_q one cycle later
      refloor_q <= time_step;
      if (refloor_q) begin
        pend_floor_q <= now_l_q;
      end

      if (time_step) begin
        gen_q     <= gen_q + 3'd1;
        d_valid_q <= 1'b0;
        e_valid_q <= 1'b0;
        walk_ok_q <= 1'b0;
        ahead_q   <= 1'b0;
        behind_q  <= 1'b0;
        r_valid_q <= 1'b0;
        freeze_q  <= 1'b0;
        if (sw_wait_q) begin
          sw_wait_q  <= 1'b0;
          evt_switch <= 1'b1;
        end
        if (running_q) begin
          c_state_q      <= C_WAIT;
          need_restart_q <= 1'b1;
        end
        if (chg_pending_q) begin
          need_change_q <= 1'b1;
          s_valid_q     <= 1'b0;
        end
        if (abort_wait) begin
          stale_q   <= 1'b1;
          p_state_q <= P_WAIT;
        end else begin
          p_state_q <= P_IDLE;
        end
      end
    end
  end

  // ==========================================================================
  // Engine request
  // ==========================================================================
  assign rem_req   = (p_state_q == P_REQ);
  assign rem_time  = teff_q;
  assign rem_base  = (job_q == JOB_RESTART) ? oper_base_q : pend_base_q;
  assign rem_cycle = (job_q == JOB_RESTART) ? oper_cycle_q : pend_cycle_q;

  // ==========================================================================
  // Window builder
  // ==========================================================================
  wire [  7:0] list_valid;
  wire [511:0] list_open;
  wire [511:0] list_close;
  wire [  7:0] list_next_valid;
  wire [511:0] list_next_open;
  wire [511:0] list_next_close;
  wire [  7:0] list_state;

  lq_gate_win u_win (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (time_step),
      .now      (now_q),
      .seg_valid(e_valid_q && !time_step),
      .seg_start(e_start_q),
      .seg_end  (e_end_q),
      .seg_mask (e_mask_q),
      .seg_brk  (e_brk_q),
      .seg_take (e_take),
      .cur_valid(list_valid),
      .cur_open (list_open),
      .cur_close(list_close),
      .nxt_valid(list_next_valid),
      .nxt_open (list_next_open),
      .nxt_close(list_next_close),
      .cur_state(list_state)
  );

  // Disabled gates follow the static states with a window that keeps moving
  // ahead of the time
  assign win_valid  = ctrl_en_q ? list_valid : ctrl_static_q;
  assign win_open   = ctrl_en_q ? list_open : {LQ_NCLASS{now_q}};
  assign win_close  = ctrl_en_q ? list_close : {LQ_NCLASS{now_h_q}};
  assign gate_state = ctrl_en_q ? list_state : ctrl_static_q;
  assign next_valid = ctrl_en_q ? list_next_valid : 8'd0;
  assign next_open  = list_next_open;
  assign next_close = list_next_close;

  // ==========================================================================
  // Register reads
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_ack   <= 1'b0;
      rb_err   <= 1'b0;
      rb_rdata <= 32'd0;
    end else begin
      rb_ack   <= rb_req;
      rb_err   <= rb_refused;
      rb_rdata <= 32'd0;
      if (rb_req) begin
        case (rb_addr)
          LQ_GATE_CTRL[6:0]: rb_rdata <= {16'd0, ctrl_static_q, 7'd0, ctrl_en_q};
          LQ_GATE_ADMIN_LEN[6:0]: rb_rdata <= {24'd0, adm_len_q};
          LQ_GATE_ADMIN_BASE_LO[6:0]: rb_rdata <= adm_base_q[31:0];
          LQ_GATE_ADMIN_BASE_HI[6:0]: rb_rdata <= adm_base_q[63:32];
          LQ_GATE_ADMIN_CYCLE[6:0]: rb_rdata <= adm_cycle_q;
          LQ_GATE_ADMIN_EXT[6:0]: rb_rdata <= adm_ext_q;
          LQ_GATE_CHANGE_LO[6:0]: rb_rdata <= chg_time_q[31:0];
          LQ_GATE_CHANGE_HI[6:0]: rb_rdata <= chg_time_q[63:32];
          LQ_GATE_CMD[6:0]: rb_rdata <= 32'd0;
          LQ_GATE_STATUS[6:0]:
          rb_rdata <= {16'd0, gate_state, 6'd0, running_q, chg_pending_q || sw_wait_q};
          LQ_GATE_OPER_LEN[6:0]: rb_rdata <= {24'd0, oper_len_q};
          LQ_GATE_OPER_BASE_LO[6:0]: rb_rdata <= oper_base_q[31:0];
          LQ_GATE_OPER_BASE_HI[6:0]: rb_rdata <= oper_base_q[63:32];
          LQ_GATE_OPER_CYCLE[6:0]: rb_rdata <= oper_cycle_q;
          LQ_GATE_LIST_ADDR[6:0]: rb_rdata <= {23'd0, list_addr_q};
          LQ_GATE_LIST_MASK[6:0]: rb_rdata <= {24'd0, list_mask_q};
          LQ_GATE_LIST_IVL[6:0]: rb_rdata <= list_ivl_q;
          LQ_GATE_LIST_CMD[6:0]: rb_rdata <= 32'd0;
          LQ_GATE_LIST_STATUS[6:0]: rb_rdata <= {31'd0, list_busy_q};
          default: rb_err <= 1'b1;
        endcase
      end
    end
  end

endmodule
