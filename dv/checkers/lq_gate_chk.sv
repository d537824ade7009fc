// ============================================================================
// lq_gate_chk.sv : gate port register, window and walker assertions
// ============================================================================

module lq_gate_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         time_step,
    input logic         rb_req,
    input logic         rb_ack,
    input logic         rb_err,
    input logic [  7:0] win_valid,
    input logic [511:0] win_open,
    input logic [511:0] win_close,
    input logic [  7:0] next_valid,
    input logic [511:0] next_open,
    input logic [511:0] next_close,
    input logic [  7:0] gate_state,
    input logic         ctrl_en,
    input logic [  1:0] fb_cnt,
    input logic [  2:0] c_state,
    input logic [ 31:0] st_off,
    input logic [ 31:0] st_len,
    input logic [ 31:0] room,
    input logic         freeze,
    input logic         d_valid,
    input logic         chg_pending,
    input logic         s_valid,
    input logic         sw_wait,
    input logic         evt_switch,
    input logic [ 31:0] pos,
    input logic         cut,
    input logic         seg_valid,
    input logic [ 63:0] seg_start,
    input logic [ 63:0] seg_end,
    input logic [  7:0] seg_mask,
    input logic         seg_take,
    input logic [  7:0] list_valid,
    input logic [511:0] list_open,
    input logic [511:0] list_close,
    input logic [  7:0] list_next_valid,
    input logic [511:0] list_next_open,
    input logic [511:0] list_next_close
);

  localparam logic [63:0] PIECE = 64'd512;

  localparam logic [2:0] C_RUN = 3'd2;

  // register bus: one answer per request, in the next cycle
  a_rb_answer :
  assert property (@(posedge clk) disable iff (!rst_n) rb_req |=> rb_ack);
  a_rb_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |-> $past(rb_req));
  a_rb_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rb_err |-> rb_ack);

  // windows are never empty, and an open gate has its window
  for (genvar c = 0; c < 8; c++) begin : g_class
    a_window_order :
    assert property (@(posedge clk) disable iff (!rst_n) win_valid[c] |-> $signed(
        win_close[c*64+:64] - win_open[c*64+:64]
    ) > 0);
    // the next window comes after the current one and is never empty
    a_next_needs_current :
    assert property (@(posedge clk) disable iff (!rst_n) next_valid[c] |-> win_valid[c]);
    a_next_order :
    assert property (@(posedge clk) disable iff (!rst_n) next_valid[c] |-> $signed(
        next_close[c*64+:64] - next_open[c*64+:64]
    ) > 0 && $signed(
        next_open[c*64+:64] - win_close[c*64+:64]
    ) >= 0);
    a_state_has_window :
    assert property (@(posedge clk) disable iff (!rst_n) gate_state[c] |-> win_valid[c]);
    a_step_closes :
    assert property (@(posedge clk) disable iff (!rst_n) ctrl_en && time_step |=> !gate_state[c]);
  end

  // walker invariants
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fb_cnt <= 2'd3);
  a_offset_in_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) c_state == C_RUN |-> st_off <= st_len);
  a_room_register :
  assert property (@(posedge clk) disable iff (!rst_n) room == st_len - st_off);
  // pieces of a long segment start at or after the entry and end in the cycle
  a_piece_in_entry :
  assert property (@(posedge clk) disable iff (!rst_n) c_state == C_RUN |-> st_off <= pos && pos <= st_len);
  a_piece_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> seg_end != seg_start && seg_end - seg_start <= PIECE);
  a_switch_needs_change :
  assert property (@(posedge clk) disable iff (!rst_n) evt_switch |-> $past(sw_wait));
  a_install_needs_change :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sw_wait
  ) |-> $past(
      chg_pending && s_valid
  ));
  a_cut_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> freeze);
  // ==========================================================================
  // Windows built from open segments only
  // ==========================================================================
  // The window proof takes the segments as one unbroken run between time
  // steps, which is asserted here. Each list window is then the window of
  // the cycle before, the next window moved up, either of them grown by the
  // segment taken in the cycle before, or that segment alone, and only a
  // segment with the class's bit set opens or grows a window. The
  // assertions read the ports themselves, because Verilator sampled a wire
  // assigned from them one cycle late.
  logic        scan_have_q;
  logic [63:0] scan_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_have_q <= 1'b0;
      scan_end_q  <= 64'd0;
    end else if (time_step) begin
      scan_have_q <= 1'b0;
    end else if (seg_valid && seg_take) begin
      scan_have_q <= 1'b1;
      scan_end_q  <= seg_end;
    end
  end

  a_segments_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid && seg_take && !time_step && scan_have_q |-> seg_start == scan_end_q);

  for (genvar c = 0; c < 8; c++) begin : g_build
    a_current_from_segments :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_valid[c] && $past(rst_n && !time_step) |->
        ($past(list_valid[c]) && list_open[c*64+:64] == $past(list_open[c*64+:64]) &&
         (list_close[c*64+:64] == $past(list_close[c*64+:64]) ||
          ($past(seg_valid && seg_take && !time_step && seg_mask[c] &&
                 seg_start == list_close[c*64+:64]) &&
           list_close[c*64+:64] == $past(seg_end)))) ||
        ($past(list_next_valid[c]) && list_open[c*64+:64] == $past(list_next_open[c*64+:64]) &&
         (list_close[c*64+:64] == $past(list_next_close[c*64+:64]) ||
          ($past(seg_valid && seg_take && !time_step && seg_mask[c] &&
                 seg_start == list_next_close[c*64+:64]) &&
           list_close[c*64+:64] == $past(seg_end)))) ||
        ($past(seg_valid && seg_take && !time_step && seg_mask[c]) &&
         list_open[c*64+:64] == $past(seg_start) && list_close[c*64+:64] == $past(seg_end)));
    a_next_from_segments :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_next_valid[c] && $past(rst_n && !time_step) |->
        ($past(list_next_valid[c]) &&
         list_next_open[c*64+:64] == $past(list_next_open[c*64+:64]) &&
         (list_next_close[c*64+:64] == $past(list_next_close[c*64+:64]) ||
          ($past(seg_valid && seg_take && !time_step && seg_mask[c] &&
                 seg_start == list_next_close[c*64+:64]) &&
           list_next_close[c*64+:64] == $past(seg_end)))) ||
        ($past(seg_valid && seg_take && !time_step && seg_mask[c]) &&
         list_next_open[c*64+:64] == $past(seg_start) &&
         list_next_close[c*64+:64] == $past(seg_end)));
  end

  a_freeze_holds_walker :
  assert property (@(posedge clk) disable iff (!rst_n) freeze && c_state == C_RUN && !d_valid |=> !d_valid);

endmodule

bind lq_gate_port lq_gate_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .time_step  (time_step),
    .rb_req     (rb_req),
    .rb_ack     (rb_ack),
    .rb_err     (rb_err),
    .win_valid  (win_valid),
    .win_open   (win_open),
    .win_close  (win_close),
    .next_valid (next_valid),
    .next_open  (next_open),
    .next_close (next_close),
    .gate_state (gate_state),
    .ctrl_en    (ctrl_en),
    .fb_cnt     (u_walk.u_fetch.fb_cnt_q),
    .c_state    (u_walk.c_state_q),
    .st_off     (u_walk.st_off_q),
    .st_len     (u_walk.st_len_q),
    .room       (u_walk.room_q),
    .freeze     (freeze_q),
    .d_valid    (u_walk.d_valid_q),
    .chg_pending(chg_pending_q),
    .s_valid    (s_valid_q),
    .sw_wait    (sw_wait_q),
    .evt_switch (evt_switch),
    .pos        (u_walk.pos_q),
    .cut        (u_walk.cut),
    .seg_valid  (seg_valid),
    .seg_start  (seg_start),
    .seg_end    (seg_end),
    .seg_mask   (seg_mask),
    .seg_take   (seg_take),
    .list_valid     (list_valid),
    .list_open      (list_open),
    .list_close     (list_close),
    .list_next_valid(list_next_valid),
    .list_next_open (list_next_open),
    .list_next_close(list_next_close)
);
