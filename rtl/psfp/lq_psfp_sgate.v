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

  localparam [3:0] E_IDLE = 4'd0;
  localparam [3:0] E_WALK = 4'd1;
  localparam [3:0] E_WALK_DATA = 4'd2;
  localparam [3:0] E_CFG = 4'd3;
  localparam [3:0] E_CFG_DATA = 4'd4;
  localparam [3:0] E_SUM = 4'd5;
  localparam [3:0] E_MAX = 4'd6;
  localparam [3:0] E_CHECK = 4'd7;
  localparam [3:0] E_REM = 4'd8;
  localparam [3:0] E_REM_STEP = 4'd9;
  localparam [3:0] E_REM_FIX = 4'd10;
  localparam [3:0] E_REM_ADD = 4'd11;
  localparam [3:0] E_WRITE = 4'd12;

  // lowest set bit of a gate vector, with a found flag on top
  function [GW:0] lq_sg_pick;
    input [NG-1:0] vector;
    integer gate;
    begin
      lq_sg_pick = {(GW + 1) {1'b0}};
      for (gate = NG - 1; gate >= 0; gate = gate - 1) begin
        if (vector[gate]) begin
          lq_sg_pick = {1'b1, gate[GW-1:0]};
        end
      end
    end
  endfunction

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
  reg  [            GW-1:0] eng_gate_q;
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
      .addr(init_cfg ? init_idx_q[GW-1:0] : (eng_cfg_rd ? eng_gate_q : sg_op_gate_q)),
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
  reg  [LQ_SGN_W-1:0] eng_next_q;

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
      .eng_rd_gate  (eng_gate_q),
      .eng_rd_ack   (eng_rd_ack),
      .eng_rd_row   (eng_rd_row),
      .eng_wr_req   (eng_wr_req),
      .eng_wr_gate  (eng_gate_q),
      .eng_wr_row   (eng_next_q),
      .eng_wr_ack   (eng_wr_ack)
  );

  // ==========================================================================
  // Start time engine: restarts first, then changes
  // ==========================================================================
  reg  [ 3:0] eng_state_q;
  reg         eng_restart_q;
  reg  [ 1:0] eng_sum_step_q;
  reg  [31:0] eng_old_cycle_q;
  reg  [63:0] eng_time_q;
  reg  [63:0] eng_base_q;
  reg  [31:0] eng_cycle_q;
  reg  [63:0] eng_change_q;
  reg         eng_bad_list_q;
  reg         eng_error_q;
  reg  [63:0] rem_dividend_q;
  reg  [32:0] rem_q;
  reg  [ 5:0] rem_step_q;
  reg         eng_from_step_q;

  wire [GW:0] pick_restart = lq_sg_pick(restart_q);
  wire [GW:0] pick_change = lq_sg_pick(pend_q & ~restart_q & ~restart_ready_q);

  assign eng_rd_req = (eng_state_q == E_WALK);
  assign eng_cfg_rd = (eng_state_q == E_CFG) && !init_cfg;
  assign eng_wr_req = (eng_state_q == E_WRITE);

  wire [LQ_SGP_CNT_W:0] list_end = {2'b00, cfg_rdata[LQ_SGL_FIRST_LSB+:LQ_SGP_IDX_W]} +
      {1'b0, cfg_rdata[LQ_SGL_COUNT_LSB+:LQ_SGP_CNT_W]};
  wire [63:0] request_time = eng_from_step_q ? step_time_q : cfg_rdata[LQ_SGA_REQ_LSB+:64];
  wire [63:0] sum_in = (eng_sum_step_q == 2'd0) ? request_time : eng_time_q;
  wire [31:0] sum_add = (eng_sum_step_q == 2'd2) ? LQ_SG_SETTLE[31:0] : eng_old_cycle_q;
  wire [63:0] change_lead = lq_sg_sub64(eng_change_q, eng_time_q);
  wire [63:0] base_lead = lq_sg_sub64(eng_time_q, eng_base_q);
  wire [32:0] rem_shift = {rem_q[31:0], rem_dividend_q[63]};
  wire [33:0] rem_diff = {1'b0, rem_shift} - {2'b00, eng_cycle_q};
  wire eng_done = (eng_state_q == E_WRITE) && eng_wr_ack && !time_step;
  wire        eng_refuse = (eng_state_q == E_CHECK) && !time_step &&
      (eng_bad_list_q || (base_lead[63] != base_lead[62]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q     <= E_IDLE;
      eng_gate_q      <= {GW{1'b0}};
      eng_restart_q   <= 1'b0;
      eng_sum_step_q  <= 2'd0;
      eng_old_cycle_q <= 32'd0;
      eng_time_q      <= 64'd0;
      eng_base_q      <= 64'd0;
      eng_cycle_q     <= 32'd0;
      eng_change_q    <= 64'd0;
      eng_next_q      <= {LQ_SGN_W{1'b0}};
      eng_bad_list_q  <= 1'b0;
      eng_error_q     <= 1'b0;
      rem_dividend_q  <= 64'd0;
      rem_q           <= 33'd0;
      rem_step_q      <= 6'd0;
    end else begin
      eng_error_q <= 1'b0;
      if (time_step) begin
        eng_state_q <= E_IDLE;
      end else begin
        case (eng_state_q)
          E_IDLE: begin
            if (init_done_q && (pick_restart[GW] || pick_change[GW])) begin
              eng_restart_q <= pick_restart[GW];
              eng_gate_q    <= pick_restart[GW] ? pick_restart[GW-1:0] : pick_change[GW-1:0];
              eng_state_q   <= E_WALK;
            end
          end

          E_WALK: begin
            if (eng_rd_ack) begin
              eng_state_q <= E_WALK_DATA;
            end
          end

          E_WALK_DATA: begin
            eng_old_cycle_q <= list_q[eng_gate_q] ? eng_rd_row[LQ_SGL_CYCLE_LSB+:32] : 32'd0;
            if (eng_restart_q) begin
              eng_time_q  <= lq_sg_add64(step_time_q, LQ_SG_SETTLE[31:0]);
              eng_base_q  <= eng_rd_row[LQ_SGL_BASE_LSB+:64];
              eng_cycle_q <= eng_rd_row[LQ_SGL_CYCLE_LSB+:32];
              eng_next_q  <= {64'd0, eng_rd_row[LQ_SGL_W-1:0]};
              eng_state_q <= E_REM;
            end else begin
              eng_state_q <= E_CFG;
            end
          end

          E_CFG: begin
            if (eng_cfg_rd) begin
              eng_state_q <= E_CFG_DATA;
            end
          end

          // T = max(change time, request + 2 x old cycle + settle)
          E_CFG_DATA: begin
            eng_base_q <= cfg_rdata[LQ_SGL_BASE_LSB+:64];
            eng_cycle_q <= cfg_rdata[LQ_SGL_CYCLE_LSB+:32];
            eng_change_q <= cfg_rdata[LQ_SGA_CHANGE_LSB+:64];
            eng_next_q <= {64'd0, cfg_rdata[LQ_SGL_W-1:0]};
            eng_bad_list_q <= (cfg_rdata[LQ_SGL_CYCLE_LSB+:32] == 32'd0) ||
                (cfg_rdata[LQ_SGL_COUNT_LSB+:LQ_SGP_CNT_W] == {LQ_SGP_CNT_W{1'b0}}) ||
                (list_end > LQ_SGLIST[LQ_SGP_CNT_W:0]);
            eng_time_q <= lq_sg_add64(sum_in, sum_add);
            eng_sum_step_q <= 2'd1;
            eng_state_q <= E_SUM;
          end

          E_SUM: begin
            eng_time_q     <= lq_sg_add64(sum_in, sum_add);
            eng_sum_step_q <= eng_sum_step_q + 2'd1;
            if (eng_sum_step_q == 2'd2) begin
              eng_sum_step_q <= 2'd0;
              eng_state_q    <= E_MAX;
            end
          end

          E_MAX: begin
            if (!change_lead[63]) begin
              eng_time_q <= eng_change_q;
            end
            eng_state_q <= E_CHECK;
          end

          // refused: bad list, or base and T 2^62 ns or more apart
          E_CHECK: begin
            if (eng_refuse) begin
              eng_error_q <= 1'b1;
              eng_state_q <= E_IDLE;
            end else begin
              eng_state_q <= E_REM;
            end
          end

          // first base + n x cycle at or after T, one quotient bit per cycle
          E_REM: begin
            rem_dividend_q <= base_lead;
            rem_q          <= 33'd0;
            rem_step_q     <= 6'd0;
            if (base_lead[63] || (eng_time_q == eng_base_q)) begin
              eng_next_q[LQ_SGN_TIME_LSB+:64] <= eng_base_q;
              eng_state_q <= E_WRITE;
            end else begin
              eng_state_q <= E_REM_STEP;
            end
          end

          E_REM_STEP: begin
            rem_q          <= rem_diff[33] ? rem_shift : rem_diff[32:0];
            rem_dividend_q <= {rem_dividend_q[62:0], 1'b0};
            rem_step_q     <= rem_step_q + 6'd1;
            if (rem_step_q == 6'd63) begin
              eng_state_q <= E_REM_FIX;
            end
          end

          E_REM_FIX: begin
            eng_change_q <= {32'd0, (rem_q == 33'd0) ? 32'd0 : (eng_cycle_q - rem_q[31:0])};
            eng_state_q  <= E_REM_ADD;
          end

          E_REM_ADD: begin
            eng_next_q[LQ_SGN_TIME_LSB+:64] <= lq_sg_add64(eng_time_q, eng_change_q[31:0]);
            eng_state_q <= E_WRITE;
          end

          E_WRITE: begin
            if (eng_wr_ack) begin
              eng_state_q <= E_IDLE;
            end
          end

          default: eng_state_q <= E_IDLE;
        endcase
      end
    end
  end

  assign irq_error  = eng_error_q;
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
    if (eng_done && eng_restart_q) begin
      restart_n[eng_gate_q]       = 1'b0;
      restart_ready_n[eng_gate_q] = 1'b1;
    end
    if (eng_done && !eng_restart_q) begin
      pend_n[eng_gate_q]  = 1'b0;
      armed_n[eng_gate_q] = 1'b1;
    end
    if (eng_refuse) begin
      pend_n[eng_gate_q] = 1'b0;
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
      eng_from_step_q <= from_step_n[eng_gate_q];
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
  wire unused_sgate = ^{
    since_start[62:0],
    since_end[62:0],
    change_lead[62:0],
    base_lead[61:0],
    eng_rd_row[LQ_SGW_W-1:LQ_SGL_W]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
