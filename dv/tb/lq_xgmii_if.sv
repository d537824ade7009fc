// ============================================================================
// lq_xgmii_if.sv : one direction of a 64-bit XGMII port
// ============================================================================
`timescale 1ns / 1fs

interface lq_xgmii_if (
    input logic clk,
    input logic rst_n
);
  logic [63:0] data;
  logic [ 7:0] ctrl;
endinterface
