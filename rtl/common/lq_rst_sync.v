// ============================================================================
// lq_rst_sync.v : reset synchronizer, asynchronous assert
// ============================================================================

module lq_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg [STAGES-1:0] stage_q;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stage_q <= {STAGES{1'b0}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  // The input also clears the output directly, so the reset is asserted
  // from the start even when the stages power up released.
  assign rst_out_n = stage_q[STAGES-1] & rst_in_n;

endmodule
