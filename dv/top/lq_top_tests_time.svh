// ============================================================================
// lq_top_tests_time.svh : time base and timestamp tests of the top level
// ============================================================================
// Included in the body of lq_top_tests.

  // The accuracy test holds stamps to the target. The other tests check the
  // time base through the stamps, and a limit of 20 ns still catches a stamp
  // paired with another frame (at least 67 ns apart) or a step not applied.
  localparam real STAMP_LIMIT_NS = 3.0;
  localparam real PAIRING_LIMIT_NS = 20.0;
  localparam int  TSF_DEPTH = 8;
  localparam int  EVENT_DEPTH = 4;

  lq_time_model          time_model;
  lq_time_stats          stamp_stats     [string];
  lq_time_stats          other_stats     [string];
  lq_frame               ptp_sent        [int];
  int unsigned           ptp_sequence;
  realtime               tx_sfd          [int][int];
  int                    tx_scanned      [PORTS];
  int                    host_scanned;
  int                    tsf_expected    [ETH_PORTS][2][$];
  longint                pps_rises       [$];
  int                    pps_widths      [$];
  int unsigned           stamps_unchecked;
  int unsigned           stamps_in_window;
  int unsigned           entries_read;
  real                   stamp_limit     = PAIRING_LIMIT_NS;
  bit        [15:0]      ptp_ethertype   = 16'h88F7;

  // ==========================================================================
  // Set-up
  // ==========================================================================
  task time_start();
    time_model = new("time_model", bus.vif);
    fork
      time_model.run();
      watch_pps();
    join_none
    stamp_stats["rx 1G fifo"]     = new("rx 1G fifo", stamp_limit);
    stamp_stats["rx 10G fifo"]    = new("rx 10G fifo", stamp_limit);
    stamp_stats["tx 1G fifo"]     = new("tx 1G fifo", stamp_limit);
    stamp_stats["tx 10G fifo"]    = new("tx 10G fifo", stamp_limit);
    stamp_stats["rx 1G host"]     = new("rx 1G host", stamp_limit);
    stamp_stats["rx 10G host"]    = new("rx 10G host", stamp_limit);
  endtask

  // Rising edges of pps_out and the width of each pulse in core cycles. A
  // rise sampled at edge n was driven at edge n - 1.
  task watch_pps();
    bit level;
    bit previous;
    int width;
    forever begin
      @(posedge ctl.clk);
      level = ctl.pps_out === 1'b1;
      #1ps;
      if (level && !previous) begin
        pps_rises.push_back(time_model.edges - 1);
        width = 0;
      end
      if (level) width++;
      if (!level && previous) pps_widths.push_back(width);
      previous = level;
    end
  endtask

  function string port_kind(int port);
    return port < GMII_PORTS ? "1G" : "10G";
  endfunction

  task time_read(string name, output bit [31:0] data);
    reg_read({"LQ_UNIT_TIME + ", name}, data);
  endtask

  task time_write(string name, bit [31:0] data);
    reg_write({"LQ_UNIT_TIME + ", name}, data);
  endtask

  // Set to seconds and ns, then wait until the command has surely been taken.
  task time_set(bit [47:0] seconds, bit [29:0] ns);
    time_write("LQ_TIME_SET_SEC_HI", 32'(seconds[47:32]));
    time_write("LQ_TIME_SET_SEC_LO", seconds[31:0]);
    time_write("LQ_TIME_SET_NS", 32'(ns));
    time_write("LQ_TIME_CMD", 32'h4);
    repeat (60) @(posedge ctl.clk);
    void'(lq_tb_log::check(time_model.anchored(), "time", "the model did not see the set"));
  endtask

  // Signed step of whole seconds and ns.
  task time_step(bit backward, bit [47:0] seconds, bit [29:0] ns);
    time_write("LQ_TIME_SET_SEC_HI", 32'(seconds[47:32]));
    time_write("LQ_TIME_SET_SEC_LO", seconds[31:0]);
    time_write("LQ_TIME_SET_NS", {backward, 1'b0, ns});
    time_write("LQ_TIME_CMD", 32'h2);
  endtask

  // A step whose command is written right after an SFD on the receive pins
  // of port 0, with no bus delay, so that the stamp of that frame falls
  // inside the command window. The wait ends after limit core cycles.
  task time_step_at_sfd(bit backward, bit [29:0] ns, int limit);
    virtual lq_gmii_if vif = gmii_rx[0].vif;
    int                delay = bus.max_delay;
    time_write("LQ_TIME_SET_SEC_HI", 0);
    time_write("LQ_TIME_SET_SEC_LO", 0);
    time_write("LQ_TIME_SET_NS", {backward, 1'b0, ns});
    bus.max_delay = 0;
    repeat (limit) begin
      @(posedge ctl.clk);
      if (vif.valid === 1'b1 && vif.data === SFD_BYTE) break;
    end
    time_write("LQ_TIME_CMD", 32'h2);
    bus.max_delay = delay;
  endtask

  // Busy flag of the step or set clear within 40 cycles of the command.
  task check_step_done(string what);
    bit [31:0] status;
    longint    written = time_model.command_edge[1] > time_model.command_edge[2] ? time_model.command_edge[1]
                                                                                  : time_model.command_edge[2];
    while (time_model.edges < written + 41) @(time_model.edge_counted);
    time_read("LQ_TIME_STATUS", status);
    void'(lq_tb_log::check(!status[0], "time", $sformatf("%s: step busy still set 41 cycles after the command", what)));
  endtask

  task report_compensation();
    bit [31:0] rx_1g;
    bit [31:0] tx_1g;
    bit [31:0] rx_10g;
    bit [31:0] tx_10g;
    time_read("LQ_TIME_COMP_RX_1G", rx_1g);
    time_read("LQ_TIME_COMP_TX_1G", tx_1g);
    time_read("LQ_TIME_COMP_RX_10G", rx_10g);
    time_read("LQ_TIME_COMP_TX_10G", tx_10g);
    lq_tb_log::note("time", $sformatf("compensation reset values: rx 1G %0d ns, tx 1G %0d ns, rx 10G %0d ns, tx 10G %0d ns",
                                      rx_1g, tx_1g, rx_10g, tx_10g));
  endtask

  // ==========================================================================
  // PTP frames
  // ==========================================================================
  // Layer-2 PTP frame: message type in the low nibble of the first byte after
  // the EtherType, the sequence id in bytes 30 and 31 after it.
  function lq_frame ptp_frame(int length, int destination, int source, int message_type = -1, int vid = -1);
    lq_frame frame;
    int      offset = vid >= 0 ? 16 : 12;
    int      sequence_id = ptp_sequence[15:0];
    if (message_type < 0) message_type = $urandom_range(15);
    frame                  = make_frame(length, station(destination), station(source), vid, $urandom_range(7), -1,
                                        0, ptp_ethertype);
    frame.data[offset+2]   = {4'h0, 4'(message_type)};
    frame.data[offset+3]   = 8'h02;
    frame.data[offset+32]  = 8'(sequence_id >> 8);
    frame.data[offset+33]  = 8'(sequence_id);
    frame.ptp_type         = message_type;
    frame.ptp_seq          = sequence_id;
    ptp_sent[sequence_id]     = frame;
    ptp_sequence++;
    return frame;
  endfunction

  // Message type and sequence id of a frame of the PTP EtherType, after up to
  // two tags.
  function bit ptp_fields(lq_frame frame, output int message_type, output int sequence_id);
    int offset = 12;
    for (int tags = 0; tags < 2 && frame.data.size() > offset + 1; tags++) begin
      bit [15:0] type_field = {frame.data[offset], frame.data[offset+1]};
      if (type_field == 16'h8100 || type_field == 16'h88A8) offset += 4;
    end
    if (frame.data.size() < offset + 34) return 0;
    if ({frame.data[offset], frame.data[offset+1]} != ptp_ethertype) return 0;
    message_type = frame.data[offset+2][3:0];
    sequence_id     = {frame.data[offset+32], frame.data[offset+33]};
    return 1;
  endfunction

  // Sends a PTP frame and notes the receive FIFO entry it will make. The
  // transmit FIFO entries follow the order of the frames on the pins.
  task send_ptp(int source, int destination, int length, bit expect_rx = 1, int vid = -1);
    lq_frame frame = ptp_frame(length, destination, source, -1, vid);
    frame.gap = 12 + $urandom_range(20);
    if (expect_rx && source < ETH_PORTS) tsf_expected[source][0].push_back(frame.ptp_seq);
    send(source, frame);
  endtask

  // SFD instants of PTP frames seen on a transmit pin, by sequence id, each
  // expected next in the port's transmit FIFO.
  function void scan_tx(int port);
    lq_phy_base phy;
    int         message_type;
    int         sequence_id;
    if (port < GMII_PORTS) phy = gmii_tx[port];
    else phy = xgmii_tx[port-GMII_PORTS];
    for (; tx_scanned[port] < phy.frames.size(); tx_scanned[port]++) begin
      lq_frame frame = phy.frames[tx_scanned[port]];
      if (!ptp_fields(frame, message_type, sequence_id)) continue;
      tx_sfd[port][sequence_id] = frame.sfd_time;
      tsf_expected[port][1].push_back(sequence_id);
    end
  endfunction

  // ==========================================================================
  // Stamp checks
  // ==========================================================================
  // The true SFD instant is the port clock edge after which the pins carry
  // the SFD, in both directions (section 12.1). The receive PHY model
  // records that edge. The transmit PHY model records the edge at which it
  // samples the SFD, one port clock later, so the check moves it back. The
  // errors against the sampling edge are kept for the report only.
  function void check_stamp(string category, string what, realtime instant, bit [47:0] seconds, int second_bits,
                            bit [29:0] ns);
    real     error;
    realtime period = category.substr(3, 5) == "10G" ? 6.4 : 8.0;
    bit      transmit = category.substr(0, 1) == "tx";
    if (transmit) instant -= period;
    if (!time_model.stamp_error(instant, seconds, second_bits, ns, error)) begin
      stamps_unchecked++;
      return;
    end
    if (!stamp_stats.exists(category)) stamp_stats[category] = new(category, stamp_limit);
    if (!other_stats.exists(category))
      other_stats[category] = new({category, ", sampling edge"}, stamp_limit);
    void'(other_stats[category].add(error - period));
    if (!stamp_stats[category].add(error)) begin
      if (stamp_stats[category].failures <= 5)
        lq_tb_log::error("time", $sformatf("%s: %s stamp %0d.%09d off the true SFD instant %0.3f ns by %0.3f ns",
                                           category, what, seconds, ns, instant, error));
    end else if (in_command_window(instant)) begin
      stamps_in_window++;
    end
  endfunction

  // The model holds the old and the new time as candidates at the instant.
  function bit in_command_window(realtime instant);
    lq_time_t lo[$];
    lq_time_t hi[$];
    return time_model.at_instant(instant, lo, hi) && lo.size() > 1;
  endfunction

  // Ingress time on m_axis of every PTP frame that reached the host.
  function void check_host_stamps();
    int message_type;
    int sequence_id;
    for (; host_scanned < host_sink.frames.size(); host_scanned++) begin
      lq_frame frame = host_sink.frames[host_scanned];
      lq_frame sent;
      if (!ptp_fields(frame, message_type, sequence_id) || !ptp_sent.exists(sequence_id)) continue;
      sent = ptp_sent[sequence_id];
      if (sent.port >= ETH_PORTS || sent.sfd_time < 0) continue;
      check_stamp($sformatf("rx %s host", port_kind(sent.port)), $sformatf("port %0d seq %0d ingress time", sent.port,
                  sequence_id), sent.sfd_time, 48'(frame.tuser[31:30]), 2, frame.tuser[29:0]);
    end
  endfunction

  // Pops one timestamp FIFO entry.
  task tsf_pop(int port, bit tx, output bit valid, output bit [31:0] seconds, output bit [29:0] ns,
               output int message_type, output int sequence_id);
    bit [31:0] data;
    string     base = $sformatf("LQ_UNIT_TIME + LQ_TIME_TSF(%0d, %0d) + ", port, tx);
    reg_read({base, "LQ_TIME_TSF_SEC"}, seconds);
    reg_read({base, "LQ_TIME_TSF_NS"}, data);
    ns = data[29:0];
    reg_read({base, "LQ_TIME_TSF_ID"}, data);
    valid        = data[31];
    message_type = data[19:16];
    sequence_id     = data[15:0];
    entries_read++;
  endtask

  // Reads a FIFO until it is empty. Every entry must be the next expected
  // frame, in order, with its own message type and a stamp of its own SFD.
  // Sequence ids in optional may be present or missing, for frames that the
  // MAC may or may not have stamped.
  task tsf_drain(int port, bit tx, int optional[$] = {}, input int limit = 12);
    bit          valid;
    bit   [31:0] seconds;
    bit   [29:0] ns;
    int          message_type;
    int          sequence_id;
    int          count = 0;
    string       direction = tx ? "tx" : "rx";
    if (tx) scan_tx(port);
    forever begin
      tsf_pop(port, tx, valid, seconds, ns, message_type, sequence_id);
      if (!valid) break;
      count++;
      if (count > limit) begin
        lq_tb_log::error("time", $sformatf("port %0d %s FIFO gave more than %0d entries", port, direction, limit));
        break;
      end

      // frames the MAC may have skipped
      while (tsf_expected[port][tx].size() != 0 && tsf_expected[port][tx][0] != sequence_id
             && optional_has(optional, tsf_expected[port][tx][0]))
        void'(tsf_expected[port][tx].pop_front());
      if (tsf_expected[port][tx].size() == 0 || tsf_expected[port][tx][0] != sequence_id) begin
        lq_tb_log::error("time", $sformatf("port %0d %s FIFO entry seq %0d, expected seq %0d", port, direction,
                                           sequence_id, tsf_expected[port][tx].size() ? tsf_expected[port][tx][0] : -1));
        continue;
      end
      void'(tsf_expected[port][tx].pop_front());
      if (optional_has(optional, sequence_id))
        lq_tb_log::note("time", $sformatf("port %0d %s FIFO holds an entry for lost frame seq %0d", port, direction,
                                          sequence_id));
      void'(lq_tb_log::check(message_type == ptp_sent[sequence_id].ptp_type, "time", $sformatf(
                             "port %0d %s FIFO seq %0d message type %0d, expected %0d", port, direction, sequence_id,
                             message_type, ptp_sent[sequence_id].ptp_type)));
      if (!tx) begin
        check_stamp($sformatf("rx %s fifo", port_kind(port)), $sformatf("port %0d seq %0d", port, sequence_id),
                    ptp_sent[sequence_id].sfd_time, 48'(seconds), 32, ns);
      end else if (!tx_sfd[port].exists(sequence_id)) begin
        lq_tb_log::error("time", $sformatf("port %0d tx FIFO entry seq %0d for a frame never seen on the pins", port,
                                           sequence_id));
      end else begin
        check_stamp($sformatf("tx %s fifo", port_kind(port)), $sformatf("port %0d seq %0d", port, sequence_id),
                    tx_sfd[port][sequence_id], 48'(seconds), 32, ns);
      end
    end
    while (tsf_expected[port][tx].size() != 0 && optional_has(optional, tsf_expected[port][tx][0]))
      void'(tsf_expected[port][tx].pop_front());
    void'(lq_tb_log::check(tsf_expected[port][tx].size() == 0, "time", $sformatf(
                           "port %0d %s FIFO empty with %0d entries missing (first seq %0d)", port, direction,
                           tsf_expected[port][tx].size(), tsf_expected[port][tx].size() ? tsf_expected[port][tx][0] : -1)));
    tsf_expected[port][tx].delete();
  endtask

  function bit optional_has(int optional[$], int sequence_id);
    foreach (optional[i]) if (optional[i] == sequence_id) return 1;
    return 0;
  endfunction

  task tsf_drain_all();
    int delay = bus.max_delay;
    bus.max_delay = 0;
    for (int port = 0; port < ETH_PORTS; port++) begin
      tsf_drain(port, 0);
      tsf_drain(port, 1);
    end
    bus.max_delay = delay;
    check_host_stamps();
  endtask

  // Summary per stamp kind. A kind listed in required must have stamps.
  function void report_stamps(string required[$]);
    foreach (stamp_stats[name]) begin
      lq_tb_log::note("time", stamp_stats[name].text());
      if (stamp_stats[name].failures > 5)
        lq_tb_log::error("time", $sformatf("%s: %0d stamps beyond %0.1f ns in all", name, stamp_stats[name].failures,
                                           stamp_limit));
    end
    foreach (other_stats[name]) lq_tb_log::note("time", {other_stats[name].text(), " (not checked)"});
    foreach (required[i])
      void'(lq_tb_log::check(stamp_stats.exists(required[i]) && stamp_stats[required[i]].count > 0, "time",
                             {"no stamp checked of kind ", required[i]}));

    // cover points: "rx 1G fifo" is printed as stamp_rx_1g_fifo
    foreach (stamp_stats[name])
      if (stamp_stats[name].count > 0) begin
        string point = {"stamp_", name.tolower()};
        for (int k = 0; k < point.len(); k++) if (point.getc(k) == " ") point.putc(k, "_");
        lq_tb_log::reached(point);
      end
    if (stamps_in_window > 0) lq_tb_log::reached("stamp_in_step_window");
    lq_tb_log::note("time", $sformatf({"%0d FIFO entries read, %0d stamps inside a step or set window accepted ",
                                       "against either time, %0d at the edge of a window or outside the model's ",
                                       "record left unchecked"}, entries_read, stamps_in_window, stamps_unchecked));
  endfunction

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  task irq_only(string cause);
    reg_write("LQ_UNIT_CSR + LQ_IRQ_MASK", lq_regs::get({"LQ_IRQ_", cause}));
    reg_write("LQ_UNIT_CSR + LQ_IRQ_STATUS", 32'hFFFF_FFFF);
  endtask

  // The irq pin must reach the level within the given core cycles.
  task expect_irq(bit level, int cycles, string what);
    int waited = 0;
    while (ctl.irq !== level && waited < cycles) begin
      @(posedge ctl.clk);
      waited++;
    end
    void'(lq_tb_log::check(ctl.irq === level, "time", $sformatf("%s: irq %s after %0d cycles", what,
                                                                level ? "still low" : "still high", cycles)));
  endtask

  task irq_clear(string cause, string what);
    reg_write("LQ_UNIT_CSR + LQ_IRQ_STATUS", lq_regs::get({"LQ_IRQ_", cause}));
    expect_irq(0, 20, what);
  endtask

  // ==========================================================================
  // Captures
  // ==========================================================================
  // Capture of the PTP time, the schedule count and the monotonic count. The
  // PTP time must lie between the model's values at the command and 40
  // cycles later, and the schedule count must equal it in ns.
  task time_capture(output bit [47:0] seconds, output bit [29:0] ns, output bit [63:0] schedule, output bit [31:0] mono,
               output longint cycle);
    bit       [31:0] data;
    lq_time_t        early_lo[$];
    lq_time_t        early_hi[$];
    lq_time_t        late_lo  [$];
    lq_time_t        late_hi  [$];
    lq_time_t        value;
    time_write("LQ_TIME_CMD", 32'h1);
    cycle = time_model.command_edge[0];
    while (time_model.edges < cycle + 41) @(time_model.edge_counted);
    time_read("LQ_TIME_CAP_SEC_HI", data);
    seconds[47:32] = data[15:0];
    time_read("LQ_TIME_CAP_SEC_LO", data);
    seconds[31:0] = data;
    time_read("LQ_TIME_CAP_NS", data);
    ns = data[29:0];
    time_read("LQ_TIME_CAP_SCHED_LO", data);
    schedule[31:0] = data;
    time_read("LQ_TIME_CAP_SCHED_HI", data);
    schedule[63:32] = data;
    time_read("LQ_TIME_CAP_MONO", mono);

    void'(lq_tb_log::check(ns < 1_000_000_000, "time", $sformatf("captured ns %0d not below 10^9", ns)));
    void'(lq_tb_log::check(schedule == 64'(seconds * 64'd1_000_000_000 + ns), "time", $sformatf(
                           "captured schedule count %0d, PTP time %0d.%09d gives %0d", schedule, seconds, ns,
                           64'(seconds * 64'd1_000_000_000 + ns))));
    if (time_model.certain(cycle) && time_model.certain(cycle + 40)) begin
      void'(time_model.at_edge(cycle, early_lo, early_hi));
      void'(time_model.at_edge(cycle + 40, late_lo, late_hi));
      value = lq_time_model::stamp_value(early_lo[0], seconds, 48, ns);
      void'(lq_tb_log::check(value >= early_lo[0] - lq_time_model::ONE_NS && value <= late_hi[0], "time", $sformatf(
                             "captured %0d.%09d outside the model's %0.1f to %0.1f ns after the command", seconds, ns,
                             lq_time_model::to_ns(early_lo[0] - value), lq_time_model::to_ns(late_hi[0] - value))));
    end
  endtask

  // ==========================================================================
  // Timestamp accuracy
  // ==========================================================================
  // PTP frames between all Ethernet ports and to the host, in rounds that
  // fill no FIFO, with the port clocks at +100 ppm, -100 ppm and swept, the
  // plan rotated three times. Every receive stamp is checked through its
  // port's FIFO, and through m_axis for frames to the host, and every
  // transmit stamp through the FIFO.
  task test_time_accuracy();
    int       frames = 300;
    int       per_round = 7;
    int       rounds;
    int       sent = 0;
    bit [2:0] plans_run = 0;
    void'($value$plusargs("frames=%d", frames));
    stamp_limit = STAMP_LIMIT_NS;
    time_start();
    power_up();
    host_sink.ready_percent = 70;
    xgmii_rx[1].start_mode  = START_RANDOM;
    report_compensation();
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    time_set({16'($urandom), 32'($urandom)}, 30'($urandom_range(999_000_000)));

    rounds = (frames + ETH_PORTS * per_round - 1) / (ETH_PORTS * per_round);
    for (int round = 0; round < rounds; round++) begin
      if (round % ((rounds + 2) / 3) == 0) begin
        ctl.clock_plan = round / ((rounds + 2) / 3);
        lq_tb_log::note("time", $sformatf("clock plan %0d from round %0d", ctl.clock_plan, round));
      end
      plans_run[ctl.clock_plan % 3] = 1'b1;
      for (int index = 0; index < per_round; index++) begin
        int shift = 1 + (round + index) % (ETH_PORTS - 1);
        for (int source = 0; source < ETH_PORTS; source++) begin
          int length = $urandom_range(99) < 95 ? $urandom_range(64, 256) : $urandom_range(257, 1522);
          int destination = index == per_round - 1 ? HOST : (source + shift) % ETH_PORTS;
          send_ptp(source, destination, length, 1, $urandom_range(3) == 0 ? 1 : -1);
          sent++;
        end
      end
      wait_quiet();
      tsf_drain_all();
      if (round % 20 == 19) begin
        lq_tb_log::note("time", $sformatf("%0d PTP frames sent so far", sent));
        foreach (stamp_stats[name]) lq_tb_log::note("time", stamp_stats[name].text());
      end
    end
    lq_tb_log::note("time", $sformatf("%0d PTP frames sent in %0d rounds", sent, rounds));
    report_stamps('{"rx 1G fifo", "rx 10G fifo", "tx 1G fifo", "tx 10G fifo", "rx 1G host", "rx 10G host"});
    if (plans_run == 3'b111) lq_tb_log::reached("clock_plans");
    end_check();
  endtask

  // ==========================================================================
  // Pairing of receive stamps with their frames
  // ==========================================================================
  // Frames lost in the MAC between PTP frames on a 1G and a 10G port: a bad
  // preamble, a missing SFD, a receive reset in mid-frame, and frames dropped
  // at commit for their FCS, a receive error and a runt length. Every stamp
  // that appears must be the one of its own frame, and the frames after each
  // loss must carry their own.
  task test_time_pairing();
    int      optional [$];
    int      ports    [2] = '{2, 8};
    lq_frame frame;
    time_start();
    power_up();
    host_sink.ready_percent = 100;
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    time_set(48'd1000, 30'd500_000_000);

    foreach (ports[i]) begin
      int port = ports[i];
      int other = port == 2 ? 5 : 9;
      send_ptp(port, HOST, 80);

      // not received: bad preamble (GMII) and no SFD
      if (port < GMII_PORTS) begin
        frame              = ptp_frame(90, HOST, port);
        frame.bad_preamble = 1;
        send(port, frame);
        send_ptp(port, HOST, 64);
      end
      frame        = ptp_frame(90, HOST, port);
      frame.no_sfd = 1;
      send(port, frame);
      send_ptp(port, other, 70);

      // received and dropped at commit, the FIFO entry is optional
      frame         = ptp_frame(100, HOST, port);
      frame.bad_fcs = 1;
      optional.push_back(frame.ptp_seq);
      tsf_expected[port][0].push_back(frame.ptp_seq);
      send(port, frame);
      send_ptp(port, HOST, 64);
      wait_quiet();
      tsf_drain(port, 0, optional);
      frame          = ptp_frame(120, HOST, port);
      frame.error_at = 60;
      optional.push_back(frame.ptp_seq);
      tsf_expected[port][0].push_back(frame.ptp_seq);
      send(port, frame);
      send_ptp(port, HOST, 66);
      frame = ptp_frame(60, HOST, port);
      optional.push_back(frame.ptp_seq);
      tsf_expected[port][0].push_back(frame.ptp_seq);
      send(port, frame);
      send_ptp(port, other, 200);
      send_ptp(port, HOST, 64);
      wait_quiet();
      tsf_drain(port, 0, optional);
      tsf_drain(other, 1);
      check_host_stamps();
    end

    // receive reset in mid-frame on each port
    foreach (ports[i]) begin
      int port = ports[i];
      int other = port == 2 ? 5 : 9;
      lq_frame cut;
      realtime period = port < GMII_PORTS ? 8.0 : 6.4;
      send_ptp(port, HOST, 100);
      cut = ptp_frame(1000, HOST, port);
      optional.push_back(cut.ptp_seq);
      tsf_expected[port][0].push_back(cut.ptp_seq);
      send(port, cut);
      while (cut.sfd_time < 0) #(1ns);
      repeat ($urandom_range(10, 60)) @(posedge ctl.clk);
      #($urandom_range(2999) * 1ps);
      rx_reset_at[port] = $realtime;
      lq_tb_log::note("time", $sformatf("port %0d: receive reset %0.1f ns after the SFD of a PTP frame", port,
                                        $realtime - cut.sfd_time));
      if (port < GMII_PORTS) ctl.gmii_rx_rst_n[port] <= 1'b0;
      else ctl.xgmii_rx_rst_n[port-GMII_PORTS] <= 1'b0;
      while (cut.end_time < 0) #(10ns);
      #(100ns);
      if (port < GMII_PORTS) begin
        @(posedge ctl.gmii_rx_clk[port]);
        ctl.gmii_rx_rst_n[port] <= 1'b1;
      end else begin
        @(posedge ctl.xgmii_rx_clk[port-GMII_PORTS]);
        ctl.xgmii_rx_rst_n[port-GMII_PORTS] <= 1'b1;
      end
      rx_release_at[port] = $realtime;
      #(10 * period * 1ns);
      #(1us);
      for (int k = 0; k < 3; k++) send_ptp(port, k == 1 ? other : HOST, $urandom_range(64, 300));
      wait_quiet();
      tsf_drain(port, 0, optional);
      tsf_drain(other, 1);
      check_host_stamps();
    end

    // a transmit reset cuts a PTP frame on port 4, later frames carry their own
    // stamps
    begin
      int      port = 4;
      int      cut_sequence;
      realtime cut_sfd = -1;
      byte     previous;
      int      after_sfd = -1;
      send_ptp(1, port, 64);
      wait_quiet();
      tsf_drain(port, 1);
      tsf_drain(1, 0);
      cut_sequence = ptp_sequence[15:0];
      send_ptp(1, port, 1500);
      optional.push_back(cut_sequence);

      // bytes after the SFD counted here, not read from watch_tx_partial,
      // which runs at the same edge
      while (after_sfd < 200) begin
        @(posedge gmii_tx[port].vif.clk);
        if (gmii_tx[port].vif.valid !== 1'b1) after_sfd = -1;
        else if (gmii_tx[port].vif.data == SFD_BYTE && previous == PREAMBLE_BYTE) begin
          cut_sfd   = $realtime;
          after_sfd = 0;
        end else if (after_sfd >= 0) after_sfd++;
        previous = gmii_tx[port].vif.data;
      end
      tx_reset_assert(port);
      #(2us);
      tx_reset_release(port);
      #(1us);
      for (int k = 0; k < 3; k++) send_ptp(1, port, $urandom_range(64, 300));
      wait_quiet();

      // the cut frame may have its own stamp, taken at its SFD
      scan_tx(port);
      tsf_expected[port][1].push_front(cut_sequence);
      tx_sfd[port][cut_sequence] = cut_sfd;
      tsf_drain(port, 1, optional);
      tsf_drain(1, 0);
    end
    report_stamps('{"rx 1G fifo", "rx 10G fifo", "rx 1G host", "rx 10G host", "tx 1G fifo", "tx 10G fifo"});
    end_check(reasons('{"FCS", "PHY", "RUNT", "RX_ABORT", "TX_ABORT"}));
  endtask

  // ==========================================================================
  // Rollover and PPS
  // ==========================================================================
  // A fractional addend, the time set 8 us before a second boundary five
  // times, over successive seconds and with the seconds carrying into bit
  // 32 and into the low two bits of the host stamp. Host and FIFO stamps run across every boundary, pps_out
  // must rise at the edge where the model's seconds advance and stay high
  // for the programmed width, and PPS must reach the irq pin. The plusargs
  // +lead_ns and +rollover_frames set the lead and the frames each time.
  task test_time_rollover();
    int          lead_ns = 8000;
    int          frames = 24;
    bit   [47:0] starts [5] = '{48'd6, 48'd7, 48'h0000_FFFF_FFFF, 48'h0001_0000_0003, 48'd0};
    int          width = 20 + $urandom_range(40);
    bit   [31:0] fraction = 32'h8000_0000 | $urandom;
    bit   [47:0] seconds;
    bit   [29:0] ns;
    bit   [63:0] schedule;
    bit   [31:0] mono;
    longint      cycle;
    int          rises_before;
    void'($value$plusargs("lead_ns=%d", lead_ns));
    void'($value$plusargs("rollover_frames=%d", frames));
    time_start();
    power_up();
    host_sink.ready_percent = 100;
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);

    time_write("LQ_TIME_ADDEND_NS", 3);
    time_write("LQ_TIME_ADDEND_FRAC", fraction);
    time_write("LQ_TIME_PPS_CTRL", (width << 8) | 1);
    lq_tb_log::note("time", $sformatf("addend 3 + 0x%08x / 2^32 ns, pulse width %0d cycles", fraction, width));
    #(1us);

    foreach (starts[i]) begin
      irq_only("PPS");
      time_set(starts[i], 30'(1_000_000_000 - lead_ns));
      rises_before = pps_rises.size();
      time_capture(seconds, ns, schedule, mono, cycle);
      void'(lq_tb_log::check(seconds == starts[i], "time", $sformatf("captured seconds 0x%012x, set 0x%012x", seconds,
                                                                   starts[i])));

      // frames every 600 ns across the boundary, the receive FIFOs read
      // after every ten
      for (int k = 0; k < frames; k++) begin
        send_ptp(k % 2 ? 8 : 0, HOST, 64 + k % 5);
        if (k % 10 == 3) send_ptp(3, 9, 80);
        #(600ns);
        if (k % 10 == 9) begin
          tsf_drain(0, 0);
          tsf_drain(8, 0);
        end
      end
      wait_quiet();
      tsf_drain_all();
      time_capture(seconds, ns, schedule, mono, cycle);
      void'(lq_tb_log::check(seconds == 48'(starts[i] + 1), "time", $sformatf(
                             "captured seconds 0x%012x after the boundary, expected 0x%012x", seconds,
                             48'(starts[i] + 1))));
      if (seconds == 48'h0001_0000_0000 && starts[i] == 48'h0000_FFFF_FFFF) lq_tb_log::reached("seconds_carry");
      void'(lq_tb_log::check(pps_rises.size() == rises_before + 1, "time", $sformatf(
                             "%0d pps rises across the boundary after 0x%012x, expected 1",
                             pps_rises.size() - rises_before, starts[i])));
      if (pps_rises.size() > rises_before) check_pps_rise(pps_rises[rises_before]);
      expect_irq(1, 1, "PPS cause after the boundary");
      irq_clear("PPS", "PPS cause cleared");
    end

    foreach (pps_widths[i])
      void'(lq_tb_log::check(pps_widths[i] == width, "time", $sformatf("pps pulse %0d cycles wide, programmed %0d",
                                                                       pps_widths[i], width)));
    void'(lq_tb_log::check(pps_widths.size() == $size(starts), "time", $sformatf("%0d pps pulses ended, expected %0d",
                                                                               pps_widths.size(), $size(starts))));
    report_stamps('{"rx 1G host", "rx 10G host", "rx 1G fifo", "tx 10G fifo"});
    end_check();
  endtask

  // The seconds count must advance at the edge that drove pps_out high. The
  // edge at which a set takes its operand is not certain to one cycle, so a
  // rise one edge either side of the model's boundary is accepted and the
  // distance is printed.
  function void check_pps_rise(longint cycle);
    lq_time_t lo[$];
    lq_time_t hi[$];
    lq_time_t into_second;
    lq_time_t addend = time_model.addend();
    real      cycles;
    if (!time_model.certain(cycle) || !time_model.at_edge(cycle, lo, hi)) begin
      lq_tb_log::error("time", "pps rise inside a command window");
      return;
    end
    into_second = lo[0] % lq_time_model::ONE_SECOND;
    if (into_second > lq_time_model::ONE_SECOND / 2) into_second -= lq_time_model::ONE_SECOND;
    cycles = lq_time_model::to_ns(into_second) / lq_time_model::to_ns(addend);
    lq_tb_log::note("time", $sformatf("pps rose %0.2f cycles after the model's second boundary", cycles));
    void'(lq_tb_log::check(into_second < 2 * addend && into_second + (hi[0] - lo[0]) >= -addend, "time", $sformatf(
                           "pps rose %0.2f cycles away from the edge at which the model's seconds advance", cycles)));
  endfunction

  // ==========================================================================
  // Step, set and slew
  // ==========================================================================
  // Steps forward and backward, a step across a second boundary with PPS
  // on, a set and a slew each way, under host and FIFO traffic. Captures
  // check that every step moves the PTP time and the schedule count
  // together and leaves the monotonic count alone, and that a slew moves
  // the PTP time against the monotonic count by at most the rate per cycle.
  task test_time_step();
    int          offsets [4] = '{123_457, -77_001, 5_000_003, -999_999};
    bit   [47:0] seconds;
    bit   [29:0] ns;
    bit   [63:0] schedule;
    bit   [31:0] mono;
    longint      cycle;
    lq_time_t    earlier;
    lq_time_t    later;
    bit   [31:0] mono_before;
    int          rises_before;
    time_start();
    power_up();
    host_sink.ready_percent = 100;
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    irq_only("TIME_STEP");
    time_set(48'h0000_1234_5678, 30'd100_000_000);
    expect_irq(1, 60, "TIME_STEP cause after a set");
    irq_clear("TIME_STEP", "TIME_STEP cleared");
    time_traffic(8);

    foreach (offsets[i]) begin
      int magnitude = offsets[i] < 0 ? -offsets[i] : offsets[i];
      time_capture(seconds, ns, schedule, mono, cycle);
      earlier     = lq_time_model::stamp_value(0, seconds, 48, ns);
      mono_before = mono;
      fork
        time_traffic(6);
        begin
          #($urandom_range(800, 2500) * 1ns);
          time_step_at_sfd(offsets[i] < 0, 30'(magnitude), 2000);
        end
      join
      check_step_done($sformatf("step of %0d ns", offsets[i]));
      expect_irq(1, 20, "TIME_STEP cause after a step");
      irq_clear("TIME_STEP", "TIME_STEP cleared");
      time_capture(seconds, ns, schedule, mono, cycle);
      later = lq_time_model::stamp_value(0, seconds, 48, ns);
      check_mono_stepped(earlier, later, mono_before, mono, lq_time_t'(offsets[i]) << 32,
                         $sformatf("step of %0d ns", offsets[i]));
      time_traffic(4);
    end

    // a step of a whole second and more across a boundary, and a backward
    // step that makes the boundary come again
    time_write("LQ_TIME_PPS_CTRL", (8 << 8) | 1);
    time_set(48'd41, 30'd999_990_000);
    rises_before = pps_rises.size();
    time_step(0, 48'd1, 30'd20_000);
    check_step_done("step of 1.00002 s");
    #(20us);
    lq_tb_log::note("time", $sformatf("a forward step from 41.99999 s to 43.00001 s gave %0d pps rises",
                                      pps_rises.size() - rises_before));
    time_step(1, 48'd0, 30'd60_000);
    check_step_done("step back by 60 us");
    rises_before = pps_rises.size();
    time_traffic(4);
    #(45us);
    void'(lq_tb_log::check(pps_rises.size() == rises_before + 1, "time", $sformatf(
                           "%0d pps rises at the boundary reached again after the backward step, expected 1",
                           pps_rises.size() - rises_before)));
    if (pps_rises.size() > rises_before) check_pps_rise(pps_rises[rises_before]);

    // set in mid-traffic
    fork
      time_traffic(6);
      begin
        #(1500ns);
        time_write("LQ_TIME_SET_SEC_HI", 0);
        time_write("LQ_TIME_SET_SEC_LO", 32'd77);
        time_write("LQ_TIME_SET_NS", 32'd123_456_789);
        time_write("LQ_TIME_CMD", 32'h4);
      end
    join
    check_step_done("set");
    time_traffic(4);
    report_stamps('{"rx 1G host", "rx 10G host", "rx 1G fifo", "tx 1G fifo", "tx 10G fifo"});
    void'(lq_tb_log::check(stamps_in_window > 0, "time", "no stamp was accepted inside a step or set window"));
    end_check();
  endtask

  // PTP frames from ports 0 and 8 to the host and from 3 to 9 and 9 to 6,
  // then the FIFOs read.
  task time_traffic(int count);
    for (int k = 0; k < count; k++) begin
      send_ptp(0, HOST, $urandom_range(64, 200));
      send_ptp(8, HOST, $urandom_range(64, 200));
      send_ptp(3, 9, $urandom_range(64, 200));
      send_ptp(9, 6, $urandom_range(64, 200));
      #(400ns);
    end
    wait_quiet();
    tsf_drain_all();
  endtask

  // Between two captures the PTP time moved by the monotonic count's advance
  // plus the step, within a ns of truncation each way.
  function void check_mono_stepped(lq_time_t earlier, lq_time_t later, bit [31:0] mono_before, bit [31:0] mono_after,
                                   lq_time_t offset, string what);
    lq_time_t moved = later - earlier - offset;
    lq_time_t elapsed = lq_time_t'(32'(mono_after - mono_before)) << 32;
    real      difference = lq_time_model::to_ns(moved - elapsed);
    void'(lq_tb_log::check(difference >= -1.0 && difference <= 1.0, "time", $sformatf(
                           "%s: PTP time moved %0.1f ns beyond the monotonic count and the step", what, difference)));
  endfunction

  // Mean error of the ingress times of frames from ports 0 and 8 to the
  // host, per port kind, and the variance of each mean.
  task host_stamp_means(int count, output real mean_1g, output real mean_10g, output real variance_1g,
                        output real variance_10g);
    real         sum_1g     = stamp_stats["rx 1G host"].sum;
    real         sum_10g    = stamp_stats["rx 10G host"].sum;
    real         square_1g  = stamp_stats["rx 1G host"].sum_squares;
    real         square_10g = stamp_stats["rx 10G host"].sum_squares;
    int unsigned count_1g   = stamp_stats["rx 1G host"].count;
    int unsigned count_10g  = stamp_stats["rx 10G host"].count;
    real         n_1g;
    real         n_10g;
    for (int k = 0; k < count; k++) begin
      send_ptp(0, HOST, $urandom_range(64, 128));
      send_ptp(8, HOST, $urandom_range(64, 128));
      #(300ns + $urandom_range(300) * 1ns);
      if (k % 5 == 4 || k == count - 1) begin
        wait_quiet();
        tsf_drain(0, 0);
        tsf_drain(8, 0);
      end
    end
    check_host_stamps();
    n_1g        = stamp_stats["rx 1G host"].count - count_1g;
    n_10g       = stamp_stats["rx 10G host"].count - count_10g;
    mean_1g     = (stamp_stats["rx 1G host"].sum - sum_1g) / n_1g;
    mean_10g    = (stamp_stats["rx 10G host"].sum - sum_10g) / n_10g;
    variance_1g = ((stamp_stats["rx 1G host"].sum_squares - square_1g) / n_1g - mean_1g * mean_1g) / n_1g;
    variance_10g = ((stamp_stats["rx 10G host"].sum_squares - square_10g) / n_10g - mean_10g * mean_10g) / n_10g;
  endtask

  // Slew of a few ns at the largest rate, each way, or of +slew_ns=N alone.
  // The monotonic count advances by the slewed addend too, so the slew is
  // seen in the stamps. The mean error of the ingress times per port kind
  // (+slew_stamps=N frames per kind before and after, 20 by default),
  // against the model of the time without the slew before it and with it
  // after, must not move by more than 0.5 ns. With +slew_stamps given, a
  // difference within two standard errors of 0.5 ns is reported as
  // undecided and fails, because the sample is then too small. The slew must last at least
  // as long as the rate allows, and SLEW_DONE must reach the irq pin.
  task test_time_slew();
    int          offsets [$] = '{3, -2};
    int          single;
    int          rate = 16'hFFFF;
    int          stamps = 20;
    bit   [47:0] seconds;
    bit   [29:0] ns;
    bit   [63:0] schedule;
    bit   [31:0] mono;
    bit   [31:0] status;
    longint      cycle;
    longint      start;
    real         before_1g;
    real         before_10g;
    real         after_1g;
    real         after_10g;
    real         variance[4];
    real         error_1g;
    real         error_10g;
    bit          decide;
    void'($value$plusargs("slew_rate=%d", rate));
    decide = $value$plusargs("slew_stamps=%d", stamps);
    if ($value$plusargs("slew_ns=%d", single)) offsets = '{single};
    time_start();
    power_up();
    host_sink.ready_percent = 100;
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    time_set(48'd500, 30'd1000);
    irq_only("SLEW_DONE");

    foreach (offsets[i]) begin
      int  magnitude = offsets[i] < 0 ? -offsets[i] : offsets[i];
      real minimum_cycles = magnitude * 4294967296.0 / rate;
      int  traced = 0;
      host_stamp_means(stamps, before_1g, before_10g, variance[0], variance[1]);
      time_write("LQ_TIME_SLEW_RATE", rate);
      time_write("LQ_TIME_SLEW_NS", offsets[i]);
      time_write("LQ_TIME_CMD", 32'h8);
      start = time_model.command_edge[3];
      lq_tb_log::note("time", $sformatf("slew of %0d ns at rate %0d, at least %0.0f cycles", offsets[i], rate,
                                        minimum_cycles));
      forever begin
        repeat (2000 + $urandom_range(2000)) @(posedge ctl.clk);
        time_capture(seconds, ns, schedule, mono, cycle);
        traced++;
        time_read("LQ_TIME_STATUS", status);
        if (!status[1]) break;
        if (time_model.edges - start > 4 * minimum_cycles + 100000) begin
          lq_tb_log::error("time", $sformatf("slew of %0d ns still busy after %0d cycles", offsets[i],
                                             time_model.edges - start));
          break;
        end
      end
      time_model.slew_finished(time_model.edges);
      lq_tb_log::note("time", $sformatf("slew of %0d ns done within %0d cycles, %0d captures", offsets[i],
                                        time_model.edges - start, traced));
      void'(lq_tb_log::check(real'(time_model.edges - start) >= minimum_cycles - 100, "time", $sformatf(
                             "slew of %0d ns done after %0d cycles, faster than the rate allows", offsets[i],
                             time_model.edges - start)));
      expect_irq(1, 20, "SLEW_DONE cause");
      irq_clear("SLEW_DONE", "SLEW_DONE cleared");
      host_stamp_means(stamps, after_1g, after_10g, variance[2], variance[3]);
      error_1g  = $sqrt(variance[0] + variance[2]);
      error_10g = $sqrt(variance[1] + variance[3]);
      lq_tb_log::note("time", $sformatf(
                      "slew of %0d ns: mean ingress time error %0.3f to %0.3f ns on 1G, %0.3f to %0.3f ns on 10G",
                      offsets[i], before_1g, after_1g, before_10g, after_10g));
      lq_tb_log::note("time", $sformatf("slew of %0d ns: standard error of the moves %0.3f ns (1G), %0.3f ns (10G)",
                                        offsets[i], error_1g, error_10g));
      if (decide) begin
        real move_1g  = after_1g > before_1g ? after_1g - before_1g : before_1g - after_1g;
        real move_10g = after_10g > before_10g ? after_10g - before_10g : before_10g - after_10g;
        void'(lq_tb_log::check(move_1g < 0.5 - 2 * error_1g || move_1g > 0.5 + 2 * error_1g, "time", $sformatf(
                               "slew of %0d ns: 1G move %0.3f ns within two standard errors of 0.5 ns, undecided",
                               offsets[i], move_1g)));
        void'(lq_tb_log::check(move_10g < 0.5 - 2 * error_10g || move_10g > 0.5 + 2 * error_10g, "time",
                               $sformatf("slew of %0d ns: 10G move %0.3f ns within two standard errors of 0.5 ns, undecided",
                                         offsets[i], move_10g)));
      end
      void'(lq_tb_log::check(after_1g - before_1g <= 0.5 && after_1g - before_1g >= -0.5
                             && after_10g - before_10g <= 0.5 && after_10g - before_10g >= -0.5, "time",
                             $sformatf("slew of %0d ns: the stamps moved by %0.3f (1G) and %0.3f ns (10G) off the slew",
                                       offsets[i], after_1g - before_1g, after_10g - before_10g)));
    end
    time_traffic(4);
    report_stamps('{"rx 1G host", "rx 10G host", "rx 1G fifo", "tx 10G fifo"});
    end_check();
  endtask

  // ==========================================================================
  // Event inputs and FIFO limits
  // ==========================================================================
  // Events on all four inputs at random instants, on the rising or the
  // selected falling edge, four deep, a disabled input, an overflow of the
  // event FIFO, and the PTP timestamp FIFOs of a 1G and a 10G port filled
  // past eight entries, with EVENT_TS and PTP_TS seen on the irq pin. Then
  // another PTP EtherType is programmed.
  task test_time_events();
    realtime instants [4][$];
    bit      falling  [4];
    bit      valid;
    bit [31:0] seconds;
    bit [31:0] data;
    lq_time_stats event_stats = new("event inputs", 2 * 3.003 + 1.0);
    realtime      written;
    int           first;
    time_start();
    power_up();
    host_sink.ready_percent = 100;
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    time_set(48'd9, 30'd999_000_000);

    // events four deep on each input, rising or falling
    irq_only("EVENT_TS");
    for (int input_index = 0; input_index < 4; input_index++) begin
      falling[input_index] = input_index % 2;
      reg_write($sformatf("LQ_UNIT_TIME + LQ_TIME_EVT(%0d) + LQ_TIME_EVT_CTRL", input_index),
                {30'd0, falling[input_index], 1'b1});
    end
    #(200ns);
    for (int round = 0; round < 3; round++) begin
      for (int pulse = 0; pulse < EVENT_DEPTH; pulse++) begin
        // the wait must see only these pulses, not the models
        fork
          begin
            for (int input_index = 0; input_index < 4; input_index++) begin
              fork
                automatic int index = input_index;
                begin
                  #($urandom_range(3000, 40000) * 1ps);
                  ctl.evt_in[index] <= 1'b1;
                  if (!falling[index]) instants[index].push_back($realtime);
                  #($urandom_range(15, 60) * 1ns + $urandom_range(999) * 1ps);
                  ctl.evt_in[index] <= 1'b0;
                  if (falling[index]) instants[index].push_back($realtime);
                end
              join_none
            end
            wait fork;
          end
        join
        #($urandom_range(20, 200) * 1ns);
      end
      if (round == 0) begin
        expect_irq(1, 20, "EVENT_TS cause");
        irq_clear("EVENT_TS", "EVENT_TS cleared");
      end
      #(200ns);
      for (int input_index = 0; input_index < 4; input_index++)
        read_events(input_index, instants[input_index], event_stats, 0);
    end

    // a disabled input is not stamped
    reg_write("LQ_UNIT_TIME + LQ_TIME_EVT(2) + LQ_TIME_EVT_CTRL", 0);
    #(100ns);
    ctl.evt_in[2] <= 1'b1;
    #(50ns);
    ctl.evt_in[2] <= 1'b0;
    #(200ns);
    reg_read("LQ_UNIT_TIME + LQ_TIME_EVT(2) + LQ_TIME_EVT_NS", data);
    void'(lq_tb_log::check(!data[31], "time", "a disabled event input was stamped"));

    // six events into a FIFO of four
    for (int pulse = 0; pulse < 6; pulse++) begin
      #($urandom_range(100, 300) * 1ns + $urandom_range(999) * 1ps);
      ctl.evt_in[0] <= 1'b1;
      instants[0].push_back($realtime);
      #(30ns);
      ctl.evt_in[0] <= 1'b0;
    end
    #(200ns);
    read_events(0, instants[0], event_stats, 1);
    lq_tb_log::note("time", event_stats.text());
    void'(lq_tb_log::check(event_stats.count >= 48, "time", $sformatf("%0d event stamps checked", event_stats.count)));
    void'(lq_tb_log::check(event_stats.failures == 0, "time", $sformatf(
                           "%0d event stamps beyond two core cycles and 1 ns of the edge", event_stats.failures)));
    void'(lq_tb_log::check(event_stats.highest - event_stats.lowest <= 3.003 + 1.0, "time", $sformatf(
                           "event stamps spread over %0.3f ns, more than one core cycle and 1 ns",
                           event_stats.highest - event_stats.lowest)));

    tsf_full(1, 5);
    tsf_full(8, 9);

    // another EtherType programmed: its frames are stamped, 0x88F7 frames
    // no longer
    reg_write("LQ_UNIT_PARSE + LQ_PARSE_PTP_ETYPE", 32'h88B6);
    written = $realtime;
    ptp_ethertype = 16'h88B6;
    first = ptp_sequence[15:0];
    for (int k = 0; k < 6; k++) begin
      if (k % 2) begin
        ptp_ethertype = 16'h88F7;
        send(1, ptp_frame(70 + k, 5, 1));
        ptp_ethertype = 16'h88B6;
      end else begin
        send_ptp(1, 5, 70 + k);
      end
    end
    wait_quiet();
    lq_tb_log::note("time", $sformatf("first frame of EtherType 0x88B6 has its SFD %0.1f ns after the register write",
                                      ptp_sent[first].sfd_time - written));
    tsf_drain(1, 0);
    tsf_drain(5, 1);
    report_stamps('{"rx 1G fifo", "tx 1G fifo", "rx 10G fifo", "tx 10G fifo"});
    end_check();
  endtask

  // Reads an event FIFO and pairs its entries with the instants in order.
  // After an overflow the specification does not say which entries stay, so
  // the entries must be the oldest or the newest four, and the finding is
  // printed.
  task read_events(int input_index, ref realtime instants[$], input lq_time_stats stats, input bit overflow);
    bit      [31:0] seconds;
    bit      [31:0] data;
    bit      [47:0] stamp_seconds [$];
    bit      [29:0] stamp_ns      [$];
    int             offset;
    real            error;
    real            best;
    forever begin
      reg_read($sformatf("LQ_UNIT_TIME + LQ_TIME_EVT(%0d) + LQ_TIME_EVT_SEC", input_index), seconds);
      reg_read($sformatf("LQ_UNIT_TIME + LQ_TIME_EVT(%0d) + LQ_TIME_EVT_NS", input_index), data);
      if (!data[31] || stamp_ns.size() > 8) break;
      stamp_seconds.push_back(48'(seconds));
      stamp_ns.push_back(data[29:0]);
    end
    void'(lq_tb_log::check(stamp_ns.size() == (overflow ? EVENT_DEPTH : instants.size()), "time", $sformatf(
                           "event input %0d gave %0d entries for %0d events", input_index, stamp_ns.size(),
                           instants.size())));
    offset = 0;
    if (overflow && stamp_ns.size() == EVENT_DEPTH && instants.size() > EVENT_DEPTH) begin
      void'(time_model.stamp_error(instants[0], stamp_seconds[0], 32, stamp_ns[0], best));
      void'(time_model.stamp_error(instants[instants.size()-EVENT_DEPTH], stamp_seconds[0], 32, stamp_ns[0], error));
      if ((error < 0 ? -error : error) < (best < 0 ? -best : best)) offset = instants.size() - EVENT_DEPTH;
      lq_tb_log::note("time", $sformatf("event FIFO overflow: %s four of %0d kept", offset ? "newest" : "oldest",
                                        instants.size()));
      lq_tb_log::reached("event_fifo_full");
    end
    foreach (stamp_ns[i]) begin
      if (offset + i >= instants.size()) break;
      if (!time_model.stamp_error(instants[offset+i], stamp_seconds[i], 32, stamp_ns[i], error)) continue;
      if (!stats.add(error) && stats.failures <= 5)
        lq_tb_log::error("time", $sformatf("event input %0d entry %0d: stamp %0d.%09d off the edge at %0.3f ns by %0.3f ns",
                                           input_index, i, stamp_seconds[i], stamp_ns[i], instants[offset+i], error));
    end
    instants.delete();
  endtask

  // Nine PTP frames from one port to another fill the receive FIFO of the
  // first and the transmit FIFO of the second. Each keeps the first eight
  // and drops the ninth, PTP_TS reaches the irq pin, and a frame after the
  // FIFOs are read is stamped again.
  task tsf_full(int source, int destination);
    bit [31:0] data;
    lq_frame   ninth;
    irq_only("PTP_TS");
    for (int k = 0; k < TSF_DEPTH; k++) send_ptp(source, destination, $urandom_range(64, 128));
    wait_quiet();
    expect_irq(1, 1, "PTP_TS cause with full FIFOs");
    irq_clear("PTP_TS", "PTP_TS cleared");
    scan_tx(destination);

    // the ninth frame finds both FIFOs full
    ninth = ptp_frame(80, destination, source);
    send(source, ninth);
    wait_quiet();
    reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
    lq_tb_log::note("time", $sformatf("PTP_TS %s raised by a frame that found its FIFOs full",
                                      (data & lq_regs::get("LQ_IRQ_PTP_TS")) ? "was" : "was not"));
    scan_tx(destination);
    void'(lq_tb_log::check(tsf_expected[destination][1].size() == TSF_DEPTH + 1
                           && tsf_expected[destination][1][$] == ninth.ptp_seq, "time",
                           $sformatf("port %0d: the ninth frame not seen last on the pins", destination)));
    if (tsf_expected[destination][1].size() == TSF_DEPTH + 1) lq_tb_log::reached("stamp_fifo_full");
    void'(tsf_expected[destination][1].pop_back());
    tsf_drain(source, 0);
    tsf_drain(destination, 1);

    // stamped again once read
    irq_clear("PTP_TS", "PTP_TS cleared after reading");
    send_ptp(source, destination, 64);
    wait_quiet();
    expect_irq(1, 1, "PTP_TS cause after the FIFOs were read");
    tsf_drain(source, 0);
    tsf_drain(destination, 1);
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================
  task run_time_test(string name, output bit found);
    found = 1;
    case (name)
      "time_accuracy": test_time_accuracy();
      "time_pairing":  test_time_pairing();
      "time_rollover": test_time_rollover();
      "time_step":     test_time_step();
      "time_slew":     test_time_slew();
      "time_events":   test_time_events();
      default:         found = 0;
    endcase
  endtask
