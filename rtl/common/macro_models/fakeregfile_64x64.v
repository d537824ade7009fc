// ============================================================================
// fakeregfile_64x64.v : simulation model of the 64x64 register file
// ============================================================================

// Enables and mask bits are taken as active high. A read of the word written
// in the same cycle, and the output after a cycle without ren_in, are
// unknown, so that a user who relies on either fails in simulation.

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [ 5:0] raddr_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] storage[0:63];

  always @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= storage[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
