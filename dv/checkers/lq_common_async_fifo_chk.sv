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
    input logic             rd_draining,
    input logic [PTR_W-1:0] rd_limit_q,
    input logic [PTR_W-1:0] rd_ptr_gray_q,
    input logic [PTR_W-1:0] wr_ptr_gray_rsync,
    input logic [WIDTH-1:0] rd_data,
    input logic [WIDTH-1:0] wr_data
);

  localparam int WAIT_LIMIT = 4;

  function automatic logic [PTR_W-1:0] to_binary(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] value;
    value[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) value[i] = value[i+1] ^ gray[i];
    return value;
  endfunction

  logic [PTR_W-1:0] wr_level;
  logic [PTR_W-1:0] rd_level;
  assign wr_level = to_binary(wr_ptr_gray_q) - to_binary(rd_ptr_gray_wsync);
  // a drain reads up to the write pointer frozen at the write side's reset
  assign rd_level = to_binary(rd_draining ? rd_limit_q : wr_ptr_gray_rsync) -
                    to_binary(rd_ptr_gray_q);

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

  // Word order
  // A write-side clear or reset makes every word written so far old. Old
  // words may still be read in order until the read side is cleared, and
  // are dropped then.
  logic [WIDTH-1:0] words[$];
  int               old_count;
  int               read_wait;
  logic [WIDTH-1:0] front;
  bit               front_valid;

  initial begin
    old_count   = 0;
    read_wait   = 0;
    front_valid = 1'b0;
    front       = '0;
  end

  function automatic void show_front();
    front_valid = words.size() > 0;
    front       = front_valid ? words[0] : '0;
  endfunction

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (wr_rst_n && wr_en && !wr_full) words.push_back(wr_data);
    if (!wr_rst_n || wr_clear) old_count = words.size();
    show_front();
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n || rd_clear) begin
      repeat (old_count) void'(words.pop_front());
      old_count = 0;
    end else if (rd_valid && rd_ready && words.size() > 0) begin
      void'(words.pop_front());
      if (old_count > 0) old_count--;
    end
    if (!rd_rst_n || rd_clear || !wr_rst_n || wr_clear || rd_valid || words.size() == 0) read_wait = 0;
    else read_wait++;
    show_front();
  end

  a_read_order :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_valid && rd_ready && !rd_clear |-> front_valid && rd_data === front)
  else $error("async fifo: read 0x%0h, expected 0x%0h (%0d words held)", rd_data, front, words.size());

  a_word_delivered :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) read_wait <= WAIT_LIMIT)
  else $error("async fifo: word not offered within %0d read cycles", WAIT_LIMIT);

  a_valid_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_valid && !rd_ready |=> rd_clear || (rd_valid && $stable(rd_data)))
  else $error("async fifo: rd_valid or rd_data changed before rd_ready");

endmodule

bind lq_async_fifo lq_common_async_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_lq_common_async_fifo_chk (.*);
