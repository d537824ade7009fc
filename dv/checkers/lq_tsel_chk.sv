// ============================================================================
// lq_tsel_chk.sv : dequeue, lock and hand-off assertions of a port
// ============================================================================

module lq_tsel_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         tx_up,
    input logic [  7:0] lock,
    input logic         deq_valid,
    input logic [  2:0] deq_class,
    input logic [ 10:0] deq_desc,
    input logic         deq_ack,
    input logic         deq_nak,
    input logic         sel_valid,
    input logic         sel_ready,
    input logic [142:0] sel_rec,
    input logic [ 63:0] sel_start,
    input logic         sel_hold,
    input logic [  3:0] fifo_cnt,
    input logic [ 63:0] time_sched,
    input logic [  7:0] win_valid,
    input logic [511:0] win_open,
    input logic [511:0] win_close,
    input logic [  7:0] win_next_valid,
    input logic [511:0] win_next_open,
    input logic [511:0] win_next_close,
    input logic [  9:0] slot_ept_min,
    input logic [  9:0] slot_ept_max,
    input logic [  1:0] t_state,
    input logic [  2:0] ch_class,
    input logic [ 31:0] ch_start_rel,
    input logic [ 31:0] ch_fit_rel,
    input logic [ 15:0] ch_occ,
    input logic [ 15:0] ch_late,
    input logic         ch_hold,
    input logic [ 63:0] ch_now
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
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid && !sel_ready |=> sel_valid && $stable(
      sel_rec
  ) && $stable(
      sel_start
  ) && $stable(
      sel_hold
  ));

  a_plan_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_cnt <= 4'd8);

  // departures far enough apart for the shaper's seven stages
  a_departure_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) deq_ack |=> !deq_ack [* 7]);

  // ==========================================================================
  // Gate rule at the choice
  // ==========================================================================
  // In the cycle after a choice, the chosen frame is checked against its
  // class's windows as the queue sampled them, four cycles earlier. Every
  // start from the earliest presentation to the fit start plus the write
  // wait lies in one window and ends by its close. A held frame starts at
  // its fit start, and its window opens after the latest presentation plus
  // the write wait.
  localparam logic [1:0] T_DEQ = 2'd1;

  function automatic logic at_or_before(logic [63:0] a, logic [63:0] b);
    return $signed(b - a) >= 0;
  endfunction

  function automatic logic fits(logic valid, logic [63:0] open, logic [63:0] close,
                                logic [63:0] earliest, logic [63:0] end_time,
                                logic [63:0] ready_by, logic hold);
    return valid && at_or_before(open, earliest) && at_or_before(end_time, close) &&
           (!hold || !at_or_before(open, ready_by));
  endfunction

  // inputs of four cycles back
  logic [63:0] now_d[4];
  logic [7:0] valid_d[4];
  logic [511:0] open_d[4];
  logic [511:0] close_d[4];
  logic [7:0] next_valid_d[4];
  logic [511:0] next_open_d[4];
  logic [511:0] next_close_d[4];
  logic [9:0] ept_min_d[4];
  logic [9:0] ept_max_d[4];
  logic [3:0] run_d;

  always_ff @(posedge clk) begin
    now_d[0]        <= time_sched;
    valid_d[0]      <= win_valid;
    open_d[0]       <= win_open;
    close_d[0]      <= win_close;
    next_valid_d[0] <= win_next_valid;
    next_open_d[0]  <= win_next_open;
    next_close_d[0] <= win_next_close;
    ept_min_d[0]    <= slot_ept_min;
    ept_max_d[0]    <= slot_ept_max;
    run_d           <= {run_d[2:0], rst_n};
    for (int k = 1; k < 4; k++) begin
      now_d[k]        <= now_d[k-1];
      valid_d[k]      <= valid_d[k-1];
      open_d[k]       <= open_d[k-1];
      close_d[k]      <= close_d[k-1];
      next_valid_d[k] <= next_valid_d[k-1];
      next_open_d[k]  <= next_open_d[k-1];
      next_close_d[k] <= next_close_d[k-1];
      ept_min_d[k]    <= ept_min_d[k-1];
      ept_max_d[k]    <= ept_max_d[k-1];
    end
  end

  // The assertion passes every value to the function as an argument, so
  // that all of them are sampled. Verilator sampled a wire assigned from
  // them one cycle late, and a variable read inside the function body is
  // not sampled.
  function automatic logic chosen_fits(logic [2:0] cls, logic hold, logic [31:0] start_rel,
                                       logic [31:0] fit_rel, logic [15:0] occ,
                                       logic [15:0] late, logic [63:0] now,
                                       logic [9:0] ept_min, logic [9:0] ept_max,
                                       logic [7:0] valid, logic [511:0] open,
                                       logic [511:0] close, logic [7:0] next_valid,
                                       logic [511:0] next_open, logic [511:0] next_close);
    logic [63:0] start;
    logic [63:0] end_time;
    logic [63:0] earliest;
    logic [63:0] ready_by;
    start    = now + {32'd0, start_rel};
    end_time = now + {32'd0, fit_rel} + {48'd0, occ} + (hold ? 64'd0 : {48'd0, late});
    earliest = hold ? start : now + {54'd0, ept_min};
    ready_by = now + {54'd0, ept_max} + {48'd0, late};
    return fits(valid[cls], open[cls*64+:64], close[cls*64+:64], earliest, end_time, ready_by,
                hold) ||
           fits(next_valid[cls], next_open[cls*64+:64], next_close[cls*64+:64], earliest,
                end_time, ready_by, hold);
  endfunction

  a_choice_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      t_state == T_DEQ && run_d == 4'hF |-> ch_now == now_d[3] && ch_start_rel == ch_fit_rel);
  a_choice_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      t_state == T_DEQ && run_d == 4'hF |->
      chosen_fits(ch_class, ch_hold, ch_start_rel, ch_fit_rel, ch_occ, ch_late, now_d[3],
                  ept_min_d[3], ept_max_d[3], valid_d[3], open_d[3], close_d[3],
                  next_valid_d[3], next_open_d[3], next_close_d[3]));

endmodule

bind lq_tsel_port lq_tsel_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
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
    .fifo_cnt (fifo_cnt_q),
    .time_sched    (time_sched),
    .win_valid     (win_valid),
    .win_open      (win_open),
    .win_close     (win_close),
    .win_next_valid(win_next_valid),
    .win_next_open (win_next_open),
    .win_next_close(win_next_close),
    .slot_ept_min  (slot_ept_min),
    .slot_ept_max  (slot_ept_max),
    .t_state       (t_state_q),
    .ch_class      (ch_class_q),
    .ch_start_rel  (ch_start_rel_q),
    .ch_fit_rel    (ch_fit_rel_q),
    .ch_occ        (ch_occ_q),
    .ch_late       (ch_late_q),
    .ch_hold       (ch_hold_q),
    .ch_now        (ch_now_q)
);
