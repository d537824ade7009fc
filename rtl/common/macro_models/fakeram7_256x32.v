// ============================================================================
// fakeram7_256x32.v : simulation model of the 256x32 macro
// ============================================================================

// Read-first on a write. The output goes unknown after a cycle without
// ce_in, so that a user who relies on it holding fails in simulation.

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  reg [31:0] storage[0:255];

  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= storage[addr_in];
      if (we_in) begin
        storage[addr_in] <= wd_in;
      end
    end else begin
      rd_out <= {32{1'bx}};
    end
  end

endmodule
