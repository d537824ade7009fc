// ============================================================================
// lq_common_ram_1r1w_chk.sv : assertions on the one-read one-write RAM
// ============================================================================

module lq_common_ram_1r1w_chk #(
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              ren,
    input logic [ADDR_W-1:0] raddr,
    input logic              wen,
    input logic [ADDR_W-1:0] waddr
);

  a_enables_known :
  assert property (@(posedge clk) !$isunknown({ren, wen}))
  else $error("ram: unknown read or write enable");

  a_read_address_known :
  assert property (@(posedge clk) ren |-> !$isunknown(raddr))
  else $error("ram: unknown read address");

  a_write_address_known :
  assert property (@(posedge clk) wen |-> !$isunknown(waddr))
  else $error("ram: unknown write address");

  a_read_in_range :
  assert property (@(posedge clk) ren |-> raddr < DEPTH)
  else $error("ram: read address %0d past depth %0d", raddr, DEPTH);

  a_write_in_range :
  assert property (@(posedge clk) wen |-> waddr < DEPTH)
  else $error("ram: write address %0d past depth %0d", waddr, DEPTH);

endmodule

bind lq_ram_1r1w lq_common_ram_1r1w_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_lq_common_ram_1r1w_chk (.*);
