// ============================================================================
// lq_top_tests_step_handoff.svh : time steps while held frames are handed over
// ============================================================================
// Included in the body of lq_top_latency.

  // ==========================================================================
  // Plan
  // ==========================================================================
  // Every Ethernet port runs the same list, class 7 closed for 4,000 ns and
  // then open for 3,000 ns, in cycles of 7,000 ns. The ports are paired (0
  // with 1 and so on up to 8 with 9), and at the start of a cycle each sends
  // its partner three class 7 frames, the first two of 64 bytes. Selection
  // holds the first frame of a port about LQ_TSEL_LEAD before the window
  // opens and chooses the second as soon as the egress has taken the first,
  // so two held frames of every port are in flight at once. The windows of
  // nine ports open one core cycle apart, so a step lands at a different
  // point of the hand-off on each of them. A step lands up to 40 core
  // cycles after its write, and the writes are aimed from 82 ns before to
  // 30 ns after the first frame of the reference port becomes eligible.
  // The window of the tenth port opens 160 ns after the reference, late
  // enough that no frame of it is eligible when most steps land.
  //
  // A step discards every held frame not yet launched, also one chosen
  // before the step and handed to the egress after it (interface
  // specification, section 11.3). The third frame cannot be chosen before
  // the first has reached the MAC (section 11.1), so a step discards at
  // most the first two frames of a port, in queue order. Every other frame
  // must leave in the first window of the restarted list (section 10.3)
  // within the fixed latency of section 12.3, and LQ_EGR_STEP_DROPS must
  // count exactly the frames that did not leave.
  localparam longint HANDOFF_CYCLE   = 7000;
  localparam longint HANDOFF_CLOSED  = 4000;
  localparam longint HANDOFF_OPEN    = 3000;
  localparam longint HANDOFF_LEAD    = 2000;
  localparam longint HANDOFF_SPACING = 3;
  localparam longint HANDOFF_CONTROL = 160;
  localparam longint HANDOFF_POST    = 150;
  localparam longint HANDOFF_RESTART = 8192;
  localparam longint HANDOFF_LAND    = 124;
  localparam longint HANDOFF_CHOICE  = 24;

  // ports by the rank of their window opening, and what each step did
  int        handoff_order     [ETH_PORTS] = '{8, 0, 3, 9, 5, 1, 6, 2, 7, 4};
  longint    handoff_shift     [ETH_PORTS];
  longint    handoff_base;
  bit [31:0] handoff_counted   [ETH_PORTS];
  int        handoff_gone      [ETH_PORTS];
  int        handoff_pairs     [2];
  int        handoff_sure      [2];
  lq_frame   handoff_frames    [ETH_PORTS][$];
  lq_frame   handoff_lost      [$];
  int        handoff_lost_port [$];

  // First cycle start of the reference list, the one without a shift
  function longint handoff_reference(longint count);
    return handoff_start(handoff_order[0], count);
  endfunction

  // First cycle start of a port's list at or after count
  function longint handoff_start(int port, longint count);
    longint since = count - handoff_base - handoff_shift[port];
    longint cycles = since >= 0 ? (since + HANDOFF_CYCLE - 1) / HANDOFF_CYCLE : -((-since) / HANDOFF_CYCLE);
    return handoff_base + handoff_shift[port] + cycles * HANDOFF_CYCLE;
  endfunction

  // Serial of make_frame at byte 18 of a sent frame, which is tagged, and
  // at byte 14 of a frame seen at egress, which is not
  function bit [31:0] handoff_serial(lq_frame frame, int offset);
    if (frame.data.size() < offset + 4) return 32'hFFFF_FFFF;
    return {frame.data[offset], frame.data[offset+1], frame.data[offset+2], frame.data[offset+3]};
  endfunction

  function int handoff_seen(int port, lq_frame sent);
    lq_frame   seen[$] = port < GMII_PORTS ? gmii_tx[port].frames : xgmii_tx[port-GMII_PORTS].frames;
    bit [31:0] serial = handoff_serial(sent, 18);
    int        count;
    foreach (seen[i]) if (handoff_serial(seen[i], 14) == serial) count++;
    return count;
  endfunction

  // ==========================================================================
  // Lists
  // ==========================================================================
  task handoff_lists();
    bit [31:0] data;
    longint    latest;
    int        delay = bus.max_delay;
    foreach (handoff_order[rank])
      handoff_shift[handoff_order[rank]] = rank == ETH_PORTS - 1 ? HANDOFF_CONTROL : rank * HANDOFF_SPACING;
    handoff_base = count_now() + 60000 + draw_range(0, HANDOFF_CYCLE - 1);

    // A change time closer than 36,864 ns to its request starts the list at
    // a later cycle start of the same base, so the ports stay aligned.
    bus.max_delay = 0;
    for (int port = 0; port < ETH_PORTS; port++) begin
      longint base = handoff_base + handoff_shift[port];
      gate_list(port, '{8'h00, 8'h80}, '{HANDOFF_CLOSED, HANDOFF_OPEN}, base, HANDOFF_CYCLE, 0, base);
      gate_enable(port);
    end
    bus.max_delay = delay;
    latest = count_now() + 36864 + HANDOFF_CYCLE;
    if (latest < handoff_base + HANDOFF_CYCLE) latest = handoff_base + HANDOFF_CYCLE;
    wait_count(latest + 1000);

    for (int port = 0; port < ETH_PORTS; port++) begin
      gate_status(port, data);
      void'(lq_tb_log::check(data[0] == 0, "tb", $sformatf("port %0d: list change still pending", port)));
      reg_read(gate_reg(port, "OPER_CYCLE"), data);
      void'(lq_tb_log::check(data == 32'(HANDOFF_CYCLE), "tb", $sformatf(
                             "port %0d: operational cycle %0d, expected %0d", port, data, HANDOFF_CYCLE)));
      reg_read($sformatf("LQ_UNIT_TSEL + LQ_TSEL_PORT(%0d) + LQ_TSEL_LEAD", port), data);
      void'(lq_tb_log::check(data == 32'(HANDOFF_LEAD), "tb", $sformatf(
                             "port %0d: LQ_TSEL_LEAD %0d, expected %0d", port, data, HANDOFF_LEAD)));
    end
    reg_write("LQ_UNIT_CSR + LQ_IRQ_STATUS", 32'h40);
    lq_tb_log::note("tb", $sformatf("class 7 windows of ports open %0d ns apart, port %0d %0d ns after the first",
                                    HANDOFF_SPACING, handoff_order[ETH_PORTS-1], HANDOFF_CONTROL));
  endtask

  // ==========================================================================
  // Frames of one cycle
  // ==========================================================================
  // Posted once every port's window of the cycle before has closed. The
  // third frame of a port may be longer, because it is never in flight. It
  // also leaves behind any frame that a step discards, which tells the
  // model that the frames ahead of it in the queue are gone.
  task handoff_post(longint start);
    wait_count(start + HANDOFF_CONTROL + HANDOFF_POST);
    for (int port = 0; port < ETH_PORTS; port++) begin
      handoff_frames[port].delete();
      for (int index = 0; index < 3; index++) begin
        lq_frame frame = class_frame(index < 2 ? 64 : draw_range(64, 128), port, port ^ 1, 7);
        handoff_frames[port].push_back(frame);
        send(port ^ 1, frame);
      end
    end
  endtask

  // The frames of a port that left, from the first, against a window: the
  // first on time, every one within the window plus the launch latency, in
  // queue order and once.
  function void handoff_check_left(int port, int first, longint open, string what);
    longint  close_ps = lq_ref_sched_ps_of(open + HANDOFF_OPEN, now_ps());
    longint  limit_ps = close_ps + launch_nominal_ps(port) + lq_ref_sched_launch_spread(port < GMII_PORTS ? 0 : 1);
    realtime last_sfd = 0;
    for (int index = first; index < handoff_frames[port].size(); index++) begin
      lq_frame sent = handoff_frames[port][index];
      lq_frame seen = find_tx(port, sent);
      if (seen == null) begin
        lq_tb_log::error("tb", $sformatf("port %0d: frame %0d (%s) did not leave %s", port, index, sent.name, what));
        continue;
      end
      if (index == first) void'(check_sfd_on_time(port, seen.sfd_time, open, $sformatf("frame %0d %s", index, what)));
      void'(lq_tb_log::check(lq_scoreboard::to_ps(seen.sfd_time) <= limit_ps, "tb", $sformatf(
                             "port %0d: frame %0d %s left at %0.1f ns, after its window plus the launch latency",
                             port, index, what, seen.sfd_time)));
      void'(lq_tb_log::check(seen.sfd_time > last_sfd, "tb", $sformatf("port %0d: frame %0d %s left out of order",
                                                                       port, index, what)));
      void'(lq_tb_log::check(handoff_seen(port, sent) == 1, "tb", $sformatf(
                             "port %0d: frame %0d %s left %0d times", port, index, what, handoff_seen(port, sent))));
      last_sfd = seen.sfd_time;
    end
  endfunction

  // ==========================================================================
  // One cycle without a step
  // ==========================================================================
  task handoff_plain();
    longint start = handoff_reference(count_now() + 500);
    handoff_post(start);
    wait_count(start + HANDOFF_CONTROL + HANDOFF_CYCLE + 500);
    for (int port = 0; port < ETH_PORTS; port++)
      handoff_check_left(port, 0, start + handoff_shift[port] + HANDOFF_CLOSED, "without a step");
  endtask

  // ==========================================================================
  // One cycle with a step
  // ==========================================================================
  // The step is written aim ns after the first frame of the reference port
  // (shift 0) became eligible. It lands within 40 core cycles of the write
  // (section 16). A port whose first frame was eligible eight cycles before
  // the write has surely chosen it before the step, so that frame must be
  // discarded. The eight cycles allow for the count that selection compares
  // to lag the time base. A port whose frames become eligible only after
  // the latest landing holds none at the step, so every frame must leave.
  task handoff_step(int round, longint offset, longint aim);
    longint  start = handoff_reference(count_now() + 500);
    longint  write_lo;
    longint  write_hi;
    longint  write_ps;
    longint  opens[ETH_PORTS];
    longint  last_close = 0;
    int      delay;
    int      direction = offset < 0;
    int      sure_ports;

    time_operand(offset < 0 ? -offset : offset, offset < 0);
    handoff_post(start);
    wait_count(start + HANDOFF_CLOSED - HANDOFF_LEAD + aim);
    delay         = bus.max_delay;
    bus.max_delay = 0;
    write_lo      = count_now() - 3;
    write_ps      = now_ps();
    time_step_go();
    write_hi      = write_lo + 6 + (now_ps() - write_ps + 999) / 1000;
    bus.max_delay = delay;
    lq_tb_log::note("tb", $sformatf("step %0d of %0d ns written %0d to %0d ns after the first frame of port %0d was eligible",
                                    round, offset, write_lo - (start + HANDOFF_CLOSED - HANDOFF_LEAD),
                                    write_hi - (start + HANDOFF_CLOSED - HANDOFF_LEAD), handoff_order[0]));
    time_wait_done();

    // first window of each restarted list
    for (int port = 0; port < ETH_PORTS; port++) begin
      longint early = handoff_start(port, write_lo + offset + HANDOFF_RESTART);
      longint late = handoff_start(port, write_hi + HANDOFF_LAND + offset + HANDOFF_RESTART);
      void'(lq_tb_log::check(early == late, "tb", $sformatf(
                             "port %0d: the restart after step %0d can fall on either of two cycle starts", port,
                             round)));
      opens[port] = late + HANDOFF_CLOSED;
      if (opens[port] + HANDOFF_OPEN > last_close) last_close = opens[port] + HANDOFF_OPEN;
    end
    wait_count(last_close + 500);

    // fate of every frame
    for (int port = 0; port < ETH_PORTS; port++) begin
      longint    eligible = start + handoff_shift[port] + HANDOFF_CLOSED - HANDOFF_LEAD;
      bit        sure = write_lo >= eligible + HANDOFF_CHOICE;
      bit        none = write_hi + HANDOFF_LAND + 3 <= eligible;
      int        gone = 0;
      bit [31:0] counted;
      for (int index = 0; index < handoff_frames[port].size(); index++) begin
        if (find_tx(port, handoff_frames[port][index]) != null) continue;
        void'(lq_tb_log::check(gone == index, "tb", $sformatf(
                               "port %0d: frame %0d lost at step %0d while a frame ahead of it left", port, index,
                               round)));
        handoff_lost.push_back(handoff_frames[port][index]);
        handoff_lost_port.push_back(port);
        gone++;
      end
      reg_read($sformatf("LQ_UNIT_EGR + LQ_EGR_PORT(%0d) + LQ_EGR_STEP_DROPS", port), counted);
      lq_tb_log::note("tb", $sformatf("port %0d step %0d: written %0d ns after the first frame was eligible, %0d of %0d frames discarded, %0d counted",
                                      port, round, write_lo - eligible, gone, handoff_frames[port].size(),
                                      counted - handoff_counted[port]));
      void'(lq_tb_log::check(counted - handoff_counted[port] == 32'(gone), "tb", $sformatf(
                             "port %0d: step %0d discarded %0d frames, LQ_EGR_STEP_DROPS rose by %0d", port, round,
                             gone, counted - handoff_counted[port])));
      void'(lq_tb_log::check(gone <= 2, "tb", $sformatf(
                             "port %0d: step %0d took %0d frames, at most two can be in flight", port, round, gone)));
      if (sure) begin
        sure_ports++;
        void'(lq_tb_log::check(gone >= 1, "tb", $sformatf(
                               "port %0d: the first frame, chosen before step %0d, was not discarded", port, round)));
      end
      if (none)
        void'(lq_tb_log::check(gone == 0, "tb", $sformatf(
                               "port %0d: step %0d landed before any frame was eligible and %0d were lost", port,
                               round, gone)));
      if (gone == 2) handoff_pairs[direction]++;
      handoff_counted[port] = counted;
      handoff_gone[port] += gone;
      handoff_check_left(port, gone, opens[port], $sformatf("after step %0d", round));
    end
    handoff_sure[direction] += sure_ports;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  // Steps forward and backward in turn, each aimed at a different point of
  // the hand-off. The offsets keep every restart well clear of a cycle start.
  task test_sched_step_handoff();
    longint    offsets[6] = '{58018, -27289, 5000, -61111, 1000003, -5000};
    longint    aims   [6] = '{30, -55, -55, -82, -82, 30};
    bit [31:0] data;
    int        total;
    own_draws();
    power_up_sched();
    handoff_lists();
    handoff_plain();
    foreach (offsets[round]) handoff_step(round, offsets[round], aims[round]);
    end_check();

    // Totals against the counters, read again after the end check. The end
    // check's drop reasons read LQ_BUF_DROP, which does not count TIME_STEP,
    // so the model's count is compared here.
    for (int port = 0; port < ETH_PORTS; port++) begin
      reg_read($sformatf("LQ_UNIT_EGR + LQ_EGR_PORT(%0d) + LQ_EGR_STEP_DROPS", port), data);
      void'(lq_tb_log::check(data == 32'(handoff_gone[port]), "tb", $sformatf(
                             "port %0d: LQ_EGR_STEP_DROPS %0d at the end, %0d frames discarded", port, data,
                             handoff_gone[port])));
      total += handoff_gone[port];
    end
    foreach (handoff_lost[i])
      void'(lq_tb_log::check(handoff_seen(handoff_lost_port[i], handoff_lost[i]) == 0, "tb", $sformatf(
                             "port %0d: frame %s, discarded by a step, left later", handoff_lost_port[i],
                             handoff_lost[i].name)));
    lq_tb_log::note("tb", $sformatf(
                    "%0d frames discarded by steps, model %0d; two in flight discarded on %0d port steps forward and %0d backward",
                    total, lq_ref_drops(int'(lq_regs::get("LQ_REASON_TIME_STEP"))), handoff_pairs[0], handoff_pairs[1]));
    void'(lq_tb_log::check(lq_ref_drops(int'(lq_regs::get("LQ_REASON_TIME_STEP"))) == total, "tb", $sformatf(
                           "the model settled %0d time step drops, %0d frames were discarded",
                           lq_ref_drops(int'(lq_regs::get("LQ_REASON_TIME_STEP"))), total)));
    if (total > 0 && lq_ref_drops(int'(lq_regs::get("LQ_REASON_TIME_STEP"))) > 0) lq_tb_log::reached("drop_TIME_STEP");
    void'(lq_tb_log::check(handoff_sure[0] > 0 && handoff_sure[1] > 0, "tb",
                           "no step in one direction was written after a first choice"));
    void'(lq_tb_log::check(handoff_pairs[0] > 0 && handoff_pairs[1] > 0, "tb",
                           "no step in one direction discarded two held frames of a port"));
    reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
    void'(lq_tb_log::check(data[5], "tb", "TIME_STEP cause not raised"));
    report_launches(0, GMII_PORTS);
    report_launches(1, XGMII_PORTS);
  endtask
