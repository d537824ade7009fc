// ============================================================================
// lq_cal_mirror_chk.sv : selection's calendar copy matches the buffer's
// ============================================================================

module lq_cal_mirror_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] tsel_slot,
    input logic [5:0] buf_slot
);

  a_same_slot :
  assert property (@(posedge clk) disable iff (!rst_n) tsel_slot == buf_slot);

endmodule

bind lq_top lq_cal_mirror_chk u_cal_mirror_chk (
    .clk      (clk),
    .rst_n    (core_rst_n),
    .tsel_slot(u_tsel.cal_slot),
    .buf_slot (u_buf.u_cal.ahead_slot_q)
);
