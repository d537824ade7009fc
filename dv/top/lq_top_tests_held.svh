// ============================================================================
// lq_top_tests_held.svh : held frames at enable, past changes, late windows
// ============================================================================
// Included in the body of lq_top_latency.

  // ==========================================================================
  // Schedule count
  // ==========================================================================
  // The scheduling versions of sched_now and wait_sched, which the stream
  // gate tests replace for every test below lq_top_tests.
  function longint count_now();
    return ctl.schedule_ns;
  endfunction

  task wait_count(longint target);
    while (target - ctl.schedule_ns > 200) #((target - ctl.schedule_ns - 100) * 1ns);
    while (ctl.schedule_ns < target) @(posedge ctl.clk);
  endtask

  // ==========================================================================
  // Pins of a port whose transmit enable is cleared
  // ==========================================================================
  lq_cut_record       cut_records [PORTS][$];
  int                 wire_bytes  [PORTS];
  int                 cut_count   [PORTS];
  realtime            cleared_at  [PORTS];
  realtime            cut_sfd     [PORTS];
  mailbox #(lq_frame) enable_seen [PORTS];
  byte unsigned       cut_buffer  [4096];

  // Bytes after the SFD of the frame on the GMII pins, and the bytes before
  // its first tx_er byte when it ends with one.
  task watch_gmii_cuts(int port);
    virtual lq_gmii_if vif = gmii_tx[port].vif;
    lq_cut_record      record;
    bit                in_frame;
    bit                after_sfd;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1 || vif.valid !== 1'b1) begin
        if (in_frame && record.errors > 0) begin
          record.end_time = $realtime;
          cut_records[port].push_back(record);
        end
        in_frame         = 0;
        after_sfd        = 0;
        wire_bytes[port] = -1;
        continue;
      end
      if (!in_frame) begin
        in_frame = 1;
        record   = new();
      end
      if (!after_sfd) begin
        if (vif.data == SFD_BYTE) begin
          after_sfd        = 1;
          wire_bytes[port] = 0;
        end
        continue;
      end
      if (vif.error === 1'b1) record.errors++;
      else if (record.errors > 0) record.after_error++;
      else record.data.push_back(vif.data);
      wire_bytes[port]++;
    end
  endtask

  // The same on XGMII, where an error character ends the data.
  task watch_xgmii_cuts(int port);
    virtual lq_xgmii_if vif = xgmii_tx[port-GMII_PORTS].vif;
    lq_cut_record       record;
    int                 state;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        state            = 0;
        wire_bytes[port] = -1;
        continue;
      end
      for (int lane = 0; lane < 8; lane++) begin
        byte unsigned value = vif.data[8*lane+:8];
        bit           control = vif.ctrl[lane];
        case (state)
          0:
          if (control && value == XGMII_START) begin
            state  = 1;
            record = new();
          end
          1:
          if (!control && value == SFD_BYTE) begin
            state            = 2;
            wire_bytes[port] = 0;
          end else if (control) state = 0;
          default: begin
            if (control && value == XGMII_END) begin
              if (record.errors > 0) begin
                record.end_time = $realtime;
                cut_records[port].push_back(record);
              end
              state            = 0;
              wire_bytes[port] = -1;
            end else if (control && value == XGMII_ERROR) begin
              record.errors++;
            end else if (record.errors > 0) begin
              record.after_error++;
            end else begin
              record.data.push_back(value);
              wire_bytes[port]++;
            end
          end
        endcase
      end
    end
  endtask

  // A cut frame ends with exactly one tx_er byte on GMII, or seven error
  // characters and a terminate on XGMII, right after its last data byte
  // (interface specification, section 11.5). Its bytes must be the start of
  // a frame that may leave, and it counts in TX_ABORT and LQ_EGR_ABORTS.
  task take_cut(int port, lq_cut_record record, realtime sfd_time);
    int errors_expected = port < GMII_PORTS ? 1 : 7;
    int length = record.data.size() < 4096 ? record.data.size() : 4096;
    cut_count[port]++;
    cut_sfd[port] = sfd_time;
    lq_tb_log::note("tb", $sformatf("port %0d: frame cut after %0d bytes, %0d error %s, %0.1f ns after the clear",
                                    port, record.data.size(), record.errors, port < GMII_PORTS ? "bytes" : "characters",
                                    record.end_time - cleared_at[port]));
    void'(lq_tb_log::check(cleared_at[port] >= 0 && record.end_time > cleared_at[port], "tb", $sformatf(
                           "port %0d: frame cut without a clear of its transmit enable", port)));
    void'(lq_tb_log::check(record.errors == errors_expected && record.after_error == 0, "tb", $sformatf(
                           "port %0d: cut frame ends with %0d error %s and %0d bytes after them, expected %0d and 0",
                           port, record.errors, port < GMII_PORTS ? "bytes" : "characters", record.after_error,
                           errors_expected)));
    for (int i = 0; i < length; i++) cut_buffer[i] = record.data[i];
    board.sync();
    void'(lq_tb_log::check(lq_ref_tx_cut(port, cut_buffer, length) == 0, "tb", lq_ref_error()));
    lq_tb_log::reached(port < GMII_PORTS ? "gmii_tx_enable_cut" : "xgmii_tx_enable_cut");
  endtask

  // Frames of the port go to the model here: a frame that ends in an error
  // is the cut frame of the monitor, every other one a whole frame.
  task forward_enable(int port);
    lq_frame frame;
    forever begin
      enable_seen[port].get(frame);
      #1ps;
      if (frame.errors != "" && cut_records[port].size() > 0) begin
        take_cut(port, cut_records[port].pop_front(), frame.sfd_time);
        continue;
      end
      tx_count[port]++;
      board.tx(frame);
    end
  endtask

  task attach_enable_port(int port);
    enable_seen[port] = new();
    wire_bytes[port]  = -1;
    cleared_at[port]  = -1;
    if (port < GMII_PORTS) gmii_tx[port].observer = enable_seen[port];
    else xgmii_tx[port-GMII_PORTS].observer = enable_seen[port];
    fork
      if (port < GMII_PORTS) watch_gmii_cuts(port);
      else watch_xgmii_cuts(port);
      forward_enable(port);
    join_none
  endtask

  function void set_quiet(int port, bit quiet);
    if (port < GMII_PORTS) gmii_tx[port].quiet = quiet;
    else xgmii_tx[port-GMII_PORTS].quiet = quiet;
  endfunction

  // The transmit model reports the faults of a cut frame only as notes,
  // from the clear until the frame on the wire then has ended.
  task transmit_enable(int port, bit enable);
    string mac_ctrl = $sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_CTRL", port);
    if (!enable) begin
      set_quiet(port, 1);
      cleared_at[port] = $realtime;
      reg_write(mac_ctrl, 32'h1);
      lq_tb_log::note("tb", $sformatf("port %0d: transmit enable cleared, %0d bytes of a frame on the wire", port,
                                      wire_bytes[port]));
      fork
        begin
          #(200ns);
          while (wire_bytes[port] >= 0) #(10ns);
          #(100ns);
          set_quiet(port, 0);
        end
      join_none
    end else begin
      reg_write(mac_ctrl, 32'h3);
      lq_tb_log::note("tb", $sformatf("port %0d: transmit enabled again", port));
    end
  endtask

  // ==========================================================================
  // Held launches, frame by frame
  // ==========================================================================
  function longint launch_nominal_ps(int port);
    longint low;
    longint high;
    longint mean;
    longint nominal;
    void'(lq_ref_sched_launches(port < GMII_PORTS ? 0 : 1, low, high, mean, nominal));
    return nominal;
  endfunction

  // Checks that sent left with its SFD within the launch spread of the
  // window opening at the schedule count open, plus the launch latency, as
  // the model maps the count to simulation time and gives both.
  function bit check_on_time(int port, lq_frame sent, longint open, string what);
    lq_frame seen = find_tx(port, sent);
    if (seen == null) begin
      lq_tb_log::error("tb", $sformatf("port %0d: %s (%s) did not leave in the window opening at %0.1f ns", port, what,
                                       sent.name, lq_ref_sched_ps_of(open, now_ps()) / 1000.0));
      return 0;
    end
    return check_sfd_on_time(port, seen.sfd_time, open, what);
  endfunction

  function longint launch_error_ps(int port, realtime sfd_time, longint open);
    return lq_scoreboard::to_ps(sfd_time) - lq_ref_sched_ps_of(open, now_ps()) - launch_nominal_ps(port);
  endfunction

  function bit check_sfd_on_time(int port, realtime sfd_time, longint open, string what);
    longint open_ps = lq_ref_sched_ps_of(open, now_ps());
    longint error_ps = launch_error_ps(port, sfd_time, open);
    longint spread_ps = lq_ref_sched_launch_spread(port < GMII_PORTS ? 0 : 1);
    lq_tb_log::note("tb", $sformatf("port %0d: %s left %0.3f ns after its window opened, %0.3f ns off nominal", port,
                                    what, sfd_time - open_ps / 1000.0, error_ps / 1000.0));
    return lq_tb_log::check(error_ps <= spread_ps && -error_ps <= spread_ps, "tb", $sformatf(
                            "port %0d: %s launched %0.3f ns off window open plus the launch latency", port, what,
                            error_ps / 1000.0));
  endfunction

  // ==========================================================================
  // Transmit enable with held frames
  // ==========================================================================
  // Port 3 (1G, cycle of a 2 us class 7 window and a best-effort window for
  // 1,200 bytes) and port 8 (10G, 1 us and 4 us) carry long best-effort
  // frames and one class 7 frame a cycle, posted after the previous window
  // closed, so each is held for its own window. On each port the transmit
  // enable is cleared once in the middle of a best-effort frame while a class
  // 7 frame waits for its window, and once 80 ns before a window opens, when
  // its held frame is staged at the transmit MAC. Each time the enable is set
  // again a cycle or two later, and the class 7 frames posted once the
  // backlog has left must each launch on time in their own window.
  task enable_run(int port);
    int      gmii = port < GMII_PORTS;
    int      be_source = gmii ? 4 : 9;
    int      held_source = gmii ? 5 : HOST;
    longint  window = gmii ? 2000 : 1000;
    longint  best_effort = gmii ? lq_ref_sched_occupancy(port, 1196) / 1000 + 1000 : 4000;
    longint  cycle = window + best_effort;
    longint  post_ahead = best_effort - 1300;
    longint  start;
    longint  open;
    bit      cut_tried;
    lq_frame held;
    lq_frame staged;
    int      delay;

    start = change_ahead(cycle);
    gate_list(port, '{8'h80, 8'h7F}, '{window, best_effort}, start, cycle, 0, start);
    gate_enable(port);
    start_flow(be_source, port, gmii ? 800 : 1000, gmii ? 1200 : 1522);
    lq_tb_log::note("tb", $sformatf("port %0d: cycle %0d ns, class 7 window %0d ns", port, cycle, window));
    open = start + cycle;

    // warm-up, then the clear in the middle of a best-effort frame
    for (int round = 0; round < 10 && !cut_tried; round++, open += cycle) begin
      wait_count(open - post_ahead);
      held_frame(port, held_source, held);
      if (round < 2) continue;
      wait_count(open - post_ahead + 1000);
      while (count_now() < open - 800 && !(wire_bytes[port] >= 100 && wire_bytes[port] <= (gmii ? 500 : 300)))
        @(posedge ctl.clk);
      if (count_now() >= open - 800) continue;
      transmit_enable(port, 0);
      cut_tried = 1;
    end
    if (!lq_tb_log::check(cut_tried, "tb", $sformatf("port %0d: no best-effort frame to cut was found", port))) return;

    // two more held frames queue while the transmitter is off
    for (int round = 0; round < 2; round++, open += cycle) begin
      wait_count(open - post_ahead);
      held_frame(port, held_source, held);
    end
    wait_count(open - post_ahead);
    transmit_enable(port, 1);
    void'(lq_tb_log::check(cut_count[port] == 1, "tb", $sformatf(
                           "port %0d: %0d frames cut by the clear in mid-frame, expected 1", port, cut_count[port])));

    // every held frame after the backlog on time
    open += 3 * cycle;
    for (int later = 0; later < 3; later++, open += cycle) begin
      wait_count(open - post_ahead);
      held_frame(port, held_source, held);
      wait_count(open + window + 100);
      void'(check_on_time(port, held, open, $sformatf("held frame %0d after the mid-frame clear", later)));
    end

    // The clear between frames, with the held frame staged at the MAC. The
    // frame is sent whole at its launch or cut and started at its launch. If
    // it had not reached the MAC, it was discarded or, if not yet handed to
    // the egress, leaves in the window after the enable is set again.
    wait_count(open - post_ahead);
    held_frame(port, held_source, staged);
    wait_count(open - 80);
    delay         = bus.max_delay;
    bus.max_delay = 0;
    transmit_enable(port, 0);
    bus.max_delay = delay;
    lq_tb_log::note("tb", $sformatf("port %0d: clear answered %0d ns before the window opens", port,
                                    open - count_now()));
    wait_count(open + cycle - 1000);
    transmit_enable(port, 1);
    wait_count(open + 2 * cycle - post_ahead);
    if (cut_count[port] == 2) void'(check_sfd_on_time(port, cut_sfd[port], open, "the staged frame, cut"));
    else if (find_tx(port, staged) == null)
      lq_tb_log::note("tb", $sformatf("port %0d: the staged held frame neither left nor was cut, so discarded", port));
    else if (find_tx(port, staged).sfd_time < lq_ref_sched_ps_of(open + cycle, now_ps()) / 1000.0)
      void'(check_on_time(port, staged, open, "the staged frame"));
    else void'(check_on_time(port, staged, open + cycle, "the staged frame, in the window after the enable"));
    open += 2 * cycle;

    for (int later = 0; later < 3; later++, open += cycle) begin
      wait_count(open - post_ahead);
      held_frame(port, held_source, held);
      wait_count(open + window + 100);
      void'(check_on_time(port, held, open, $sformatf("held frame %0d after the clear between frames", later)));
    end
  endtask

  // Class 7 frame to port. Host frames are direct, because the host port is
  // not a member of VLAN 1 in these tests.
  task held_frame(int port, int source, output lq_frame frame);
    frame = class_frame($urandom_range(64, 200), port, source, 7);
    if (source == HOST) frame.tuser = {48'd0, 1'b1, 2'b00, 3'd7, 10'(1 << port)};
    send(source, frame);
  endtask

  task test_tx_enable();
    bit [31:0] data;
    int        ports[2] = '{3, 8};
    power_up_sched();
    foreach (ports[i]) attach_enable_port(ports[i]);
    fork
      enable_run(ports[0]);
      enable_run(ports[1]);
    join
    stop_flows();
    end_check();

    // what the counters say about the cut frames
    foreach (ports[i]) begin
      int port = ports[i];
      reg_read($sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_RMON + 4 * LQ_RMON_TX_ABORT", port), data);
      void'(lq_tb_log::check(data == cut_count[port], "tb", $sformatf(
                             "port %0d: TX_ABORT %0d, frames cut at the pins %0d", port, data, cut_count[port])));
      reg_read($sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_RMON + 4 * LQ_RMON_TX_FRAMES", port), data);
      void'(lq_tb_log::check(data == tx_count[port], "tb", $sformatf(
                             "port %0d: TX_FRAMES %0d, whole frames at the pins %0d", port, data, tx_count[port])));
      // each clear cuts at most one frame and discards at most two
      reg_read($sformatf("LQ_UNIT_EGR + LQ_EGR_PORT(%0d) + LQ_EGR_ABORTS", port), data);
      void'(lq_tb_log::check(data >= cut_count[port] && data <= cut_count[port] + 4, "tb", $sformatf(
                             "port %0d: LQ_EGR_ABORTS %0d after two clears that cut %0d frames", port, data,
                             cut_count[port])));
    end
    report_launches(0, 8);
    report_launches(1, 8);
  endtask

  // ==========================================================================
  // Change time in the past
  // ==========================================================================
  // List A (class 7 window, then classes 0 to 5) runs on the port with
  // best-effort and class 7 traffic. List B (class 6 window, then classes 0
  // to 4) is requested with a change time 50 us in the past, its base placed
  // so that B's first cycle start after the change time lies 2 to 3 us
  // beyond it. A past change time is taken as the request time plus 36,864
  // ns, so B must take over at that cycle start, neither earlier nor later.
  // Then A is requested again with a change time 1 ns in the past. Gate
  // states are polled against the model, the pending flag must be clear once
  // the new list has started, and one held frame of the new list's gated
  // class must leave on time in each of its first three windows.
  //
  // The old list runs until the new list's first cycle start, so each list
  // keeps the other's gated class closed throughout. Otherwise the held frame
  // posted after the change time could leave in the old list, depending on
  // the best-effort frame on the wire. Class 5 is open in A only, so the two
  // lists differ at every instant of that stretch, and gate states must be
  // compared there.
  bit class_stop[PORTS];

  task request_past(int port, bit [7:0] masks[$], longint intervals[$], longint cycle, longint past,
                    output longint first_start, output longint change_latest);
    bit [31:0] status;
    longint    base;
    longint    change;
    longint    asked;
    int        delay;
    foreach (masks[i]) begin
      reg_write(gate_reg(port, "LIST_ADDR"), i);
      reg_write(gate_reg(port, "LIST_MASK"), masks[i]);
      reg_write(gate_reg(port, "LIST_IVL"), 32'(intervals[i]));
      reg_write(gate_reg(port, "LIST_CMD"), 1);
      wait_not_busy(gate_reg(port, "LIST_STATUS"), status);
    end
    reg_write(gate_reg(port, "ADMIN_LEN"), masks.size());
    reg_write(gate_reg(port, "ADMIN_CYCLE"), 32'(cycle));
    reg_write(gate_reg(port, "ADMIN_EXT"), 0);

    // The change time used is the request time plus 36,864 ns. The last
    // five writes take about 150 ns, so allowing 1 us for them puts the
    // first cycle start at or after it 2 to 3 us later, with no earlier
    // cycle start in range. The command write answers without bready delay.
    asked         = count_now();
    change_latest = asked + 36864 + 1000;
    first_start   = change_latest + 2000;
    base          = first_start - 20 * cycle;
    change        = asked - past;
    reg_write(gate_reg(port, "ADMIN_BASE_LO"), base[31:0]);
    reg_write(gate_reg(port, "ADMIN_BASE_HI"), base[63:32]);
    reg_write(gate_reg(port, "CHANGE_LO"), change[31:0]);
    reg_write(gate_reg(port, "CHANGE_HI"), change[63:32]);
    delay         = bus.max_delay;
    bus.max_delay = 0;
    reg_write(gate_reg(port, "CMD"), 1);
    bus.max_delay = delay;
    void'(lq_tb_log::check(count_now() + 36864 <= change_latest, "tb", $sformatf(
                           "port %0d: the request took %0d ns, more than the 1 us allowed", port, count_now() - asked)));
    lq_tb_log::note("tb", $sformatf(
                    "port %0d: change requested with its time %0d ns in the past, %0d ns before a cycle start of the new list",
                    port, count_now() - change, first_start - count_now()));
  endtask

  task class_sender(int source, int port, int klass, longint period);
    flows_running++;
    while (!class_stop[port]) begin
      send(source, class_frame($urandom_range(64, 100), port, source, klass));
      wait_count(count_now() + period);
    end
    flows_running--;
  endtask

  task past_change_run(int port);
    int        gmii = port < GMII_PORTS;
    int        source = gmii ? 7 : 1;
    longint    cycle_a = gmii ? 8000 : 5000;
    longint    cycle_b = 6000;
    longint    window_a = gmii ? 1500 : 1000;
    longint    window_b = gmii ? 1200 : 800;
    longint    pasts[2] = '{50000, 1};
    longint    start;
    bit [31:0] status;

    start = change_ahead(cycle_a);
    gate_list(port, '{8'h80, 8'h3F}, '{window_a, cycle_a - window_a}, start, cycle_a, 0, start);
    gate_enable(port);
    start_flow(gmii ? 0 : 8, port, 64, gmii ? 500 : 1000);
    class_stop[port] = 0;
    fork
      class_sender(source, port, 7, cycle_a);
    join_none
    wait_count(start + 2 * cycle_a + 1000);
    check_switched(port, cycle_a, "the first change");
    lq_tb_log::note("tb", $sformatf("port %0d: list A runs with a cycle of %0d ns", port, cycle_a));
    class_stop[port] = 1;
    wait_count(count_now() + 2 * cycle_a);

    foreach (pasts[i]) begin
      longint  cycle = i == 0 ? cycle_b : cycle_a;
      longint  window = i == 0 ? window_b : window_a;
      int      klass = i == 0 ? 6 : 7;
      longint  open;
      longint  change;
      lq_frame held;
      if (i == 0) request_past(port, '{8'h40, 8'h1F}, '{window_b, cycle_b - window_b}, cycle_b, pasts[i], open, change);
      else request_past(port, '{8'h80, 8'h3F}, '{window_a, cycle_a - window_a}, cycle_a, pasts[i], open, change);
      fork
        watch_gates(port, open + 3 * cycle, change, open);
      join_none

      // the first held frame arrives after the change time, before the new list starts
      wait_count(change);
      held = class_frame(64, port, source, klass);
      send(source, held);
      wait_count(open + 500);
      gate_status(port, status);
      void'(lq_tb_log::check(status[0] == 0, "tb", $sformatf(
                             "port %0d: change with a past change time still pending 500 ns after the new list's first cycle start",
                             port)));
      for (int k = 0; k < 3; k++) begin
        if (k > 0) begin
          wait_count(open + (k - 1) * cycle + window + 200);
          held = class_frame($urandom_range(64, 100), port, source, klass);
          send(source, held);
        end
        wait_count(open + k * cycle + window + 100);
        void'(check_on_time(port, held, open + k * cycle, $sformatf(
                            "class %0d frame in window %0d of the list requested %0d ns late", klass, k, pasts[i])));
      end
      wait_count(open + 3 * cycle + 1000);
      check_switched(port, cycle, $sformatf("the change %0d ns in the past", pasts[i]));
    end
  endtask

  task test_gate_past();
    power_up_sched();
    past_change_run(6);
    stop_flows();
    past_change_run(9);
    stop_flows();
    end_check();
    report_launches(0, 4);
    report_launches(1, 4);
  endtask

  // ==========================================================================
  // Late window
  // ==========================================================================
  // The class 7 gate of the port is closed 4,749 ns, open one nanosecond
  // less than the occupancy O of an 809-byte frame, closed 1,624 ns, open
  // O + 200 ns and closed 3,000 ns. Each 809-byte class 7 frame starts to
  // arrive 200 to 290 ns into a cycle, so it cannot fit the first window and
  // waits about 6.8 us for the second, which opens well past the frame's
  // latest presentation time. Ports 8 and 9 take their frames from each
  // other and port 1 from port 0, all three at once.
  localparam int LATE_LENGTH = 809;

  task late_window_round(int port, int source, longint start, longint cycle, longint short_window, int frames);
    longint  open;
    lq_frame sent[$];
    for (int k = 0; k < frames; k++) begin
      lq_frame frame = class_frame(LATE_LENGTH, port, source, 7);
      wait_count(start + (k + 1) * cycle + 200 + 30 * k);
      send(source, frame);
      sent.push_back(frame);
    end
    open = start + 4749 + short_window + 1624;
    wait_count(open + frames * cycle + 2 * short_window);
    foreach (sent[k])
      void'(check_on_time(port, sent[k], open + (k + 1) * cycle, $sformatf(
                          "%0d-byte class 7 frame %0d in the second window", LATE_LENGTH, k)));
  endtask

  task test_sched_late_window();
    int     ports  [3] = '{8, 9, 1};
    int     sources[3] = '{9, 8, 0};
    int     frames [3] = '{4, 4, 3};
    longint cycles [3];
    longint shorts [3];
    longint start;
    power_up_sched();

    start = count_now() + 40000 + draw_range(0, 999);
    foreach (ports[i]) begin
      longint occupancy = (lq_ref_sched_occupancy(ports[i], egress_length(LATE_LENGTH)) + 999) / 1000;
      shorts[i] = occupancy - 1;
      cycles[i] = 4749 + shorts[i] + 1624 + occupancy + 200 + 3000;
      gate_list(ports[i], '{8'h00, 8'h80, 8'h00, 8'h80, 8'h00}, '{4749, shorts[i], 1624, occupancy + 200, 3000},
                start, cycles[i], 0, start);
      lq_tb_log::note("tb", $sformatf("port %0d: occupancy %0d ns, cycle %0d ns, second window at %0d ns", ports[i],
                                      occupancy, cycles[i], 4749 + shorts[i] + 1624));
    end
    foreach (ports[i]) gate_enable(ports[i]);

    fork
      late_window_round(ports[0], sources[0], start, cycles[0], shorts[0], frames[0]);
      late_window_round(ports[1], sources[1], start, cycles[1], shorts[1], frames[1]);
      late_window_round(ports[2], sources[2], start, cycles[2], shorts[2], frames[2]);
    join
    end_check();
    report_launches(0, frames[2]);
    report_launches(1, frames[0] + frames[1]);
  endtask
