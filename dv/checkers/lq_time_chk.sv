// ============================================================================
// lq_time_chk.sv : time base port rules and invariants
// ============================================================================

module lq_time_chk (
    input wire          clk,
    input wire          rst_n,
    input wire [  47:0] time_sec,
    input wire [  29:0] time_ns,
    input wire [  63:0] time_sched,
    input wire [  31:0] time_mono,
    input wire          time_step,
    input wire [   9:0] rx_sfd,
    input wire [   9:0] rx_stamp_valid,
    input wire [1099:0] rx_stamp,
    input wire [   9:0] tx_sfd,
    input wire [   9:0] tx_stamp_valid,
    input wire [1099:0] tx_stamp,
    input wire          rb_req,
    input wire          rb_ack
);

  localparam longint NS_PER_SEC = 64'd1000000000;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Register bus
  a_rb_ack_next :
  assert property (rb_req |=> rb_ack);
  a_rb_ack_req :
  assert property (rb_ack |-> $past(rb_req));

  // Time bus
  a_ns_range :
  assert property (time_ns < NS_PER_SEC);
  a_sched_is_ptp :
  assert property (time_sched == 64'(time_sec * NS_PER_SEC + 64'(time_ns)));
  a_step_pulse :
  assert property (time_step |=> !time_step);
  a_sched_with_mono :
  assert property (!time_step |-> 32'(time_sched - $past(
      time_sched
  )) == time_mono - $past(
      time_mono
  ));

  // Stamps two cycles after each SFD
  genvar p;
  generate
    for (p = 0; p < 10; p = p + 1) begin : g_port
      a_rx_after_sfd :
      assert property (rx_sfd[p] |-> ##2 rx_stamp_valid[p]);
      a_rx_only_after_sfd :
      assert property (rx_stamp_valid[p] |-> $past(rx_sfd[p], 2));
      a_tx_after_sfd :
      assert property (tx_sfd[p] |-> ##2 tx_stamp_valid[p]);
      a_tx_only_after_sfd :
      assert property (tx_stamp_valid[p] |-> $past(tx_sfd[p], 2));
      a_rx_ns_range :
      assert property (rx_stamp_valid[p] |-> rx_stamp[p*110+32+:30] < NS_PER_SEC);
      a_tx_ns_range :
      assert property (tx_stamp_valid[p] |-> tx_stamp[p*110+32+:30] < NS_PER_SEC);
    end
  endgenerate

endmodule

module lq_time_fifo_chk #(
    parameter integer DEPTH = 8,
    parameter integer CNT_W = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire [CNT_W-1:0] count,
    input wire             clear,
    input wire             push,
    input wire             pop,
    input wire             pushed,
    input wire             full,
    input wire             head_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_count_bound :
  assert property (count <= DEPTH);
  a_head_valid :
  assert property (head_valid == (count != 0));
  a_full_drop :
  assert property (full && push && !pop && !clear |=> count == DEPTH);
  a_pop_empty :
  assert property (!head_valid && pop && !push && !clear |=> count == 0);
  a_clear :
  assert property (clear |=> count == 0);
  a_pushed :
  assert property (pushed == (push && !clear && (!full || pop)));

endmodule

module lq_time_tsf_chk (
    input wire clk,
    input wire rst_n,
    input wire tx_up,
    input wire pend_valid,
    input wire stamp_valid,
    input wire pair
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Pairs leave at once, and a port whose transmit side is down holds none
  a_pair_at_once :
  assert property (tx_up && pend_valid && stamp_valid |-> pair);
  a_down_empty :
  assert property (!tx_up |=> !pend_valid && !stamp_valid);

endmodule

bind lq_time_tsf lq_time_tsf_chk u_lq_time_tsf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tx_up      (tx_up),
    .pend_valid (pend_valid),
    .stamp_valid(stamp_valid),
    .pair       (pair)
);

bind lq_time lq_time_chk u_lq_time_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .time_sec      (time_sec),
    .time_ns       (time_ns),
    .time_sched    (time_sched),
    .time_mono     (time_mono),
    .time_step     (time_step),
    .rx_sfd        (rx_sfd),
    .rx_stamp_valid(rx_stamp_valid),
    .rx_stamp      (rx_stamp),
    .tx_sfd        (tx_sfd),
    .tx_stamp_valid(tx_stamp_valid),
    .tx_stamp      (tx_stamp),
    .rb_req        (rb_req),
    .rb_ack        (rb_ack)
);

bind lq_time_fifo lq_time_fifo_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_lq_time_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .count     (count),
    .clear     (clear),
    .push      (push),
    .pop       (pop),
    .pushed    (pushed),
    .full      (full),
    .head_valid(head_valid)
);
