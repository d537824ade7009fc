// ============================================================================
// lq_psfp_sgate_chk.sv : bound assertions for the stream gates
// ============================================================================

module lq_psfp_sgate_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         time_step,
    input logic         hdr_gate_valid,
    input logic         buf_valid_q,
    input logic [127:0] pend_q,
    input logic [127:0] armed_q,
    input logic [127:0] switch_wait_q,
    input logic [127:0] restart_q,
    input logic [127:0] restart_ready_q,
    input logic [127:0] row_valid_q,
    input logic [127:0] list_q,
    input logic         irq_switch,
    input logic         irq_error
);

  // The header reads at most every other cycle, so a delayed sweep write
  // never waits across a read and is never lost.
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_gate_valid |=> !hdr_gate_valid);
  a_buffer_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !(buf_valid_q && hdr_gate_valid));

  // a change is in exactly one of its stages
  a_change_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pend_q & armed_q) == '0 && (pend_q & switch_wait_q) == '0 &&
      (armed_q & switch_wait_q) == '0);
  // a restart waits for its time, then for its row
  a_restart_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      (restart_q & restart_ready_q) == '0 && (restart_ready_q & row_valid_q) == '0 &&
      (restart_q & row_valid_q) == '0);
  // only a gate with a list restarts
  a_restart_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((restart_q | restart_ready_q) & ~list_q) == '0);
  a_list_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      (list_q & ~row_valid_q & ~restart_q & ~restart_ready_q) == '0);

  a_irq_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(irq_switch && time_step));

  c_switch :
  cover property (@(posedge clk) disable iff (!rst_n) irq_switch);
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) irq_error);

endmodule

bind lq_psfp_sgate lq_psfp_sgate_chk u_lq_psfp_sgate_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .time_step      (time_step),
    .hdr_gate_valid (hdr_gate_valid),
    .buf_valid_q    (buf_valid_q),
    .pend_q         (pend_q),
    .armed_q        (armed_q),
    .switch_wait_q  (switch_wait_q),
    .restart_q      (restart_q),
    .restart_ready_q(restart_ready_q),
    .row_valid_q    (row_valid_q),
    .list_q         (list_q),
    .irq_switch     (irq_switch),
    .irq_error      (irq_error)
);

// The sweep keeps to its schedule: every gate is visited within 300 cycles,
// a new list never starts after its change time and a rebuilt row never
// starts in the past.
module lq_psfp_sgate_walk_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        kill,
    input logic        issue,
    input logic [ 6:0] gate_q,
    input logic        v2_valid_q,
    input logic        switch_list,
    input logic        build,
    input logic        to_change_neg,
    input logic [63:0] start_b,
    input logic [63:0] time_sched,
    input logic        walk_write,
    input logic        even_q
);

  int unsigned since_round;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_round <= 0;
    else if (issue && gate_q == 7'd0) since_round <= 0;
    else since_round <= since_round + 1;
  end

  a_round :
  assert property (@(posedge clk) disable iff (!rst_n) since_round < 300);
  a_switch_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || kill)
      v2_valid_q && switch_list |-> !to_change_neg);
  a_build_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || kill)
      v2_valid_q && build |-> !lq_before(start_b, time_sched));
  a_write_odd :
  assert property (@(posedge clk) disable iff (!rst_n) walk_write |-> !even_q);

  function automatic bit lq_before(input logic [63:0] a, input logic [63:0] b);
    logic [63:0] diff;
    diff = a - b;
    return diff[63];
  endfunction

endmodule

bind lq_psfp_sgate_walk lq_psfp_sgate_walk_chk u_lq_psfp_sgate_walk_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .kill       (kill),
    .issue      (issue),
    .gate_q     (gate_q),
    .v2_valid_q (v2_valid_q),
    .switch_list(switch_list),
    .build      (build),
    .to_change_neg(to_change_neg),
    .start_b    (start_b),
    .time_sched (time_sched),
    .walk_write (walk_write),
    .even_q     (even_q)
);
