// ============================================================================
// lq_psfp_meter_calc.v : meter increments, tolerances and coupling ratio
// ============================================================================

module lq_psfp_meter_calc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [23:0] cir,
    input  wire [23:0] cbs,
    input  wire [23:0] eir,
    input  wire [23:0] ebs,
    output reg         done,
    output reg  [31:0] inc_c,
    output reg  [31:0] inc_e,
    output reg  [45:0] tol_c,
    output reg  [45:0] tol_e,
    output reg  [31:0] ratio
);

  `include "lq_meter.vh"

  // The multiplier holds for one step past the burst's bits, so that the
  // tolerance is capped from a register.
  localparam integer DIV_STEPS = 40;
  localparam integer MUL_STEPS = LQ_MTR_BURST_W + 1;

  // ==========================================================================
  // Effective rates
  // ==========================================================================
  localparam [LQ_MTR_RATE_W-1:0] MIN_RATE = LQ_MTR_MIN_RATE[LQ_MTR_RATE_W-1:0];
  localparam [LQ_MTR_RATE_W-1:0] ZERO_RATE = {LQ_MTR_RATE_W{1'b0}};

  wire [LQ_MTR_RATE_W-1:0] cir_eff = (cir == ZERO_RATE) ? ZERO_RATE : (cir < MIN_RATE) ? MIN_RATE : cir;
  wire [LQ_MTR_RATE_W-1:0] eir_eff = (eir == ZERO_RATE) ? ZERO_RATE : (eir < MIN_RATE) ? MIN_RATE : eir;

  // ==========================================================================
  // Shift-subtract divider and shift-add multiplier
  // ==========================================================================
  reg [LQ_MCALC_W-1:0] phase_q;
  reg [5:0] step_q;
  reg [39:0] dividend_q;
  reg [23:0] rem_q;
  reg [38:0] quot_q;
  reg [23:0] divisor_q;
  reg [55:0] acc_q;
  reg [31:0] mcand_q;

  wire [24:0] rem_shift = {rem_q, dividend_q[39]};
  wire rem_ge = (rem_shift >= {1'b0, divisor_q});
  // the remainder stays below the 24-bit divisor
  wire [24:0] rem_diff = rem_shift - {1'b0, divisor_q};
  wire [23:0] rem_next = rem_ge ? rem_diff[23:0] : rem_shift[23:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rem = rem_diff[24];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [39:0] quot_next = {quot_q[38:0], rem_ge};

  // The burst starts in the low bits of the accumulator and leaves them one
  // bit a step as the product comes in at the top, so the adder is 33 bits.
  wire [32:0] acc_top = {1'b0, acc_q[55:24]} + (acc_q[0] ? {1'b0, mcand_q} : 33'd0);
  wire [55:0] acc_next = {acc_top, acc_q[23:1]};

  wire div_phase = (phase_q == LQ_MCALC_DIV_C) || (phase_q == LQ_MCALC_DIV_E) ||
                   (phase_q == LQ_MCALC_DIV_P);
  wire last_step = div_phase ? (step_q == DIV_STEPS[5:0] - 6'd1) :
                               (step_q == MUL_STEPS[5:0] - 6'd1);

  // A zero divisor gives a zero result, which stands for a rate of 0
  wire [39:0] quot_final = (divisor_q == 24'd0) ? 40'd0 : quot_next;
  wire [45:0] tol_final = (acc_q[55:46] != 10'd0) ? {46{1'b1}} : acc_q[45:0];

  // ==========================================================================
  // Phase sequence
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q    <= LQ_MCALC_IDLE;
      step_q     <= 6'd0;
      dividend_q <= 40'd0;
      rem_q      <= 24'd0;
      quot_q     <= 39'd0;
      divisor_q  <= 24'd0;
      acc_q      <= 56'd0;
      mcand_q    <= 32'd0;
      done       <= 1'b0;
      inc_c      <= 32'd0;
      inc_e      <= 32'd0;
      tol_c      <= 46'd0;
      tol_e      <= 46'd0;
      ratio      <= 32'd0;
    end else begin
      done <= 1'b0;

      // iteration
      if (phase_q != LQ_MCALC_IDLE && phase_q != LQ_MCALC_DONE) begin
        step_q <= last_step ? 6'd0 : step_q + 6'd1;
        if (div_phase) begin
          dividend_q <= {dividend_q[38:0], 1'b0};
          rem_q      <= rem_next;
          quot_q     <= quot_next[38:0];
        end else if (!last_step) begin
          acc_q <= acc_next;
        end
      end

      case (phase_q)
        LQ_MCALC_IDLE: begin
          if (start) begin
            phase_q    <= LQ_MCALC_DIV_C;
            step_q     <= 6'd0;
            dividend_q <= LQ_MTR_INC_DIVIDEND;
            rem_q      <= 24'd0;
            quot_q     <= 39'd0;
            divisor_q  <= cir_eff;
          end
        end
        LQ_MCALC_DIV_C: begin
          if (last_step) begin
            inc_c      <= quot_final[31:0];
            phase_q    <= LQ_MCALC_DIV_E;
            dividend_q <= LQ_MTR_INC_DIVIDEND;
            rem_q      <= 24'd0;
            quot_q     <= 39'd0;
            divisor_q  <= eir_eff;
          end
        end
        LQ_MCALC_DIV_E: begin
          if (last_step) begin
            inc_e      <= quot_final[31:0];
            phase_q    <= LQ_MCALC_DIV_P;
            dividend_q <= {cir_eff, 16'd0};
            rem_q      <= 24'd0;
            quot_q     <= 39'd0;
            divisor_q  <= (cir_eff == ZERO_RATE) ? ZERO_RATE : eir_eff;
          end
        end
        LQ_MCALC_DIV_P: begin
          if (last_step) begin
            ratio    <= (quot_final[39:32] != 8'd0) ? 32'hFFFF_FFFF : quot_final[31:0];
            phase_q  <= LQ_MCALC_MUL_C;
            acc_q    <= {32'd0, cbs};
            mcand_q  <= inc_c;
          end
        end
        LQ_MCALC_MUL_C: begin
          if (last_step) begin
            tol_c    <= tol_final;
            phase_q  <= LQ_MCALC_MUL_E;
            acc_q    <= {32'd0, ebs};
            mcand_q  <= inc_e;
          end
        end
        LQ_MCALC_MUL_E: begin
          if (last_step) begin
            tol_e   <= tol_final;
            phase_q <= LQ_MCALC_DONE;
          end
        end
        default: begin
          done    <= 1'b1;
          phase_q <= LQ_MCALC_IDLE;
        end
      endcase
    end
  end

endmodule
