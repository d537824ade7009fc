// ============================================================================
// lq_psfp_sgate.v : 128 stream gates with a shared list pool
// ============================================================================

module lq_psfp_sgate (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] time_sched,
    input  wire [31:0] time_mono,
    input  wire        time_step,
    input  wire        hdr_valid,
    input  wire [31:0] hdr_stamp,
    input  wire        hdr_gate_valid,
    input  wire [ 6:0] hdr_gate,
    input  wire        hdr_drop_none,
    output wire        hdr_closed,
    output wire        hdr_ipv_valid,
    output wire [ 2:0] hdr_ipv,
    input  wire        rb_req,
    input  wire        rb_wr,
    input  wire [11:0] rb_addr,
    input  wire [31:0] rb_wdata,
    output reg         reg_mapped,
    output reg  [31:0] reg_rdata,
    output wire        irq_switch,
    output wire        irq_error,
    output wire        init_done
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"
  `include "lq_psfp_sgate.vh"

  localparam integer NG = LQ_NSGATE;
  localparam integer GW = LQ_SGATE_W;

  // ==========================================================================
  // Per-gate state
  // ==========================================================================
  reg  [   NG*LQ_SGC_W-1:0] ctrl_q;
  reg  [            NG-1:0] latch_q;
  reg  [            NG-1:0] pend_q;
  reg  [            NG-1:0] from_step_q;
  reg  [            NG-1:0] armed_q;
  reg  [            NG-1:0] switch_wait_q;
  reg  [            NG-1:0] restart_q;
  reg  [            NG-1:0] restart_ready_q;
  reg  [            NG-1:0] row_valid_q;
  reg  [            NG-1:0] list_q;
  reg  [              63:0] step_time_q;

  wire [            NG-1:0] pending = pend_q | armed_q | switch_wait_q;

  // shared between the register side, the sweep and the engine
  wire [            GW-1:0] eng_gate;
  wire                      walk_pool_rd;
  wire                      sgp_op_go;
  wire [LQ_SGP_ENTRY_W-1:0] pool_rdata;

  // ==========================================================================
  // Initial sweep of the pool and the admin rows
  // ==========================================================================
  reg  [  LQ_SGP_IDX_W-1:0] init_idx_q;
  reg                       init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_idx_q  <= {LQ_SGP_IDX_W{1'b0}};
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_idx_q  <= init_idx_q + 1'b1;
      init_done_q <= (init_idx_q == {LQ_SGP_IDX_W{1'b1}});
    end
  end

  wire init_cfg = !init_done_q && (init_idx_q < NG[LQ_SGP_IDX_W-1:0]);
  assign init_done = init_done_q;

  // ==========================================================================
  // Register window
  // ==========================================================================
  reg  [          GW-1:0] sg_addr_q;
  reg  [    LQ_SGC_W-1:0] sg_ctrl_q;
  reg  [            63:0] sg_base_q;
  reg  [            31:0] sg_cycle_q;
  reg  [            31:0] sg_ext_q;
  reg  [LQ_SGP_IDX_W-1:0] sg_first_q;
  reg  [LQ_SGP_CNT_W-1:0] sg_count_q;
  reg  [            63:0] sg_change_q;
  reg                     sg_op_q;
  reg                     sg_op_write_q;
  reg                     sg_op_change_q;
  reg  [          GW-1:0] sg_op_gate_q;
  reg                     sg_read_back_q;
  reg  [LQ_SGP_IDX_W-1:0] sgp_addr_q;
  reg  [   LQ_SGST_W-1:0] sgp_state_q;
  reg  [            31:0] sgp_ivl_q;
  reg                     sgp_op_q;
  reg                     sgp_op_write_q;
  reg                     sgp_read_back_q;

  wire                    sg_busy = sg_op_q || sg_read_back_q;
  wire                    sgp_busy = sgp_op_q || sgp_read_back_q;

  always @(*) begin
    reg_mapped = 1'b1;
    reg_rdata  = 32'd0;
    case (rb_addr)
      LQ_SG_ADDR[11:0]: reg_rdata = {25'd0, sg_addr_q};
      LQ_SG_CTRL[11:0]: reg_rdata = {25'd0, sg_ctrl_q};
      LQ_SG_BASE_LO[11:0]: reg_rdata = sg_base_q[31:0];
      LQ_SG_BASE_HI[11:0]: reg_rdata = sg_base_q[63:32];
      LQ_SG_CYCLE[11:0]: reg_rdata = sg_cycle_q;
      LQ_SG_LIST[11:0]: reg_rdata = {5'd0, sg_count_q, 6'd0, sg_first_q};
      LQ_SG_CHANGE_LO[11:0]: reg_rdata = sg_change_q[31:0];
      LQ_SG_CHANGE_HI[11:0]: reg_rdata = sg_change_q[63:32];
      LQ_SG_CMD[11:0]: reg_rdata = 32'd0;
      LQ_SG_STATUS[11:0]:
      reg_rdata = {28'd0, list_q[sg_addr_q], latch_q[sg_addr_q], pending[sg_addr_q], sg_busy};
      LQ_SG_EXT[11:0]: reg_rdata = sg_ext_q;
      LQ_SGP_ADDR[11:0]: reg_rdata = {22'd0, sgp_addr_q};
      LQ_SGP_DATA0[11:0]: reg_rdata = {27'd0, sgp_state_q};
      LQ_SGP_DATA1[11:0]: reg_rdata = sgp_ivl_q;
      LQ_SGP_CMD[11:0]: reg_rdata = 32'd0;
      LQ_SGP_STATUS[11:0]: reg_rdata = {31'd0, sgp_busy};
      default: reg_mapped = 1'b0;
    endcase
  end

  wire                reg_wr = rb_req && rb_wr && reg_mapped;
  wire                sg_cmd = reg_wr && (rb_addr == LQ_SG_CMD[11:0]) && !sg_busy;
  wire                sg_cmd_write = sg_cmd && (rb_wdata[0] || rb_wdata[1]);
  wire                sg_cmd_clear = sg_cmd && rb_wdata[2];
  wire                sg_cmd_ram = sg_cmd && !(sg_cmd_write && pending[sg_addr_q]);
  wire                sgp_cmd = reg_wr && (rb_addr == LQ_SGP_CMD[11:0]) && !sgp_busy;

  // ==========================================================================
  // Admin rows: register commands and the engine's reads
  // ==========================================================================
  wire                eng_cfg_rd;
  wire                sg_op_go = sg_op_q && init_done_q && !eng_cfg_rd;
  wire [LQ_SGA_W-1:0] cfg_rdata;

  lq_ram_1p #(
      .DEPTH(NG),
      .WIDTH(LQ_SGA_W)
  ) u_cfg_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(init_cfg || eng_cfg_rd || sg_op_go),
      .we(init_cfg || (sg_op_go && sg_op_write_q)),
      .addr(init_cfg ? init_idx_q[GW-1:0] : (eng_cfg_rd ? eng_gate : sg_op_gate_q)),
      .wdata(init_cfg ? {LQ_SGA_W{1'b0}} :
             {time_sched, sg_change_q, sg_count_q, sg_first_q, sg_ext_q, sg_cycle_q, sg_base_q}),
      .rdata(cfg_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_addr_q       <= {GW{1'b0}};
      sg_ctrl_q       <= 7'h02;
      sg_base_q       <= 64'd0;
      sg_cycle_q      <= 32'd0;
      sg_ext_q        <= 32'd0;
      sg_first_q      <= {LQ_SGP_IDX_W{1'b0}};
      sg_count_q      <= {LQ_SGP_CNT_W{1'b0}};
      sg_change_q     <= 64'd0;
      sg_op_q         <= 1'b0;
      sg_op_write_q   <= 1'b0;
      sg_op_change_q  <= 1'b0;
      sg_op_gate_q    <= {GW{1'b0}};
      sg_read_back_q  <= 1'b0;
      sgp_addr_q      <= {LQ_SGP_IDX_W{1'b0}};
      sgp_state_q     <= LQ_SGST_CLOSED;
      sgp_ivl_q       <= 32'd0;
      sgp_op_q        <= 1'b0;
      sgp_op_write_q  <= 1'b0;
      sgp_read_back_q <= 1'b0;
    end else begin
      if (reg_wr) begin
        case (rb_addr)
          LQ_SG_ADDR[11:0]:      sg_addr_q <= rb_wdata[GW-1:0];
          LQ_SG_CTRL[11:0]:      sg_ctrl_q <= rb_wdata[LQ_SGC_W-1:0];
          LQ_SG_BASE_LO[11:0]:   sg_base_q[31:0] <= rb_wdata;
          LQ_SG_BASE_HI[11:0]:   sg_base_q[63:32] <= rb_wdata;
          LQ_SG_CYCLE[11:0]:     sg_cycle_q <= rb_wdata;
          LQ_SG_LIST[11:0]: begin
            sg_first_q <= rb_wdata[LQ_SGP_IDX_W-1:0];
            sg_count_q <= rb_wdata[16+:LQ_SGP_CNT_W];
          end
          LQ_SG_CHANGE_LO[11:0]: sg_change_q[31:0] <= rb_wdata;
          LQ_SG_CHANGE_HI[11:0]: sg_change_q[63:32] <= rb_wdata;
          LQ_SG_EXT[11:0]:       sg_ext_q <= rb_wdata;
          LQ_SGP_ADDR[11:0]:     sgp_addr_q <= rb_wdata[LQ_SGP_IDX_W-1:0];
          LQ_SGP_DATA0[11:0]:    sgp_state_q <= rb_wdata[LQ_SGST_W-1:0];
          LQ_SGP_DATA1[11:0]:    sgp_ivl_q <= rb_wdata;
          default:               ;
        endcase
      end

      // gate command: control word at once, admin row when the RAM is free
      if (sg_cmd_ram) begin
        sg_op_q        <= 1'b1;
        sg_op_write_q  <= sg_cmd_write;
        sg_op_change_q <= sg_cmd_write && rb_wdata[1];
        sg_op_gate_q   <= sg_addr_q;
      end
      if (sg_op_go) begin
        sg_op_q        <= 1'b0;
        sg_read_back_q <= !sg_op_write_q;
      end
      if (sg_read_back_q) begin
        sg_read_back_q <= 1'b0;
        sg_base_q      <= cfg_rdata[LQ_SGL_BASE_LSB+:64];
        sg_cycle_q     <= cfg_rdata[LQ_SGL_CYCLE_LSB+:32];
        sg_ext_q       <= cfg_rdata[LQ_SGL_EXT_LSB+:32];
        sg_first_q     <= cfg_rdata[LQ_SGL_FIRST_LSB+:LQ_SGP_IDX_W];
        sg_count_q     <= cfg_rdata[LQ_SGL_COUNT_LSB+:LQ_SGP_CNT_W];
        sg_change_q    <= cfg_rdata[LQ_SGA_CHANGE_LSB+:64];
        sg_ctrl_q      <= ctrl_q[sg_op_gate_q*LQ_SGC_W+:LQ_SGC_W];
      end

      // pool command
      if (sgp_cmd) begin
        sgp_op_q       <= 1'b1;
        sgp_op_write_q <= rb_wdata[0];
      end
      if (sgp_op_go) begin
        sgp_op_q        <= 1'b0;
        sgp_read_back_q <= !sgp_op_write_q;
      end
      if (sgp_read_back_q) begin
        sgp_read_back_q <= 1'b0;
        sgp_state_q     <= pool_rdata[LQ_SGP_ST_LSB+:LQ_SGST_W];
        sgp_ivl_q       <= pool_rdata[LQ_SGP_IVL_LSB+:32];
      end
    end
  end

  // ==========================================================================
  // Pool
  // ==========================================================================
  wire [LQ_SGP_IDX_W-1:0] walk_pool_addr;

  assign sgp_op_go = sgp_op_q && init_done_q && !walk_pool_rd;

  lq_ram_1p #(
      .DEPTH(LQ_SGLIST),
      .WIDTH(LQ_SGP_ENTRY_W)
  ) u_pool_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (!init_done_q || walk_pool_rd || sgp_op_go),
      .we   (!init_done_q || (sgp_op_go && sgp_op_write_q)),
      .addr (!init_done_q ? init_idx_q : (walk_pool_rd ? walk_pool_addr : sgp_addr_q)),
      .wdata(!init_done_q ? {LQ_SGP_ENTRY_W{1'b0}} : {sgp_ivl_q, sgp_state_q}),
      .rdata(pool_rdata)
  );

  // ==========================================================================
  // Sweep
  // ==========================================================================
  wire                evt_valid;
  wire [      GW-1:0] evt_gate;
  wire                evt_rebuilt;
  wire                evt_installed;
  wire                evt_switch;
  wire                evt_started;
  wire [LQ_SGE_W-1:0] evt_eval_row;
  wire                eng_rd_req;
  wire                eng_rd_ack;
  wire [LQ_SGW_W-1:0] eng_rd_row;
  wire                eng_wr_req;
  wire                eng_wr_ack;
  wire [LQ_SGN_W-1:0] eng_next;

  lq_psfp_sgate_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_sched   (time_sched),
      .kill         (time_step),
      .row_valid    (row_valid_q),
      .armed        (armed_q),
      .restart_ready(restart_ready_q),
      .evt_valid    (evt_valid),
      .evt_gate     (evt_gate),
      .evt_rebuilt  (evt_rebuilt),
      .evt_installed(evt_installed),
      .evt_switch   (evt_switch),
      .evt_started  (evt_started),
      .evt_eval_row (evt_eval_row),
      .pool_rd      (walk_pool_rd),
      .pool_addr    (walk_pool_addr),
      .pool_rdata   (pool_rdata),
      .eng_rd_req   (eng_rd_req),
      .eng_rd_gate  (eng_gate),
      .eng_rd_ack   (eng_rd_ack),
      .eng_rd_row   (eng_rd_row),
      .eng_wr_req   (eng_wr_req),
      .eng_wr_gate  (eng_gate),
      .eng_wr_row   (eng_next),
      .eng_wr_ack   (eng_wr_ack)
  );

  // ==========================================================================
  // Start time engine
  // ==========================================================================
  wire eng_restart;
  wire eng_done;
  wire eng_refuse;
  wire eng_error;
  reg  eng_from_step_q;

  lq_psfp_sgate_engine u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_step    (time_step),
      .init_done    (init_done_q),
      .init_cfg     (init_cfg),
      .restart      (restart_q),
      .restart_ready(restart_ready_q),
      .requested    (pend_q),
      .list         (list_q),
      .step_time    (step_time_q),
      .from_step    (eng_from_step_q),
      .gate         (eng_gate),
      .restart_run  (eng_restart),
      .walk_req     (eng_rd_req),
      .walk_ack     (eng_rd_ack),
      .walk_row     (eng_rd_row),
      .cfg_read     (eng_cfg_rd),
      .cfg_rdata    (cfg_rdata),
      .next_req     (eng_wr_req),
      .next_ack     (eng_wr_ack),
      .next_row     (eng_next),
      .done         (eng_done),
      .refuse       (eng_refuse),
      .error        (eng_error)
  );

  assign irq_error  = eng_error;
  assign irq_switch = evt_valid && evt_started;

  // ==========================================================================
  // Evaluation rows and the header's gate read
  // ==========================================================================
  // The header read has the RAM whenever it comes. A sweep write that meets
  // it waits one cycle in a buffer, and the read takes the newer row from
  // the buffer or the write in flight.
  reg                 buf_valid_q;
  reg  [      GW-1:0] buf_gate_q;
  reg  [LQ_SGE_W-1:0] buf_row_q;
  wire                eval_rd = hdr_gate_valid;
  wire                eval_wr_buf = !eval_rd && buf_valid_q;
  wire                eval_wr_new = !eval_rd && !buf_valid_q && evt_valid;
  wire [LQ_SGE_W-1:0] eval_rdata;

  lq_ram_1p #(
      .DEPTH(NG),
      .WIDTH(LQ_SGE_W)
  ) u_eval_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (eval_rd || eval_wr_buf || eval_wr_new),
      .we   (!eval_rd),
      .addr (eval_rd ? hdr_gate : (eval_wr_buf ? buf_gate_q : evt_gate)),
      .wdata(eval_wr_buf ? buf_row_q : evt_eval_row),
      .rdata(eval_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid_q <= 1'b0;
    end else if (eval_rd || buf_valid_q) begin
      buf_valid_q <= evt_valid;
    end
  end

  always @(posedge clk) begin
    if ((eval_rd || buf_valid_q) && evt_valid) begin
      buf_gate_q <= evt_gate;
      buf_row_q  <= evt_eval_row;
    end
  end

  // stage 0: age of the SFD stamp
  reg [31:0] s1_age_q;
  reg [63:0] s1_sched_q;

  always @(posedge clk) begin
    if (hdr_valid) begin
      s1_age_q   <= time_mono - hdr_stamp;
      s1_sched_q <= time_sched;
    end
  end

  // stage 1: ingress time in the schedule count, gate flags, bypass
  reg                s2_valid_q;
  reg [      GW-1:0] s2_gate_q;
  reg                s2_drop_none_q;
  reg [LQ_SGC_W-1:0] s2_ctrl_q;
  reg                s2_latch_q;
  reg                s2_row_valid_q;
  reg [        63:0] s2_time_q;
  reg                s2_bypass_q;
  reg [LQ_SGE_W-1:0] s2_bypass_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= hdr_gate_valid;
    end
  end

  always @(posedge clk) begin
    if (hdr_gate_valid) begin
      s2_gate_q <= hdr_gate;
      s2_drop_none_q <= hdr_drop_none;
      s2_ctrl_q <= ctrl_q[hdr_gate*LQ_SGC_W+:LQ_SGC_W];
      s2_latch_q <= latch_q[hdr_gate];
      s2_row_valid_q <= row_valid_q[hdr_gate];
      s2_time_q <= lq_sg_sub64(s1_sched_q, {32'd0, s1_age_q});
      s2_bypass_q <= (evt_valid && evt_gate == hdr_gate) || (buf_valid_q && buf_gate_q == hdr_gate);
      s2_bypass_row_q <= (evt_valid && evt_gate == hdr_gate) ? evt_eval_row : buf_row_q;
    end
  end

  // stage 2: state at the ingress time
  wire [LQ_SGE_W-1:0] row = s2_bypass_q ? s2_bypass_row_q : eval_rdata;
  wire [63:0] since_start = lq_sg_sub64(s2_time_q, row[LQ_SGE_SA_LSB+:64]);
  wire [63:0] since_end = lq_sg_sub64(s2_time_q, row[LQ_SGE_EA_LSB+:64]);

  reg [LQ_SGST_W-1:0] state;
  always @(*) begin
    if (s2_latch_q) begin
      state = LQ_SGST_CLOSED;
    end else if (!s2_ctrl_q[LQ_SGC_EN_BIT]) begin
      state = s2_ctrl_q[LQ_SGC_ST_LSB+:LQ_SGST_W];
    end else if (!s2_row_valid_q) begin
      state = LQ_SGST_CLOSED;
    end else if (!since_end[63]) begin
      state = row[LQ_SGE_B_LSB+:LQ_SGST_W];
    end else if (!since_start[63]) begin
      state = row[LQ_SGE_A_LSB+:LQ_SGST_W];
    end else begin
      state = row[LQ_SGE_P_LSB+:LQ_SGST_W];
    end
  end

  wire gate_open = state[LQ_SGST_OPEN_BIT];
  wire latch_set = s2_valid_q && s2_drop_none_q && !gate_open && s2_ctrl_q[LQ_SGC_INVRX_BIT];

  assign hdr_closed    = s2_valid_q && !gate_open;
  assign hdr_ipv_valid = s2_valid_q && gate_open && state[LQ_SGST_IPVV_BIT];
  assign hdr_ipv       = state[LQ_SGST_IPV_LSB+:3];

  // ==========================================================================
  // Gate flags
  // ==========================================================================
  reg [NG*LQ_SGC_W-1:0] ctrl_n;
  reg [NG-1:0] latch_n;
  reg [NG-1:0] pend_n;
  reg [NG-1:0] from_step_n;
  reg [NG-1:0] armed_n;
  reg [NG-1:0] switch_wait_n;
  reg [NG-1:0] restart_n;
  reg [NG-1:0] restart_ready_n;
  reg [NG-1:0] row_valid_n;
  reg [NG-1:0] list_n;

  always @(*) begin
    ctrl_n          = ctrl_q;
    latch_n         = latch_q;
    pend_n          = pend_q;
    from_step_n     = from_step_q;
    armed_n         = armed_q;
    switch_wait_n   = switch_wait_q;
    restart_n       = restart_q;
    restart_ready_n = restart_ready_q;
    row_valid_n     = row_valid_q;
    list_n          = list_q;

    // register commands
    if (sg_cmd_clear) begin
      latch_n[sg_addr_q] = 1'b0;
    end
    if (sg_cmd_write) begin
      ctrl_n[sg_addr_q*LQ_SGC_W+:LQ_SGC_W] = sg_ctrl_q;
    end
    if (sg_op_go && sg_op_change_q) begin
      pend_n[sg_op_gate_q]      = 1'b1;
      from_step_n[sg_op_gate_q] = 1'b0;
    end

    // engine results
    if (eng_done && eng_restart) begin
      restart_n[eng_gate]       = 1'b0;
      restart_ready_n[eng_gate] = 1'b1;
    end
    if (eng_done && !eng_restart) begin
      pend_n[eng_gate]  = 1'b0;
      armed_n[eng_gate] = 1'b1;
    end
    if (eng_refuse) begin
      pend_n[eng_gate] = 1'b0;
    end

    // sweep events
    if (evt_valid && evt_rebuilt) begin
      restart_ready_n[evt_gate] = 1'b0;
      row_valid_n[evt_gate]     = 1'b1;
    end
    if (evt_valid && (evt_installed || evt_switch)) begin
      armed_n[evt_gate]       = 1'b0;
      switch_wait_n[evt_gate] = 1'b1;
    end
    if (evt_valid && evt_installed) begin
      row_valid_n[evt_gate] = 1'b1;
    end
    if (evt_valid && evt_started) begin
      switch_wait_n[evt_gate] = 1'b0;
      list_n[evt_gate]        = 1'b1;
    end

    // invalid receive
    if (latch_set) begin
      latch_n[s2_gate_q] = 1'b1;
    end

    // A time step restarts every list and takes every change back to the
    // engine, timed from the step.
    if (time_step) begin
      from_step_n     = pend_n | armed_n | switch_wait_n;
      pend_n          = pend_n | armed_n | switch_wait_n;
      armed_n         = {NG{1'b0}};
      switch_wait_n   = {NG{1'b0}};
      restart_n       = list_n;
      restart_ready_n = {NG{1'b0}};
      row_valid_n     = {NG{1'b0}};
    end
  end

  // The engine reads its gate's from-step flag at least three cycles after
  // it picks the gate, and never in the cycle after a time step, which
  // sends it back to idle. So the flag is taken from the register and the
  // command that clears it, without the engine results and the time step.
  wire from_step_clear = sg_op_go && sg_op_change_q && (sg_op_gate_q == eng_gate);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q          <= {NG{7'h02}};
      latch_q         <= {NG{1'b0}};
      pend_q          <= {NG{1'b0}};
      from_step_q     <= {NG{1'b0}};
      eng_from_step_q <= 1'b0;
      armed_q         <= {NG{1'b0}};
      switch_wait_q   <= {NG{1'b0}};
      restart_q       <= {NG{1'b0}};
      restart_ready_q <= {NG{1'b0}};
      row_valid_q     <= {NG{1'b0}};
      list_q          <= {NG{1'b0}};
      step_time_q     <= 64'd0;
    end else begin
      ctrl_q          <= ctrl_n;
      latch_q         <= latch_n;
      pend_q          <= pend_n;
      from_step_q     <= from_step_n;
      eng_from_step_q <= from_step_clear ? 1'b0 : from_step_q[eng_gate];
      armed_q         <= armed_n;
      switch_wait_q   <= switch_wait_n;
      restart_q       <= restart_n;
      restart_ready_q <= restart_ready_n;
      row_valid_q     <= row_valid_n;
      list_q          <= list_n;
      if (time_step) begin
        step_time_q <= time_sched;
      end
    end
  end

  // Unused fields of rows read for one purpose
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_sgate = ^{since_start[62:0], since_end[62:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
