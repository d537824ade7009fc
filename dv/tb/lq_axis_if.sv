// ============================================================================
// lq_axis_if.sv : 64-bit AXI4-Stream with 64-bit tuser
// ============================================================================
`timescale 1ns / 1fs

// The host input uses tuser[15:0] and the host output all 64 bits.
interface lq_axis_if (
    input logic clk,
    input logic rst_n
);
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tvalid;
  logic        tready;
  logic        tlast;
  logic [63:0] tuser;
endinterface
