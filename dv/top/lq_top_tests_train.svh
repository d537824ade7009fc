// ============================================================================
// lq_top_tests_train.svh : held frames after trains that fill their windows
// ============================================================================
// Included in the body of lq_top_latency.

  // ==========================================================================
  // Plan of one port
  // ==========================================================================
  // The gate list of a port is a run of rounds, set up once and run for one
  // cycle. A round is a closed gap in which its frames arrive, one or more
  // windows that its frames fill exactly, a class 7 window with one held
  // frame from the close of the last of them, and a closed gap. A window
  // is the sum of the planned occupancies of its frames (interface
  // specification, section 11.1, as the model gives it) rounded up to the
  // nanosecond.
  //
  // A train is one window whose first frame is held and whose 8 to 16 other
  // frames follow it unheld. A chain is two to four windows of one held
  // frame each, back to back, in falling class order, so that the frame of
  // the earliest window is also the highest class eligible when it is
  // chosen. On a port in deficit mode every frame of a train has the same
  // length modulo 4, 1, 2 or 3 by round, so the next start lane is never
  // the natural one and the deficit idle count runs to its limit.
  //
  // The class 7 frame comes from the host once the second last frame of the
  // round has its SFD at the pins. The last frame has been chosen by then,
  // so the class 7 head, whose window opens within the look-ahead, cannot
  // take the wire from it, and the class 7 frame still enters early enough
  // to be held.
  localparam int     TRAIN_KIND_TRAIN = 0;
  localparam int     TRAIN_KIND_CHAIN = 1;
  localparam int     TRAIN_KIND_DEFICIT = 2;
  localparam longint TRAIN_ARRIVAL_NS = 3000;
  localparam longint TRAIN_SHARED_BYTES = 17 * 1542;
  localparam longint TRAIN_HELD_NS = 1000;
  localparam longint TRAIN_TAIL_1G_NS = 1600;
  localparam longint TRAIN_TAIL_10G_NS = 2100;
  localparam longint TRAIN_POST_LATEST_NS = 1300;
  localparam longint TRAIN_ENTRIES = 128;

  // every frame of a port, in order
  int       train_length        [ETH_PORTS][$];
  int       train_class         [ETH_PORTS][$];
  longint   train_open          [ETH_PORTS][$];
  longint   train_close         [ETH_PORTS][$];
  bit       sweep_held          [ETH_PORTS][$];

  // every round of a port, times from the cycle start
  int       round_kind          [ETH_PORTS][$];
  int       round_first         [ETH_PORTS][$];
  int       round_frames        [ETH_PORTS][$];
  longint   round_post          [ETH_PORTS][$];
  longint   round_open_7        [ETH_PORTS][$];
  longint   round_window_7      [ETH_PORTS][$];
  int       round_length_7      [ETH_PORTS][$];

  // gate list of each port
  bit [7:0] train_masks         [ETH_PORTS][$];
  longint   train_ivls          [ETH_PORTS][$];
  longint   sweep_cycle         [ETH_PORTS];
  longint   train_start         [ETH_PORTS];
  int       train_source        [ETH_PORTS];

  // SFDs seen at the transmit pins of each port
  int       train_sfd_seen      [ETH_PORTS];

  real      train_core_ppm;
  real      train_tx_ppm;
  longint   train_slack_ns;
  bit       train_no_class_7;
  int       train_deficit_most;
  int       train_deficit_full;

  // worst results by port kind: class 7 after trains, class 7 after
  // chains, held first frames, end of a frame against its close
  int       train_result_count  [2][4];
  longint   train_result_worst  [2][4];
  int       train_result_port   [2][4];
  int       sweep_refused       [2];
  int       train_widest_gap    [2];

  function longint sweep_occupancy(int port, int length);
    return lq_ref_sched_occupancy(port, egress_length(length));
  endfunction

  // A length of 64 to 1,522 bytes, short, long or anywhere, with the given
  // residue modulo 4 when residue is not negative.
  function int train_draw_length(int residue, int shortest = 64);
    int length;
    case (draw_range(0, 2))
      0:       length = draw_range(shortest, 160 > shortest ? 160 : shortest);
      1:       length = draw_range(1300, 1522);
      default: length = draw_range(shortest, 1522);
    endcase
    if (residue >= 0) begin
      length = length - length % 4 + residue;
      if (length > 1522) length -= 4;
      if (length < shortest) length += 4;
    end
    return length;
  endfunction

  function void train_entry(int port, bit [7:0] mask, longint interval);
    train_masks[port].push_back(mask);
    train_ivls[port].push_back(interval);
    sweep_cycle[port] += interval;
  endfunction

  int train_draft_lengths[$];
  int train_draft_classes[$];
  int train_pool [ETH_PORTS][$];

  // Lengths and classes of one round. A port takes every class of 0 to 6
  // once before it takes any again, so that a frame refused from its
  // window leaves in the next cycle and not in a later round. The last two
  // frames together must last long enough for the class 7 frame to arrive
  // after the second last SFD and still be held.
  function void train_lengths(int port, int kind, int round);
    int residue = kind == TRAIN_KIND_DEFICIT ? 1 + round % 3 : -1;
    int shortest = port < GMII_PORTS ? 64 : 100;
    train_draft_lengths.delete();
    train_draft_classes.delete();
    if (kind == TRAIN_KIND_CHAIN) begin
      int links = draw_range(2, 4);
      if (train_pool[port].size() < links) train_pool[port] = '{0, 1, 2, 3, 4, 5, 6};
      repeat (links) begin
        int pick = draw_range(0, train_pool[port].size() - 1);
        train_draft_classes.push_back(train_pool[port][pick]);
        train_pool[port].delete(pick);
      end
      train_draft_classes.rsort();
      foreach (train_draft_classes[i]) train_draft_lengths.push_back(train_draw_length(-1, shortest));
    end else begin
      int pick;
      int klass;
      int count = 1 + draw_range(8, 16);
      if (train_pool[port].size() == 0) train_pool[port] = '{0, 1, 2, 3, 4, 5, 6};
      pick  = draw_range(0, train_pool[port].size() - 1);
      klass = train_pool[port][pick];
      train_pool[port].delete(pick);
      repeat (count) begin
        train_draft_classes.push_back(klass);
        train_draft_lengths.push_back(train_draw_length(residue));
      end
    end
    if (train_draft_lengths.size() < 2) begin
      lq_tb_log::error("tb", $sformatf("port %0d: a round of %0d frames was drawn", port, train_draft_lengths.size()));
      return;
    end
    while (sweep_occupancy(port, train_draft_lengths[$]) + sweep_occupancy(port, train_draft_lengths[$-1]) <
           (port < GMII_PORTS ? TRAIN_TAIL_1G_NS : TRAIN_TAIL_10G_NS) * 1000) begin
      train_draft_lengths[$]   = train_draw_length(residue, 1200);
      train_draft_lengths[$-1] = train_draw_length(residue, 1200);
    end
  endfunction

  // Rounds of the given kinds in turn until the cycle reaches span or the
  // list is full. The closed gap ahead of a round lasts while its frames
  // arrive, and, where the source also feeds another port, while that
  // port's longest round arrives too.
  function void train_plan(int port, int source, bit shared, int kinds[$], longint span);
    int round = 0;
    train_source[port] = source;
    sweep_cycle[port]  = 0;
    do begin
      int     kind = kinds[round % kinds.size()];
      int     lengths[$];
      int     classes[$];
      int     length_7 = draw_range(64, 200);
      longint window_7;
      train_lengths(port, kind, round);
      lengths = train_draft_lengths;
      classes = train_draft_classes;
      if (train_masks[port].size() + (kind == TRAIN_KIND_CHAIN ? lengths.size() : 1) + 3 > TRAIN_ENTRIES) break;

      round_kind[port].push_back(kind);
      round_first[port].push_back(train_length[port].size());
      round_frames[port].push_back(lengths.size());
      round_post[port].push_back(sweep_cycle[port]);
      begin
        longint bytes = shared ? TRAIN_SHARED_BYTES : 0;
        foreach (lengths[i]) bytes += lengths[i] + 20;
        train_entry(port, 8'h00, TRAIN_ARRIVAL_NS + bytes * (source < GMII_PORTS ? 8 : 1) + draw_range(0, 999));
      end
      for (int i = 0; i < lengths.size();) begin
        longint occupancy = 0;
        int     first = i;
        while (i < lengths.size() && classes[i] == classes[first]) begin
          occupancy += sweep_occupancy(port, lengths[i]);
          train_length[port].push_back(lengths[i]);
          train_class[port].push_back(classes[i]);
          sweep_held[port].push_back(i == first);
          i++;
        end
        for (int k = first; k < i; k++) begin
          train_open[port].push_back(sweep_cycle[port]);
          train_close[port].push_back(sweep_cycle[port] + (occupancy + 999) / 1000 + train_slack_ns);
        end
        train_entry(port, 8'(1 << classes[first]), (occupancy + 999) / 1000 + train_slack_ns);
      end
      window_7 = (sweep_occupancy(port, length_7) + 999) / 1000 + draw_range(100, 1000);
      round_open_7[port].push_back(sweep_cycle[port]);
      round_window_7[port].push_back(window_7);
      round_length_7[port].push_back(length_7);
      train_entry(port, 8'h80, window_7);
      train_entry(port, 8'h00, draw_range(100, 3000));
      round++;
    end while (sweep_cycle[port] < span);
  endfunction

  // ==========================================================================
  // SFDs at the pins
  // ==========================================================================
  task train_watch_gmii(int port);
    virtual lq_gmii_if vif = gmii_tx[port].vif;
    bit                in_frame;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1 || vif.valid !== 1'b1) begin
        in_frame = 0;
        continue;
      end
      if (!in_frame && vif.data == SFD_BYTE) begin
        in_frame = 1;
        train_sfd_seen[port]++;
      end
    end
  endtask

  task train_watch_xgmii(int port);
    virtual lq_xgmii_if vif = xgmii_tx[port-GMII_PORTS].vif;
    int                 state;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        state = 0;
        continue;
      end
      for (int lane = 0; lane < 8; lane++) begin
        bit           control = vif.ctrl[lane];
        byte unsigned value = vif.data[8*lane+:8];
        if (control && value == XGMII_START) state = 1;
        else if (control) state = 0;
        else if (state == 1 && value == SFD_BYTE) begin
          state = 2;
          train_sfd_seen[port]++;
        end
      end
    end
  endtask

  // ==========================================================================
  // Rounds
  // ==========================================================================
  function lq_frame train_frame(int length, int port, int source, int klass);
    lq_frame frame = class_frame(length, port, source, klass);
    if (source == HOST) frame.tuser = {48'd0, 1'b1, 2'b00, 3'(klass), 10'(1 << port)};
    return frame;
  endfunction

  task train_run(int port);
    for (int round = 0; round < round_kind[port].size(); round++) begin
      automatic int      index = round;
      automatic lq_frame frames[$];
      automatic lq_frame held;
      int                first = round_first[port][round];
      int                count = round_frames[port][round];
      longint            open_7 = train_start[port] + round_open_7[port][round];
      int                base;
      wait_count(train_start[port] + round_post[port][round]);
      base = train_sfd_seen[port];
      for (int i = first; i < first + count; i++) begin
        frames.push_back(train_frame(train_length[port][i], port, train_source[port], train_class[port][i]));
        send(train_source[port], frames[$]);
      end

      // class 7 frame once the second last frame has its SFD
      while (train_sfd_seen[port] < base + count - 1 && count_now() < open_7 - TRAIN_POST_LATEST_NS) #(2ns);
      void'(lq_tb_log::check(train_sfd_seen[port] >= base + count - 1, "tb", $sformatf(
                             "port %0d round %0d: %0d of %0d SFDs at the pins %0d ns before the class 7 window",
                             port, round, train_sfd_seen[port] - base, count, open_7 - count_now())));
      held = train_frame(round_length_7[port][round], port, HOST, 7);
      if (!train_no_class_7) send(HOST, held);
      fork
        begin
          wait_count(train_start[port] + round_open_7[port][index] + round_window_7[port][index] + 300);
          sweep_check(port, index, frames, held);
        end
      join_none
    end
    wait fork;
  endtask

  // Launch errors keep the largest magnitude, frame ends the latest.
  function void train_result(int kind, int what, int port, longint error_ps);
    longint size = error_ps < 0 ? -error_ps : error_ps;
    longint worst = train_result_worst[kind][what] < 0 ? -train_result_worst[kind][what] : train_result_worst[kind][what];
    if (train_result_count[kind][what] == 0 || (what == 3 ? error_ps > train_result_worst[kind][what] : size > worst)) begin
      train_result_worst[kind][what] = error_ps;
      train_result_port[kind][what]  = port;
    end
    train_result_count[kind][what]++;
  endfunction

  // Every frame of the round in its window at the pins, the held ones on
  // time, the class 7 frame on time, and the stimulus as planned.
  task sweep_check(int port, int round, lq_frame frames[$], lq_frame held);
    int      kind = port < GMII_PORTS ? 0 : 1;
    int      first = round_first[port][round];
    longint  spread_ps = lq_ref_sched_launch_spread(kind);
    longint  clock_ps = port < GMII_PORTS ? 8000 : 6400;
    real     byte_ps = (port < GMII_PORTS ? 8000.0 : 800.0) * (1.0 + train_tx_ppm * 1.0e-6);
    longint  open_7 = train_start[port] + round_open_7[port][round];
    realtime first_open_at = count_time_of(train_start[port] + train_open[port][first]);
    string   name = round_kind[port][round] == TRAIN_KIND_CHAIN ? "chain" : "train";
    string   what = $sformatf("port %0d %s %0d", port, name, round);
    lq_frame seen[$];
    longint  error_ps;

    int      deficit = 0;
    foreach (frames[i]) begin
      int      index = first + i;
      longint  open = train_start[port] + train_open[port][index];
      longint  close = train_start[port] + train_close[port][index];
      longint  nominal = launch_nominal_ps(port);
      lq_frame frame = find_tx(port, frames[i]);
      longint  sfd_ps;
      longint  tail_ps;

      void'(lq_tb_log::check(frames[i].end_time >= 0 && frames[i].end_time <= first_open_at - TRAIN_HELD_NS, "tb",
                             $sformatf("%s: frame %0d ended %0.1f ns before the first window, planned %0d ns", what,
                                       i, first_open_at - frames[i].end_time, TRAIN_HELD_NS)));
      seen.push_back(frame);
      if (frame == null || frame.sfd_time > count_time_of(close) + 200.0) begin
        longint planned = 0;
        for (int k = first; k < first + frames.size(); k++)
          if (train_open[port][k] == train_open[port][index]) planned += sweep_occupancy(port, train_length[port][k]);
        sweep_refused[kind]++;
        lq_tb_log::error("tb", $sformatf(
                         "%s: frame %0d of %0d (%0d bytes, class %0d) did not leave in its window of %0d ns, %0.3f ns longer than the planned occupancies of its frames (%s)",
                         what, i, frames.size(), train_length[port][index], train_class[port][index],
                         train_close[port][index] - train_open[port][index],
                         ((train_close[port][index] - train_open[port][index]) * 1000 - planned) / 1000.0,
                         frame == null ? "not left" : $sformatf("left %0.1f ns after the close", frame.sfd_time -
                                                                count_time_of(close))));
        continue;
      end
      sfd_ps  = lq_scoreboard::to_ps(frame.sfd_time);
      tail_ps = sfd_ps + longint'((frame.data.size() + 4 + 8) * byte_ps) - lq_ref_sched_ps_of(close, now_ps()) -
          nominal;
      error_ps = launch_error_ps(port, frame.sfd_time, open);
      train_result(kind, 3, port, tail_ps);
      void'(lq_tb_log::check(error_ps >= -spread_ps, "tb", $sformatf(
                             "%s: frame %0d SFD %0.3f ns before its window open plus the launch latency", what, i,
                             -error_ps / 1000.0)));
      void'(lq_tb_log::check(tail_ps <= spread_ps, "tb", $sformatf(
                             "%s: frame %0d of %0d bytes ends %0.3f ns after its window close plus the launch latency",
                             what, i, frame.data.size() + 4, tail_ps / 1000.0)));
      if (sweep_held[port][index]) begin
        longint planned = 0;
        longint rounded = 0;
        int     frames_in = 0;
        for (int k = index; k < first + frames.size() && train_open[port][k] == train_open[port][index]; k++) begin
          planned += sweep_occupancy(port, train_length[port][k]);
          rounded += (sweep_occupancy(port, train_length[port][k]) + 999) / 1000 * 1000;
          frames_in++;
        end
        lq_tb_log::note("tb", $sformatf(
                        "%s: window of %0d ns for %0d frames, %0.3f ns over their planned occupancies, which rounded up to the nanosecond one by one add %0.3f ns",
                        what, train_close[port][index] - train_open[port][index], frames_in,
                        ((train_close[port][index] - train_open[port][index]) * 1000 - planned) / 1000.0,
                        (rounded - planned) / 1000.0));
        train_result(kind, 2, port, error_ps);
        void'(check_sfd_on_time(port, frame.sfd_time, open, $sformatf("held frame %0d of %s", i, what)));
      end else begin
        if (round_kind[port][round] == TRAIN_KIND_DEFICIT) begin
          deficit = deficit + 12 - frame.gap_before < 0 ? 0 : deficit + 12 - frame.gap_before;
          if (deficit > train_deficit_most) train_deficit_most = deficit;
          if (deficit >= 3) train_deficit_full++;
        end
        if (frame.gap_before > train_widest_gap[kind]) train_widest_gap[kind] = frame.gap_before;
        if (frame.gap_before > (port < GMII_PORTS ? 12 : 15))
          lq_tb_log::note("tb", $sformatf("%s: unheld frame %0d of %0d bytes after a gap of %0d byte times, behind %0d bytes",
                                          what, i, frame.data.size() + 4, frame.gap_before,
                                          seen.size() >= 2 && seen[$-1] != null ? seen[$-1].data.size() + 4 : -1));
      end
    end

    // class 7 frame, held at the close
    if (train_no_class_7) return;
    void'(lq_tb_log::check(held.end_time >= 0 && held.end_time <= count_time_of(open_7) - (TRAIN_HELD_NS - 50), "tb",
                           $sformatf("%s: class 7 frame ended %0.1f ns before its window, not held", what,
                                     count_time_of(open_7) - held.end_time)));
    if (seen.size() >= 2 && seen[$-1] != null)
      void'(lq_tb_log::check(held.end_time > seen[$-1].sfd_time, "tb", $sformatf(
                             "%s: class 7 frame ended before the second last SFD", what)));
    begin
      lq_frame frame = find_tx(port, held);
      if (frame == null) begin
        lq_tb_log::error("tb", $sformatf("%s: class 7 frame did not leave", what));
        return;
      end
      error_ps = launch_error_ps(port, frame.sfd_time, open_7);
      train_result(kind, round_kind[port][round] == TRAIN_KIND_CHAIN ? 1 : 0, port, error_ps);
      void'(check_sfd_on_time(port, frame.sfd_time, open_7, $sformatf("class 7 frame of %0d bytes after %s", frame.data.size() + 4, what)));
      void'(lq_tb_log::check(error_ps <= clock_ps && -error_ps <= clock_ps, "tb", $sformatf(
                             "port %0d: class 7 frame after %s launched %0.3f ns off, more than one port clock", port,
                             what, error_ps / 1000.0)));
    end
  endtask

  function realtime count_time_of(longint count);
    return lq_ref_sched_ps_of(count, now_ps()) / 1000.0;
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  // Trains on 1G ports 1 and 3 and on 10G port 8 (with chains between
  // them there), chains on 1G ports 2 and 6, trains in deficit mode on 10G
  // port 9, all at once. Trains come from an uplink, which feeds two ports,
  // chains to a 1G port from a 1G port of its own, and every class 7 frame
  // from the host. Run with +lq_core_ppm and +lq_tx_ppm, which hold the
  // core clock and every transmit clock at the given offset.
  // +train_slack_ns=N widens every filled window by N ns, to measure how
  // much room a refused frame lacked, and +train_no_class_7 sends no class
  // 7 frame, to show that a refusal is not caused by it.
  task test_sched_train();
    int      ports  [6] = '{1, 3, 2, 6, 8, 9};
    int      sources[6] = '{8, 9, 0, 4, 9, 8};
    longint  span = 400000;
    string   labels[4] = '{"class 7 after trains", "class 7 after chains", "held first frames", "frame end past close"};
    void'($value$plusargs("span_ns=%d", span));
    void'($value$plusargs("train_slack_ns=%d", train_slack_ns));
    train_no_class_7 = $test$plusargs("train_no_class_7");
    if (!$value$plusargs("lq_core_ppm=%f", train_core_ppm) || !$value$plusargs("lq_tx_ppm=%f", train_tx_ppm)) begin
      lq_tb_log::error("tb", "sched_train needs +lq_core_ppm and +lq_tx_ppm");
      return;
    end
    if (!$test$plusargs("simulator_draws")) own_draws();
    power_up_sched();
    host_source.gap_percent = 0;

    foreach (ports[i]) begin
      int kinds[$];
      if (ports[i] == 9) kinds = '{TRAIN_KIND_DEFICIT};
      else if (ports[i] == 8) kinds = '{TRAIN_KIND_TRAIN, TRAIN_KIND_CHAIN};
      else if (ports[i] == 2 || ports[i] == 6) kinds = '{TRAIN_KIND_CHAIN};
      else kinds = '{TRAIN_KIND_TRAIN};
      train_plan(ports[i], sources[i], sources[i] >= GMII_PORTS, kinds, span);
    end
    // Entries first, then the start of each list, 40 us or more ahead.
    foreach (ports[i]) begin
      int        port = ports[i];
      bit [31:0] status;
      for (int k = 0; k < train_masks[port].size(); k++) begin
        reg_write(gate_reg(port, "LIST_ADDR"), k);
        reg_write(gate_reg(port, "LIST_MASK"), train_masks[port][k]);
        reg_write(gate_reg(port, "LIST_IVL"), 32'(train_ivls[port][k]));
        reg_write(gate_reg(port, "LIST_CMD"), 1);
        wait_not_busy(gate_reg(port, "LIST_STATUS"), status);
      end
      reg_write(gate_reg(port, "ADMIN_LEN"), train_masks[port].size());
      reg_write(gate_reg(port, "ADMIN_CYCLE"), 32'(sweep_cycle[port]));
      reg_write(gate_reg(port, "ADMIN_EXT"), 0);
    end
    foreach (ports[i]) begin
      int     port = ports[i];
      longint start = count_now() + 40000 + draw_range(0, 999);
      train_start[port] = start;
      reg_write(gate_reg(port, "ADMIN_BASE_LO"), start[31:0]);
      reg_write(gate_reg(port, "ADMIN_BASE_HI"), start[63:32]);
      reg_write(gate_reg(port, "CHANGE_LO"), start[31:0]);
      reg_write(gate_reg(port, "CHANGE_HI"), start[63:32]);
      reg_write(gate_reg(port, "CMD"), 1);
      gate_enable(port);
      lq_tb_log::note("tb", $sformatf("port %0d from %0d: %0d rounds, %0d frames, %0d entries, cycle %0d ns", port,
                                      sources[i], round_kind[port].size(), train_length[port].size(),
                                      train_masks[port].size(), sweep_cycle[port]));
    end

    foreach (ports[i]) begin
      automatic int port = ports[i];
      fork
        if (port < GMII_PORTS) train_watch_gmii(port);
        else train_watch_xgmii(port);
      join_none
    end
    fork
      begin
        foreach (ports[i]) begin
          automatic int port = ports[i];
          fork
            train_run(port);
          join_none
        end
        wait fork;
      end
    join

    // A frame refused from its window leaves in the next cycle.
    begin
      longint longest = 0;
      foreach (ports[i]) if (sweep_cycle[ports[i]] > longest) longest = sweep_cycle[ports[i]];
      end_check(.timeout((longest + 100000) * 1ns));
    end

    for (int kind = 0; kind < 2; kind++) begin
      real spread = lq_ref_sched_launch_spread(kind) / 1000.0;
      for (int what = 0; what < 4; what++) begin
        string name = $sformatf("%s, core %0.0f ppm, transmit %0.0f ppm: %s", kind == 0 ? "1G" : "10G",
                                train_core_ppm, train_tx_ppm, labels[what]);
        if (train_no_class_7 && what < 2) continue;
        if (!lq_tb_log::check(train_result_count[kind][what] > 0, "tb", $sformatf("%s: none measured", name))) continue;
        lq_tb_log::note("tb", $sformatf("%s: %0d, worst %0.3f ns on port %0d (target %0.3f ns)", name,
                                        train_result_count[kind][what], train_result_worst[kind][what] / 1000.0,
                                        train_result_port[kind][what], spread));
      end
      lq_tb_log::note("tb", $sformatf("%s: %0d frames refused from their windows, widest gap before an unheld frame %0d byte times",
                                      kind == 0 ? "1G" : "10G", sweep_refused[kind], train_widest_gap[kind]));
    end
    lq_tb_log::note("tb", $sformatf("trains in deficit mode: deficit idle count up to %0d bytes, %0d frames started at 3",
                                    train_deficit_most, train_deficit_full));
  endtask
