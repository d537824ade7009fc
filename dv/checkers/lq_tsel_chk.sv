// ============================================================================
// lq_tsel_chk.sv : dequeue, lock and hand-off assertions of a port
// ============================================================================

module lq_tsel_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         time_step,
    input logic         tx_up,
    input logic [  7:0] lock,
    input logic         deq_valid,
    input logic [  2:0] deq_class,
    input logic [ 10:0] deq_desc,
    input logic         deq_ack,
    input logic         deq_nak,
    input logic         sel_valid,
    input logic         sel_ready,
    input logic [141:0] sel_rec,
    input logic [ 63:0] sel_start,
    input logic         sel_hold,
    input logic [  3:0] fifo_cnt
);

  localparam int DESC_LSB = 129;

  // dequeue answers, as lq_oq promises them
  a_answer_next :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |=> (deq_ack ^ deq_nak));
  a_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) (deq_ack || deq_nak) |-> $past(deq_valid));

  // lock from choice to answer, on the named queue only
  a_lock_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lock));
  a_lock_at_request :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> lock[deq_class]);
  a_lock_at_answer :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |=> lock[$past(deq_class)]);
  a_lock_released :
  assert property (@(posedge clk) disable iff (!rst_n) (deq_ack || deq_nak) |=> lock == 8'd0);

  // one selection in flight, none while the transmit side is down
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> !sel_valid);
  a_tx_up :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> $past(tx_up));

  // the hand-off carries the acknowledged descriptor and holds still
  a_handoff_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sel_valid) |-> deq_ack);
  a_handoff_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_ack |-> sel_valid && sel_rec[DESC_LSB+:11] == $past(
      deq_desc
  ));
  a_handoff_stable :
  assert property (@(posedge clk) disable iff (!rst_n || time_step)
      sel_valid && !sel_ready |=> sel_valid && $stable(
      sel_rec
  ) && $stable(
      sel_start
  ) && $stable(
      sel_hold
  ));

  a_plan_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_cnt <= 4'd8);

endmodule

bind lq_tsel_port lq_tsel_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .time_step(time_step),
    .tx_up    (tx_up),
    .lock     (lock),
    .deq_valid(deq_valid),
    .deq_class(deq_class),
    .deq_desc (deq_desc),
    .deq_ack  (deq_ack),
    .deq_nak  (deq_nak),
    .sel_valid(sel_valid),
    .sel_ready(sel_ready),
    .sel_rec  (sel_rec),
    .sel_start(sel_start),
    .sel_hold (sel_hold),
    .fifo_cnt (fifo_cnt_q)
);
