// ============================================================================
// lq_common_ram_1p_chk.sv : assertions on the single-port RAM
// ============================================================================

module lq_common_ram_1p_chk #(
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  a_enable_known :
  assert property (@(posedge clk) !$isunknown(en))
  else $error("ram: unknown enable");

  a_control_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("ram: unknown write enable or address");

  a_address_in_range :
  assert property (@(posedge clk) en |-> addr < DEPTH)
  else $error("ram: address %0d past depth %0d", addr, DEPTH);

endmodule

bind lq_ram_1p lq_common_ram_1p_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_lq_common_ram_1p_chk (.*);
