// ============================================================================
// lq_tsel_shaper.v : departure-event-driven credit shaper of one port
// ============================================================================

module lq_tsel_shaper (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 31:0] time_mono,
    input  wire [  7:0] enable,
    input  wire [255:0] rate_avg,
    input  wire [255:0] rate_peak,
    input  wire [255:0] burst,
    input  wire         dep_valid,
    input  wire [  2:0] dep_class,
    input  wire [ 11:0] dep_bytes,
    output wire [  7:0] ok
);

  `include "lq_defs.vh"

  // Levels and intervals are ns with 16 fractional bits
  localparam integer LVL_W = 48;
  localparam [LVL_W-1:0] LVL_MAX = {1'b0, {(LVL_W - 1) {1'b1}}};

  function automatic mono_before;
    input [31:0] a;
    input [31:0] b;
    begin
      mono_before = $signed(a - b) < 32'sd0;
    end
  endfunction

  // ==========================================================================
  // Per-class state
  // ==========================================================================
  reg [LVL_W-1:0] level_avg_q[0:7];
  reg [LVL_W-1:0] level_peak_q[0:7];
  reg [LVL_W-1:0] bucket_q[0:7];
  reg [31:0] last_q[0:7];
  reg [31:0] due_q[0:7];
  reg [7:0] expired_q;
  reg [7:0] busy_q;

  // ==========================================================================
  // Bucket size B = M x (Ta - Tp), one class per cycle
  // ==========================================================================
  reg [2:0] b_idx_q;
  reg [2:0] b_idx_d_q;
  reg [2:0] b_idx_p_q;
  reg b_valid_q;
  reg b_valid_p_q;
  reg [15:0] b_burst_q;
  reg [31:0] b_diff_q;
  reg [23:0] b_part_q[0:3];
  wire [31:0] ta_sel = rate_avg[b_idx_q*32+:32];
  wire [31:0] tp_sel = rate_peak[b_idx_q*32+:32];
  wire [31:0] burst_sel = burst[b_idx_q*32+:32];

  // ==========================================================================
  // Departure pipeline
  // ==========================================================================
  reg [6:0] stage_q;
  reg [2:0] d_class_q;
  reg [11:0] d_bytes_q;
  reg [31:0] d_now_q;
  reg [31:0] d_elapsed_q;
  reg d_fresh_q;
  reg [31:0] d_ta_q;
  reg [31:0] d_tp_q;
  reg [19:0] d_avg_part_q[0:3];
  reg [19:0] d_peak_part_q[0:3];
  reg [27:0] d_avg_lo_q;
  reg [27:0] d_avg_hi_q;
  reg [27:0] d_peak_lo_q;
  reg [27:0] d_peak_hi_q;
  reg [LVL_W-1:0] d_avg_q;
  reg [LVL_W-1:0] d_peak_q;
  reg [LVL_W-1:0] d_bucket_q;
  reg [LVL_W:0] d_over_q;
  reg [LVL_W-1:0] d_wait_q;
  reg [23:0] d_avg_low_q;
  reg [23:0] d_peak_low_q;
  reg [1:0] d_avg_carry_q;
  reg [1:0] d_peak_carry_q;
  reg d_over_borrow_q;
  reg d_avg_empty_q;
  reg d_peak_empty_q;

  // Drain: the elapsed time has no fraction, so the level's fraction stays
  // and a negative upper difference empties the bucket. The drained level
  // is registered as it is, and a flag empties it where the sums read it.
  wire [32:0] avg_drain = {1'b0, d_avg_q[47:16]} - {1'b0, d_elapsed_q};
  wire [32:0] peak_drain = {1'b0, d_peak_q[47:16]} - {1'b0, d_elapsed_q};
  wire [LVL_W-1:0] avg_level = d_avg_empty_q ? {LVL_W{1'b0}} : d_avg_q;
  wire [LVL_W-1:0] peak_level = d_peak_empty_q ? {LVL_W{1'b0}} : d_peak_q;

  // Level sums and the excess over the bucket take their lower and upper 24
  // bits in consecutive stages with a registered carry. The lower excess is
  // formed beside the upper sum for both outcomes of the saturation.
  // The charge L x T is the two 28-bit halves of the product, the upper one
  // 16 bits up, and joins the level as two rows.
  wire [25:0] avg_low = {2'b00, avg_level[23:0]} + {2'b00, d_avg_lo_q[23:0]} +
      {2'b00, d_avg_hi_q[7:0], 16'd0};
  wire [25:0] peak_low = {2'b00, peak_level[23:0]} + {2'b00, d_peak_lo_q[23:0]} +
      {2'b00, d_peak_hi_q[7:0], 16'd0};
  wire [24:0] avg_high = {1'b0, avg_level[47:24]} + {21'd0, d_avg_lo_q[27:24]} +
      {5'd0, d_avg_hi_q[27:8]} + {23'd0, d_avg_carry_q};
  wire [24:0] peak_high = {1'b0, peak_level[47:24]} + {21'd0, d_peak_lo_q[27:24]} +
      {5'd0, d_peak_hi_q[27:8]} + {23'd0, d_peak_carry_q};
  wire avg_full = avg_high[24] | avg_high[23];
  wire peak_full = peak_high[24] | peak_high[23];
  wire [24:0] over_low = {1'b0, d_avg_low_q} - {1'b0, d_bucket_q[23:0]};
  wire [24:0] over_high = {1'b0, d_avg_q[47:24]} - {1'b0, d_bucket_q[47:24]} -
      {24'd0, d_over_borrow_q};

  // background expiry sweep
  reg [2:0] sweep_q;
  wire [31:0] idle_for = time_mono - last_q[sweep_q];
  wire idle_long = (idle_for >= 32'h4000_0000);

  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < 8; k = k + 1) begin
        level_avg_q[k]  <= {LVL_W{1'b0}};
        level_peak_q[k] <= {LVL_W{1'b0}};
        bucket_q[k]     <= {LVL_W{1'b0}};
        last_q[k]       <= 32'd0;
        due_q[k]        <= 32'd0;
      end
      expired_q   <= 8'hFF;
      busy_q      <= 8'h00;
      b_idx_q     <= 3'd0;
      b_idx_d_q   <= 3'd0;
      b_idx_p_q   <= 3'd0;
      b_valid_q   <= 1'b0;
      b_valid_p_q <= 1'b0;
      b_burst_q   <= 16'd0;
      b_diff_q    <= 32'd0;
      for (k = 0; k < 4; k = k + 1) begin
        b_part_q[k] <= 24'd0;
      end
      stage_q     <= 7'd0;
      d_class_q   <= 3'd0;
      d_bytes_q   <= 12'd0;
      d_now_q     <= 32'd0;
      d_elapsed_q <= 32'd0;
      d_fresh_q   <= 1'b0;
      d_ta_q      <= 32'd0;
      d_tp_q      <= 32'd0;
      for (k = 0; k < 4; k = k + 1) begin
        d_avg_part_q[k]  <= 20'd0;
        d_peak_part_q[k] <= 20'd0;
      end
      d_avg_lo_q      <= 28'd0;
      d_avg_hi_q      <= 28'd0;
      d_peak_lo_q     <= 28'd0;
      d_peak_hi_q     <= 28'd0;
      d_avg_q         <= {LVL_W{1'b0}};
      d_peak_q        <= {LVL_W{1'b0}};
      d_bucket_q      <= {LVL_W{1'b0}};
      d_over_q        <= {(LVL_W + 1) {1'b0}};
      d_wait_q        <= {LVL_W{1'b0}};
      d_avg_low_q     <= 24'd0;
      d_peak_low_q    <= 24'd0;
      d_avg_carry_q   <= 2'd0;
      d_peak_carry_q  <= 2'd0;
      d_over_borrow_q <= 1'b0;
      d_avg_empty_q   <= 1'b0;
      d_peak_empty_q  <= 1'b0;
      sweep_q         <= 3'd0;
    end else begin
      // ----------------------------------------------------------------------
      // Bucket size
      // ----------------------------------------------------------------------
      // A peak interval at or above the average one leaves no burst. The
      // 16 x 32 product is taken as four 16 x 8 parts in one cycle and
      // summed in the next.
      b_idx_q     <= b_idx_q + 3'd1;
      b_idx_d_q   <= b_idx_q;
      b_idx_p_q   <= b_idx_d_q;
      b_valid_q   <= 1'b1;
      b_valid_p_q <= b_valid_q;
      b_burst_q   <= (burst_sel[31:16] != 16'd0) ? 16'hFFFF : burst_sel[15:0];
      b_diff_q    <= (ta_sel > tp_sel) ? ta_sel - tp_sel : 32'd0;
      for (k = 0; k < 4; k = k + 1) begin
        b_part_q[k] <= b_burst_q * b_diff_q[k*8+:8];
      end
      if (b_valid_p_q) begin
        bucket_q[b_idx_p_q] <= {24'd0, b_part_q[0]} + {16'd0, b_part_q[1], 8'd0} +
            {8'd0, b_part_q[2], 16'd0} + {b_part_q[3], 24'd0};
      end

      // ----------------------------------------------------------------------
      // Departure: drain by the elapsed time, add L x T, find the next due
      // ----------------------------------------------------------------------
      // One departure at a time: selection settles for seven cycles after
      // each dequeue, so two departures are at least nine cycles apart.
      stage_q <= {stage_q[5:0], 1'b0};
      if (dep_valid && enable[dep_class]) begin
        stage_q[0]        <= 1'b1;
        d_class_q         <= dep_class;
        d_bytes_q         <= dep_bytes;
        d_now_q           <= time_mono;
        d_ta_q            <= rate_avg[dep_class*32+:32];
        d_tp_q            <= rate_peak[dep_class*32+:32];
        busy_q[dep_class] <= 1'b1;
      end

      // length products in 8-bit quarters, summed into halves a stage later
      if (stage_q[0]) begin
        d_elapsed_q <= d_now_q - last_q[d_class_q];
        d_fresh_q   <= expired_q[d_class_q];
        d_avg_q     <= level_avg_q[d_class_q];
        d_peak_q    <= level_peak_q[d_class_q];
        for (k = 0; k < 4; k = k + 1) begin
          d_avg_part_q[k]  <= d_bytes_q * d_ta_q[k*8+:8];
          d_peak_part_q[k] <= d_bytes_q * d_tp_q[k*8+:8];
        end
      end
      if (stage_q[1]) begin
        d_avg_lo_q <= {8'd0, d_avg_part_q[0]} + {d_avg_part_q[1], 8'd0};
        d_avg_hi_q <= {8'd0, d_avg_part_q[2]} + {d_avg_part_q[3], 8'd0};
        d_peak_lo_q <= {8'd0, d_peak_part_q[0]} + {d_peak_part_q[1], 8'd0};
        d_peak_hi_q <= {8'd0, d_peak_part_q[2]} + {d_peak_part_q[3], 8'd0};
        d_avg_q <= {avg_drain[31:0], d_avg_q[15:0]};
        d_peak_q <= {peak_drain[31:0], d_peak_q[15:0]};
        d_avg_empty_q <= d_fresh_q || avg_drain[32];
        d_peak_empty_q <= d_fresh_q || peak_drain[32];
        d_bucket_q <= bucket_q[d_class_q];
      end
      if (stage_q[2]) begin
        {d_avg_carry_q, d_avg_low_q}   <= avg_low;
        {d_peak_carry_q, d_peak_low_q} <= peak_low;
      end

      // A level over 2^47 - 1 saturates, and its lower excess is then the
      // complement of the bucket's lower half, with no borrow
      if (stage_q[3]) begin
        d_avg_q <= avg_full ? LVL_MAX : {avg_high[23:0], d_avg_low_q};
        d_peak_q <= peak_full ? LVL_MAX : {peak_high[23:0], d_peak_low_q};
        d_over_q[23:0] <= avg_full ? ~d_bucket_q[23:0] : over_low[23:0];
        d_over_borrow_q <= !avg_full && over_low[24];
      end
      if (stage_q[4]) begin
        d_over_q[LVL_W:24] <= over_high;
      end
      if (stage_q[5]) begin
        // wait = max(0, X_avg - B, X_peak), the peak bucket having no slack
        if (!d_over_q[LVL_W] && d_over_q[LVL_W-1:0] > d_peak_q) begin
          d_wait_q <= d_over_q[LVL_W-1:0];
        end else begin
          d_wait_q <= d_peak_q;
        end
      end
      if (stage_q[6]) begin
        level_avg_q[d_class_q]  <= d_avg_q;
        level_peak_q[d_class_q] <= d_peak_q;
        last_q[d_class_q]       <= d_now_q;
        // the wait rounded up to whole ns, as a carry in
        due_q[d_class_q]        <= d_now_q + d_wait_q[47:16] + {31'd0, (d_wait_q[15:0] != 16'd0)};
        expired_q[d_class_q]    <= 1'b0;
        busy_q[d_class_q]       <= 1'b0;
      end

      // ----------------------------------------------------------------------
      // Expiry sweep
      // ----------------------------------------------------------------------
      // Marked after a quarter of the 32-bit range, so every queue is
      // visited long before its differences reach half the range, where the
      // modular comparison would turn
      sweep_q <= sweep_q + 3'd1;
      if (!busy_q[sweep_q] && idle_long && !(stage_q[6] && d_class_q == sweep_q)) begin
        expired_q[sweep_q] <= 1'b1;
      end
    end
  end

  genvar c;
  generate
    for (c = 0; c < 8; c = c + 1) begin : g_ok
      assign ok[c] = !enable[c] || (!busy_q[c] && (expired_q[c] || !mono_before(
          time_mono, due_q[c]
      )));
    end
  endgenerate

endmodule
