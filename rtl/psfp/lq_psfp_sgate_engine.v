// ============================================================================
// lq_psfp_sgate_engine.v : stream gate start time engine
// ============================================================================

module lq_psfp_sgate_engine (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         time_step,
    input  wire         init_done,
    input  wire         init_cfg,
    input  wire [127:0] restart,
    input  wire [127:0] restart_ready,
    input  wire [127:0] requested,
    input  wire [127:0] list,
    input  wire [ 63:0] step_time,
    input  wire         from_step,
    output reg  [  6:0] gate,
    output reg          restart_run,
    output wire         walk_req,
    input  wire         walk_ack,
    input  wire [398:0] walk_row,
    output wire         cfg_read,
    input  wire [276:0] cfg_rdata,
    output wire         next_req,
    input  wire         next_ack,
    output reg  [212:0] next_row,
    output wire         done,
    output wire         refuse,
    output reg          error
);

  `include "lq_defs.vh"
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
    integer index;
    begin
      lq_sg_pick = {(GW + 1) {1'b0}};
      for (index = NG - 1; index >= 0; index = index - 1) begin
        if (vector[index]) begin
          lq_sg_pick = {1'b1, index[GW-1:0]};
        end
      end
    end
  endfunction

  // ==========================================================================
  // Start time engine: restarts first, then changes
  // ==========================================================================
  reg  [ 3:0] eng_state_q;
  reg  [ 1:0] eng_sum_step_q;
  reg  [31:0] eng_old_cycle_q;
  reg  [63:0] eng_time_q;
  reg  [63:0] eng_base_q;
  reg  [31:0] eng_cycle_q;
  reg  [63:0] eng_change_q;
  reg         eng_bad_list_q;
  reg  [63:0] rem_dividend_q;
  reg  [32:0] rem_q;
  reg  [ 5:0] rem_step_q;

  wire [GW:0] pick_restart = lq_sg_pick(restart);
  wire [GW:0] pick_change = lq_sg_pick(requested & ~restart & ~restart_ready);

  assign walk_req = (eng_state_q == E_WALK);
  assign cfg_read = (eng_state_q == E_CFG) && !init_cfg;
  assign next_req = (eng_state_q == E_WRITE);

  wire [LQ_SGP_CNT_W:0] list_end = {2'b00, cfg_rdata[LQ_SGL_FIRST_LSB+:LQ_SGP_IDX_W]} +
      {1'b0, cfg_rdata[LQ_SGL_COUNT_LSB+:LQ_SGP_CNT_W]};
  wire [63:0] request_time = from_step ? step_time : cfg_rdata[LQ_SGA_REQ_LSB+:64];
  wire [63:0] sum_in = (eng_sum_step_q == 2'd0) ? request_time : eng_time_q;
  wire [31:0] sum_add = (eng_sum_step_q == 2'd2) ? LQ_SG_SETTLE[31:0] : eng_old_cycle_q;
  wire [63:0] change_lead = lq_sg_sub64(eng_change_q, eng_time_q);
  wire [63:0] base_lead = lq_sg_sub64(eng_time_q, eng_base_q);
  wire [32:0] rem_shift = {rem_q[31:0], rem_dividend_q[63]};
  wire [33:0] rem_diff = {1'b0, rem_shift} - {2'b00, eng_cycle_q};
  assign done = (eng_state_q == E_WRITE) && next_ack && !time_step;
  assign refuse = (eng_state_q == E_CHECK) && !time_step &&
      (eng_bad_list_q || (base_lead[63] != base_lead[62]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q     <= E_IDLE;
      gate            <= {GW{1'b0}};
      restart_run     <= 1'b0;
      eng_sum_step_q  <= 2'd0;
      eng_old_cycle_q <= 32'd0;
      eng_time_q      <= 64'd0;
      eng_base_q      <= 64'd0;
      eng_cycle_q     <= 32'd0;
      eng_change_q    <= 64'd0;
      next_row        <= {LQ_SGN_W{1'b0}};
      eng_bad_list_q  <= 1'b0;
      error           <= 1'b0;
      rem_dividend_q  <= 64'd0;
      rem_q           <= 33'd0;
      rem_step_q      <= 6'd0;
    end else begin
      error <= 1'b0;
      if (time_step) begin
        eng_state_q <= E_IDLE;
      end else begin
        case (eng_state_q)
          E_IDLE: begin
            if (init_done && (pick_restart[GW] || pick_change[GW])) begin
              restart_run <= pick_restart[GW];
              gate    <= pick_restart[GW] ? pick_restart[GW-1:0] : pick_change[GW-1:0];
              eng_state_q   <= E_WALK;
            end
          end

          E_WALK: begin
            if (walk_ack) begin
              eng_state_q <= E_WALK_DATA;
            end
          end

          E_WALK_DATA: begin
            eng_old_cycle_q <= list[gate] ? walk_row[LQ_SGL_CYCLE_LSB+:32] : 32'd0;
            if (restart_run) begin
              eng_time_q <= lq_sg_add64(step_time, LQ_SG_SETTLE[31:0]);
              eng_base_q <= walk_row[LQ_SGL_BASE_LSB+:64];
              eng_cycle_q <= walk_row[LQ_SGL_CYCLE_LSB+:32];
              next_row <= {64'd0, walk_row[LQ_SGL_W-1:0]};
              eng_state_q <= E_REM;
            end else begin
              eng_state_q <= E_CFG;
            end
          end

          E_CFG: begin
            if (cfg_read) begin
              eng_state_q <= E_CFG_DATA;
            end
          end

          // T = max(change time, request + 2 x old cycle + settle)
          E_CFG_DATA: begin
            eng_base_q <= cfg_rdata[LQ_SGL_BASE_LSB+:64];
            eng_cycle_q <= cfg_rdata[LQ_SGL_CYCLE_LSB+:32];
            eng_change_q <= cfg_rdata[LQ_SGA_CHANGE_LSB+:64];
            next_row <= {64'd0, cfg_rdata[LQ_SGL_W-1:0]};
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
            if (refuse) begin
              error <= 1'b1;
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
              next_row[LQ_SGN_TIME_LSB+:64] <= eng_base_q;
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
            next_row[LQ_SGN_TIME_LSB+:64] <= lq_sg_add64(eng_time_q, eng_change_q[31:0]);
            eng_state_q <= E_WRITE;
          end

          E_WRITE: begin
            if (next_ack) begin
              eng_state_q <= E_IDLE;
            end
          end

          default: eng_state_q <= E_IDLE;
        endcase
      end
    end
  end

  // Fields of the walk and admin rows that start no list
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_engine = ^{change_lead[62:0], base_lead[61:0], walk_row[LQ_SGW_W-1:LQ_SGL_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
