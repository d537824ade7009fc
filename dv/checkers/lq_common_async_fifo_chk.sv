// ============================================================================
// lq_common_async_fifo_chk.sv : assertions on the dual-clock FIFO
// ============================================================================

module lq_common_async_fifo_chk #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 8,
    localparam int PTR_W = $clog2(DEPTH) + 1
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_en,
    input logic             wr_full,
    input logic             wr_clear,
    input logic [PTR_W-1:0] wr_ptr_gray_q,
    input logic [PTR_W-1:0] rd_ptr_gray_wsync,

    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic             rd_clear,
    input logic [PTR_W-1:0] rd_ptr_gray_q,
    input logic [PTR_W-1:0] wr_ptr_gray_rsync,
    input logic [WIDTH-1:0] rd_data
);

  function automatic logic [PTR_W-1:0] to_binary(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] value;
    value[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) value[i] = value[i+1] ^ gray[i];
    return value;
  endfunction

  logic [PTR_W-1:0] wr_level;
  logic [PTR_W-1:0] rd_level;
  assign wr_level = to_binary(wr_ptr_gray_q) - to_binary(rd_ptr_gray_wsync);
  assign rd_level = to_binary(wr_ptr_gray_rsync) - to_binary(rd_ptr_gray_q);

  // Write side
  a_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_en |-> !wr_full)
  else $error("async fifo: write while full");

  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !wr_clear |-> wr_level <= DEPTH)
  else $error("async fifo: write level %0d over depth", wr_level);

  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      !wr_clear && $past(!wr_clear) |-> $countones(wr_ptr_gray_q ^ $past(wr_ptr_gray_q)) <= 1)
  else $error("async fifo: write pointer moved by more than one gray bit");

  // Read side
  a_no_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_valid && rd_ready |-> !rd_clear && rd_level != 0)
  else $error("async fifo: read while empty");

  a_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !rd_clear |-> rd_level <= DEPTH)
  else $error("async fifo: read level %0d over depth", rd_level);

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      !rd_clear && $past(!rd_clear) |-> $countones(rd_ptr_gray_q ^ $past(rd_ptr_gray_q)) <= 1)
  else $error("async fifo: read pointer moved by more than one gray bit");

  a_valid_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_valid && !rd_ready |=> rd_clear || (rd_valid && $stable(rd_data)))
  else $error("async fifo: rd_valid or rd_data changed before rd_ready");

endmodule

bind lq_async_fifo lq_common_async_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_lq_common_async_fifo_chk (.*);
