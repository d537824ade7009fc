// ============================================================================
// lq_sync_bit.v : multi-flop level synchronizer
// ============================================================================

module lq_sync_bit #(
    parameter integer       STAGES      = 2,
    parameter         [0:0] RESET_VALUE = 1'b0
) (
    input  wire clk,
    input  wire rst_n,
    input  wire d,
    output wire q
);

  reg [STAGES-1:0] stage_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d};
    end
  end

  assign q = stage_q[STAGES-1];

endmodule
