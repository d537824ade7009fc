// ============================================================================
// lq_top_tests_verify.svh : core reset with host traffic, gate list writes
// ============================================================================

  // ==========================================================================
  // Host stream around a core reset
  // ==========================================================================
  bit      verify_stream_busy [2];
  bit      verify_host_stop;
  bit      verify_host_running;
  realtime verify_ready_at;
  realtime verify_irq_at;

  // A frame is in progress at s_axis (0) or m_axis (1) from its first
  // accepted beat to its last.
  task verify_watch_stream(int which);
    virtual lq_axis_if vif;
    if (which == 0) vif = host_source.vif;
    else vif = host_sink.vif;
    forever begin
      @(posedge ctl.clk);
      if (ctl.rst_n !== 1'b1) verify_stream_busy[which] = 0;
      else if (vif.tvalid === 1'b1 && vif.tready === 1'b1) verify_stream_busy[which] = vif.tlast !== 1'b1;
    end
  endtask

  // Sends like lq_axis_source, but drops tvalid and gives up as soon as the
  // core reset is seen, so no stale beat is offered after the release.
  task verify_host_send(lq_frame frame, output bit whole);
    virtual lq_axis_if vif = host_source.vif;
    int beats = (frame.data.size() + 7) / 8;
    whole = 0;
    for (int beat = 0; beat < beats; beat++) begin
      bit [63:0] data = {$urandom, $urandom};
      bit [ 7:0] keep = 8'h00;
      if ($urandom_range(99) < host_source.gap_percent) begin
        vif.tvalid <= 1'b0;
        repeat ($urandom_range(1, host_source.max_gap)) @(posedge vif.clk);
      end
      for (int lane = 0; lane < 8; lane++) begin
        if (beat * 8 + lane < frame.data.size()) begin
          data[8*lane+:8] = frame.data[beat*8+lane];
          keep[lane]      = 1'b1;
        end
      end
      vif.tdata  <= data;
      vif.tkeep  <= keep;
      vif.tlast  <= beat == beats - 1;
      vif.tuser  <= beat == 0 ? frame.tuser : {$urandom, $urandom};
      vif.tvalid <= 1'b1;
      do begin
        @(posedge vif.clk);
        if (ctl.rst_n !== 1'b1) begin
          vif.tvalid <= 1'b0;
          return;
        end
      end while (vif.tready !== 1'b1);
      if (beat == 0) frame.start_time = $realtime;
    end
    vif.tvalid     <= 1'b0;
    frame.end_time = $realtime;
    whole          = 1;
  endtask

  task verify_host_sender();
    lq_frame frame;
    bit      whole;
    verify_host_running = 1;
    while (!verify_host_stop) begin
      frame = host_frame(random_length(300, 1518), station(pick(11'h3FF)), station(HOST));
      verify_host_send(frame, whole);
      if (!whole) break;
      if (!core_blind(frame)) board.rx_host(frame);
      else ignored_rx++;
    end
    verify_host_running = 0;
  endtask

  // First core edges at which s_axis_tready and irq are high after the
  // release.
  task verify_watch_release(realtime released_at);
    virtual lq_axis_if vif = host_source.vif;
    verify_ready_at = -1;
    verify_irq_at   = -1;
    while ((verify_ready_at < 0 || verify_irq_at < 0) && $realtime < released_at + 200us) begin
      @(posedge ctl.clk);
      if (verify_ready_at < 0 && vif.tready === 1'b1) verify_ready_at = $realtime;
      if (verify_irq_at < 0 && ctl.irq === 1'b1) verify_irq_at = $realtime;
    end
  endtask

  // Frames that a port's transmit model recorded from the release on.
  function int verify_sent_after(int port, realtime released_at, ref lq_frame found[$]);
    lq_frame seen[$];
    if (port < GMII_PORTS) seen = gmii_tx[port].frames;
    else if (port < ETH_PORTS) seen = xgmii_tx[port-GMII_PORTS].frames;
    else seen = host_sink.frames;
    foreach (seen[i]) if (seen[i].start_time > released_at) found.push_back(seen[i]);
    return found.size();
  endfunction

  // Core reset while a host frame is half accepted on s_axis, another half
  // delivered on m_axis and every Ethernet port carries traffic. In the first
  // cycle after the release a direct host frame to port 1 is offered, a
  // register read and write are started and m_axis is ready. LQ_STATUS is
  // then read back to back. s_axis_tready must stay low up to the start of
  // the last read that found init done clear, INIT_DONE must reach irq, and
  // the direct frame must leave port 1 as the only frame sent before the
  // switch is set up again.
  task test_verify_reset_core_host();
    bit [10:0] ports = 11'h7FF;
    lq_frame   direct;
    lq_frame   early;
    lq_frame   found[$];
    lq_frame   expected;
    realtime   released_at;
    realtime   limit;
    realtime   not_done_at = -1;
    realtime   asked;
    bit [31:0] status;
    bit        whole;
    int        delay;
    power_up();
    vlan_all(ports);
    learn_ports(ports);
    host_sink.ready_percent = 60;
    for (int which = 0; which < 2; which++) begin
      automatic int index = which;
      fork
        verify_watch_stream(index);
      join_none
    end

    // traffic on every port, the host both ways
    fork
      verify_host_sender();
    join_none
    random_unicast(ports, 160, 64, 1522, 11'h3FF);
    for (int i = 0; i < 12; i++) send(pick(11'h3FF), make_frame(1518, station(HOST), station(pick(11'h3FF))));
    limit = $realtime + 150us;
    fork
      begin
        fork
          wait (verify_stream_busy[0] && verify_stream_busy[1]);
          #(limit - $realtime);
        join_any
        disable fork;
      end
    join
    void'(lq_tb_log::check(verify_stream_busy[0] && verify_stream_busy[1], "reset", $sformatf(
                           "host stream not busy both ways at the reset (s_axis %0d, m_axis %0d)",
                           verify_stream_busy[0], verify_stream_busy[1])));

    core_blind_from = $realtime;
    foreach (gmii_tx[p]) gmii_tx[p].quiet = 1;
    foreach (xgmii_tx[p]) xgmii_tx[p].quiet = 1;
    #($urandom_range(2999) * 1ps);
    ctl.rst_n <= 1'b0;
    verify_host_stop = 1;
    lq_tb_log::note("reset", "core reset with host frames in progress on s_axis and m_axis");
    foreach (gmii_rx[p]) while (gmii_rx[p].pending.try_get(early));
    foreach (xgmii_rx[p]) while (xgmii_rx[p].pending.try_get(early));
    #(100ns);
    void'(lq_tb_log::check(!verify_host_running, "reset", "host sender still driving in reset"));

    // release, with a host frame, a register access and m_axis ready at once
    // The model starts from reset at the release. The frames still on the
    // pins then began before it and are left out, and the direct frame is
    // the first one it is told of.
    host_sink.ready_percent = 100;
    direct = host_frame(100, station(1, 77), station(HOST, 77), 1, 10'h002, 0);
    @(posedge ctl.clk);
    ctl.rst_n <= 1'b1;
    released_at   = $realtime;
    board         = new("scoreboard", bus, has_psfp, has_cbs);
    core_blind_to = released_at;
    fork
      verify_watch_release(released_at);
      begin
        verify_host_send(direct, whole);
        if (whole) board.rx_host(direct);
      end
      begin
        first_cycle_access("LQ_UNIT_CSR + LQ_STATUS");
        delay         = bus.max_delay;
        bus.max_delay = 0;
        bus.write_reg("LQ_UNIT_CSR + LQ_IRQ_MASK", lq_regs::get("LQ_IRQ_INIT_DONE"));
        do begin
          asked = $realtime;
          bus.read_reg("LQ_UNIT_CSR + LQ_STATUS", status);
          if (!status[0]) not_done_at = asked;
        end while (!status[0] && $realtime < released_at + 200us);
        bus.max_delay = delay;
        wait_init_done();
      end
    join
    void'(lq_tb_log::check(whole, "reset", "the direct host frame offered at the release was not taken"));
    lq_tb_log::note("reset", $sformatf(
                    "after the release: init done clear at %0.1f ns, s_axis_tready high at %0.1f ns, irq at %0.1f ns",
                    not_done_at - released_at, verify_ready_at - released_at, verify_irq_at - released_at));
    void'(lq_tb_log::check(not_done_at >= 0 && verify_ready_at > not_done_at, "reset", $sformatf(
                           "s_axis_tready high %0.1f ns after the release, while init done was clear at %0.1f ns",
                           verify_ready_at - released_at, not_done_at - released_at)));
    void'(lq_tb_log::check(verify_irq_at >= 0, "reset", "INIT_DONE never reached irq"));
    bus.write_reg("LQ_UNIT_CSR + LQ_IRQ_MASK", 0);
    bus.write_reg("LQ_UNIT_CSR + LQ_IRQ_STATUS", 32'hFFFF_FFFF);
    wait_rx_idle();
    #(5us);

    // the tables are clear, so the direct frame leaves with a C-tag for the
    // host port's PVID 1 inserted, and nothing else leaves
    expected      = new("direct");
    expected.data = direct.data;
    expected.data.insert(12, 8'h01);
    expected.data.insert(12, 8'h00);
    expected.data.insert(12, 8'h00);
    expected.data.insert(12, 8'h81);
    for (int port = 0; port < PORTS; port++) begin
      found.delete();
      void'(verify_sent_after(port, released_at, found));
      foreach (found[i]) begin
        if (port == 1 && found[i].data == expected.data && found[i].fcs_ok) continue;
        lq_tb_log::error("reset", $sformatf("port %0d sent %s of %0d bytes after the core reset", port,
                                            found[i].name, found[i].data.size()));
      end
      if (port == 1)
        void'(lq_tb_log::check(found.size() == 1 && found[0].data == expected.data, "reset",
                               $sformatf("port 1 sent %0d frames after the core reset, expected the direct frame",
                                         found.size())));
    end
    foreach (gmii_tx[p]) begin
      gmii_tx[p].quiet       = 0;
      gmii_tx[p].error_count = 0;
      gmii_tx[p].quiet_count = 0;
    end
    foreach (xgmii_tx[p]) begin
      xgmii_tx[p].quiet       = 0;
      xgmii_tx[p].error_count = 0;
      xgmii_tx[p].quiet_count = 0;
    end
    host_sink.ready_percent = 60;
    lq_tb_log::note("reset", $sformatf("around the core reset: %0d frames in and %0d out left out", ignored_rx,
                                       ignored_tx));
    check_free_idle("after the core reset");

    // set up again and run traffic both ways through the host
    vlan_all(ports);
    learn_ports(ports);
    random_unicast(ports, reset_frames());
    end_check();
  endtask

  // ==========================================================================
  // Gate list writes against a pending change
  // ==========================================================================
  // Raw write that accepts either response and tells the model only of a
  // write the switch took.
  task verify_write_either(string expression, bit [31:0] data, output bit [1:0] response);
    bit [15:0] address = address_of(expression);
    bus.write_raw(address, data, 4'hF, response);
    void'(lq_tb_log::check(response inside {AXI_OKAY, AXI_SLVERR}, "gate", $sformatf(
                           "%s: response %0d", expression, response)));
    board.mirror_write(address, data, response);
  endtask

  // A write that the switch must answer within 20 us. A missing response ends
  // the test at once, because the bus model would wait for it for ever.
  task verify_write_timed(string expression, bit [31:0] data, bit [1:0] expected = AXI_OKAY);
    bit done = 0;
    fork
      begin
        fork
          begin
            reg_write(expression, data, expected);
            done = 1;
          end
          #(20us);
        join_any
        disable fork;
      end
    join
    if (!done) begin
      lq_tb_log::error("gate", $sformatf("%s: no write response within 20 us", expression));
      lq_tb_log::finish();
    end
  endtask

  task verify_read_entry(int port, int index, bit operational, output bit [7:0] mask, output bit [31:0] interval);
    bit [31:0] data;
    bit [31:0] status;
    reg_write(gate_reg(port, "LIST_ADDR"), {23'd0, operational, 1'b0, 7'(index)});
    reg_write(gate_reg(port, "LIST_CMD"), 0);
    wait_not_busy(gate_reg(port, "LIST_STATUS"), status);
    reg_read(gate_reg(port, "LIST_MASK"), data);
    mask = data[7:0];
    reg_read(gate_reg(port, "LIST_IVL"), interval);
  endtask

  task verify_check_list(int port, bit operational, bit [7:0] masks[$], longint intervals[$], string what);
    bit [ 7:0] mask;
    bit [31:0] interval;
    foreach (masks[i]) begin
      verify_read_entry(port, i, operational, mask, interval);
      void'(lq_tb_log::check(mask == masks[i] && interval == 32'(intervals[i]), "gate", $sformatf(
                             "port %0d %s entry %0d: mask 0x%02x interval %0d, expected 0x%02x %0d", port, what, i,
                             mask, interval, masks[i], intervals[i])));
    end
  endtask

  task verify_check_reg(string expression, bit [31:0] expected, string what);
    bit [31:0] data;
    reg_read(expression, data);
    void'(lq_tb_log::check(data == expected, "gate", $sformatf("%s reads 0x%08x %s, expected 0x%08x", expression,
                                                               data, what, expected)));
  endtask

  // Every write the specification refuses while a change is pending, each
  // with a value that would change the list, and the readback unchanged.
  task verify_refused_writes(int port, bit [7:0] masks[$], longint intervals[$], longint base, longint cycle,
                             longint extension);
    bit [1:0] response;
    verify_write_timed(gate_reg(port, "ADMIN_LEN"), masks.size() + 1, AXI_SLVERR);
    verify_write_timed(gate_reg(port, "ADMIN_BASE_LO"), base[31:0] + 32'd1000, AXI_SLVERR);
    verify_write_timed(gate_reg(port, "ADMIN_BASE_HI"), base[63:32] + 32'd1, AXI_SLVERR);
    verify_write_timed(gate_reg(port, "ADMIN_CYCLE"), 32'(cycle) + 32'd500, AXI_SLVERR);
    verify_write_timed(gate_reg(port, "ADMIN_EXT"), 32'(extension) + 32'd700, AXI_SLVERR);

    // the staging registers of an entry write are not list entries, so their
    // response is free, but the entry write itself is refused
    verify_write_either(gate_reg(port, "LIST_ADDR"), 0, response);
    lq_tb_log::note("gate", $sformatf("LQ_GATE_LIST_ADDR write during a pending change: response %0d", response));
    verify_write_either(gate_reg(port, "LIST_MASK"), ~masks[0], response);
    lq_tb_log::note("gate", $sformatf("LQ_GATE_LIST_MASK write during a pending change: response %0d", response));
    verify_write_either(gate_reg(port, "LIST_IVL"), 32'(intervals[0]) + 32'd300, response);
    lq_tb_log::note("gate", $sformatf("LQ_GATE_LIST_IVL write during a pending change: response %0d", response));
    verify_write_timed(gate_reg(port, "LIST_CMD"), 1, AXI_SLVERR);

    verify_check_reg(gate_reg(port, "ADMIN_LEN"), masks.size(), "after a refused write");
    verify_check_reg(gate_reg(port, "ADMIN_BASE_LO"), base[31:0], "after a refused write");
    verify_check_reg(gate_reg(port, "ADMIN_BASE_HI"), base[63:32], "after a refused write");
    verify_check_reg(gate_reg(port, "ADMIN_CYCLE"), 32'(cycle), "after a refused write");
    verify_check_reg(gate_reg(port, "ADMIN_EXT"), 32'(extension), "after a refused write");
    verify_check_list(port, 0, masks, intervals, "pending list");
  endtask

  // Port 2 runs list A. List B is requested 60 us ahead, and every write to
  // the administrative list and its parameters meets the pending change: all
  // are refused and change nothing, while the change time and the command
  // stay writable and another port's list does not. At the change B runs as
  // written, GATE_SWITCH is raised only then, and a write right after the
  // switch is taken. Class 7 frames of both lists are checked against the
  // model's windows, and the gate states are compared throughout. The
  // schedule count and its wait are those of the scheduling tests, because
  // the stream gate tests of this class define their own under the same
  // names.
  task test_verify_gate_write();
    int        port = 2;
    int        source = 3;
    longint    cycle_a = 10000;
    longint    cycle_b = 8000;
    bit [ 7:0] masks_a[$] = '{8'h80, 8'h7F};
    longint    intervals_a[$] = '{2000, 8000};
    bit [ 7:0] masks_b[$] = '{8'h01, 8'h80, 8'hFE, 8'h7F};
    longint    intervals_b[$] = '{1500, 1800, 700, 4000};
    longint    start;
    longint    change;
    bit [31:0] data;
    bit [ 1:0] response;
    int        cycles;
    power_up_sched();

    start = change_ahead(cycle_a);
    gate_list(port, masks_a, intervals_a, start, cycle_a, 0, start);
    gate_enable(port);
    super.wait_sched(start + 1000);
    check_switched(port, cycle_a, "list A");
    lq_tb_log::note("gate", $sformatf("port %0d: list A running from %0d ns", port, start));
    start_flow(5, port, 64, 300);
    fork
      scheduled_sender(source, port, 7, 6000);
    join_none

    // list B pending; its extension stays 0, because the model leaves the gate
    // states free where an extension could apply
    // the lead of 36,864 ns that a change needs, and time for the writes
    change = change_ahead(cycle_b, 45000);
    gate_list(port, masks_b, intervals_b, change, cycle_b, 0, change);
    check_pending(port, "after the request");
    lq_tb_log::note("gate", $sformatf("port %0d: list B requested for %0d ns, writes follow", port, change));
    verify_refused_writes(port, masks_b, intervals_b, change, cycle_b, 0);
    check_pending(port, "after the refused writes");

    // the change time and the command are writable, and a second request
    // with the same contents replaces the first
    reg_write(gate_reg(port, "CHANGE_LO"), change[31:0]);
    reg_write(gate_reg(port, "CHANGE_HI"), change[63:32]);
    reg_write(gate_reg(port, "CMD"), 1);
    check_pending(port, "after the repeated request");
    verify_check_reg(gate_reg(port, "CHANGE_LO"), change[31:0], "during the pending change");

    // another port's administrative list is open
    reg_write(gate_reg(4, "ADMIN_CYCLE"), 12345);
    verify_check_reg(gate_reg(4, "ADMIN_CYCLE"), 12345, "on a port without a pending change");

    // a refused write again, close to the change time
    super.wait_sched(change - 3000);
    verify_write_timed(gate_reg(port, "ADMIN_CYCLE"), 32'(cycle_b) + 32'd64, AXI_SLVERR);
    reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
    void'(lq_tb_log::check(!data[6], "gate", "GATE_SWITCH raised before the change time"));
    fork
      watch_gates(port, change + 4 * cycle_b);
    join_none

    // a write right after the switch is taken
    do gate_status(port, data); while (data[0] && super.sched_now() < change + 20000);
    void'(lq_tb_log::check(!data[0], "gate", "change still pending 20 us after its time"));
    lq_tb_log::note("gate", $sformatf("pending cleared %0d ns after the change time", super.sched_now() - change));
    reg_write(gate_reg(port, "ADMIN_EXT"), 32'd1234);
    verify_check_reg(gate_reg(port, "ADMIN_EXT"), 32'd1234, "after the switch");

    super.wait_sched(change + 4 * cycle_b + 500);
    check_switched(port, cycle_b, "list B");
    verify_check_reg(gate_reg(port, "OPER_LEN"), masks_b.size(), "after the switch");
    verify_check_reg(gate_reg(port, "OPER_BASE_LO"), change[31:0], "after the switch");
    verify_check_reg(gate_reg(port, "OPER_BASE_HI"), change[63:32], "after the switch");
    verify_check_list(port, 1, masks_b, intervals_b, "operational list");

    // +gate_write_cycles=N runs list B for N more cycles, 2 unless given
    cycles = 2;
    void'($value$plusargs("gate_write_cycles=%d", cycles));
    super.wait_sched(super.sched_now() + cycles * cycle_b);
    sender_stop[7] = 1;
    stop_flows();
    end_check();
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================
  task run_verify_test(string name, output bit found);
    found = 1;
    case (name)
      "verify_reset_core_host": test_verify_reset_core_host();
      "verify_gate_write":      test_verify_gate_write();
      default:                  found = 0;
    endcase
  endtask
