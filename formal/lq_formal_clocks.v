// ============================================================================
// lq_formal_clocks.v : two free clocks with a bounded frequency ratio
// ============================================================================

module lq_formal_clocks #(
    parameter integer RATIO = 3
) (
    input  wire a_clk,
    input  wire b_clk,
    output wire a_rise,
    output wire b_rise
);

  localparam integer COUNT_W = 3;

  reg               a_last_q;
  reg               b_last_q;
  reg [COUNT_W-1:0] a_since_b_q;
  reg [COUNT_W-1:0] b_since_a_q;

  initial begin
    a_last_q    = 1'b1;
    b_last_q    = 1'b1;
    a_since_b_q = {COUNT_W{1'b0}};
    b_since_a_q = {COUNT_W{1'b0}};
  end

  assign a_rise = a_clk && !a_last_q;
  assign b_rise = b_clk && !b_last_q;

  // Edge counts
  // Each count holds the edges of one clock since the last edge of the
  // other, so RATIO bounds the ratio of the two frequencies.
  always @($global_clock) begin
    a_last_q <= a_clk;
    b_last_q <= b_clk;
    if (b_rise) begin
      a_since_b_q <= {COUNT_W{1'b0}};
    end else if (a_rise) begin
      a_since_b_q <= a_since_b_q + 1'b1;
    end
    if (a_rise) begin
      b_since_a_q <= {COUNT_W{1'b0}};
    end else if (b_rise) begin
      b_since_a_q <= b_since_a_q + 1'b1;
    end
  end

  always @(*) begin
    assume (a_since_b_q <= RATIO);
    assume (b_since_a_q <= RATIO);
  end

endmodule
