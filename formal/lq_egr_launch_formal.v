// ============================================================================
// lq_egr_launch_formal.v : proof harness of the egress start rule
// ============================================================================

module lq_egr_launch_formal (
    input wire         clk,
    input wire         rst_n,
    input wire [ 63:0] time_sched,
    input wire         time_step,
    input wire [ 63:0] time_step_delta,
    input wire [  2:0] time_inc,
    input wire         tx_up,
    input wire         tx_path_up,
    input wire         sel_valid,
    input wire [142:0] sel_rec,
    input wire [ 63:0] sel_start,
    input wire         sel_hold,
    input wire         rreq_ready,
    input wire         rd_valid,
    input wire         tx_ready
);

  `include "lq_defs.vh"

  localparam [63:0] LAUNCH_LEAD = 64'd3;

  wire        sel_ready;
  wire        rreq_valid;
  wire [38:0] rreq_rec;
  wire        rd_credit;
  wire        tx_valid;
  wire [63:0] tx_data;
  wire        tx_sof;
  wire        tx_eof;
  wire [ 3:0] tx_nbytes;
  wire        tx_hold;
  wire        tx_launch;
  wire [63:0] host_tuser;
  wire        ts_valid;
  wire        ts_ptp;
  wire [19:0] ts_info;
  wire [ 1:0] step_drop;
  wire        cut_off;

  lq_egr_port #(
      .HOST(0)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_sched     (time_sched),
      .time_step      (time_step),
      .time_step_delta(time_step_delta),
      .tx_up          (tx_up),
      .tx_path_up     (tx_path_up),
      .cfg_pcp_rewrite(1'b0),
      .cfg_pcp_map    (24'd0),
      .sel_valid      (sel_valid),
      .sel_ready      (sel_ready),
      .sel_rec        (sel_rec),
      .sel_start      (sel_start),
      .sel_hold       (sel_hold),
      .rreq_valid     (rreq_valid),
      .rreq_ready     (rreq_ready),
      .rreq_rec       (rreq_rec),
      .rd_valid       (rd_valid),
      .rd_data        (256'd0),
      .rd_credit      (rd_credit),
      .tx_valid       (tx_valid),
      .tx_ready       (tx_ready),
      .tx_data        (tx_data),
      .tx_sof         (tx_sof),
      .tx_eof         (tx_eof),
      .tx_nbytes      (tx_nbytes),
      .tx_hold        (tx_hold),
      .tx_launch      (tx_launch),
      .host_tuser     (host_tuser),
      .ts_valid       (ts_valid),
      .ts_ptp         (ts_ptp),
      .ts_info        (ts_info),
      .step_drop      (step_drop),
      .cut_off        (cut_off)
  );

  function automatic at_or_before;
    input [63:0] a;
    input [63:0] b;
    begin
      at_or_before = $signed(b - a) >= 64'sd0;
    end
  endfunction

  // ==========================================================================
  // Input protocols
  // ==========================================================================
  reg         started_q;
  reg  [63:0] time_q;
  reg         offer_wait_q;
  reg  [142:0] offer_rec_q;
  reg  [63:0] offer_start_q;
  reg         offer_hold_q;
  reg  [ 1:0] chunks_q;

  initial started_q = 1'b0;

  wire        accept = sel_valid && sel_ready;
  wire [63:0] step_add = time_step ? time_step_delta : 64'd0;

  always @(posedge clk) begin
    started_q     <= 1'b1;
    time_q        <= time_sched;
    offer_wait_q  <= rst_n && sel_valid && !sel_ready;
    offer_rec_q   <= sel_rec;
    offer_start_q <= sel_start;
    offer_hold_q  <= sel_hold;
    if (!rst_n) begin
      chunks_q <= 2'd0;
    end else begin
      chunks_q <= chunks_q + {1'b0, rd_valid} - {1'b0, rd_credit};
    end
  end

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (started_q) begin
      // the time base advances 2 to 4 ns a cycle, plus the step
      assume (time_inc >= 3'd2 && time_inc <= 3'd4);
      assume (time_sched == time_q + {61'd0, time_inc} + step_add);
    end
    // transmit enable only with the transmit domain up
    assume (!tx_up || tx_path_up);
    // an offer waits unchanged
    if (offer_wait_q) begin
      assume (sel_valid && sel_rec == offer_rec_q && sel_hold == offer_hold_q &&
              sel_start == offer_start_q);
    end
    // two chunk places
    if (chunks_q == 2'd2) begin
      assume (!rd_valid);
    end
  end

  // ==========================================================================
  // Frames and their launches
  // ==========================================================================
  // Driven by the proof script from the flattened port
  wire        next_valid;
  wire [63:0] next_start;
  wire        next_hold;
  wire        next_drop;
  wire        head_valid;
  wire [63:0] head_start;
  wire [31:0] head_launch_low;
  wire [31:0] head_launch_high;
  wire        head_launch_up;
  wire        head_hold;
  wire        head_drop;
  wire        head_started;
  wire        head_take;
  wire [ 8:0] out_index;
  wire [ 1:0] launch_valid;
  wire [31:0] launch_low0;
  wire [31:0] launch_low1;
  wire [31:0] launch_high0;
  wire [31:0] launch_high1;
  wire [31:0] launch_alt0;
  wire [31:0] launch_alt1;
  wire [ 1:0] launch_up;
  wire        launch_rd;
  wire        launch_wr;
  wire [ 2:0] launch_gap;

  wire        first_take = tx_valid && tx_ready && tx_up && tx_sof;
  wire        held_push = first_take && tx_hold;

  // Each context's start as offered, and whether a step has met it
  reg         next_stepped_q;
  reg  [63:0] next_offer_q;
  reg         head_stepped_q;
  reg  [63:0] head_offer_q;

  // Launches owed, oldest first, each moved by every later step
  reg  [ 1:0] owed_q;
  reg  [63:0] owed0_q;
  reg  [63:0] owed1_q;
  reg  [ 2:0] since_launch_q;

  wire [63:0] owed0_now = owed0_q;
  wire [63:0] owed1_now = owed1_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_stepped_q <= 1'b0;
      head_stepped_q <= 1'b0;
    end else begin
      if (accept) begin
        next_stepped_q <= time_step;
        next_offer_q   <= sel_start;
      end else if (time_step) begin
        next_stepped_q <= 1'b1;
      end
      if (head_take && rst_n) begin
        head_stepped_q <= next_stepped_q || time_step;
        head_offer_q   <= next_offer_q;
      end else if (time_step) begin
        head_stepped_q <= 1'b1;
      end
    end

    if (!rst_n || !tx_path_up) begin
      owed_q         <= 2'd0;
      since_launch_q <= 3'd7;
    end else begin
      // pop, then move by the step, then push
      if (tx_launch) begin
        owed0_q <= owed1_q + step_add;
        owed_q  <= owed_q - 2'd1;
        if (held_push) begin
          if (owed_q == 2'd1) owed0_q <= head_offer_q - LAUNCH_LEAD;
          else owed1_q <= head_offer_q - LAUNCH_LEAD;
          owed_q <= owed_q;
        end
      end else begin
        owed0_q <= owed0_q + step_add;
        owed1_q <= owed1_q + step_add;
        if (held_push) begin
          if (owed_q == 2'd0) owed0_q <= head_offer_q - LAUNCH_LEAD;
          else owed1_q <= head_offer_q - LAUNCH_LEAD;
          owed_q <= owed_q + 2'd1;
        end
      end
      if (tx_launch) begin
        since_launch_q <= 3'd0;
      end else if (since_launch_q != 3'd7) begin
        since_launch_q <= since_launch_q + 3'd1;
      end
    end
  end

  // No third launch is owed (a_launch_room in simulation), so launches pair
  // with held first words in order. Selection's wire plan keeps held starts
  // a minimum frame apart, which is what keeps the queue from filling.
  always @(*) begin
    if (started_q && rst_n) begin
      assume (!(held_push && owed_q == 2'd2 && !tx_launch));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // launch times as the halves and carries give them
  wire [63:0] head_launch = {head_launch_up ? head_start[63:32] : head_launch_high,
                             head_launch_low};
  wire [63:0] launch_time0 = {launch_up[0] ? launch_alt0 : launch_high0, launch_low0};
  wire [63:0] launch_time1 = {launch_up[1] ? launch_alt1 : launch_high1, launch_low1};
  wire [63:0] launch_head = launch_rd ? launch_time1 : launch_time0;
  wire [63:0] launch_tail = launch_rd ? launch_time0 : launch_time1;

  always @(*) begin
    if (started_q && rst_n) begin
      assert (owed_q <= 2'd2);

      // a held frame that a time step met before its first word never sends
      // it
      if (first_take && tx_hold && (head_started == 1'b0)) begin
        assert (!head_stepped_q && !time_step);
      end

      // a launch is never early
      if (tx_launch) begin
        assert (owed_q != 2'd0 && at_or_before(owed0_now, time_sched));
      end

      // and comes in the first cycle that allows it: the start time reached,
      // no step and the MAC's seven-cycle spacing kept
      if (owed_q != 2'd0 && tx_path_up && !time_step && since_launch_q >= 3'd6 &&
          at_or_before(owed0_now, time_sched)) begin
        assert (tx_launch);
      end

      // helpers: the contexts carry their offered starts, and the launch
      // queue holds the owed launches in order
      if (next_valid && started_q) begin
        assert (next_start == next_offer_q);
        assert (!next_hold || !next_stepped_q || next_drop);
      end
      if (head_valid && started_q) begin
        assert (head_start == head_offer_q && head_launch == head_offer_q - LAUNCH_LEAD);
        assert (!head_hold || !head_stepped_q || head_drop || head_started);
        assert (head_started == (out_index != 9'd0));
      end
      assert (launch_valid == (owed_q == 2'd0 ? 2'b00 : owed_q == 2'd2 ? 2'b11 :
                               launch_rd ? 2'b10 : 2'b01));
      assert (launch_wr == (launch_rd ^ (owed_q == 2'd1)));
      if (owed_q != 2'd0) assert (launch_head == owed0_q);
      if (owed_q == 2'd2) assert (launch_tail == owed1_q);
      assert (launch_gap == ((since_launch_q >= 3'd6) ? 3'd0 : 3'd6 - since_launch_q));
    end
  end

  // Reachability
  always @(*) begin
    if (started_q && rst_n) begin
      cover (tx_launch && time_sched == owed0_q);
      cover (tx_launch && owed_q == 2'd2);
      cover (held_push && owed_q == 2'd1);
    end
  end

endmodule
