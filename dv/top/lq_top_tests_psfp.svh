// ============================================================================
// lq_top_tests_psfp.svh : stream filter, stream gate and flow meter tests
// ============================================================================

  // ==========================================================================
  // Registers of the stream filters, gates and meters
  // ==========================================================================
  task meter_set(int index, bit [31:0] cir, bit [31:0] cbs, bit [31:0] eir, bit [31:0] ebs, bit [31:0] cfg);
    bit [31:0] status;
    reg_write("LQ_UNIT_PSFP + LQ_MTR_ADDR", 32'(index));
    reg_write("LQ_UNIT_PSFP + LQ_MTR_CIR", cir);
    reg_write("LQ_UNIT_PSFP + LQ_MTR_CBS", cbs);
    reg_write("LQ_UNIT_PSFP + LQ_MTR_EIR", eir);
    reg_write("LQ_UNIT_PSFP + LQ_MTR_EBS", ebs);
    reg_write("LQ_UNIT_PSFP + LQ_MTR_CFG", cfg);
    reg_write("LQ_UNIT_PSFP + LQ_MTR_CMD", 32'd1);
    wait_not_busy("LQ_UNIT_PSFP + LQ_MTR_STATUS", status);
  endtask

  task pool_set(int entry, bit open, int ipv, bit [31:0] interval);
    bit [31:0] status;
    reg_write("LQ_UNIT_PSFP + LQ_SGP_ADDR", 32'(entry));
    reg_write("LQ_UNIT_PSFP + LQ_SGP_DATA0", {27'd0, ipv >= 0, 3'(ipv < 0 ? 0 : ipv), open});
    reg_write("LQ_UNIT_PSFP + LQ_SGP_DATA1", interval);
    reg_write("LQ_UNIT_PSFP + LQ_SGP_CMD", 32'd1);
    wait_not_busy("LQ_UNIT_PSFP + LQ_SGP_STATUS", status);
  endtask

  // Frames whose meter or gate outcome is free are not waited for by the
  // drain, so the end of a test also waits until no port has sent a frame
  // for a while, to read counters and free chunks with the queues empty.
  task wait_egress_idle(realtime quiet = 10us);
    int unsigned seen[PORTS];
    do begin
      seen = tx_count;
      #(quiet);
    end while (seen != tx_count);
  endtask

  task psfp_end_check(bit [31:0] reasons = 0);
    wait_quiet();
    wait_egress_idle();
    end_check(reasons);
    lq_tb_log::note("tb", $sformatf("%0d frames metered, %0d with a free colour; %0d at a stream gate, %0d free",
                                    lq_ref_psfp_tally(0), lq_ref_psfp_tally(1), lq_ref_psfp_tally(2),
                                    lq_ref_psfp_tally(3)));
  endtask

  // Control word and administrative configuration of a stream gate; command
  // 1 writes, 2 writes and requests a change.
  task sgate_write(int gate, bit [31:0] ctrl, longint base, int cycle, int ext, int first, int count, longint change,
                   int command);
    bit [31:0] status;
    reg_write("LQ_UNIT_PSFP + LQ_SG_ADDR", 32'(gate));
    reg_write("LQ_UNIT_PSFP + LQ_SG_CTRL", ctrl);
    reg_write("LQ_UNIT_PSFP + LQ_SG_BASE_LO", base[31:0]);
    reg_write("LQ_UNIT_PSFP + LQ_SG_BASE_HI", base[63:32]);
    reg_write("LQ_UNIT_PSFP + LQ_SG_CYCLE", 32'(cycle));
    reg_write("LQ_UNIT_PSFP + LQ_SG_EXT", 32'(ext));
    reg_write("LQ_UNIT_PSFP + LQ_SG_LIST", {5'd0, 11'(count), 6'd0, 10'(first)});
    reg_write("LQ_UNIT_PSFP + LQ_SG_CHANGE_LO", change[31:0]);
    reg_write("LQ_UNIT_PSFP + LQ_SG_CHANGE_HI", change[63:32]);
    reg_write("LQ_UNIT_PSFP + LQ_SG_CMD", 32'(command));
    wait_not_busy("LQ_UNIT_PSFP + LQ_SG_STATUS", status);
  endtask

  // Status of a gate against the model.
  task check_sgate_status(int gate);
    bit [31:0] value;
    reg_write("LQ_UNIT_PSFP + LQ_SG_ADDR", 32'(gate));
    reg_read("LQ_UNIT_PSFP + LQ_SG_STATUS", value);
    board.sync();
    void'(lq_tb_log::check(lq_ref_reg_check(int'(address_of("LQ_UNIT_PSFP + LQ_SG_STATUS")), int'(value)) != 0,
                           "tb", $sformatf("stream gate %0d status: %s", gate, lq_ref_error())));
  endtask

  // Time base set to a schedule count, in ns, so that stream gate times are
  // known to the model. The set takes effect by the time the write is
  // answered.
  longint  sched_origin;
  realtime sched_origin_at;

  task psfp_time_set(longint value);
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_SEC_HI", 32'(value / 1000000000 >> 32));
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_SEC_LO", 32'(value / 1000000000));
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_NS", 32'(value % 1000000000));
    reg_write("LQ_UNIT_TIME + LQ_TIME_CMD", 32'h4);
    sched_origin    = value;
    sched_origin_at = $realtime;
    #(200ns);
  endtask

  // Signed step of the schedule count.
  task psfp_time_step(longint delta);
    longint size = delta < 0 ? -delta : delta;
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_SEC_HI", 32'(size / 1000000000 >> 32));
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_SEC_LO", 32'(size / 1000000000));
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_NS", {delta < 0, 1'b0, 30'(size % 1000000000)});
    reg_write("LQ_UNIT_TIME + LQ_TIME_CMD", 32'h2);
    sched_origin += delta;
  endtask

  // Schedule count now, as the testbench estimates it.
  function longint sched_now();
    return sched_origin + longint'(($realtime - sched_origin_at) / 1ns);
  endfunction

  task wait_sched(longint when);
    while (sched_now() < when) #(50ns);
  endtask

  // Sends a frame whose SFD reaches the pins near a schedule count.
  task send_at(int port, lq_frame frame, longint when);
    realtime lead = port < 8 ? 64ns : 6.4ns;
    realtime at = sched_origin_at + (when - sched_origin) * 1ns - lead;
    if (at > $realtime) #(at - $realtime);
    send(port, frame);
  endtask

  // Every counter of the listed filters and meters against the model, read
  // once the switch is idle.
  task check_counter(string address, string data, string status, bit [31:0] select, string what);
    bit [31:0] value;
    reg_write(address, select);
    wait_not_busy(status, value);
    reg_read(data, value);
    board.sync();
    if (lq_ref_reg_known(int'(address_of(data))) == 0) begin
      lq_tb_log::error("tb", $sformatf("%s: the model does not predict it", what));
      return;
    end
    void'(lq_tb_log::check(lq_ref_reg_check(int'(address_of(data)), int'(value)) != 0, "tb",
                           $sformatf("%s: %s", what, lq_ref_error())));
  endtask

  task check_filter_counters(int filters[$]);
    foreach (filters[i])
      for (int counter = 0; counter < 5; counter++)
        check_counter("LQ_UNIT_PSFP + LQ_FLT_CNT_ADDR", "LQ_UNIT_PSFP + LQ_FLT_CNT_DATA",
                      "LQ_UNIT_PSFP + LQ_FLT_STATUS", {21'd0, 3'(counter), 8'(filters[i])},
                      $sformatf("filter %0d counter %0d", filters[i], counter));
  endtask

  task check_meter_counters(int meters[$]);
    foreach (meters[i])
      for (int colour = 0; colour < 3; colour++)
        check_counter("LQ_UNIT_PSFP + LQ_MTR_CNT_ADDR", "LQ_UNIT_PSFP + LQ_MTR_CNT_DATA",
                      "LQ_UNIT_PSFP + LQ_MTR_STATUS", {22'd0, 2'(colour), 8'(meters[i])},
                      $sformatf("meter %0d colour %0d", meters[i], colour));
  endtask

  // Stream of a destination station in a VLAN, and its filter.
  task stream_filter(bit [47:0] mac, int vid, bit source, int filter, bit [31:0] data0, bit [31:0] data1);
    stream_insert(mac, vid, source, filter);
    filter_set(filter, data0, data1);
  endtask

  function bit [31:0] meter_data0(int meter, int max_sdu = 0);
    return {8'(meter), 7'd0, 1'b1, 5'd0, 11'(max_sdu)};
  endfunction

  function bit [31:0] gate_data1(int gate);
    return {23'd0, 1'b1, 1'b0, 7'(gate)};
  endfunction

  // A tagged frame, drop eligible when dei is set.
  function lq_frame tagged_frame(int length, bit [47:0] destination, bit [47:0] source, int vid, int pcp = 0,
                                 bit dei = 0);
    lq_frame frame = make_frame(length, destination, source, vid, pcp);
    frame.data[14][4] = dei;
    return frame;
  endfunction

  // ==========================================================================
  // Reduced build
  // ==========================================================================
  // Every meter, stream gate and pool register answers SLVERR, and a stream
  // that the default build would police at a low rate is forwarded whole.
  task test_psfp_reduced();
    string     names[$] = '{"LQ_MTR_ADDR", "LQ_MTR_CIR", "LQ_MTR_CBS", "LQ_MTR_EIR", "LQ_MTR_EBS", "LQ_MTR_CFG",
                            "LQ_MTR_CMD", "LQ_MTR_STATUS", "LQ_SG_ADDR", "LQ_SG_CTRL", "LQ_SG_BASE_LO",
                            "LQ_SG_BASE_HI", "LQ_SG_CYCLE", "LQ_SG_LIST", "LQ_SG_CHANGE_LO", "LQ_SG_CHANGE_HI",
                            "LQ_SG_CMD", "LQ_SG_STATUS", "LQ_SGP_ADDR", "LQ_SGP_DATA0", "LQ_SGP_DATA1",
                            "LQ_SGP_CMD", "LQ_SGP_STATUS", "LQ_FLT_ADDR", "LQ_FLT_CNT_DATA"};
    bit [31:0] data;
    power_up();
    foreach (names[i]) begin
      bus.write_reg({"LQ_UNIT_PSFP + ", names[i]}, 32'h1, AXI_SLVERR);
      bus.read_reg({"LQ_UNIT_PSFP + ", names[i]}, data, AXI_SLVERR);
    end
    bus.write_reg("LQ_UNIT_PARSE + LQ_STR_CMD", 1, AXI_SLVERR);
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);

    // back-to-back short frames on both uplinks, and drop-eligible frames
    for (int i = 0; i < 40; i++) begin
      send(8, make_frame(64, station(1), station(8)));
      send(9, make_frame(64, station(1), station(9)));
    end
    for (int i = 0; i < 20; i++) send(0, tagged_frame(random_length(64, 300), station(2), station(0), 1, 3, i % 2));
    wait_quiet();
    psfp_end_check();
  endtask

  // ==========================================================================
  // Flow meters
  // ==========================================================================
  // Tagged frames of VLAN 100, whose tags every port keeps, so a yellow frame
  // shows DEI on the wire.
  task psfp_setup(bit [10:0] ports);
    power_up();
    vlan_set(100, ports, 11'h000);
    learn_ports(ports, 100);
  endtask

  // Random lengths and gaps from port source to station(destination), up to
  // the port's line rate.
  task metered_traffic(int source, int destination, int frames, int longest, int gap_longest, int dei_percent = 0);
    for (int i = 0; i < frames; i++) begin
      lq_frame frame = tagged_frame(random_length(64, longest), station(destination), station(source), 100,
                                    $urandom_range(7), $urandom_range(99) < dei_percent);
      frame.gap = $urandom_range(12, gap_longest);
      send(source, frame);
    end
  endtask

  // Four meters at committed and excess rates from 50 to 400 Mbit/s, blind,
  // coupled, dropping yellow, and both, each fed by one 1G port. The round of
  // long frames and gaps sends 25 frames a port (+long_round_frames=N).
  task test_psfp_meter_rates();
    int rates[4][4] = '{'{100000, 3000, 50000, 2000}, '{200000, 1600, 200000, 4000}, '{300000, 2000, 100000, 1500},
                        '{50000, 1000, 400000, 3000}};
    int modes[4] = '{1, 1 | 4, 1 | 8, 1 | 4 | 8};
    int long_round_frames = 25;
    void'($value$plusargs("long_round_frames=%d", long_round_frames));
    psfp_setup(11'h0FF);
    for (int m = 0; m < 4; m++) begin
      meter_set(m, rates[m][0], rates[m][1], rates[m][2], rates[m][3], modes[m]);
      stream_filter(station(4 + m), 100, 0, 10 + m, meter_data0(m), 0);
    end
    #(1us);
    for (int round = 0; round < 2; round++) begin
      for (int m = 0; m < 4; m++)
        metered_traffic(m, 4 + m, round == 0 ? 50 : long_round_frames, round == 0 ? 300 : 1522, round == 0 ? 40 : 400);
      wait_quiet();
    end
    check_filter_counters('{10, 11, 12, 13});
    check_meter_counters('{0, 1, 2, 3});
    psfp_end_check(reasons('{"METER"}));
  endtask

  // Colour-aware meters with DEI set and clear, mark all red, a disabled
  // meter, and a meter written again after it was marked. The colour-aware
  // meters get 30 frames each and the marking meter 20 (+modes_frames=N
  // sets the first, the second is two thirds of it).
  task test_psfp_meter_modes();
    bit [31:0] data;
    int        frames = 30;
    void'($value$plusargs("modes_frames=%d", frames));
    psfp_setup(11'h0FF);
    meter_set(4, 150000, 2000, 150000, 2000, 1 | 2);
    meter_set(5, 150000, 2000, 150000, 2000, 1 | 2 | 4);
    meter_set(6, 20000, 1600, 0, 0, 1 | 16);
    meter_set(7, 1000, 100, 1000, 100, 0);
    for (int m = 4; m < 8; m++) stream_filter(station(m), 100, 0, 20 + m, meter_data0(m), 0);
    #(1us);
    metered_traffic(0, 4, frames, 400, 200, 50);
    metered_traffic(1, 5, frames, 400, 200, 50);
    metered_traffic(2, 6, frames * 2 / 3, 300, 100);
    metered_traffic(3, 7, 20, 300, 100, 50);
    wait_quiet();

    // the marked meter reads back marked, and a write clears it
    reg_write("LQ_UNIT_PSFP + LQ_MTR_ADDR", 6);
    reg_write("LQ_UNIT_PSFP + LQ_MTR_CMD", 0);
    wait_not_busy("LQ_UNIT_PSFP + LQ_MTR_STATUS", data);
    reg_read("LQ_UNIT_PSFP + LQ_MTR_CFG", data);
    void'(lq_tb_log::check(lq_ref_reg_check(int'(address_of("LQ_UNIT_PSFP + LQ_MTR_CFG")), int'(data)) != 0, "tb",
                           $sformatf("meter 6 read back: %s", lq_ref_error())));
    meter_set(6, 20000, 1600, 0, 0, 1 | 16);
    #(1us);
    metered_traffic(2, 6, 20, 300, 100);
    wait_quiet();
    check_filter_counters('{24, 25, 26, 27});
    check_meter_counters('{4, 5, 6, 7});
    psfp_end_check(reasons('{"METER"}));
  endtask

  // DR-10: back-to-back 64-byte frames of one stream on both uplinks, one
  // meter, so that commits on that meter meet in consecutive cycles. With
  // frames 33 ns apart and a commit instant known to 300 ns, the model
  // leaves most single colours free, so the second part drains both buckets
  // at a rate too low to refill them within a burst: exactly the first 40
  // frames in commit order are green and the next 30 yellow, whatever the
  // order, and a lost bucket update would show as one green too many.
  task test_psfp_meter_b2b();
    int        green, yellow;
    int        expected[3];
    bit [31:0] at_start[3];
    bit [31:0] at_end[3];
    longint    tat_c, tat_e;
    int        marked;
    psfp_setup(11'h3FF);
    meter_set(8, 400000, 3000, 300000, 3000, 1);
    stream_filter(station(0), 100, 0, 30, meter_data0(8), 0);
    #(1us);
    xgmii_rx[0].start_mode = START_LANE0;
    xgmii_rx[1].start_mode = START_LANE0;
    for (int burst = 0; burst < 2; burst++) begin
      for (int i = 0; i < 150; i++) begin
        send(8, tagged_frame(64, station(0), station(8), 100, 1));
        send(9, tagged_frame(64, station(0), station(9), 100, 2));
      end
      wait_quiet();
    end
    wait_egress_idle();

    // expected colours of one burst, from the model's arithmetic
    tat_c = -(64'sd1 <<< 60);
    tat_e = -(64'sd1 <<< 60);
    marked = 0;
    expected = '{0, 0, 0};
    for (int i = 0; i < 300; i++)
      expected[lq_ref_meter_update(128, 2430, 128, 1830, 1, 60, 0, longint'(i) * 33 * 65536, tat_c, tat_e, marked)]++;
    lq_tb_log::note("tb", $sformatf("drained buckets: %0d green, %0d yellow, %0d red a burst", expected[0],
                                    expected[1], expected[2]));

    for (int burst = 0; burst < 2; burst++) begin
      int first = gmii_tx[0].frame_count;
      meter_set(8, 128, 2430, 128, 1830, 1);
      for (int colour = 0; colour < 3; colour++) begin
        reg_write("LQ_UNIT_PSFP + LQ_MTR_CNT_ADDR", {22'd0, 2'(colour), 8'd8});
        wait_not_busy("LQ_UNIT_PSFP + LQ_MTR_STATUS", at_start[colour]);
        reg_read("LQ_UNIT_PSFP + LQ_MTR_CNT_DATA", at_start[colour]);
      end
      #(1us);
      for (int i = 0; i < 150; i++) begin
        send(8, tagged_frame(64, station(0), station(8), 100, 1));
        send(9, tagged_frame(64, station(0), station(9), 100, 2));
      end
      wait_quiet();
      wait_egress_idle();
      green  = 0;
      yellow = 0;
      for (int k = first; k < gmii_tx[0].frame_count; k++) begin
        lq_frame seen = gmii_tx[0].frames[k];
        if (seen.data.size() < 16 || seen.data[11] < 8) continue;
        if (seen.data[14][4]) yellow++;
        else green++;
      end
      for (int colour = 0; colour < 3; colour++) begin
        reg_write("LQ_UNIT_PSFP + LQ_MTR_CNT_ADDR", {22'd0, 2'(colour), 8'd8});
        wait_not_busy("LQ_UNIT_PSFP + LQ_MTR_STATUS", at_end[colour]);
        reg_read("LQ_UNIT_PSFP + LQ_MTR_CNT_DATA", at_end[colour]);
        void'(lq_tb_log::check(at_end[colour] - at_start[colour] == expected[colour], "tb", $sformatf(
                               "drained burst %0d: meter counted %0d of colour %0d, expected %0d", burst,
                               at_end[colour] - at_start[colour], colour, expected[colour])));
      end
      void'(lq_tb_log::check(green == expected[0] && yellow == expected[1], "tb", $sformatf(
                             "drained burst %0d: %0d green and %0d drop-eligible frames left, expected %0d and %0d",
                             burst, green, yellow, expected[0], expected[1])));
    end
    check_filter_counters('{30});
    check_meter_counters('{8});
    psfp_end_check(reasons('{"METER"}));
  endtask

  // A meter idle for more than half the monotonic count's range: the time
  // base runs at 255.99 ns a cycle for 2^31 ns, then a burst meets a full
  // bucket.
  task test_psfp_meter_idle();
    realtime idle;
    psfp_setup(11'h0FF);
    meter_set(9, 10000, 3000, 10000, 3000, 1);
    stream_filter(station(1), 100, 0, 40, meter_data0(9), 0);
    #(1us);
    metered_traffic(0, 1, 30, 200, 12);
    wait_quiet();
    reg_write("LQ_UNIT_TIME + LQ_TIME_ADDEND_NS", 255);
    reg_write("LQ_UNIT_TIME + LQ_TIME_ADDEND_FRAC", 32'hFFFF_FFFF);
    idle = (2.0 ** 31 + 2.0 ** 29) / 256.0 * CORE_PERIOD_NS * 1ns;
    lq_tb_log::note("tb", $sformatf("idle for %0.3f ms of simulation", idle / 1ms));
    #(idle);
    reg_write("LQ_UNIT_TIME + LQ_TIME_ADDEND_NS", 3);
    reg_write("LQ_UNIT_TIME + LQ_TIME_ADDEND_FRAC", 32'h00C4_CE08);
    #(1us);
    metered_traffic(0, 1, 30, 200, 12);
    wait_quiet();
    check_filter_counters('{40});
    check_meter_counters('{9});
    psfp_end_check(reasons('{"METER"}));
  endtask

  // ==========================================================================
  // Stream gates
  // ==========================================================================
  localparam longint T0 = 64'd1_000_000_000;

  task pool_list(int first, int open[$], int ipv[$], int interval[$]);
    foreach (open[i]) pool_set(first + i, open[i], ipv[i], interval[i]);
  endtask

  // Frames of one stream with their SFDs at the given schedule counts.
  task gated_frames(int source, int destination, longint times[$], int pcp = 1);
    times.sort();
    foreach (times[i]) send_at(source, tagged_frame(64, station(destination), station(source), 100, pcp), times[i]);
  endtask

  // Schedule counts from one time to another, a step apart with jitter.
  typedef longint times_t[$];

  function times_t spread(longint from, longint to, int step, int jitter);
    times_t times;
    for (longint t = from; t < to; t += step) times.push_back(t + $urandom_range(2 * jitter) - jitter);
    return times;
  endfunction

  // A list with open, closed and IPV intervals, then an administrative list
  // that takes over mid-cycle with the old cycle extended, whose entries
  // are 1 us long. A second gate latches closed on a frame in its closed
  // interval until software clears it. The time is set to T0 + 55 us just
  // before the change requests. List B starts at T0 + 182 us, two cycles of
  // it are hit entry by entry, and the frames end at T0 + 232 us (plusargs
  // +switch_us, +list_b_cycles and +list_end_us).
  task test_psfp_sgate_list();
    longint    times[$];
    longint    latch_times[$];
    bit [31:0] pcp_map;
    int        switch_us = 182;
    int        list_b_cycles = 2;
    int        list_end_us = 232;
    longint    switch_at;
    void'($value$plusargs("switch_us=%d", switch_us));
    void'($value$plusargs("list_b_cycles=%d", list_b_cycles));
    void'($value$plusargs("list_end_us=%d", list_end_us));
    switch_at = T0 + longint'(switch_us) * 1000;
    psfp_setup(11'h0FF);
    for (int c = 0; c < 8; c++) pcp_map[3*c+:3] = 3'(7 - c);
    reg_write("LQ_UNIT_EGR + LQ_EGR_PORT(4) + LQ_EGR_PCP_MAP", pcp_map);
    reg_write("LQ_UNIT_EGR + LQ_EGR_PORT(4) + LQ_EGR_CFG", 1);

    pool_list(0, '{1, 0, 1, 0}, '{-1, -1, 5, -1}, '{5000, 5000, 4000, 1000});
    pool_list(8, '{1, 0, 1, 0, 1}, '{-1, -1, -1, -1, 3}, '{1000, 1000, 1000, 1000, 16000});
    pool_list(16, '{1, 0}, '{2, -1}, '{5000, 5000});
    stream_filter(station(4), 100, 0, 50, 0, gate_data1(0));
    stream_filter(station(6), 100, 0, 51, 0, gate_data1(3));
    psfp_time_set(T0 + 55000);
    sgate_write(0, 1, T0, 15000, 6000, 0, 4, T0 + 100000, 2);
    check_sgate_status(0);
    sgate_write(3, 1 | 64, T0, 10000, 0, 16, 2, T0 + 100000, 2);

    // list A from T0 + 105 us, list B from the switch after an extended
    // cycle of A that starts 2 us before it. The class is free at the cycle
    // start of list B, where two open entries with different IPVs meet, so
    // no spread frame lands there.
    begin
      times_t candidates = spread(T0 + 98000, T0 + longint'(list_end_us) * 1000, 1700, 300);
      foreach (candidates[i]) begin
        longint offset = (candidates[i] - switch_at) % 20000;
        if (candidates[i] < switch_at - 1000 || (offset > 600 && offset < 19400)) times.push_back(candidates[i]);
      end
    end
    for (int cycle = 0; cycle < list_b_cycles; cycle++)
      for (int k = 0; k < 4; k++) times.push_back(switch_at + 20000 * cycle + 1000 * k + 500);
    for (longint t = switch_at - 5000; t < switch_at + 1000; t += 1000) times.push_back(t + 500);

    // gate 3: open, then a frame in a closed interval latches it
    for (int i = 0; i < 5; i++) latch_times.push_back(T0 + 102500 + 10000 * i);
    latch_times.push_back(T0 + 147500);
    for (int i = 0; i < 2; i++) latch_times.push_back(T0 + 152500 + 10000 * i);
    fork
      gated_frames(0, 4, times);
      gated_frames(2, 6, latch_times, 3);
      begin
        wait_sched(T0 + 115000);
        sgate_write(0, 1, switch_at, 20000, 0, 8, 5, switch_at - 2000, 2);
        check_sgate_status(0);
        wait_sched(T0 + 165000);
        check_sgate_status(3);
        reg_write("LQ_UNIT_PSFP + LQ_SG_ADDR", 3);
        reg_write("LQ_UNIT_PSFP + LQ_SG_CMD", 4);
        #(2us);
        latch_times.delete();
        for (int i = 0; i < 4; i++) latch_times.push_back(T0 + 172500 + 10000 * i);
        gated_frames(2, 6, latch_times, 3);
      end
    join
    wait_quiet();
    check_sgate_status(0);
    check_sgate_status(3);
    check_filter_counters('{50, 51});
    psfp_end_check(reasons('{"SGATE"}));
  endtask

  // A backward time step of 50 us while a list runs: the gate stays closed
  // until the first cycle start 65,536 ns after the new time, then runs its
  // list again. A disabled open gate passes throughout. The time is set to
  // T0 + 40 us just before the change request, which leaves the change at
  // T0 + 80 us far enough ahead. The frames after the step end at T0 + 200
  // us, three cycles after the gate opens again (+step_end_us=N).
  task test_psfp_sgate_step();
    longint times[$];
    longint open_times[$];
    int     step_end_us = 200;
    void'($value$plusargs("step_end_us=%d", step_end_us));
    psfp_setup(11'h0FF);
    pool_list(0, '{1, 0}, '{-1, -1}, '{6000, 4000});
    stream_filter(station(4), 100, 0, 52, 0, gate_data1(1));
    stream_filter(station(5), 100, 0, 53, 0, gate_data1(2));
    psfp_time_set(T0 + 40000);
    sgate_write(1, 1, T0, 10000, 0, 0, 2, T0 + 80000, 2);
    sgate_write(2, 2 | (6 << 2) | 32, 0, 0, 0, 0, 0, 0, 1);
    times = {times, spread(T0 + 75000, T0 + 148000, 1300, 200)};
    open_times = {open_times, spread(T0 + 75000, T0 + 148000, 3100, 200)};
    fork
      gated_frames(0, 4, times);
      gated_frames(1, 5, open_times, 0);
    join
    wait_sched(T0 + 150000);
    psfp_time_step(-50000);
    times.delete();
    open_times.delete();
    times = {times, spread(T0 + 101000, T0 + longint'(step_end_us) * 1000, 1300, 200)};
    open_times = {open_times, spread(T0 + 101000, T0 + longint'(step_end_us) * 1000, 3100, 200)};
    fork
      gated_frames(0, 4, times);
      gated_frames(1, 5, open_times, 0);
    join
    wait_quiet();
    check_sgate_status(1);
    check_filter_counters('{52, 53});
    psfp_end_check(reasons('{"SGATE"}));
  endtask

  // ==========================================================================
  // Stream filters
  // ==========================================================================
  // Maximum SDU at the limit and one byte over, then the five counters at the
  // highest commit rate of the Ethernet ports: back-to-back short frames on
  // every port, from sources whose filters pass, exceed their SDU, meet a
  // closed stream gate and meet a meter that passes nothing. The
  // back-to-back part runs 60 rounds of one frame a port (+sdu_rounds=N).
  task test_psfp_sdu_counters();
    int filters[$];
    int rounds = 60;
    void'($value$plusargs("sdu_rounds=%d", rounds));
    psfp_setup(11'h3FF);
    sgate_write(1, 0, 0, 0, 0, 0, 0, 0, 1);
    meter_set(7, 0, 0, 0, 0, 1);
    for (int port = 0; port < 10; port++) begin
      stream_filter(station(port, 1), 100, 1, 60 + 4 * port, 0, 0);
      stream_filter(station(port, 2), 100, 1, 61 + 4 * port, 100, 0);
      stream_filter(station(port, 3), 100, 1, 62 + 4 * port, 0, gate_data1(1));
      stream_filter(station(port, 4), 100, 1, 63 + 4 * port, meter_data0(7), 0);
      for (int k = 0; k < 4; k++) filters.push_back(60 + 4 * port + k);
    end

    // stored length 100 passes a maximum SDU of 100, 101 does not
    for (int stored = 100; stored <= 106; stored++) send(0, tagged_frame(stored + 4, station(1), station(0, 2), 100));
    wait_quiet();

    // every source learned at a low rate first
    for (int k = 1; k <= 4; k++) begin
      for (int port = 0; port < 10; port++)
        send(port, tagged_frame(64, station(port < 8 ? (port + 1) % 8 : 17 - port), station(port, k), 100));
      wait_quiet();
    end

    for (int i = 0; i < rounds; i++) begin
      for (int port = 0; port < 10; port++) begin
        int     k = (i + port) % 4 + 1;
        int     destination = port < 8 ? (port + 1) % 8 : 17 - port;
        int     length = k == 2 ? (i % 2 ? 64 : 108) : 64;
        lq_frame frame = tagged_frame(length, station(destination), station(port, k), 100);
        send(port, frame);
      end
    end
    wait_quiet();
    check_filter_counters(filters);
    check_meter_counters('{7});
    psfp_end_check(reasons('{"SDU", "SGATE", "METER"}));
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================
  task run_psfp_test(string name);
    case (name)
      "psfp_meter_rates":   test_psfp_meter_rates();
      "psfp_meter_modes":   test_psfp_meter_modes();
      "psfp_meter_b2b":     test_psfp_meter_b2b();
      "psfp_meter_idle":    test_psfp_meter_idle();
      "psfp_sgate_list":    test_psfp_sgate_list();
      "psfp_sgate_step":    test_psfp_sgate_step();
      "psfp_sdu_counters":  test_psfp_sdu_counters();
      "psfp_reduced":       test_psfp_reduced();
      default:              run_regs_test(name);
    endcase
  endtask
