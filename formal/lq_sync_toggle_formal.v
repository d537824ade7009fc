// ============================================================================
// lq_sync_toggle_formal.v : proof harness of the pulse crossing
// ============================================================================

module lq_sync_toggle_formal (
    input wire src_clk,
    input wire src_rst_n,
    input wire src_pulse,
    input wire dst_clk,
    input wire dst_rst_n
);

  localparam integer HOLD_CYCLES = 16;
  localparam integer RATIO = 3;
  localparam integer AGE_LIMIT = 5;
  localparam integer CREDIT_W = 3;

  wire src_ready;
  wire dst_pulse;

  lq_sync_toggle #(
      .HOLD_CYCLES(HOLD_CYCLES)
  ) dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_pulse(src_pulse),
      .src_ready(src_ready),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_pulse(dst_pulse)
  );

  wire src_rise;
  wire dst_rise;

  lq_formal_clocks #(
      .RATIO(RATIO)
  ) clocks (
      .a_clk (src_clk),
      .b_clk (dst_clk),
      .a_rise(src_rise),
      .b_rise(dst_rise)
  );

  // Driven by the proof script from the flattened guards
  wire src_clear;
  wire dst_clear;

  // Both sides start in reset
  reg  started_q;
  initial started_q = 1'b0;
  always @($global_clock) started_q <= 1'b1;
  always @(*) begin
    if (!started_q) begin
      assume (!src_rst_n);
      assume (!dst_rst_n);
    end
  end

  // Edge events
  // A flop that sees a rising edge in this step takes the value its input
  // had in the step before, so the events use the previous step's inputs.
  reg send_prev_q;
  reg deliver_prev_q;
  initial begin
    send_prev_q    = 1'b0;
    deliver_prev_q = 1'b0;
  end
  always @($global_clock) begin
    send_prev_q    <= src_pulse && src_ready;
    deliver_prev_q <= dst_pulse;
  end

  wire       send = src_rise && send_prev_q && src_rst_n;
  wire       deliver = dst_rise && deliver_prev_q;
  wire       disturbed = !src_rst_n || !dst_rst_n || src_clear;

  // Source spacing of two destination cycles plus one source cycle
  reg  [1:0] dst_edges_q;
  reg        spaced_q;
  initial begin
    dst_edges_q = 2'd2;
    spaced_q    = 1'b1;
  end
  always @($global_clock) begin
    if (send) begin
      dst_edges_q <= 2'd0;
      spaced_q    <= 1'b0;
    end else begin
      if (dst_rise && dst_edges_q != 2'd2) begin
        dst_edges_q <= dst_edges_q + 2'd1;
      end
      if (src_rise && dst_edges_q == 2'd2) begin
        spaced_q <= 1'b1;
      end
    end
  end
  always @(*) begin
    if (send) begin
      assume (spaced_q);
    end
  end

  // Credits
  // A pulse sent before a disturbance may arrive or be lost, and none may
  // arrive once the destination has been cleared.
  reg [CREDIT_W-1:0] pending_q;
  reg [CREDIT_W-1:0] maybe_q;
  reg [CREDIT_W-1:0] age_q;
  initial begin
    pending_q = {CREDIT_W{1'b0}};
    maybe_q   = {CREDIT_W{1'b0}};
    age_q     = {CREDIT_W{1'b0}};
  end

  wire [CREDIT_W-1:0] pending_used = (deliver && maybe_q == 0) ? pending_q - 1'b1 : pending_q;
  wire [CREDIT_W-1:0] maybe_used = (deliver && maybe_q != 0) ? maybe_q - 1'b1 : maybe_q;
  wire [CREDIT_W-1:0] pending_sent = pending_used + send;

  always @($global_clock) begin
    if (disturbed) begin
      pending_q <= {CREDIT_W{1'b0}};
      maybe_q   <= dst_clear ? {CREDIT_W{1'b0}} : maybe_used + pending_sent;
    end else begin
      pending_q <= pending_sent;
      maybe_q   <= dst_clear ? {CREDIT_W{1'b0}} : maybe_used;
    end
    if (disturbed || dst_clear || deliver || pending_q == 0) begin
      age_q <= {CREDIT_W{1'b0}};
    end else if (dst_rise) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Properties
  always @(*) begin
    if (deliver) begin
      assert (pending_q != 0 || maybe_q != 0);
    end
    assert (pending_q <= 2);
    assert (maybe_q <= 2);
    assert (age_q <= AGE_LIMIT);
  end

  // Reachability
  reg [1:0] delivered_q;
  initial delivered_q = 2'd0;
  always @($global_clock) begin
    if (deliver && !disturbed && delivered_q != 2'd3) begin
      delivered_q <= delivered_q + 2'd1;
    end
  end
  always @(*) begin
    cover (delivered_q == 2'd2);
    cover (age_q == AGE_LIMIT);
    cover (deliver && maybe_q != 0);
    cover (pending_q == 2);
  end

endmodule
