// ============================================================================
// lq_gmii_if.sv : one direction of a GMII port
// ============================================================================
`timescale 1ns / 1fs

interface lq_gmii_if (
    input logic clk,
    input logic rst_n
);
  logic [7:0] data;
  logic       valid;
  logic       error;
endinterface
