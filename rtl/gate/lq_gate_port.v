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
    output wire         rb_ack,
    output wire         rb_err,
    output wire [ 31:0] rb_rdata,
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
  // An old cycle start this far below the change time floor may already be
  // scanned at the request, so it is never extended.
  localparam [63:0] SCAN_GAP = 64'd2048;
  localparam integer ENTRY_W = LQ_NCLASS + LQ_GCL_IVL_W;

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

  // Difference of two times, both upper halves formed and the lower borrow
  // choosing one, so no carry ripples through all 64 bits
  function automatic [63:0] sched_diff;
    input [63:0] a;
    input [63:0] b;
    reg [32:0] low;
    reg [31:0] high;
    reg [31:0] high_borrow;
    begin
      low         = {1'b0, a[31:0]} - {1'b0, b[31:0]};
      high        = a[63:32] - b[63:32];
      high_borrow = a[63:32] + ~b[63:32];
      sched_diff  = {low[32] ? high_borrow : high, low[31:0]};
    end
  endfunction

  // A lead outside -2^62 to 2^62 - 1 ns, from its two top bits
  function automatic lead_far;
    input [1:0] lead_top;
    begin
      lead_far = lead_top[1] ^ lead_top[0];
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
  // pending change
  reg [7:0] pend_len_q;
  reg [63:0] pend_base_q;
  reg [31:0] pend_cycle_q;
  reg [31:0] pend_ext_q;
  reg [63:0] pend_time_q;
  reg [63:0] pend_floor_q;
  reg refloor_q;
  reg pend_swap_q;
  reg chg_pending_q;
  reg need_change_q;
  reg s_valid_q;
  reg [63:0] s_time_q;
  reg need_restart_q;
  reg r_valid_q;
  reg [63:0] r_time_q;
  reg sw_wait_q;
  reg [63:0] sw_time_q;
  reg [63:0] ext_floor_q;
  reg ext_allow_q;
  reg ext_ok_q;

  // request under check
  reg cmd_valid_q;
  reg cmd_bad_q;
  reg cmd_early_q;
  reg cmd_far_time_q;
  reg cmd_far_floor_q;
  reg [63:0] cmd_time_q;
  reg [63:0] cmd_floor_q;

  // control sequencer
  reg [3:0] p_state_q;
  reg job_q;
  reg stale_q;
  reg freeze_q;
  reg [63:0] t1_q;
  reg [63:0] teff_q;
  reg [63:0] dm_q;

  // ==========================================================================
  // Registers
  // ==========================================================================
  wire admin_lock = chg_pending_q || sw_wait_q || cmd_valid_q;
  wire running;
  wire [7:0] oper_len;
  wire [63:0] oper_base;
  wire [31:0] oper_cycle;
  wire oper_sel;
  wire ctrl_en;
  wire [7:0] ctrl_static;
  wire [7:0] adm_len;
  wire [63:0] adm_base;
  wire [31:0] adm_cycle;
  wire [31:0] adm_ext;
  wire [63:0] chg_time;
  wire wr_cmd;
  wire list_go;
  wire list_bank;
  wire list_we;
  wire [6:0] list_addr;
  wire [ENTRY_W-1:0] list_wdata;
  wire list_rd_bank;
  wire [ENTRY_W-1:0] list_rdata;

  lq_gate_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .rb_req      (rb_req),
      .rb_wr       (rb_wr),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_ack      (rb_ack),
      .rb_err      (rb_err),
      .rb_rdata    (rb_rdata),
      .admin_lock  (admin_lock),
      .running     (running),
      .gate_state  (gate_state),
      .oper_len    (oper_len),
      .oper_base   (oper_base),
      .oper_cycle  (oper_cycle),
      .ctrl_en     (ctrl_en),
      .ctrl_static (ctrl_static),
      .adm_len     (adm_len),
      .adm_base    (adm_base),
      .adm_cycle   (adm_cycle),
      .adm_ext     (adm_ext),
      .chg_time    (chg_time),
      .cmd_write   (wr_cmd),
      .oper_sel    (oper_sel),
      .list_go     (list_go),
      .list_bank   (list_bank),
      .list_we     (list_we),
      .list_addr   (list_addr),
      .list_wdata  (list_wdata),
      .list_rd_bank(list_rd_bank),
      .list_rdata  (list_rdata)
  );

  // ==========================================================================
  // Walker
  // ==========================================================================
  wire change_ready = chg_pending_q && s_valid_q;
  wire restart_ready = r_valid_q && (!chg_pending_q || s_valid_q);
  wire installed;
  wire restart_taken;
  wire walker_on;
  wire drained;
  wire adjustable;
  wire [63:0] cycle_start;
  wire [63:0] boundary;
  wire walk_ok;
  wire [63:0] walk_pos;
  wire underrun;
  wire seg_valid;
  wire [63:0] seg_start;
  wire [63:0] seg_end;
  wire [7:0] seg_mask;
  wire seg_brk;
  wire seg_take;

  lq_gate_walk #(
      .PIECE_NS(PIECE_NS)
  ) u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now_q),
      .now_horizon  (now_h_q),
      .time_step    (time_step),
      .pend_len     (pend_len_q),
      .pend_base    (pend_base_q),
      .pend_cycle   (pend_cycle_q),
      .pend_ext     (pend_ext_q),
      .pend_swap    (pend_swap_q),
      .ext_ok       (ext_ok_q),
      .change_ready (change_ready),
      .change_start (s_time_q),
      .restart_ready(restart_ready),
      .restart_time (r_time_q),
      .freeze       (freeze_q),
      .cut          (p_state_q == P_ADJ2),
      .cut_offset   (dm_q),
      .installed    (installed),
      .restart_taken(restart_taken),
      .walker_on    (walker_on),
      .drained      (drained),
      .adjustable   (adjustable),
      .cycle_start  (cycle_start),
      .boundary     (boundary),
      .walk_ok      (walk_ok),
      .walk_pos     (walk_pos),
      .underrun     (underrun),
      .running      (running),
      .oper_len     (oper_len),
      .oper_base    (oper_base),
      .oper_cycle   (oper_cycle),
      .oper_sel     (oper_sel),
      .list_go      (list_go),
      .list_bank    (list_bank),
      .list_we      (list_we),
      .list_addr    (list_addr),
      .list_wdata   (list_wdata),
      .list_rd_bank (list_rd_bank),
      .list_rdata   (list_rdata),
      .seg_valid    (seg_valid),
      .seg_start    (seg_start),
      .seg_end      (seg_end),
      .seg_mask     (seg_mask),
      .seg_brk      (seg_brk),
      .seg_take     (seg_take)
  );

  // ==========================================================================
  // Sequencer decode
  // ==========================================================================
  wire change_before_floor = sched_before(pend_time_q, pend_floor_q);
  wire t1_before_walk = sched_before(t1_q, walk_pos);
  wire t1_before_settle = sched_before(t1_q, now_m_q);
  // A request made while the switchover waits replaces it, so it holds the report
  wire switch_due = sw_wait_q && !chg_pending_q && !sched_before(now_q, sw_time_q);
  wire abort_wait = (p_state_q == P_WAIT) || (p_state_q == P_REQ && rem_gnt);
  wire bad_config = (adm_len == 8'd0) || (adm_len > 8'd128) || (adm_cycle == 32'd0);

  // ==========================================================================
  // Request check
  // ==========================================================================
  // A base 2^62 ns or more from the change time used (the later of the
  // written change time and F) is refused. The three 64-bit differences are
  // registered, so a request is taken one cycle after its command, and the
  // administrative registers stay locked in that cycle.
  wire cmd_far = cmd_early_q ? cmd_far_floor_q : cmd_far_time_q;
  wire cmd_refused = cmd_bad_q || cmd_far;

  // only the two top bits of each lead are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] time_lead = chg_time - adm_base;
  wire [63:0] floor_lead = now_l_q - adm_base;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q     <= 1'b0;
      cmd_bad_q       <= 1'b0;
      cmd_early_q     <= 1'b0;
      cmd_far_time_q  <= 1'b0;
      cmd_far_floor_q <= 1'b0;
      cmd_time_q      <= 64'd0;
      cmd_floor_q     <= 64'd0;
    end else begin
      cmd_valid_q <= wr_cmd;
      if (wr_cmd) begin
        cmd_bad_q       <= bad_config;
        cmd_early_q     <= sched_before(chg_time, now_l_q);
        cmd_far_time_q  <= lead_far(time_lead[63:62]);
        cmd_far_floor_q <= lead_far(floor_lead[63:62]);
        cmd_time_q      <= chg_time;
        cmd_floor_q     <= now_l_q;
      end
    end
  end

  // ==========================================================================
  // Change and restart sequencer
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_len_q     <= 8'd0;
      pend_base_q    <= 64'd0;
      pend_cycle_q   <= 32'd0;
      pend_ext_q     <= 32'd0;
      pend_time_q    <= 64'd0;
      pend_floor_q   <= 64'd0;
      refloor_q      <= 1'b0;
      pend_swap_q    <= 1'b1;
      chg_pending_q  <= 1'b0;
      need_change_q  <= 1'b0;
      s_valid_q      <= 1'b0;
      s_time_q       <= 64'd0;
      need_restart_q <= 1'b0;
      r_valid_q      <= 1'b0;
      r_time_q       <= 64'd0;
      sw_wait_q      <= 1'b0;
      sw_time_q      <= 64'd0;
      ext_floor_q    <= 64'd0;
      ext_allow_q    <= 1'b0;
      ext_ok_q       <= 1'b0;
      p_state_q      <= P_IDLE;
      job_q          <= JOB_CHANGE;
      stale_q        <= 1'b0;
      freeze_q       <= 1'b0;
      t1_q           <= 64'd0;
      teff_q         <= 64'd0;
      dm_q           <= 64'd0;
      evt_switch     <= 1'b0;
      evt_error      <= 1'b0;
    end else begin
      evt_switch <= 1'b0;
      evt_error  <= underrun;

      // The walker holds a boundary from one cycle before it decides on the
      // extension, so this flag is ready when it is needed.
      ext_ok_q <= ext_allow_q && !sched_before(boundary, ext_floor_q);

      // Switchover reported when the time reaches it
      if (switch_due) begin
        sw_wait_q  <= 1'b0;
        evt_switch <= 1'b1;
      end

      // Walker takes the new list or the restart
      if (installed) begin
        chg_pending_q <= 1'b0;
        s_valid_q     <= 1'b0;
        sw_wait_q     <= 1'b1;
        sw_time_q     <= s_time_q;
      end
      if (restart_taken) begin
        r_valid_q <= 1'b0;
      end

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
        // for a request made just after a restart, and stay in the maximum
        // for that case.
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
          if (walker_on && walk_ok && t1_before_walk) begin
            t1_q <= walk_pos;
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
              if (adjustable) begin
                p_state_q <= P_ADJ1;
              end else begin
                freeze_q  <= 1'b0;
                p_state_q <= P_IDLE;
              end
            end
          end
        end

        P_ADJ1: begin
          dm_q      <= sched_diff(s_time_q, cycle_start);
          p_state_q <= P_ADJ2;
        end

        P_ADJ2: begin
          freeze_q  <= 1'b0;
          p_state_q <= P_IDLE;
        end

        default: p_state_q <= P_IDLE;
      endcase


      // ----------------------------------------------------------------------
      // Change request
      // ----------------------------------------------------------------------
      if (cmd_valid_q) begin
        if (cmd_refused) begin
          evt_error <= 1'b1;
        end else begin
          pend_len_q    <= adm_len;
          pend_base_q   <= adm_base;
          pend_cycle_q  <= adm_cycle;
          pend_ext_q    <= adm_ext;
          pend_time_q   <= cmd_time_q;
          pend_floor_q  <= cmd_floor_q;
          ext_floor_q   <= cmd_floor_q - SCAN_GAP;
          ext_allow_q   <= 1'b1;
          // After the walker has installed the pending list, that list is
          // already in the operational bank, so its next install keeps the bank.
          pend_swap_q   <= !(sw_wait_q || installed);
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
      // A pending request keeps its change time across a step. Its floor in
      // the old time scale is replaced by the step time plus SETTLE, which
      // reaches now_m_q one cycle after the step.
      refloor_q <= time_step;
      if (refloor_q) begin
        pend_floor_q <= now_m_q;
      end

      // A change computed again after a step never extends the old cycle,
      // because the restarted walker may already lie beyond its boundary.
      if (time_step) begin
        r_valid_q   <= 1'b0;
        freeze_q    <= 1'b0;
        ext_allow_q <= 1'b0;
        if (sw_wait_q) begin
          sw_wait_q  <= 1'b0;
          evt_switch <= 1'b1;
        end
        if (running) begin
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
  assign rem_base  = (job_q == JOB_RESTART) ? oper_base : pend_base_q;
  assign rem_cycle = (job_q == JOB_RESTART) ? oper_cycle : pend_cycle_q;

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
      .seg_valid(seg_valid),
      .seg_start(seg_start),
      .seg_end  (seg_end),
      .seg_mask (seg_mask),
      .seg_brk  (seg_brk),
      .seg_take (seg_take),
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
  assign win_valid  = ctrl_en ? list_valid : ctrl_static;
  assign win_open   = ctrl_en ? list_open : {LQ_NCLASS{now_q}};
  assign win_close  = ctrl_en ? list_close : {LQ_NCLASS{now_h_q}};
  assign gate_state = ctrl_en ? list_state : ctrl_static;
  assign next_valid = ctrl_en ? list_next_valid : 8'd0;
  assign next_open  = list_next_open;
  assign next_close = list_next_close;

endmodule
