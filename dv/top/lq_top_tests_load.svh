// ============================================================================
// lq_top_tests_load.svh : full calendar load, uplink resets and overflow
// ============================================================================

  // ==========================================================================
  // Load traffic
  // ==========================================================================
  localparam int        LOAD_CLASS = 7;
  localparam bit [15:0] LOAD_TYPE = 16'h88B6;
  localparam bit [47:0] LOAD_GROUP = 48'h0100_5E00_0042;
  localparam real       OVERLOAD_FACTOR = 1.05;

  int unsigned          load_reserved_sent;
  int unsigned          load_serial       [PORTS];
  int                   load_host_every   = 12;
  int                   load_reserved_every = 5;
  int                   load_host_class   = 1;
  int                   load_uplink_every = 0;
  bit                   load_feeding;
  bit                   load_held         [PORTS];
  byte unsigned         xgmii_partial     [XGMII_PORTS][$];
  bit                   xgmii_after_sfd   [XGMII_PORTS];
  lq_frame              load_sent         [int];
  real                  load_offered      [PORTS];

  function int uplink_other(int port);
    return port == GMII_PORTS ? GMII_PORTS + 1 : GMII_PORTS;
  endfunction

  // 1G ports in a ring, the uplinks to each other with every twelfth frame
  // to the host, and the host to the uplinks in turn. With load_uplink_every
  // set, that share of each 1G port's frames goes to uplink 8 + port mod 2
  // instead of the ring.
  function int load_destination(int port, int serial);
    if (port < GMII_PORTS)
      return load_uplink_every > 0 && serial % load_uplink_every == load_uplink_every - 1 ? GMII_PORTS + port % 2
                                                                                           : (port + 1) % GMII_PORTS;
    if (port < ETH_PORTS) return serial % load_host_every == load_host_every - 1 ? HOST : uplink_other(port);
    return GMII_PORTS + serial % 2;
  endfunction

  // Every fifth frame of an Ethernet source is tagged with PCP 7 and its own
  // EtherType, for the reserved class 7. Host frames go to class 1, apart
  // from the uplink frames of class 0, because a host frame accepted long
  // before its commit has no arrival order defined against them. The
  // plusarg +load_host_class=N puts them in class N, or untagged for -1.
  function lq_frame load_frame(int port, int length, int destination = -1);
    int      serial = load_serial[port]++;
    lq_frame frame;
    if (destination < 0) destination = load_destination(port, serial);
    if (port == HOST) begin
      if (load_host_class < 0) frame = make_frame(length, station(destination), station(port));
      else frame = make_frame(length, station(destination), station(port), 1, load_host_class);
    end else if (serial % load_reserved_every == 2 && length >= 68) begin
      frame = make_frame(length, station(destination), station(port), 1, LOAD_CLASS, -1, 0, LOAD_TYPE);
      load_reserved_sent++;
    end else begin
      frame = make_frame(length, station(destination), station(port));
    end
    load_sent[frame_serial-1] = frame;
    load_offered[destination] += frame.data.size() + (port == HOST ? 4 : 0) + 20;
    return frame;
  endfunction

  function realtime wire_ns(int port, int length);
    return (length + 20) * (port < GMII_PORTS ? 8.0 : 0.8);
  endfunction

  // Reserve for class 7 on every port, used while the queues are empty.
  task load_reserve(int chunks = 96, int descriptors = 32);
    for (int port = 0; port < PORTS; port++) begin
      reg_write(q_reg("LQ_UNIT_BUF + LQ_BUF_RES_CHUNK", port * 8 + LOAD_CLASS), chunks);
      reg_write(q_reg("LQ_UNIT_BUF + LQ_BUF_RES_DESC", port * 8 + LOAD_CLASS), descriptors);
    end
  endtask

  // Host frames are queued two ahead while feeding is on, so that s_axis
  // always has a frame waiting. Their lengths follow the list in turn.
  task feed_host(int lengths[$]);
    int turn = 0;
    host_source.gap_percent = 0;
    while (load_feeding) begin
      if (host_queue.num() < 2) begin
        send(HOST, load_frame(HOST, lengths[turn % lengths.size()]));
        turn++;
      end
      @(posedge ctl.clk);
    end
  endtask

  function bit uplinks_busy();
    return !rx_idle(GMII_PORTS) || !rx_idle(GMII_PORTS + 1);
  endfunction

  // Frames of class 7 seen at every egress, known by their EtherType.
  function int reserved_delivered();
    int count = 0;
    for (int port = 0; port < GMII_PORTS; port++)
      foreach (gmii_tx[port].frames[i]) count += is_reserved(gmii_tx[port].frames[i]);
    for (int port = 0; port < XGMII_PORTS; port++)
      foreach (xgmii_tx[port].frames[i]) count += is_reserved(xgmii_tx[port].frames[i]);
    foreach (host_sink.frames[i]) count += is_reserved(host_sink.frames[i]);
    return count;
  endfunction

  function bit is_reserved(lq_frame frame);
    return frame.data.size() >= 14 && {frame.data[12], frame.data[13]} == LOAD_TYPE;
  endfunction

  // ==========================================================================
  // Uplink egress rate
  // ==========================================================================
  // Wire bytes from the SFD of frame first to that of the last frame before
  // the uplinks stopped receiving, with
  // the mean gap of 12 bytes, against the time between the two SFDs. The
  // transmit clock may be 100 ppm slow, and the deficit idle count may owe
  // three bytes at the end, so the limit is line rate less 150 ppm and four
  // bytes. The gap before each frame is reported too.
  task check_uplink_rate(int uplink, int first, realtime stop_at, string label);
    lq_xgmii_tx_phy tx = xgmii_tx[uplink];
    int             last = tx.frame_count - 1;
    real            bytes = 0;
    real            gaps = 0;
    int             long_gaps = 0;
    int             widest = 0;
    realtime        span;
    real            rate;
    real            limit;
    while (last > first && tx.frames[last].sfd_time > stop_at) last--;
    if (last - first < 20) begin
      lq_tb_log::error("tb", $sformatf("port %0d: only %0d frames to measure the rate", GMII_PORTS + uplink,
                                       last - first + 1));
      return;
    end
    for (int i = first; i < last; i++) bytes += 8 + tx.frames[i].data.size() + 4 + 12;
    for (int i = first + 1; i <= last; i++) begin
      gaps += tx.frames[i].gap_before;
      if (tx.frames[i].gap_before > 15 && long_gaps < 8) report_long_gap(uplink, i, label);
      if (tx.frames[i].gap_before > 15) long_gaps++;
      if (tx.frames[i].gap_before > widest) widest = tx.frames[i].gap_before;
    end
    span  = tx.frames[last].sfd_time - tx.frames[first].sfd_time;
    rate  = bytes * 8.0 / span;
    limit = 10.0 * (1.0 - 150e-6) * bytes / (bytes + 4);
    lq_tb_log::note("tb", $sformatf(
                    "%s: port %0d egress %.4f Gb/s over %0d frames and %.1f us, mean gap %.3f bytes, widest %0d, %0d above 15",
                    label, GMII_PORTS + uplink, rate, last - first, span / 1000.0, gaps / (last - first), widest,
                    long_gaps));
    void'(lq_tb_log::check(rate >= limit, "tb", $sformatf("%s: port %0d egress %.4f Gb/s below %.4f Gb/s", label,
                                                         GMII_PORTS + uplink, rate, limit)));
  endtask

  // The frame after a long egress gap and the earliest arrival among the
  // next 16 frames, to tell an empty queue from an egress that stood idle
  // while a frame was waiting.
  function void report_long_gap(int uplink, int index, string label);
    lq_xgmii_tx_phy tx = xgmii_tx[uplink];
    realtime        gap_start = tx.frames[index].sfd_time - (tx.frames[index].gap_before + 8) * 0.8;
    lq_frame        next_sent;
    lq_frame        earliest;
    int             earliest_index;
    for (int i = index; i < tx.frames.size() && i < index + 16; i++) begin
      lq_frame seen = tx.frames[i];
      int      serial = serial_of(seen, seen.data.size() > 18 && seen.data[12] == 8'h81 ? 18 : 14);
      if (!load_sent.exists(serial)) continue;
      if (i == index) next_sent = load_sent[serial];
      if (earliest == null || load_sent[serial].end_time < earliest.end_time) begin
        earliest       = load_sent[serial];
        earliest_index = i;
      end
    end
    if (next_sent == null || earliest == null) begin
      lq_tb_log::note("tb", $sformatf("%s: port %0d gap of %0d bytes before egress frame %0d, sender not known", label,
                                      GMII_PORTS + uplink, tx.frames[index].gap_before, index));
      return;
    end
    lq_tb_log::note("tb", $sformatf(
                    "%s: port %0d gap of %0d bytes from %0.1f ns, next from port %0d (%0d bytes, PCP %0d) in at %0.1f ns, earliest of 16 from port %0d (%0d bytes, PCP %0d, %0d later) in at %0.1f ns",
                    label, GMII_PORTS + uplink, tx.frames[index].gap_before, gap_start,
                    next_sent.port < 0 ? HOST : next_sent.port, next_sent.data.size() + 4, load_pcp(next_sent),
                    next_sent.end_time, earliest.port < 0 ? HOST : earliest.port, earliest.data.size() + 4,
                    load_pcp(earliest), earliest_index - index, earliest.end_time));
  endfunction

  function int load_pcp(lq_frame frame);
    return frame.data.size() > 14 && frame.data[12] == 8'h81 ? frame.data[14][7:5] : 0;
  endfunction

  // No receive FIFO overflow and no drop at all, also of class 7.
  task check_no_loss(string label);
    longint total;
    for (int r = 1; r <= reason("PPD"); r++) begin
      drop_total(r, total);
      void'(lq_tb_log::check(total == 0, "tb", $sformatf("%s: %0d drops of reason %0d", label, total, r)));
    end
    read_sum("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_RMON + 4 * LQ_RMON_RX_OVERFLOW", ETH_PORTS, total);
    void'(lq_tb_log::check(total == 0, "tb", $sformatf("%s: %0d receive FIFO overflows", label, total)));
  endtask

  // ==========================================================================
  // Every port at line rate
  // ==========================================================================
  // Each port gets its list of lengths, sent back to back. The host is fed
  // until the uplinks have sent their last frame.
  // Class 0 of both uplinks is held closed for the first 5 us, so that
  // their egress starts with a backlog and its rate is not set by the
  // arrival jitter of single frames. The rate is measured from the fifth
  // frame after the gates open to the end of the uplinks' ingress.
  task load_run(int plan[PORTS][$], int host_lengths[$], output int first_egress[XGMII_PORTS],
                output realtime load_end);
    for (int u = 0; u < XGMII_PORTS; u++) gate_fixed(GMII_PORTS + u, 8'hFE);
    load_feeding = 1;
    fork
      feed_host(host_lengths);
    join_none
    for (int port = 0; port < ETH_PORTS; port++)
      for (int i = 0; i < plan[port].size(); i++) send(port, load_frame(port, plan[port][i]));
    #(5us);
    for (int u = 0; u < XGMII_PORTS; u++) begin
      first_egress[u] = xgmii_tx[u].frame_count + 5;
      gate_fixed(GMII_PORTS + u, 8'hFF);
    end
    while (uplinks_busy()) #(200ns);
    load_end     = $realtime;
    load_feeding = 0;
  endtask

  function int lengths_for(int port, realtime duration, int length);
    int count = 0;
    realtime used = 0;
    while (used < duration) begin
      used += wire_ns(port, length);
      count++;
    end
    return count;
  endfunction

  // Sweep: every length on the uplinks and the host, and on the 1G ports
  // those lengths whose offset from 64 is the port number modulo stride, so
  // that the eight 1G ports cover every length between them for a stride of
  // 8 and each covers all for a stride of 1. Each step lasts as long as the
  // slowest port needs, and the uplinks send as many frames as fit.
  // The uplinks' share of a step is divided by the stride, because the 1G
  // ports run that many steps at once.
  task test_load_sweep(int shortest, int longest, int step, int stride, int sizes[$]);
    int plan[PORTS][$];
    int host_lengths[$];
    int first_egress[XGMII_PORTS];
    realtime load_end;
    int lengths[$];
    power_up();
    vlan_all(11'h7FF);
    load_reserve();
    host_sink.ready_percent = 100;
    learn_ports(11'h7FF);

    if (sizes.size() > 0) lengths = sizes;
    else for (int length = shortest; length <= longest; length += step) lengths.push_back(length);
    foreach (lengths[s]) begin
      realtime slot = 0;
      for (int port = 0; port < GMII_PORTS; port++)
        if (stride == 1 || ((lengths[s] - 64) / step) % stride == port % stride) begin
          plan[port].push_back(lengths[s]);
          if (wire_ns(port, lengths[s]) > slot) slot = wire_ns(port, lengths[s]);
        end
      for (int port = GMII_PORTS; port < ETH_PORTS; port++)
        repeat (lengths_for(port, slot / stride, lengths[s])) plan[port].push_back(lengths[s]);
      host_lengths.push_back(lengths[s]);
    end
    lq_tb_log::note("tb", $sformatf("sweep of %0d lengths, %0d to %0d bytes, %0d frames on each uplink",
                                    lengths.size(), lengths[0], lengths[$], plan[GMII_PORTS].size()));
    load_run(plan, host_lengths, first_egress, load_end);
    wait_quiet();
    for (int u = 0; u < XGMII_PORTS; u++) check_uplink_rate(u, first_egress[u], load_end, "sweep");
    load_finish();
  endtask

  // Random mix of lengths from 64 to 1,522 on every port for the given time.
  // A nonzero uplink_every sends every uplink_every-th 1G frame to an
  // uplink, so that each uplink is offered more than its line rate and its
  // class 0 queue stays busy for the whole round.
  task test_load_mix(realtime duration, int rounds, int uplink_every = 0);
    int plan[PORTS][$];
    int host_lengths[$];
    int first_egress[XGMII_PORTS];
    realtime load_end;
    realtime round_start;
    power_up();
    vlan_all(11'h7FF);
    load_reserve();
    host_sink.ready_percent = 100;
    learn_ports(11'h7FF);
    load_uplink_every = uplink_every;

    for (int round = 0; round < rounds; round++) begin
      for (int port = 0; port < ETH_PORTS; port++) begin
        realtime used = 0;
        plan[port].delete();
        while (used < duration) begin
          int length = $urandom_range(3) == 0 ? $urandom_range(64, 1522) : random_length();
          plan[port].push_back(length);
          used += wire_ns(port, length);
        end
      end
      host_lengths.delete();
      repeat (64) host_lengths.push_back(random_length());
      foreach (load_offered[port]) load_offered[port] = 0;
      round_start = $realtime;
      load_run(plan, host_lengths, first_egress, load_end);
      wait_quiet();
      for (int u = 0; u < XGMII_PORTS; u++) begin
        real offered = load_offered[GMII_PORTS+u] * 8.0 / (load_end - round_start);
        lq_tb_log::note("tb", $sformatf("mix %0d: port %0d offered %.4f Gb/s on the wire over %.1f us", round,
                                        GMII_PORTS + u, offered, (load_end - round_start) / 1000.0));
        if (uplink_every > 0)
          void'(lq_tb_log::check(offered >= 10.0 * OVERLOAD_FACTOR, "tb", $sformatf(
                                 "mix %0d: port %0d offered only %.4f Gb/s, the queue may drain", round,
                                 GMII_PORTS + u, offered)));
        check_uplink_rate(u, first_egress[u], load_end, $sformatf("mix %0d", round));
      end
    end
    load_finish();
  endtask

  task load_finish();
    int delivered = reserved_delivered();
    void'(lq_tb_log::check(load_reserved_sent > 0 && delivered == load_reserved_sent, "tb", $sformatf(
                           "class 7 delivered %0d of %0d frames", delivered, load_reserved_sent)));
    lq_tb_log::note("tb", $sformatf("class 7: %0d of %0d frames delivered, host %0d frames in, %0d out",
                                    delivered, load_reserved_sent, load_serial[HOST], host_sink.frame_count));
    check_no_loss("load");
    end_check();
  endtask

  // ==========================================================================
  // 65-byte uplinks while the 1G ports flood one port
  // ==========================================================================
  // Ports 0 to 6 send multicast of a group whose mask is port 7, port 7 sends
  // to port 0, the uplinks send 65-byte frames to each other, all at line
  // rate. Every eighth 1G frame is class 7 with a reserve on port 7. A small
  // threshold makes class 0 of port 7 lose frames within the run. The short
  // run takes k = -6 (+dt_shift=N), because port 7 drains its queue at 1G
  // after the run and k = -4 holds about four times as much.
  task test_load_corner(realtime duration, int dt_shift);
    bit [31:0] status;
    longint    total;
    int        group_sent = 0;
    int        delivered;
    power_up();
    vlan_all(11'h7FF);
    load_reserve(192, 64);
    void'($value$plusargs("dt_shift=%d", dt_shift));
    lq_tb_log::note("tb", $sformatf("LQ_BUF_DT_SHIFT %0d", dt_shift));
    reg_write("LQ_UNIT_BUF + LQ_BUF_DT_SHIFT", 32'(4'(dt_shift)));
    reg_write("LQ_UNIT_FWD + LQ_GRP_ADDR", 5);
    reg_write("LQ_UNIT_FWD + LQ_GRP_DATA", 32'h080);
    reg_write("LQ_UNIT_FWD + LQ_GRP_CMD", 1);
    wait_not_busy("LQ_UNIT_FWD + LQ_GRP_STATUS", status);
    mac_table(lq_regs::get("LQ_TBL_OP_INSERT"), LOAD_GROUP, 1, 16'h8000 | 16'h2000 | 16'h1000 | (16'd5 << 4),
              status);
    void'(lq_tb_log::check(status[1] && !status[2], "tb", $sformatf("group entry insert status 0x%08x", status)));
    learn_ports(11'h7FF);

    load_reserved_every = 8;
    for (int port = 0; port < ETH_PORTS; port++) begin
      realtime used = 0;
      while (used < duration) begin
        int length = port >= GMII_PORTS ? 65 : ($urandom_range(1) ? 65 : $urandom_range(64, 1522));
        lq_frame frame;
        if (port < GMII_PORTS - 1) begin
          int serial = load_serial[port]++;
          if (serial % load_reserved_every == 2) begin
            frame = make_frame(length < 68 ? 68 : length, LOAD_GROUP, station(port), 1, LOAD_CLASS, -1, 0, LOAD_TYPE);
            load_reserved_sent++;
          end else begin
            frame = make_frame(length, LOAD_GROUP, station(port));
          end
          group_sent++;
        end else begin
          frame = load_frame(port, length, port == GMII_PORTS - 1 ? 0 : uplink_other(port));
        end
        send(port, frame);
        used += wire_ns(port, frame.data.size() + 4);
      end
    end
    lq_tb_log::note("tb", $sformatf("%0d group frames, %0d of them class 7, over %.1f us", group_sent,
                                    load_reserved_sent, duration / 1000.0));
    wait_quiet();

    delivered = reserved_delivered();
    void'(lq_tb_log::check(delivered == load_reserved_sent, "tb", $sformatf(
                           "class 7 delivered %0d of %0d frames", delivered, load_reserved_sent)));
    drop_total(reason("THRESH"), total);
    lq_tb_log::note("tb", $sformatf("port 7: %0d frames sent, %0d THRESH drops", gmii_tx[7].frame_count, total));
    if (total > 0 && delivered == load_reserved_sent && load_reserved_sent > 0)
      lq_tb_log::reached("shared_threshold_class7");
    drop_total(reason("OVERFLOW"), total);
    void'(lq_tb_log::check(total == 0, "tb", $sformatf("%0d OVERFLOW drops", total)));
    read_sum("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_RMON + 4 * LQ_RMON_RX_OVERFLOW", ETH_PORTS, total);
    void'(lq_tb_log::check(total == 0, "tb", $sformatf("%0d receive FIFO overflows", total)));
    end_check(reasons('{"THRESH"}));
  endtask

  // ==========================================================================
  // DR-13: multicast copies expiring at line rate
  // ==========================================================================
  // Both uplinks send 65-byte multicast frames at line rate to a group of
  // ports 0 to 5, whose gates are fixed closed with a bound of 1.024 us, so
  // every copy expires. Ports 6 and 7 exchange unicast at line rate, and the
  // host sends to port 6 and 7 in turn at a low rate. The plusargs
  // +duration_us and +host_frames set the run and the host frames.
  task test_dr13_expiry(realtime duration, int host_frames);
    bit [31:0] status;
    longint    total;
    int        group_sent = 0;
    int        sent_before[6];
    int        duration_us;
    if ($value$plusargs("duration_us=%d", duration_us)) duration = duration_us * 1us;
    void'($value$plusargs("host_frames=%d", host_frames));
    power_up();
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    for (int port = 0; port < 6; port++) begin
      sent_before[port] = gmii_tx[port].frame_count;
      gate_fixed(port, 8'hFE);
      reg_write(q_reg("LQ_UNIT_OQ + LQ_OQ_BOUND", port * 8), 16);
    end
    reg_write("LQ_UNIT_FWD + LQ_GRP_ADDR", 9);
    reg_write("LQ_UNIT_FWD + LQ_GRP_DATA", 32'h03F);
    reg_write("LQ_UNIT_FWD + LQ_GRP_CMD", 1);
    wait_not_busy("LQ_UNIT_FWD + LQ_GRP_STATUS", status);
    mac_table(lq_regs::get("LQ_TBL_OP_INSERT"), LOAD_GROUP, 1, 16'h8000 | 16'h2000 | 16'h1000 | (16'd9 << 4),
              status);
    void'(lq_tb_log::check(status[1] && !status[2], "tb", $sformatf("group entry insert status 0x%08x", status)));

    for (int port = GMII_PORTS; port < ETH_PORTS; port++)
      for (realtime used = 0; used < duration; used += wire_ns(port, 65)) begin
        send(port, make_frame(65, LOAD_GROUP, station(port)));
        group_sent++;
      end
    for (int port = 6; port < GMII_PORTS; port++) begin
      realtime used = 0;
      while (used < duration) begin
        int length = $urandom_range(1) ? 65 : random_length();
        send(port, load_frame(port, length, port == 6 ? 7 : 6));
        used += wire_ns(port, length);
      end
    end
    for (int i = 0; i < host_frames; i++) send(HOST, load_frame(HOST, random_length(), 6 + i % 2));
    wait_quiet();

    drop_total(reason("RESIDENCE"), total);
    void'(lq_tb_log::check(total == 6 * group_sent, "tb", $sformatf(
                           "%0d copies removed by their bound, expected %0d", total, 6 * group_sent)));
    lq_tb_log::note("tb", $sformatf("%0d group frames, %0d copies removed", group_sent, total));
    for (int port = 0; port < 6; port++)
      void'(lq_tb_log::check(gmii_tx[port].frame_count == sent_before[port], "tb", $sformatf(
                             "port %0d sent %0d frames through a closed gate", port,
                             gmii_tx[port].frame_count - sent_before[port])));
    for (int r = 1; r <= reason("PPD"); r++) begin
      drop_total(r, total);
      void'(lq_tb_log::check(total == 0, "tb", $sformatf("%0d drops of reason %0d", total, r)));
    end
    read_sum("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_RMON + 4 * LQ_RMON_RX_OVERFLOW", ETH_PORTS, total);
    void'(lq_tb_log::check(total == 0, "tb", $sformatf("%0d receive FIFO overflows", total)));
    end_check(reasons('{"RESIDENCE"}));
  endtask

  // ==========================================================================
  // Receive FIFO overflow on an uplink
  // ==========================================================================
  // Port 8 receives 65-byte frames with a gap of 1 byte, which the start
  // lane rounds up. A frame whose start lies in the word of the previous
  // terminate is not received and counts in RX_PREAMBLE, so the driver's
  // lane placement gives the expected count. A wanted gap of 8 gives gaps
  // of 5 to 11 with the deficit idle count, the shortest a receiver must
  // take, so then every frame must arrive. The model does not predict which
  // frames the FIFO may lose, so from the burst on the frames are kept from
  // it and the counters are checked against each other: every burst frame is
  // delivered to port 9 intact, counted once as overflow or counted once in
  // RX_PREAMBLE. Frames after the burst must all arrive.
  task test_overflow_xgmii(int burst, int gap, bit expect_short);
    bit [31:0] value;
    longint    overflow;
    longint    preamble;
    longint    dropped;
    longint    others;
    int        sent_before;
    int        same_word;
    int        after_frames = 40;
    lq_frame   burst_frames[$];
    power_up();
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);

    core_blind_from = $realtime;
    sent_before = xgmii_tx[1].frame_count;
    for (int i = 0; i < burst; i++) begin
      lq_frame frame = make_frame(65, station(GMII_PORTS + 1), station(GMII_PORTS));
      frame.gap = gap;
      burst_frames.push_back(frame);
      send(GMII_PORTS, frame);
    end
    wait_rx_idle();
    #(5us);

    // start in lane 4 with at most four bytes since the terminate
    same_word = 0;
    foreach (burst_frames[i]) if (burst_frames[i].sfd_lane == 3 && burst_frames[i].gap_before <= 4) same_word++;
    reg_read("LQ_UNIT_MAC + LQ_MAC_PORT(8) + LQ_MAC_RMON + 4 * LQ_RMON_RX_PREAMBLE", value);
    preamble = value;
    reg_read("LQ_UNIT_MAC + LQ_MAC_PORT(8) + LQ_MAC_RMON + 4 * LQ_RMON_RX_OVERFLOW", value);
    overflow = value;
    drop_total(reason("OVERFLOW"), dropped);
    lq_tb_log::note("tb", $sformatf("burst of %0d frames: %0d delivered, %0d overflows, %0d OVERFLOW drops", burst,
                                    xgmii_tx[1].frame_count - sent_before, overflow, dropped));
    for (int index = 0; index < 29; index++) begin
      reg_read($sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(8) + LQ_MAC_RMON + 4 * %0d", index), value);
      if (value != 0) lq_tb_log::note("tb", $sformatf("port 8 RMON counter %0d: %0d", index, value));
    end
    if (expect_short) void'(lq_tb_log::check(same_word > 0, "tb", "no start fell in a terminate's word"));
    else void'(lq_tb_log::check(overflow == 0, "tb", $sformatf("%0d receive FIFO overflows", overflow)));
    void'(lq_tb_log::check(preamble == same_word, "tb", $sformatf(
                           "RX_PREAMBLE reads %0d against %0d starts in a terminate's word", preamble, same_word)));
    void'(lq_tb_log::check(dropped == overflow, "tb", $sformatf("%0d OVERFLOW drops against %0d overflows",
                                                               dropped, overflow)));
    void'(lq_tb_log::check(xgmii_tx[1].frame_count - sent_before + overflow + preamble == burst, "tb", $sformatf(
                           "%0d delivered, %0d overflows and %0d preamble errors for %0d frames",
                           xgmii_tx[1].frame_count - sent_before, overflow, preamble, burst)));

    // the port works again at line rate
    sent_before = xgmii_tx[1].frame_count;
    for (int i = 0; i < after_frames; i++) send(GMII_PORTS, make_frame(random_length(), station(GMII_PORTS + 1),
                                                                       station(GMII_PORTS)));
    wait_rx_idle();
    #(5us);
    void'(lq_tb_log::check(xgmii_tx[1].frame_count - sent_before == after_frames, "tb", $sformatf(
                           "%0d of %0d frames after the burst delivered", xgmii_tx[1].frame_count - sent_before,
                           after_frames)));
    reg_read("LQ_UNIT_MAC + LQ_MAC_PORT(8) + LQ_MAC_RMON + 4 * LQ_RMON_RX_OVERFLOW", value);
    void'(lq_tb_log::check(value == overflow, "tb", $sformatf("overflows went on after the burst: %0d", value)));
    others = 0;
    for (int port = 0; port < ETH_PORTS; port++) begin
      if (port == GMII_PORTS) continue;
      reg_read($sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_RMON + 4 * LQ_RMON_RX_OVERFLOW", port), value);
      others += value;
    end
    void'(lq_tb_log::check(others == 0, "tb", $sformatf("%0d overflows on other ports", others)));
    void'(lq_tb_log::check(xgmii_tx[1].error_count == 0, "tb", $sformatf("port 9 transmit faults: %0d",
                                                                        xgmii_tx[1].error_count)));
    check_free_idle("after the overflow");
  endtask

  // ==========================================================================
  // Uplink resets in mid-traffic
  // ==========================================================================
  task watch_xgmii_partial(int uplink);
    virtual lq_xgmii_if vif = xgmii_tx[uplink].vif;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        xgmii_after_sfd[uplink] = 0;
        continue;
      end
      for (int lane = 0; lane < 8; lane++) begin
        byte unsigned value = vif.data[8*lane+:8];
        bit control = vif.ctrl[lane];
        if (control && value == XGMII_START) begin
          xgmii_partial[uplink].delete();
          xgmii_after_sfd[uplink] = 0;
        end else if (control) begin
          xgmii_after_sfd[uplink] = 0;
        end else if (xgmii_after_sfd[uplink]) begin
          xgmii_partial[uplink].push_back(value);
        end else if (value == SFD_BYTE) begin
          xgmii_after_sfd[uplink] = 1;
        end
      end
    end
  endtask

  // The bytes of a frame cut by the reset go to the model as aborted.
  task xgmii_tx_reset_assert(int uplink);
    lq_frame cut;
    #($urandom_range(6399) * 1ps);
    ctl.xgmii_tx_rst_n[uplink] <= 1'b0;
    if (xgmii_after_sfd[uplink]) begin
      cut      = new($sformatf("cut%0d", GMII_PORTS + uplink));
      cut.data = xgmii_partial[uplink];
      cut.port = GMII_PORTS + uplink;
      lq_tb_log::note("tb", $sformatf("port %0d: transmit reset cuts a frame after %0d bytes", cut.port,
                                      cut.data.size()));
      lq_tb_log::reached("xgmii_tx_reset_cut");
      board.tx_abort(cut);
    end
    board.tx_hold(GMII_PORTS + uplink, 1);
  endtask

  // Receive reset of each uplink in turn, inside a long frame, with the other
  // uplink and two 1G ports at line rate. A frame and a register access
  // follow in the first cycle after the release. The background is sized to
  // last past the reset, and +background=N sets its uplink frames (the 1G
  // ports send a tenth as many each).
  task test_reset_xgmii_rx(int background = 60);
    void'($value$plusargs("background=%d", background));
    power_up();
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    for (int uplink = 0; uplink < XGMII_PORTS; uplink++) begin
      int      port = GMII_PORTS + uplink;
      int      other = uplink_other(port);
      lq_frame frame;
      lq_frame restart;
      for (int i = 0; i < background; i++) send(other, make_frame(random_length(), station(port), station(other)));
      for (int i = 0; i < background / 10; i++) begin
        send(0, make_frame(random_length(), station(1), station(0)));
        send(1, make_frame(random_length(), station(port), station(1)));
      end
      for (int i = 0; i < 20; i++) send(port, make_frame(random_length(), station(other), station(port)));
      frame = make_frame(1518, station(other), station(port));
      send(port, frame);
      wait (frame.start_time >= 0);
      repeat ($urandom_range(4, 180)) @(posedge ctl.xgmii_rx_clk[uplink]);
      #($urandom_range(6399) * 1ps);
      rx_reset_at[port]                = $realtime;
      rx_release_at[port]              = -1;
      ctl.xgmii_rx_rst_n[uplink]      <= 1'b0;
      wait (frame.end_time >= 0);
      if (rx_reset_at[port] < frame.end_time) lq_tb_log::reached("xgmii_rx_reset_cut");
      repeat (16) @(posedge ctl.xgmii_rx_clk[uplink]);

      @(posedge ctl.xgmii_rx_clk[uplink]);
      ctl.xgmii_rx_rst_n[uplink] <= 1'b1;
      rx_release_at[port] = $realtime;
      restart = make_frame(64, station(other), station(port));
      send(port, restart);
      @(posedge ctl.clk);
      first_cycle_access($sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_STATUS", port));
      lq_tb_log::reached("first_cycle_xgmii_rx");
      #(2us);
      for (int i = 0; i < 40; i++) send(port, make_frame(random_length(), station(other), station(port)));
      wait_quiet();
    end
    end_check(reasons('{"RX_ABORT"}));
  endtask

  // Transmit reset of each uplink in turn inside a frame, with both uplinks
  // loaded by 1,518-byte frames. A frame to the port and a register access
  // follow in the first cycle after the release. The load ends soon after the
  // reset, and the 30 frames after it come from five 1G ports at once. The
  // plusargs +long_frames, +port_frames and +after_sources set the 1,518-byte
  // frames to the port, its own frames and the 1G sources after the release.
  task test_reset_xgmii_tx();
    int long_frames   = 28;
    int port_frames   = 60;
    int after_sources = 5;
    void'($value$plusargs("long_frames=%d", long_frames));
    void'($value$plusargs("port_frames=%d", port_frames));
    void'($value$plusargs("after_sources=%d", after_sources));
    power_up();
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    for (int uplink = 0; uplink < XGMII_PORTS; uplink++) begin
      automatic int index = uplink;
      fork
        watch_xgmii_partial(index);
      join_none
    end
    for (int uplink = 0; uplink < XGMII_PORTS; uplink++) begin
      int port = GMII_PORTS + uplink;
      int other = uplink_other(port);
      int count_before = xgmii_tx[uplink].frame_count;
      for (int i = 0; i < long_frames; i++) send(other, make_frame(1518, station(port), station(other)));
      for (int i = 0; i < port_frames; i++) send(port, make_frame(random_length(), station(other), station(port)));
      for (int i = 0; i < 10; i++) send(2, make_frame(random_length(), station(other), station(2)));
      while (xgmii_tx[uplink].frame_count < count_before + 20) #(10ns);
      wait (xgmii_after_sfd[uplink] && xgmii_partial[uplink].size() >= 40);
      repeat ($urandom_range(0, 5)) @(posedge ctl.xgmii_tx_clk[uplink]);
      xgmii_tx_reset_assert(uplink);
      #(3us);

      tx_reset_release(port);
      send(2, make_frame(64, station(port), station(2)));
      @(posedge ctl.clk);
      first_cycle_access($sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_STATUS", port));
      lq_tb_log::reached("first_cycle_xgmii_tx");
      #(2us);
      for (int i = 0; i < 30; i++) begin
        int source = 3 + i % after_sources;
        send(source, make_frame(random_length(), station(port), station(source)));
      end
      wait_quiet();
    end
    end_check(reasons('{"TX_ABORT"}));
  endtask

  // ==========================================================================
  // Host input held in reset
  // ==========================================================================
  // From the assertion of the core reset shortly after time zero, s_axis
  // offers a frame beat for 3,000 core cycles. tready must stay low at every
  // change and every edge, and no beat may be taken. The switch then comes
  // up and carries host frames.
  task test_host_held();
    virtual lq_axis_if vif = host_source.vif;
    int                edges = 0;
    int                taken = 0;
    int                high = 0;
    wait (ctl.rst_n === 1'b0);
    #1ps;
    if (vif.tready !== 1'b0) high++;
    vif.tdata  <= 64'h0123_4567_89AB_CDEF;
    vif.tkeep  <= 8'hFF;
    vif.tlast  <= 1'b0;
    vif.tuser  <= '0;
    vif.tvalid <= 1'b1;
    // the inner fork keeps disable fork away from the models
    fork
      begin
        fork
          begin
            while (edges < 3000) begin
              @(posedge ctl.clk);
              edges++;
              if (vif.tvalid === 1'b1 && vif.tready !== 1'b0) taken++;
            end
          end
          begin
            forever begin
              @(vif.tready);
              if (ctl.rst_n !== 1'b1 && vif.tready !== 1'b0) high++;
            end
          end
        join_any
        disable fork;
      end
    join
    vif.tvalid <= 1'b0;
    void'(lq_tb_log::check(taken == 0 && high == 0, "tb", $sformatf(
                           "s_axis_tready not low in reset: %0d beats offered at a high or unknown ready, %0d changes",
                           taken, high)));
    lq_tb_log::note("tb", $sformatf("s_axis_tready low for %0d core cycles of reset", edges));
    @(posedge ctl.clk);

    power_up();
    vlan_all(11'h4FF);
    learn_ports(11'h4FF);
    for (int i = 0; i < 40; i++) send(HOST, make_frame(random_length(), station(i % GMII_PORTS), station(HOST)));
    end_check();
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================
  task run_load_test(string name);
    int no_sizes[$];
    void'($value$plusargs("load_host_class=%d", load_host_class));
    case (name)
      "load_sweep":        test_load_sweep(64, 1522, 1, 1, '{64, 65, 66, 67, 127, 128, 1518, 1522});
      "load_sweep_full":   test_load_sweep(64, 1522, 1, 8, no_sizes);
      "load_mix":          test_load_mix(25us, 1);
      "load_mix_long":     test_load_mix(150us, 4, 4);
      "load_corner":       test_load_corner(60us, -6);
      "load_corner_long":  test_load_corner(400us, -4);
      "dr13_expiry":       test_dr13_expiry(30us, 20);
      "dr13_expiry_long":  test_dr13_expiry(300us, 20);
      "overflow_xgmii":    test_overflow_xgmii(1500, 1, 1);
      "short_gap_xgmii":   test_overflow_xgmii(1500, 8, 0);
      "reset_xgmii_rx":    test_reset_xgmii_rx();
      "reset_xgmii_tx":    test_reset_xgmii_tx();
      "host_held":         test_host_held();
      default:             run_psfp_test(name);
    endcase
  endtask
