// ============================================================================
// lq_egr_chk.sv : egress port handshake and credit checks
// ============================================================================

module lq_egr_port_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         tx_up,
    input logic         sel_valid,
    input logic         sel_ready,
    input logic         rreq_valid,
    input logic         rreq_ready,
    input logic [38:0]  rreq_rec,
    input logic         rd_valid,
    input logic         rd_credit,
    input logic         tx_valid,
    input logic         tx_ready,
    input logic [63:0]  tx_data,
    input logic         tx_sof,
    input logic         tx_eof,
    input logic [3:0]   tx_nbytes,
    input logic         launch_lost_s0,
    input logic [63:0]  time_sched,
    input logic         time_step,
    input logic [63:0]  time_step_delta,
    input logic         tx_path_up,
    input logic         tx_hold,
    input logic         tx_launch,
    input logic         sel_hold,
    input logic [63:0]  sel_start,
    input logic         head_take_s0,
    input logic [63:0]  head_start_q
);

  // chunk places held by the port: received and not yet returned
  int held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= 0;
    else held <= held + int'(rd_valid) - int'(rd_credit);
  end

  // frame framing on the transmit stream
  // A frame cut off while tx_up is low never shows its end word, and the
  // MAC forgets it at once, so the tracker restarts there too.
  logic in_frame;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_frame <= 1'b0;
    else if (!tx_up) in_frame <= 1'b0;
    else if (tx_valid && tx_ready) in_frame <= ~tx_eof;
  end

  a_credit_bound: assert property (@(posedge clk) disable iff (!rst_n)
    held >= 0 && held <= 2);

  a_rreq_stable: assert property (@(posedge clk) disable iff (!rst_n)
    rreq_valid && !rreq_ready |=> rreq_valid && $stable(rreq_rec));

  a_tx_stable: assert property (@(posedge clk) disable iff (!rst_n || !tx_up)
    tx_valid && !tx_ready |=> (tx_valid && $stable(tx_data) && $stable(tx_sof) && $stable(tx_eof)) || !tx_up);

  a_tx_sof_first: assert property (@(posedge clk) disable iff (!rst_n)
    tx_valid && tx_ready |-> tx_sof == !in_frame);

  a_tx_nbytes: assert property (@(posedge clk) disable iff (!rst_n)
    tx_valid |-> tx_nbytes != 4'd0 && tx_nbytes <= 4'd8 && (tx_eof || tx_nbytes == 4'd8));

  // never more than two held frames wait for their launch
  a_launch_room: assert property (@(posedge clk) disable iff (!rst_n) !launch_lost_s0);

  // ==========================================================================
  // Start rule of held frames
  // ==========================================================================
  // Each held first word that the MAC takes owes one launch, at its start
  // less 3 ns, moved by every later time step. A launch is never early, and
  // it comes in the first cycle that the start time, a step-free cycle and
  // the MAC's seven-cycle spacing allow. A held frame that a time step meets
  // before its first word never starts. The assertions read ports and
  // registers only, because Verilator sampled a wire assigned from them
  // one cycle late.
  //
  // Selection offers a held start as planned at the choice, and a step
  // does not move it. The egress discards every held offer taken in a step
  // cycle, in the STEP_WINDOW cycles after one, or after it waited in such
  // a cycle, so only the other held offers are kept. A kept held start lies
  // a minimum frame after the last kept one, moved by every step since.
  // The checker tracks the window and the waiting offer itself, from the
  // hand-off and time_step, and does not read the port's own copies.
  localparam logic [63:0] LAUNCH_LEAD  = 64'd3;
  localparam logic [63:0] HELD_SPACING = 64'd64;
  localparam int          STEP_WINDOW  = 333;

  function automatic logic at_or_before(logic [63:0] a, logic [63:0] b);
    return $signed(b - a) >= 0;
  endfunction

  logic [63:0] launches[$];
  logic        launch_front_valid;
  logic [63:0] launch_front;
  logic [2:0]  since_launch;
  logic        next_held;
  logic        next_stepped;
  logic        head_held;
  logic        head_stepped;
  logic        head_begun;
  logic        held_seen;
  logic [63:0] held_last;
  int          step_window;
  logic        offer_stepped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launches.delete();
      since_launch <= 3'd7;
    end else if (!tx_path_up) begin
      launches.delete();
      since_launch <= 3'd7;
    end else begin
      if (tx_launch && launches.size() > 0) void'(launches.pop_front());
      if (time_step) foreach (launches[i]) launches[i] = launches[i] + time_step_delta;
      if (tx_valid && tx_ready && tx_up && tx_sof && tx_hold) launches.push_back(head_start_q - LAUNCH_LEAD);
      since_launch <= tx_launch ? 3'd0 : (since_launch == 3'd7 ? 3'd7 : since_launch + 3'd1);
    end
    launch_front_valid = launches.size() > 0;
    launch_front       = launch_front_valid ? launches[0] : '0;
  end

  // contexts: next holds the last offer taken, head the frame being sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_held    <= 1'b0;
      next_stepped <= 1'b0;
      head_held    <= 1'b0;
      head_stepped <= 1'b0;
      head_begun   <= 1'b0;
    end else begin
      if (sel_valid && sel_ready) begin
        next_held    <= sel_hold;
        next_stepped <= time_step;
      end else if (time_step) begin
        next_stepped <= 1'b1;
      end
      if (head_take_s0) begin
        head_held    <= next_held;
        head_stepped <= next_stepped || time_step;
        head_begun   <= 1'b0;
      end else begin
        if (time_step) head_stepped <= 1'b1;
        if (tx_valid && tx_ready && tx_up && tx_sof) head_begun <= 1'b1;
      end
    end
  end

  // step window and offers that waited in it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_window   <= 0;
      offer_stepped <= 1'b0;
    end else begin
      if (time_step) step_window <= STEP_WINDOW;
      else if (step_window != 0) step_window <= step_window - 1;
      if (sel_valid && sel_ready) offer_stepped <= 1'b0;
      else if (sel_valid && (time_step || step_window != 0)) offer_stepped <= 1'b1;
    end
  end

  // last kept held start, in the current time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_seen <= 1'b0;
      held_last <= '0;
    end else if (sel_valid && sel_ready && sel_hold && !time_step && step_window == 0 &&
                 !offer_stepped) begin
      held_seen <= 1'b1;
      held_last <= sel_start;
    end else if (time_step) begin
      held_last <= held_last + time_step_delta;
    end
  end

  a_launch_not_early: assert property (@(posedge clk) disable iff (!rst_n)
    tx_launch |-> launch_front_valid && at_or_before(launch_front, time_sched));

  a_launch_on_time: assert property (@(posedge clk) disable iff (!rst_n)
    launch_front_valid && tx_path_up && !time_step && since_launch >= 3'd6 &&
    at_or_before(launch_front, time_sched) |-> tx_launch);

  a_step_discards_held: assert property (@(posedge clk) disable iff (!rst_n)
    tx_valid && tx_ready && tx_up && tx_sof && !head_begun && head_held |->
    !head_stepped && !time_step);

  // what the launch proof takes from selection: kept held starts a
  // minimum frame apart
  a_held_spacing: assert property (@(posedge clk) disable iff (!rst_n)
    sel_valid && sel_ready && sel_hold && !time_step && step_window == 0 && !offer_stepped &&
    held_seen |-> at_or_before(held_last + HELD_SPACING, sel_start));

  a_sel_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({sel_ready, rreq_valid, tx_valid, rd_credit}));

endmodule

bind lq_egr_port lq_egr_port_chk u_chk (.*);
