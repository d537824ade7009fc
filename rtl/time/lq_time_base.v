// ============================================================================
// lq_time_base.v : PTP, schedule and monotonic counts with step and slew
// ============================================================================

module lq_time_base (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [ 7:0] addend_ns,
    input wire [31:0] addend_frac,
    input wire [47:0] set_sec,
    input wire [29:0] set_ns,
    input wire        set_back,
    input wire [31:0] slew_ns,
    input wire [15:0] slew_rate,
    input wire        pps_enable,
    input wire [23:0] pps_width,

    // commands
    input wire cmd_capture,
    input wire cmd_step,
    input wire cmd_set,
    input wire cmd_slew,

    // time bus
    output wire [47:0] time_sec,
    output wire [29:0] time_ns,
    output wire [31:0] time_frac,
    output wire [63:0] time_sched,
    output wire [31:0] time_mono,
    output wire        time_step,
    output wire [63:0] time_step_delta,
    output wire [40:0] addend_eff,

    // capture and status
    output reg  [47:0] cap_sec,
    output reg  [29:0] cap_ns,
    output reg  [63:0] cap_sched,
    output reg  [31:0] cap_mono,
    output wire        step_busy,
    output wire        slew_busy,

    // pulse per second and events
    output wire pps_out,
    output wire pps_evt,
    output wire slew_done_evt
);

  localparam [31:0] NS_PER_SEC = 32'd1000000000;
  localparam [29:0] NS_PER_SEC_30 = 30'd1000000000;
  localparam [31:0] NS_LESS_ONE_SEC = 32'd0 - NS_PER_SEC;
  localparam [31:0] NS_LESS_TWO_SEC = 32'd0 - {NS_PER_SEC[30:0], 1'b0};
  localparam signed [32:0] LIM_ONE = 33'sd1000000000;
  localparam signed [32:0] LIM_TWO = 33'sd2000000000;

  // step sequencer states
  localparam [2:0] SEQ_IDLE = 3'd0;
  localparam [2:0] SEQ_NORM = 3'd1;
  localparam [2:0] SEQ_MUL = 3'd2;
  localparam [2:0] SEQ_ADDNS = 3'd3;
  localparam [2:0] SEQ_FINAL = 3'd4;
  localparam [2:0] SEQ_APPLY = 3'd5;

  // ==========================================================================
  // Counters
  // ==========================================================================
  reg [47:0] sec_q;
  reg [29:0] ns_q;
  reg [31:0] frac_q;
  reg [63:0] sched_q;
  reg [31:0] mono_q;
  reg [40:0] addend_eff_q;
  reg signed [16:0] slew_adj_q;

  // increment registers, one stage ahead of the counters
  reg [31:0] inc_frac_q;
  reg [31:0] inc_ns0_q;
  reg [31:0] inc_ns1_q;
  reg [31:0] inc_ns2_q;
  reg signed [32:0] lim1_q;
  reg signed [32:0] lim1_up_q;
  reg signed [32:0] lim2_q;
  reg signed [32:0] lim2_up_q;
  reg [47:0] inc_sec0_q;
  reg [47:0] inc_sec1_q;
  reg [47:0] inc_sec2_q;
  reg [63:0] inc_sched_q;
  reg [8:0] inc_mono_q;
  reg inc_step_q;

  // increment of the previous cycle, and a one-cycle fraction trim for a set
  reg [40:0] last_inc_q;
  reg [31:0] addend_trim_q;

  // The fraction carry of each cycle is found a cycle ahead, from the next
  // fraction and the next increment, so that every count starts its add
  // with a registered carry in.
  reg frac_carry_q;
  wire [32:0] frac_sum = {1'b0, frac_q} + {1'b0, inc_frac_q};
  // only the two carry bits of the look-ahead sum are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [33:0] frac_ahead = {2'b00, frac_q} + {2'b00, inc_frac_q} + {2'b00, addend_eff_q[31:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire frac_carry_next = frac_ahead[33] | (frac_ahead[32] & ~frac_sum[32]);

  // The third wrap candidate is needed only in a step cycle, where the
  // offset can push the sum past 2 x 10^9. The wraps are decided by
  // comparing the count with registered limits, one for each carry in,
  // because the sign of a candidate sum comes too late for the seconds.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ns_cand0 = {2'b00, ns_q} + inc_ns0_q + {31'd0, frac_carry_q};
  wire [31:0] ns_cand1 = {2'b00, ns_q} + inc_ns1_q + {31'd0, frac_carry_q};
  wire [31:0] ns_cand2 = {2'b00, ns_q} + inc_ns2_q + {31'd0, frac_carry_q};
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [32:0] ns_signed = {3'b000, ns_q};
  wire wrap_two = frac_carry_q ? (ns_signed >= lim2_up_q) : (ns_signed >= lim2_q);
  wire wrap_one = ~wrap_two & (frac_carry_q ? (ns_signed >= lim1_up_q) : (ns_signed >= lim1_q));

  // seconds candidates, upper halves by carry select
  wire [24:0] sec_low0 = {1'b0, sec_q[23:0]} + {1'b0, inc_sec0_q[23:0]};
  wire [24:0] sec_low1 = {1'b0, sec_q[23:0]} + {1'b0, inc_sec1_q[23:0]};
  wire [24:0] sec_low2 = {1'b0, sec_q[23:0]} + {1'b0, inc_sec2_q[23:0]};
  wire [23:0] sec_high0 = sec_q[47:24] + inc_sec0_q[47:24];
  wire [23:0] sec_high1 = sec_q[47:24] + inc_sec1_q[47:24];
  wire [23:0] sec_high2 = sec_q[47:24] + inc_sec2_q[47:24];
  wire [23:0] sec_high0_up = sec_q[47:24] + inc_sec0_q[47:24] + 24'd1;
  wire [23:0] sec_high1_up = sec_q[47:24] + inc_sec1_q[47:24] + 24'd1;
  wire [23:0] sec_high2_up = sec_q[47:24] + inc_sec2_q[47:24] + 24'd1;
  wire [47:0] sec_cand0 = {sec_low0[24] ? sec_high0_up : sec_high0, sec_low0[23:0]};
  wire [47:0] sec_cand1 = {sec_low1[24] ? sec_high1_up : sec_high1, sec_low1[23:0]};
  wire [47:0] sec_cand2 = {sec_low2[24] ? sec_high2_up : sec_high2, sec_low2[23:0]};

  // schedule count, upper half by carry select
  wire [32:0] sched_low = {1'b0, sched_q[31:0]} + {1'b0, inc_sched_q[31:0]} + {32'd0, frac_carry_q};
  wire [31:0] sched_high = sched_q[63:32] + inc_sched_q[63:32];
  wire [31:0] sched_high_up = sched_q[63:32] + inc_sched_q[63:32] + 32'd1;
  wire [63:0] sched_next = {sched_low[32] ? sched_high_up : sched_high, sched_low[31:0]};

  wire [29:0] ns_next = wrap_two ? ns_cand2[29:0] : wrap_one ? ns_cand1[29:0] : ns_cand0[29:0];
  wire [47:0] sec_next = wrap_two ? sec_cand2 : wrap_one ? sec_cand1 : sec_cand0;
  wire rollover = (wrap_two | wrap_one) & ~inc_step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_q        <= 48'd0;
      ns_q         <= 30'd0;
      frac_q       <= 32'd0;
      frac_carry_q <= 1'b0;
      sched_q      <= 64'd0;
      mono_q       <= 32'd0;
    end else begin
      sec_q        <= sec_next;
      ns_q         <= ns_next;
      frac_q       <= frac_sum[31:0];
      frac_carry_q <= frac_carry_next;
      sched_q      <= sched_next;
      mono_q       <= mono_q + {23'd0, inc_mono_q} + {31'd0, frac_carry_q};
    end
  end

  // ==========================================================================
  // Effective addend with slew adjustment
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addend_eff_q <= 41'd0;
    end else begin
      addend_eff_q <= {1'b0, addend_ns, addend_frac} + {{24{slew_adj_q[16]}}, slew_adj_q} +
          {9'd0, addend_trim_q};
    end
  end

  // ==========================================================================
  // Step and set sequencer
  // ==========================================================================
  reg  [ 2:0] seq_state_q;
  reg  [ 4:0] seq_bit_q;
  reg         op_set_q;
  reg         op_back_q;
  reg         op_carry_q;
  reg  [47:0] op_sec_q;
  reg  [29:0] op_ns_q;
  reg  [47:0] snap_sec_q;
  reg  [31:0] snap_ns_q;
  reg  [63:0] snap_sched_q;
  reg  [41:0] lag_q;
  reg  [63:0] acc_sum_q;
  reg  [63:0] acc_carry_q;
  reg  [63:0] adj_q;
  reg         adj_carry_q;
  reg         off_carry_q;
  reg  [47:0] mul_word_q;
  reg  [29:0] mul_bits_q;
  reg  [47:0] sec_base_q;
  reg         sec_carry_q;
  reg  [47:0] sec_less_q;
  reg  [47:0] sec_more_q;
  reg  [47:0] sec_more2_q;
  reg         less_carry_q;
  reg         more_carry_q;
  reg         more2_carry_q;
  reg  [31:0] ns_diff_q;
  reg  [47:0] off_sec_q;
  reg  [47:0] off_sec1_q;
  reg  [47:0] off_sec2_q;
  reg  [29:0] off_ns_q;
  reg  [63:0] off_sched_q;
  reg  [63:0] step_off_q;

  wire        seq_start = (seq_state_q == SEQ_IDLE) & (cmd_step | cmd_set);
  wire        seq_apply = (seq_state_q == SEQ_APPLY);
  wire [47:0] op_sec_norm = op_carry_q ? op_sec_q + 48'd1 : op_sec_q;
  // The sum lies below 10^9 whenever it is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ns_diff_fixed = ns_diff_q + NS_PER_SEC;
  /* verilator lint_on UNUSEDSIGNAL */

  // A set is taken as of the cycle before its command reaches this unit,
  // because the register bus registers the request once. The lag is the
  // increment of that cycle less the fraction, -1 to 255 ns in whole ns plus
  // a trim that rides on the addend in the cycle before the set applies.
  wire [31:0] lag_ns = {{22{lag_q[41]}}, lag_q[41:32]};

  // carry row of a carry-save add, shifted into place
  function automatic [63:0] carry_row;
    input [62:0] a;
    input [62:0] b;
    input [62:0] c;
    begin
      carry_row = {(a & b) | (a & c) | (b & c), 1'b0};
    end
  endfunction

  // The product is kept in carry-save form, so no cycle of the sequence holds
  // a 64-bit carry chain. The nanoseconds and the set's correction join as
  // two more carry-save rows, and the offset is resolved in two 32-bit
  // halves with a registered carry.
  wire [63:0] mul_sum_in = {acc_sum_q[62:0], 1'b0};
  wire [63:0] mul_carry_in = {acc_carry_q[62:0], 1'b0};
  wire [63:0] mul_word = {16'd0, mul_word_q};
  wire [63:0] mul_sum = mul_sum_in ^ mul_carry_in ^ mul_word;
  wire [63:0] mul_carry = carry_row(mul_sum_in[62:0], mul_carry_in[62:0], mul_word[62:0]);

  // correction of a set, lag less the snapshot, in halves over the product
  wire [32:0] adj_low = {1'b0, lag_ns} + {1'b0, ~snap_sched_q[31:0]} + 33'd1;
  wire [31:0] adj_high = {32{lag_ns[31]}} + ~snap_sched_q[63:32] + {31'd0, adj_carry_q};

  // Seconds offset and its neighbours, in halves over the product: the
  // operand less the snapshot for a set, its negative for a backward step,
  // the operand itself for a forward step
  wire [47:0] sec_a = op_back_q ? ~op_sec_q : op_sec_q;
  wire [47:0] sec_b = op_set_q ? ~snap_sec_q : 48'd0;
  wire [24:0] sec_low = {1'b0, sec_a[23:0]} + {1'b0, sec_b[23:0]} + {24'd0, op_set_q | op_back_q};
  wire [23:0] sec_high = sec_a[47:24] + sec_b[47:24] + {23'd0, sec_carry_q};
  wire [24:0] less_low = {1'b0, sec_base_q[23:0]} + 25'hFFFFFF;
  wire [23:0] less_high = sec_base_q[47:24] + 24'hFFFFFF + {23'd0, less_carry_q};
  wire [24:0] more_low = {1'b0, sec_base_q[23:0]} + 25'd1;
  wire [23:0] more_high = sec_base_q[47:24] + {23'd0, more_carry_q};
  wire [24:0] more2_low = {1'b0, sec_base_q[23:0]} + 25'd2;
  wire [23:0] more2_high = sec_base_q[47:24] + {23'd0, more2_carry_q};

  // Nanoseconds first. A backward step negates the sum as ~s + ~c + 2.
  wire [63:0] ns_row = {34'd0, op_ns_q};
  wire [63:0] add_sum = acc_sum_q ^ acc_carry_q ^ ns_row;
  wire [63:0] add_carry = carry_row(acc_sum_q[62:0], acc_carry_q[62:0], ns_row[62:0]);
  wire [63:0] fix_sum_in = op_back_q ? ~add_sum : add_sum;
  wire [63:0] fix_carry_in = op_back_q ? ~add_carry : add_carry;
  wire [63:0] fix_row = op_set_q ? adj_q : (op_back_q ? 64'd2 : 64'd0);
  wire [63:0] fix_sum = fix_sum_in ^ fix_carry_in ^ fix_row;
  wire [63:0] fix_carry = carry_row(fix_sum_in[62:0], fix_carry_in[62:0], fix_row[62:0]);
  wire [32:0] off_low = {1'b0, fix_sum[31:0]} + {1'b0, fix_carry[31:0]};
  wire [31:0] off_high = acc_sum_q[63:32] + acc_carry_q[63:32] + {31'd0, off_carry_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q   <= SEQ_IDLE;
      seq_bit_q     <= 5'd0;
      op_set_q      <= 1'b0;
      op_back_q     <= 1'b0;
      op_carry_q    <= 1'b0;
      op_sec_q      <= 48'd0;
      op_ns_q       <= 30'd0;
      snap_sec_q    <= 48'd0;
      snap_ns_q     <= 32'd0;
      snap_sched_q  <= 64'd0;
      lag_q         <= 42'd0;
      addend_trim_q <= 32'd0;
      acc_sum_q     <= 64'd0;
      acc_carry_q   <= 64'd0;
      adj_q         <= 64'd0;
      adj_carry_q   <= 1'b0;
      off_carry_q   <= 1'b0;
      mul_word_q    <= 48'd0;
      mul_bits_q    <= 30'd0;
      sec_base_q    <= 48'd0;
      sec_carry_q   <= 1'b0;
      sec_less_q    <= 48'd0;
      sec_more_q    <= 48'd0;
      sec_more2_q   <= 48'd0;
      less_carry_q  <= 1'b0;
      more_carry_q  <= 1'b0;
      more2_carry_q <= 1'b0;
      ns_diff_q     <= 32'd0;
      off_sec_q     <= 48'd0;
      off_sec1_q    <= 48'd1;
      off_sec2_q    <= 48'd2;
      off_ns_q      <= 30'd0;
      off_sched_q   <= 64'd0;
      step_off_q    <= 64'd0;
    end else begin
      addend_trim_q <= 32'd0;
      step_off_q    <= 64'd0;
      off_sec_q     <= 48'd0;
      off_sec1_q    <= 48'd1;
      off_sec2_q    <= 48'd2;
      off_ns_q      <= 30'd0;

      case (seq_state_q)
        SEQ_IDLE: begin
          if (seq_start) begin
            seq_state_q  <= SEQ_NORM;
            op_set_q     <= cmd_set;
            op_back_q    <= set_back & ~cmd_set;
            op_carry_q   <= (set_ns >= NS_PER_SEC_30);
            op_sec_q     <= set_sec;
            op_ns_q      <= set_ns;
            snap_sec_q   <= sec_q;
            snap_ns_q    <= {2'b00, ns_q};
            snap_sched_q <= sched_q;
            lag_q        <= {1'b0, last_inc_q} - {10'd0, frac_q};
          end
        end

        // operand nanoseconds of 10^9 or more carry one second
        SEQ_NORM: begin
          if (op_carry_q) begin
            op_ns_q <= op_ns_q - NS_PER_SEC_30;
          end
          op_sec_q    <= op_sec_norm;
          snap_ns_q   <= snap_ns_q - lag_ns;
          acc_sum_q   <= 64'd0;
          acc_carry_q <= 64'd0;
          mul_word_q  <= NS_PER_SEC[29] ? op_sec_norm : 48'd0;
          mul_bits_q  <= {NS_PER_SEC[28:0], 1'b0};
          seq_bit_q   <= 5'd29;
          seq_state_q <= SEQ_MUL;
        end

        // Seconds x 10^9, one constant bit per cycle. The word to add is
        // chosen a cycle ahead, to keep the bit select off the product rows.
        SEQ_MUL: begin
          acc_sum_q <= mul_sum;
          acc_carry_q <= mul_carry;
          {adj_carry_q, adj_q[31:0]} <= adj_low;
          adj_q[63:32] <= adj_high;
          {sec_carry_q, sec_base_q[23:0]} <= sec_low;
          sec_base_q[47:24] <= sec_high;
          {less_carry_q, sec_less_q[23:0]} <= less_low;
          sec_less_q[47:24] <= less_high;
          {more_carry_q, sec_more_q[23:0]} <= more_low;
          sec_more_q[47:24] <= more_high;
          {more2_carry_q, sec_more2_q[23:0]} <= more2_low;
          sec_more2_q[47:24] <= more2_high;
          mul_word_q <= mul_bits_q[29] ? op_sec_q : 48'd0;
          mul_bits_q <= {mul_bits_q[28:0], 1'b0};
          if (seq_bit_q == 5'd0) begin
            seq_state_q <= SEQ_ADDNS;
          end else begin
            seq_bit_q <= seq_bit_q - 5'd1;
          end
        end

        SEQ_ADDNS: begin
          {off_carry_q, off_sched_q[31:0]} <= off_low;
          acc_sum_q[63:32] <= fix_sum[63:32];
          acc_carry_q[63:32] <= fix_carry[63:32];
          ns_diff_q <= {2'b00, op_ns_q} - snap_ns_q;
          if (op_set_q) begin
            addend_trim_q <= lag_q[31:0];
          end
          seq_state_q <= SEQ_FINAL;
        end

        // The seconds offset plus one and plus two are kept beside it for
        // the wrap candidates of the apply cycle. The offsets hold their
        // values in the apply cycle only and those of a plain count in every
        // other, so that the increment registers take them without a select
        // on the widely loaded state decode.
        SEQ_FINAL: begin
          off_sched_q[63:32] <= off_high;
          step_off_q <= {off_high, off_sched_q[31:0]};
          if (op_set_q) begin
            if (ns_diff_q[31]) begin
              off_sec_q  <= sec_less_q;
              off_sec1_q <= sec_base_q;
              off_sec2_q <= sec_more_q;
              off_ns_q   <= ns_diff_fixed[29:0];
            end else begin
              off_sec_q  <= sec_base_q;
              off_sec1_q <= sec_more_q;
              off_sec2_q <= sec_more2_q;
              off_ns_q   <= ns_diff_q[29:0];
            end
          end else if (op_back_q) begin
            if (op_ns_q == 30'd0) begin
              off_sec_q  <= sec_base_q;
              off_sec1_q <= sec_more_q;
              off_sec2_q <= sec_more2_q;
              off_ns_q   <= 30'd0;
            end else begin
              off_sec_q  <= sec_less_q;
              off_sec1_q <= sec_base_q;
              off_sec2_q <= sec_more_q;
              off_ns_q   <= NS_PER_SEC_30 - op_ns_q;
            end
          end else begin
            off_sec_q  <= sec_base_q;
            off_sec1_q <= sec_more_q;
            off_sec2_q <= sec_more2_q;
            off_ns_q   <= op_ns_q;
          end
          seq_state_q <= SEQ_APPLY;
        end

        default: begin
          seq_state_q <= SEQ_IDLE;
        end
      endcase
    end
  end

  assign step_busy = (seq_state_q != SEQ_IDLE) | inc_step_q;

  // ==========================================================================
  // Increment registers
  // ==========================================================================
  wire [31:0] inc_ns_base = {23'd0, addend_eff_q[40:32]} + {2'b00, off_ns_q};

  // The reset values are those of a zero addend, so that no wrap and no PPS
  // cause is seen in the first cycle after reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_frac_q  <= 32'd0;
      inc_ns0_q   <= 32'd0;
      inc_ns1_q   <= NS_LESS_ONE_SEC;
      inc_ns2_q   <= NS_LESS_TWO_SEC;
      lim1_q      <= LIM_ONE;
      lim1_up_q   <= LIM_ONE - 33'sd1;
      lim2_q      <= LIM_TWO;
      lim2_up_q   <= LIM_TWO - 33'sd1;
      inc_sec0_q  <= 48'd0;
      inc_sec1_q  <= 48'd1;
      inc_sec2_q  <= 48'd2;
      inc_sched_q <= 64'd0;
      inc_mono_q  <= 9'd0;
      inc_step_q  <= 1'b0;
      last_inc_q  <= 41'd0;
    end else begin
      inc_frac_q  <= addend_eff_q[31:0];
      inc_ns0_q   <= inc_ns_base;
      inc_ns1_q   <= inc_ns_base + NS_LESS_ONE_SEC;
      inc_ns2_q   <= inc_ns_base + NS_LESS_TWO_SEC;
      lim1_q      <= LIM_ONE - $signed({1'b0, inc_ns_base});
      lim1_up_q   <= LIM_ONE - 33'sd1 - $signed({1'b0, inc_ns_base});
      lim2_q      <= LIM_TWO - $signed({1'b0, inc_ns_base});
      lim2_up_q   <= LIM_TWO - 33'sd1 - $signed({1'b0, inc_ns_base});
      inc_sec0_q  <= off_sec_q;
      inc_sec1_q  <= off_sec1_q;
      inc_sec2_q  <= off_sec2_q;
      inc_sched_q <= {55'd0, addend_eff_q[40:32]} + step_off_q;
      inc_mono_q  <= addend_eff_q[40:32];
      inc_step_q  <= seq_apply;
      last_inc_q  <= {inc_mono_q, inc_frac_q};
    end
  end

  // ==========================================================================
  // Step event
  // ==========================================================================
  reg        step_q;
  reg [63:0] step_delta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q       <= 1'b0;
      step_delta_q <= 64'd0;
    end else begin
      step_q <= inc_step_q;
      if (inc_step_q) begin
        step_delta_q <= off_sched_q;
      end
    end
  end

  // ==========================================================================
  // Capture
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_sec   <= 48'd0;
      cap_ns    <= 30'd0;
      cap_sched <= 64'd0;
      cap_mono  <= 32'd0;
    end else if (cmd_capture) begin
      cap_sec   <= sec_q;
      cap_ns    <= ns_q;
      cap_sched <= sched_q;
      cap_mono  <= mono_q;
    end
  end

  // ==========================================================================
  // Bounded slew
  // ==========================================================================
  // The remaining offset is kept in units of 2^-32 ns and drained by at most
  // slew_rate per cycle through the addend fraction. Its sign is fixed for a
  // run, so it is held as a sign and a magnitude word that only shrinks: the
  // offset itself when positive, its complement when negative. The word is
  // cut into 16, 24 and 24 bits, and the borrow out of each part is taken
  // from the next part a cycle later, so no carry runs past 24 bits in a
  // cycle. Whether the word exceeds the rate is decided by equality tests
  // on the parts with their borrows and a 16-bit compare.
  reg        slew_neg_q;
  reg [15:0] slew_low_q;
  reg [23:0] slew_mid_q;
  reg [23:0] slew_high_q;
  reg        slew_low_borrow_q;
  reg        slew_mid_borrow_q;
  reg        slew_busy_q;
  reg        slew_done_q;

  wire [63:0] slew_load = {slew_ns, 32'd0} ^ {64{slew_ns[31]}};
  wire        rem_upper_zero = (slew_high_q == {23'd0, slew_mid_borrow_q}) &
                               (slew_mid_q == {23'd0, slew_low_borrow_q});
  wire        rem_low_over = slew_neg_q ? (slew_low_q >= slew_rate) : (slew_low_q > slew_rate);
  wire        rem_big = ~rem_upper_zero | rem_low_over;
  wire        rem_zero = ~slew_neg_q & rem_upper_zero & (slew_low_q == 16'd0);
  wire [16:0] low_less_rate = {1'b0, slew_low_q} - {1'b0, slew_rate};
  wire [16:0] rate_pos = {1'b0, slew_rate};
  wire [16:0] rate_neg = 17'd0 - rate_pos;
  wire [16:0] rem_last = {slew_neg_q, slew_low_q ^ {16{slew_neg_q}}};
  wire [16:0] adj_next = rem_big ? (slew_neg_q ? rate_neg : rate_pos) : rem_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_neg_q        <= 1'b0;
      slew_low_q        <= 16'd0;
      slew_mid_q        <= 24'd0;
      slew_high_q       <= 24'd0;
      slew_low_borrow_q <= 1'b0;
      slew_mid_borrow_q <= 1'b0;
      slew_adj_q        <= 17'sd0;
      slew_busy_q       <= 1'b0;
      slew_done_q       <= 1'b0;
    end else begin
      if (cmd_slew) begin
        slew_neg_q        <= slew_ns[31];
        slew_low_q        <= slew_load[15:0];
        slew_mid_q        <= slew_load[39:16];
        slew_high_q       <= slew_load[63:40];
        slew_low_borrow_q <= 1'b0;
        slew_mid_borrow_q <= 1'b0;
        slew_adj_q        <= 17'sd0;
      end else if (rem_big) begin
        slew_low_q        <= low_less_rate[15:0];
        slew_low_borrow_q <= low_less_rate[16];
        slew_mid_q        <= slew_mid_q - {23'd0, slew_low_borrow_q};
        slew_mid_borrow_q <= slew_low_borrow_q & (slew_mid_q == 24'd0);
        slew_high_q       <= slew_high_q - {23'd0, slew_mid_borrow_q};
        slew_adj_q        <= adj_next;
      end else begin
        slew_neg_q        <= 1'b0;
        slew_low_q        <= 16'd0;
        slew_mid_q        <= 24'd0;
        slew_high_q       <= 24'd0;
        slew_low_borrow_q <= 1'b0;
        slew_mid_borrow_q <= 1'b0;
        slew_adj_q        <= adj_next;
      end
      slew_busy_q <= cmd_slew ? (slew_ns != 32'd0) : ~rem_zero;
      slew_done_q <= slew_busy_q & rem_zero & ~cmd_slew;
    end
  end

  assign slew_busy     = slew_busy_q;
  assign slew_done_evt = slew_done_q;

  // ==========================================================================
  // Pulse per second
  // ==========================================================================
  reg        pps_q;
  reg        pps_evt_q;
  reg [23:0] pps_left_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_q      <= 1'b0;
      pps_evt_q  <= 1'b0;
      pps_left_q <= 24'd0;
    end else begin
      pps_evt_q <= rollover;
      if (!pps_enable) begin
        pps_q      <= 1'b0;
        pps_left_q <= 24'd0;
      end else if (rollover) begin
        pps_q      <= 1'b1;
        pps_left_q <= (pps_width == 24'd0) ? 24'd0 : pps_width - 24'd1;
      end else if (pps_left_q != 24'd0) begin
        pps_left_q <= pps_left_q - 24'd1;
      end else begin
        pps_q <= 1'b0;
      end
    end
  end

  assign pps_out         = pps_q;
  assign pps_evt         = pps_evt_q;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign time_sec        = sec_q;
  assign time_ns         = ns_q;
  assign time_frac       = frac_q;
  assign time_sched      = sched_q;
  assign time_mono       = mono_q;
  assign time_step       = step_q;
  assign time_step_delta = step_delta_q;
  assign addend_eff      = addend_eff_q;

endmodule
