// ============================================================================
// lq_watchdog.sv : ends a hung test as a failure
// ============================================================================
`timescale 1ns / 1fs

// +lq_watchdog=N overrides the cycle limit.
module lq_watchdog #(
    parameter longint CYCLES = 1000000
) (
    input logic clk
);
  longint limit;
  longint count;

  initial begin
    limit = CYCLES;
    count = 0;
    void'($value$plusargs("lq_watchdog=%d", limit));
  end

  always @(posedge clk) begin
    count <= count + 1;
    if (count == limit) begin
      lq_tb_pkg::lq_tb_log::error("lq_watchdog", $sformatf("no end after %0d cycles", limit));
      lq_tb_pkg::lq_tb_log::finish();
    end
  end
endmodule
