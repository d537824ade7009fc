// ============================================================================
// lq_top_tests_v3.svh : bus against pipeline, stamps around losses
// ============================================================================

  // ==========================================================================
  // Counter reads against increments
  // ==========================================================================
  localparam int V3_COUNTERS = 24;
  localparam int V3_KIND_PLAIN = 0;
  localparam int V3_KIND_FILTER = 1;
  localparam int V3_KIND_METER = 2;
  localparam int V3_MAX_SDU = 300;
  localparam int V3_RES_UNITS = 16;
  localparam int V3_TSF_DEPTH = 8;

  // The specification gives no time from a frame's last byte to its RMON or
  // drop count, so a count is only required once this long has passed. It is
  // well above the commit latency of section 11.4 and the 80-cycle filter
  // counter rule.
  localparam realtime V3_LATENCY = 2us;

  typedef struct {
    realtime earliest;
    realtime latest;
    longint  amount;
  } v3_event_t;

  typedef struct {
    int        counter;
    realtime   start;
    realtime   finish;
    bit [31:0] value;
  } v3_read_t;

  string      v3_names     [$];
  int         v3_kinds     [$];
  bit  [15:0] v3_addresses [$];
  bit  [31:0] v3_selects   [$];
  bit  [31:0] v3_baselines [V3_COUNTERS];
  v3_event_t  v3_events    [V3_COUNTERS][$];
  v3_read_t   v3_reads     [$];
  bit         v3_stop;
  bit         v3_loop_done;
  lq_frame    v3_sent      [PORTS][$];

  function int v3_counter(string name, int kind, string expression, bit [31:0] select = 0);
    v3_names.push_back(name);
    v3_kinds.push_back(kind);
    v3_addresses.push_back(kind == V3_KIND_PLAIN ? address_of(expression) : 16'd0);
    v3_selects.push_back(select);
    return v3_names.size() - 1;
  endfunction

  function int v3_rmon(int port, string counter);
    return v3_counter($sformatf("port %0d %s", port, counter), V3_KIND_PLAIN, $sformatf(
                      "LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_RMON + 4 * LQ_RMON_%s", port, counter));
  endfunction

  function int v3_drop(int port, string reason_name);
    return v3_counter($sformatf("port %0d drops %s", port, reason_name), V3_KIND_PLAIN, $sformatf(
                      "LQ_UNIT_BUF + LQ_BUF_DROP(%0d, LQ_REASON_%s)", port, reason_name));
  endfunction

  function void v3_event(int counter, realtime earliest, realtime latest, longint amount = 1);
    v3_event_t item;
    item.earliest = earliest;
    item.latest   = latest;
    item.amount   = amount;
    v3_events[counter].push_back(item);
  endfunction

  // Filter and meter counters are fetched by an address write and read once
  // the unit is no longer busy. The model is not told of these writes, and
  // the counters are read again through it before the end.
  task v3_read_counter(int counter, output bit [31:0] value);
    string unit_address;
    string unit_status;
    string unit_data;
    bit [31:0] status;
    if (v3_kinds[counter] == V3_KIND_PLAIN) begin
      bus.read32(v3_addresses[counter], value);
      return;
    end
    unit_address = v3_kinds[counter] == V3_KIND_FILTER ? "LQ_FLT_CNT_ADDR" : "LQ_MTR_CNT_ADDR";
    unit_status  = v3_kinds[counter] == V3_KIND_FILTER ? "LQ_FLT_STATUS" : "LQ_MTR_STATUS";
    unit_data    = v3_kinds[counter] == V3_KIND_FILTER ? "LQ_FLT_CNT_DATA" : "LQ_MTR_CNT_DATA";
    bus.write32(address_of({"LQ_UNIT_PSFP + ", unit_address}), v3_selects[counter]);
    for (int attempt = 0; attempt < 100; attempt++) begin
      bus.read32(address_of({"LQ_UNIT_PSFP + ", unit_status}), status);
      if (!status[0]) break;
    end
    void'(lq_tb_log::check(!status[0], "counter", $sformatf("%s: still busy after 100 reads", v3_names[counter])));
    bus.read32(address_of({"LQ_UNIT_PSFP + ", unit_data}), value);
  endtask

  // Every counter in turn with no bus delay, until the traffic has ended.
  task v3_read_loop();
    int delay = bus.max_delay;
    bus.max_delay = 0;
    while (!v3_stop) begin
      for (int counter = 0; counter < v3_names.size() && !v3_stop; counter++) begin
        v3_read_t item;
        item.counter = counter;
        item.start   = $realtime;
        v3_read_counter(counter, item.value);
        item.finish = $realtime;
        v3_reads.push_back(item);
      end
    end
    bus.max_delay = delay;
    v3_loop_done  = 1;
  endtask

  // Counts that must be in a read started at start, and that may be in one
  // answered at finish.
  function void v3_bounds(int counter, realtime start, realtime finish, output longint low, output longint high);
    low  = v3_baselines[counter];
    high = v3_baselines[counter];
    for (int i = 0; i < v3_events[counter].size(); i++) begin
      if (v3_events[counter][i].latest <= start) low += v3_events[counter][i].amount;
      if (v3_events[counter][i].earliest <= finish) high += v3_events[counter][i].amount;
    end
  endfunction

  function void v3_check_reads();
    bit     [31:0] previous [V3_COUNTERS];
    int            checked  [V3_COUNTERS];
    int            moved    [V3_COUNTERS];
    longint        low;
    longint        high;
    previous = v3_baselines;
    foreach (v3_reads[i]) begin
      v3_read_t item = v3_reads[i];
      int counter = item.counter;
      bit [31:0] step = item.value - previous[counter];
      v3_bounds(counter, item.start, item.finish, low, high);
      checked[counter]++;
      if (item.value != previous[counter]) moved[counter]++;
      void'(lq_tb_log::check(step < 32'h8000_0000, "counter", $sformatf(
                             "%s went back from %0d to %0d at %0.1f ns", v3_names[counter], previous[counter],
                             item.value, item.start)));
      void'(lq_tb_log::check(longint'(item.value) >= low && longint'(item.value) <= high, "counter", $sformatf(
                             "%s read %0d between %0.1f and %0.1f ns, expected %0d to %0d", v3_names[counter],
                             item.value, item.start, item.finish, low, high)));
      previous[counter] = item.value;
    end
    foreach (v3_names[counter]) begin
      lq_tb_log::note("counter", $sformatf("%s: %0d reads, %0d saw it move, %0d events", v3_names[counter],
                                           checked[counter], moved[counter], v3_events[counter].size()));
      void'(lq_tb_log::check(moved[counter] >= 2, "counter", $sformatf(
                             "%s moved in %0d reads only, the reads did not meet its increments", v3_names[counter],
                             moved[counter])));
    end
  endfunction

  function void v3_tx_events(int port, int frames, int octets, realtime since);
    lq_frame seen[$];
    realtime period = port < GMII_PORTS ? 8ns : 6.4ns;
    if (port < GMII_PORTS) seen = gmii_tx[port].frames;
    else seen = xgmii_tx[port-GMII_PORTS].frames;
    foreach (seen[i]) begin
      if (seen[i].start_time < since) continue;
      v3_event(frames, seen[i].end_time - 2 * period - 1ns, seen[i].end_time + V3_LATENCY);
      if (octets >= 0)
        v3_event(octets, seen[i].end_time - 2 * period - 1ns, seen[i].end_time + V3_LATENCY, seen[i].data.size() + 4);
    end
  endfunction

  // Ports 0, 1, 4, 5 and 8 send at line rate while every counter below is
  // read in a tight loop: RMON receive and transmit counters, drop counters
  // of three reasons, the residence drops of a queue, two filters' counters,
  // a meter's green count and the learned and valid entries of the MAC
  // table. Every read must lie between the counts that were due before it
  // started and those that could have happened before it was answered, no
  // count may go back, and the final counts are exact.
  task test_v3_counter_race();
    bit [10:0] ports = 11'h7FF;
    int        queue = 6 * 8;
    realtime   since;
    realtime   bound = V3_RES_UNITS * 64ns;
    int rx_frames_0, rx_octets_0, rx_fcs_0, drop_fcs_0, drop_sdu_0;
    int rx_frames_1, rx_frames_4, drop_vlan_4, rx_frames_8, rx_64_8;
    int tx_frames_2, tx_octets_2, tx_frames_3, tx_frames_9, residence;
    int match_5, pass_5, sdu_5, match_6, pass_6, green_3, learned, entries;
    power_up();
    vlan_all(ports);
    learn_ports(ports);

    // filter 5 limits frames to station 2, filter 6 meters those to station
    // 3 at a rate no port reaches, so every frame is green
    stream_filter(station(2), 1, 0, 5, 32'(V3_MAX_SDU), 0);
    meter_set(3, 24'hFF_FFFF, 24'hFF_FFFF, 0, 0, lq_regs::get("LQ_MTR_CFG_ENABLE"));
    stream_filter(station(3), 1, 0, 6, meter_data0(3), 0);

    // class 0 of port 6 closed, with a residence bound of 1.024 us
    reg_write(q_reg("LQ_UNIT_OQ + LQ_OQ_BOUND", queue), V3_RES_UNITS);
    gate_fixed(6, 8'hFE);

    rx_frames_0 = v3_rmon(0, "RX_FRAMES");
    rx_octets_0 = v3_rmon(0, "RX_OCTETS");
    rx_fcs_0    = v3_rmon(0, "RX_FCS");
    drop_fcs_0  = v3_drop(0, "FCS");
    drop_sdu_0  = v3_drop(0, "SDU");
    rx_frames_1 = v3_rmon(1, "RX_FRAMES");
    rx_frames_4 = v3_rmon(4, "RX_FRAMES");
    drop_vlan_4 = v3_drop(4, "VLAN");
    rx_frames_8 = v3_rmon(8, "RX_FRAMES");
    rx_64_8     = v3_rmon(8, "RX_64");
    tx_frames_2 = v3_rmon(2, "TX_FRAMES");
    tx_octets_2 = v3_rmon(2, "TX_OCTETS");
    tx_frames_3 = v3_rmon(3, "TX_FRAMES");
    tx_frames_9 = v3_rmon(9, "TX_FRAMES");
    residence   = v3_counter($sformatf("queue %0d residence drops", queue), V3_KIND_PLAIN,
                             q_reg("LQ_UNIT_OQ + LQ_OQ_RES_DROPS", queue));
    match_5     = v3_counter("filter 5 MATCH", V3_KIND_FILTER, "", {21'd0, 3'(lq_regs::get("LQ_FLT_CNT_MATCH")), 8'd5});
    pass_5      = v3_counter("filter 5 PASS", V3_KIND_FILTER, "", {21'd0, 3'(lq_regs::get("LQ_FLT_CNT_PASS")), 8'd5});
    sdu_5       = v3_counter("filter 5 SDU", V3_KIND_FILTER, "", {21'd0, 3'(lq_regs::get("LQ_FLT_CNT_SDU")), 8'd5});
    match_6     = v3_counter("filter 6 MATCH", V3_KIND_FILTER, "", {21'd0, 3'(lq_regs::get("LQ_FLT_CNT_MATCH")), 8'd6});
    pass_6      = v3_counter("filter 6 PASS", V3_KIND_FILTER, "", {21'd0, 3'(lq_regs::get("LQ_FLT_CNT_PASS")), 8'd6});
    green_3     = v3_counter("meter 3 green", V3_KIND_METER, "", {22'd0, 2'(lq_regs::get("LQ_MTR_CNT_GREEN")), 8'd3});
    learned     = v3_counter("learned", V3_KIND_PLAIN, "LQ_UNIT_FWD + LQ_FWD_LEARNED");
    entries     = v3_counter("MAC table entries", V3_KIND_PLAIN, "LQ_UNIT_FWD + LQ_FWD_ENTRIES");

    // counts before the traffic
    wait_quiet();
    foreach (v3_names[counter]) v3_read_counter(counter, v3_baselines[counter]);
    since = $realtime;

    // port 0: frames under and over the maximum SDU, some with a bad FCS
    for (int i = 0; i < 22; i++) begin
      lq_frame frame;
      if (i % 7 == 3) begin
        frame         = make_frame($urandom_range(64, 200), station(9), station(0));
        frame.bad_fcs = 1;
      end else if (i % 5 == 1) frame = make_frame($urandom_range(400, 450), station(2), station(0));
      else frame = make_frame($urandom_range(64, 160), station(2), station(0));
      v3_sent[0].push_back(frame);
    end

    // port 1 to the metered station from a new source each time, port 4 in a
    // VLAN it is not a member of,
    // port 5 to the closed queue, port 8 short frames to port 9
    for (int i = 0; i < 22; i++)
      v3_sent[1].push_back(make_frame($urandom_range(64, 160), station(3), station(1, 'h100 + i)));
    for (int i = 0; i < 22; i++) v3_sent[4].push_back(make_frame($urandom_range(64, 200), station(2), station(4), 7));
    for (int i = 0; i < 22; i++) v3_sent[5].push_back(make_frame($urandom_range(64, 200), station(6), station(5)));
    for (int i = 0; i < 180; i++) v3_sent[8].push_back(make_frame(i % 3 == 0 ? 64 : $urandom_range(65, 128), station(9),
                                                                  station(8)));
    for (int port = 0; port < PORTS; port++)
      for (int i = 0; i < v3_sent[port].size(); i++) send(port, v3_sent[port][i]);

    fork
      v3_read_loop();
    join_none
    wait_rx_idle();
    #(bound + 2us + V3_LATENCY);
    v3_stop = 1;
    wait (v3_loop_done);
    wait_quiet();
    lq_tb_log::note("counter", $sformatf("%0d counter reads during %0.1f us of traffic", v3_reads.size(),
                                         ($realtime - since) / 1us));

    // expected increments of every frame
    for (int i = 0; i < v3_sent[0].size(); i++) begin
      lq_frame frame = v3_sent[0][i];
      realtime latest = frame.end_time + V3_LATENCY;
      if (frame.bad_fcs) begin
        v3_event(rx_fcs_0, frame.end_time - 1ns, latest);
        v3_event(drop_fcs_0, frame.end_time - 1ns, latest);
        continue;
      end
      v3_event(rx_frames_0, frame.end_time - 1ns, latest);
      v3_event(rx_octets_0, frame.end_time - 1ns, latest, frame.data.size() + 4);
      v3_event(match_5, frame.end_time - 1ns, latest);
      if (frame.data.size() + 4 > V3_MAX_SDU) begin
        v3_event(sdu_5, frame.end_time - 1ns, latest);
        v3_event(drop_sdu_0, frame.end_time - 1ns, latest);
      end else v3_event(pass_5, frame.end_time - 1ns, latest);
    end
    for (int i = 0; i < v3_sent[1].size(); i++) begin
      lq_frame frame = v3_sent[1][i];
      v3_event(rx_frames_1, frame.end_time - 1ns, frame.end_time + V3_LATENCY);
      v3_event(match_6, frame.end_time - 1ns, frame.end_time + V3_LATENCY);
      v3_event(pass_6, frame.end_time - 1ns, frame.end_time + V3_LATENCY);
      v3_event(green_3, frame.end_time - 1ns, frame.end_time + V3_LATENCY);
      v3_event(learned, frame.end_time - 1ns, frame.end_time + V3_LATENCY);
      v3_event(entries, frame.end_time - 1ns, frame.end_time + V3_LATENCY);
    end
    for (int i = 0; i < v3_sent[4].size(); i++) begin
      lq_frame frame = v3_sent[4][i];
      v3_event(rx_frames_4, frame.end_time - 1ns, frame.end_time + V3_LATENCY);
      v3_event(drop_vlan_4, frame.end_time - 1ns, frame.end_time + V3_LATENCY);
    end

    // a frame dropped for its VLAN still learns, so the first one from port
    // 4 adds its source in VID 7
    v3_event(learned, v3_sent[4][0].end_time - 1ns, v3_sent[4][0].end_time + V3_LATENCY);
    v3_event(entries, v3_sent[4][0].end_time - 1ns, v3_sent[4][0].end_time + V3_LATENCY);

    // a head is removed within 2 us of its age passing the bound, measured
    // from its SFD stamp of section 12.1 (within 3 ns)
    for (int i = 0; i < v3_sent[5].size(); i++) begin
      lq_frame frame = v3_sent[5][i];
      v3_event(residence, frame.sfd_time + bound - 5ns, frame.sfd_time + bound + 2us + V3_LATENCY);
    end
    for (int i = 0; i < v3_sent[8].size(); i++) begin
      lq_frame frame = v3_sent[8][i];
      v3_event(rx_frames_8, frame.end_time - 1ns, frame.end_time + V3_LATENCY);
      if (frame.data.size() + 4 == 64) v3_event(rx_64_8, frame.end_time - 1ns, frame.end_time + V3_LATENCY);
    end
    v3_tx_events(2, tx_frames_2, tx_octets_2, since);
    v3_tx_events(3, tx_frames_3, -1, since);
    v3_tx_events(9, tx_frames_9, -1, since);
    v3_check_reads();

    // final counts, then the model's own view of every counter
    foreach (v3_names[counter]) begin
      bit [31:0] value;
      longint    low;
      longint    high;
      v3_read_counter(counter, value);
      v3_bounds(counter, $realtime, $realtime, low, high);
      void'(lq_tb_log::check(low == high && longint'(value) == low, "counter", $sformatf(
                             "%s ends at %0d, expected %0d", v3_names[counter], value, high)));
    end
    check_filter_counters('{5, 6});
    check_meter_counters('{3});
    gate_fixed(6, 8'hFF);
    reg_write(q_reg("LQ_UNIT_OQ + LQ_OQ_BOUND", queue), 0);
    end_check(reasons('{"FCS", "SDU", "VLAN", "RESIDENCE"}));
  endtask

  // ==========================================================================
  // Software writes against the aging sweep
  // ==========================================================================
  // One table operation through raw accesses, which the model does not see.
  task v3_mact(int operation, bit [47:0] mac, bit [15:0] data, output bit [31:0] status);
    bus.write32(address_of("LQ_UNIT_FWD + LQ_MACT_KEY0"), mac[31:0]);
    bus.write32(address_of("LQ_UNIT_FWD + LQ_MACT_KEY1"), {4'd0, 12'd1, mac[47:32]});
    bus.write32(address_of("LQ_UNIT_FWD + LQ_MACT_DATA"), 32'(data));
    bus.write32(address_of("LQ_UNIT_FWD + LQ_MACT_CMD"), 32'(operation));
    wait_not_busy("LQ_UNIT_FWD + LQ_MACT_STATUS", status);
  endtask

  // Core cycle of the next sweep visit of the key's set, found from the
  // entry it removes: LQ_FWD_AGED is read back to back until it moves.
  task v3_find_visit(bit [47:0] mac, output longint visit);
    bit [31:0] status;
    bit [31:0] aged_start;
    bit [31:0] value;
    longint    asked;
    longint    previous;
    int        insert = int'(lq_regs::get("LQ_TBL_OP_INSERT"));
    visit = -1;
    v3_mact(insert, mac, 16'h8005, status);
    bus.read32(address_of("LQ_UNIT_FWD + LQ_FWD_AGED"), aged_start);
    previous = ctl.core_cycles;
    repeat (20000) begin
      asked = ctl.core_cycles;
      bus.read32(address_of("LQ_UNIT_FWD + LQ_FWD_AGED"), value);
      if (value != aged_start) begin
        visit = (previous + ctl.core_cycles) / 2;
        lq_tb_log::note("aging", $sformatf("set visited between core cycles %0d and %0d", previous, ctl.core_cycles));
        return;
      end
      previous = asked;
    end
    lq_tb_log::error("aging", "the sweep never removed the probe entry");
  endtask

  // The same, but timed by back-to-back lookups of the entry, so that the
  // visit is found in the table's own time and not in the counter's.
  task v3_find_removal(bit [47:0] mac, output longint visit);
    bit [31:0] status;
    longint    asked;
    longint    previous;
    int        insert = int'(lq_regs::get("LQ_TBL_OP_INSERT"));
    int        lookup = int'(lq_regs::get("LQ_TBL_OP_LOOKUP"));
    visit = -1;
    v3_mact(insert, mac, 16'h8005, status);
    previous = ctl.core_cycles;
    repeat (4000) begin
      asked = ctl.core_cycles;
      bus.write32(address_of("LQ_UNIT_FWD + LQ_MACT_CMD"), lookup);
      do bus.read32(address_of("LQ_UNIT_FWD + LQ_MACT_STATUS"), status); while (status[0]);
      if (!status[1]) begin
        visit = (previous + asked) / 2;
        lq_tb_log::note("aging", $sformatf("entry gone between lookups at core cycles %0d and %0d", previous, asked));
        return;
      end
      previous = asked;
    end
    lq_tb_log::error("aging", "the sweep never removed the probe entry");
  endtask

  task v3_wait_cycle(longint cycle);
    while (ctl.core_cycles < cycle) @(posedge ctl.clk);
  endtask

  // Eight probes with the age flag clear sit in sets 256 apart, so the sweep
  // removes one every 256 steps. A step below 16 acts as 16, and a visit may
  // be up to 16 core cycles late. Removals are timed by back-to-back
  // LQ_FWD_AGED reads (12-cycle resolution) at steps 1 and 21, then by
  // back-to-back lookups (24 cycles), which also load the table slot that
  // aging shares. The first removal after a step change is not checked.
  task aging_period_check(longint earlier, longint later, int step, int resolution);
    longint interval = later - earlier;
    longint expected = 256 * (step < 16 ? 16 : step);
    lq_tb_log::note("aging", $sformatf("step %0d: removals %0d cycles apart", step, interval));
    void'(lq_tb_log::check(earlier >= 0 && later >= 0 && interval >= expected - 16 - resolution &&
                           interval <= expected + 16 + resolution, "aging", $sformatf(
                           "LQ_FWD_AGE_STEP %0d: removals %0d core cycles apart, expected %0d", step, interval,
                           expected)));
  endtask

  task test_v3_aging_period();
    bit [47:0] probes[8];
    longint    visits[8];
    bit [31:0] status;
    int        first = -1;
    int        base = mac_set(station(7, 'h500), 1);
    int        lookup = int'(lq_regs::get("LQ_TBL_OP_LOOKUP"));
    int        insert = int'(lq_regs::get("LQ_TBL_OP_INSERT"));
    int        delay = bus.max_delay;

    // one probe per set base + 256 j
    foreach (probes[j]) begin
      for (int index = 0; index < 'h10000; index++) begin
        if (mac_set(station(7, index), 1) == (base + 256 * j) % 2048) begin
          probes[j] = station(7, index);
          break;
        end
      end
      void'(lq_tb_log::check(mac_set(probes[j], 1) == (base + 256 * j) % 2048, "aging", "no probe key found"));
    end

    power_up();
    bus.max_delay = 0;
    bus.write32(address_of("LQ_UNIT_FWD + LQ_FWD_CTRL"), 32'h2);
    bus.write32(address_of("LQ_UNIT_FWD + LQ_FWD_AGE_STEP"), 1);
    foreach (probes[j]) v3_mact(insert, probes[j], 16'h8005, status);

    // find which probe went first
    v3_find_visit(probes[0], visits[0]);
    foreach (probes[j]) begin
      v3_mact(lookup, probes[j], 0, status);
      if (!status[1]) first = j;
    end
    if (visits[0] < 0 || first < 0) begin
      lq_tb_log::error("aging", "no probe removed");
      lq_tb_log::finish();
      return;
    end

    // step 1, then 21, by counter reads
    for (int n = 1; n < 6; n++) begin
      if (n == 3) bus.write32(address_of("LQ_UNIT_FWD + LQ_FWD_AGE_STEP"), 21);
      v3_find_visit(probes[(first+n)%8], visits[n]);
      v3_mact(lookup, probes[(first+n)%8], 0, status);
      void'(lq_tb_log::check(!status[1], "aging", $sformatf("probe %0d not the one removed", (first + n) % 8)));
    end
    aging_period_check(visits[0], visits[1], 1, 12);
    aging_period_check(visits[1], visits[2], 1, 12);
    aging_period_check(visits[3], visits[4], 21, 12);
    aging_period_check(visits[4], visits[5], 21, 12);

    // step 1 under back-to-back lookups
    bus.write32(address_of("LQ_UNIT_FWD + LQ_FWD_AGE_STEP"), 1);
    v3_find_removal(probes[(first+6)%8], visits[6]);
    v3_find_removal(probes[(first+7)%8], visits[7]);
    aging_period_check(visits[6], visits[7], 1, 24);

    bus.max_delay = delay;
    check_free_idle("at the end");
  endtask

  // Two inserts into the set at -60 to +60 core cycles from a sweep visit.
  // Before each round the visit is found by lookups of an entry it removes,
  // which time it in the table's own cycles, and the round aims at the next
  // one, a period later. The period is measured without table operations,
  // because they can delay a visit. One key carries the age flag set, the
  // other clear, and they alternate in going first. The order of an insert
  // and the visit is free, but each must see the other's result. With the
  // flag set the entry must stay and nothing is aged. With it clear it is
  // either kept with the flag clear or removed and counted once in
  // LQ_FWD_AGED. Because the visit is one instant, an insert that the visit
  // saw implies that the earlier insert of the period was seen too. A static
  // entry in the same set is never touched.
  task test_v3_aging_race();
    int        step = 1;
    longint    period;
    longint    first_visit;
    bit [47:0] keys[2];
    bit [47:0] fixed;
    bit [31:0] status;
    bit [31:0] found;
    bit [31:0] data;
    bit [31:0] aged_before;
    bit [31:0] aged_after;
    bit [31:0] entries;
    longint    visit;
    int        insert = int'(lq_regs::get("LQ_TBL_OP_INSERT"));
    int        remove = int'(lq_regs::get("LQ_TBL_OP_DELETE"));
    int        lookup = int'(lq_regs::get("LQ_TBL_OP_LOOKUP"));
    int        outcomes[2][2];
    int        delay = bus.max_delay;
    power_up();

    // aging alone at the smallest step, no dynamic entry but the keys;
    // no bus delay, so that an offset means the same in every period
    bus.max_delay = 0;
    bus.write32(address_of("LQ_UNIT_FWD + LQ_FWD_CTRL"), 32'h2);
    bus.write32(address_of("LQ_UNIT_FWD + LQ_FWD_AGE_STEP"), step);
    keys[0] = station(7, 'h500);
    keys[1] = keys[0] ^ (48'h801 << 2);
    fixed   = keys[0] ^ (48'h801 << 1);
    void'(lq_tb_log::check(mac_set(fixed, 1) == mac_set(keys[0], 1) && mac_set(keys[1], 1) == mac_set(keys[0], 1),
                           "aging", "the keys fall in different sets"));
    v3_mact(insert, fixed, 16'hA006, status);
    void'(lq_tb_log::check(status[1] && !status[2], "aging", $sformatf("static insert status 0x%08x", status)));
    v3_find_visit(keys[0], first_visit);
    v3_find_visit(keys[0], visit);
    if (first_visit < 0 || visit < 0) begin
      lq_tb_log::finish();
      return;
    end
    period = visit - first_visit;
    lq_tb_log::note("aging", $sformatf("sweep period %0d core cycles without table operations", period));

    for (int round = 0; round < 6; round++) begin
      int     offset = -60 + 24 * round;
      int     first = round % 2;
      longint target;
      longint issued[2];
      bit     seen[2];
      bit     present[2];
      v3_mact(remove, keys[1], 0, status);
      v3_find_removal(keys[0], visit);
      if (visit < 0) break;

      // LQ_FWD_AGED counts the removal some cycles after the table shows it
      repeat (500) @(posedge ctl.clk);
      bus.read32(address_of("LQ_UNIT_FWD + LQ_FWD_AGED"), aged_before);
      target = visit + period;

      // the key of age flag first, then the other as soon as the first is done
      for (int turn = 0; turn < 2; turn++) begin
        int age = turn == 0 ? first : 1 - first;
        bus.write32(address_of("LQ_UNIT_FWD + LQ_MACT_KEY0"), keys[age][31:0]);
        bus.write32(address_of("LQ_UNIT_FWD + LQ_MACT_KEY1"), {4'd0, 12'd1, keys[age][47:32]});
        bus.write32(address_of("LQ_UNIT_FWD + LQ_MACT_DATA"), age ? 32'hC005 : 32'h8005);
        if (turn == 0) v3_wait_cycle(target + offset);
        issued[age] = ctl.core_cycles - target;
        bus.write32(address_of("LQ_UNIT_FWD + LQ_MACT_CMD"), insert);
        wait_not_busy("LQ_UNIT_FWD + LQ_MACT_STATUS", status);
        void'(lq_tb_log::check(status[1] && !status[2], "aging", $sformatf(
                               "round %0d age %0d: insert status 0x%08x", round, age, status)));
      end
      repeat (200) @(posedge ctl.clk);

      for (int age = 0; age < 2; age++) begin
        v3_mact(lookup, keys[age], 0, found);
        bus.read32(address_of("LQ_UNIT_FWD + LQ_MACT_DATA"), data);
        present[age] = found[1];
        if (age) begin
          void'(lq_tb_log::check(found[1] && data[15] && data[3:0] == 5, "aging", $sformatf(
                                 "round %0d: insert with the age flag set gives found %0d data 0x%04x", round, found[1],
                                 data[15:0])));
          seen[age] = found[1] && !data[14];
        end else begin
          void'(lq_tb_log::check(!found[1] || (data[15] && !data[14] && data[3:0] == 5), "aging", $sformatf(
                                 "round %0d: insert with the age flag clear gives data 0x%04x", round, data[15:0])));
          seen[age] = !found[1];
        end
        outcomes[age][seen[age]]++;
      end
      bus.read32(address_of("LQ_UNIT_FWD + LQ_FWD_AGED"), aged_after);
      bus.read32(address_of("LQ_UNIT_FWD + LQ_FWD_ENTRIES"), entries);
      lq_tb_log::note("aging", $sformatf(
                      "round %0d: age 0 insert at %0d cycles from the visit %s, age 1 insert at %0d %s, %0d aged",
                      round, issued[0], seen[0] ? "removed" : "kept", issued[1], seen[1] ? "cleared" : "kept set",
                      aged_after - aged_before));
      void'(lq_tb_log::check(aged_after - aged_before == 32'(seen[0]), "aging", $sformatf(
                             "round %0d: LQ_FWD_AGED moved by %0d with the age 0 key %s", round,
                             aged_after - aged_before, seen[0] ? "removed" : "kept")));
      void'(lq_tb_log::check(entries == 1 + present[0] + present[1], "aging", $sformatf(
                             "round %0d: LQ_FWD_ENTRIES %0d with %0d keys present", round, entries,
                             1 + present[0] + present[1])));
      void'(lq_tb_log::check(!seen[1-first] || seen[first], "aging", $sformatf(
                             "round %0d: the visit saw the insert at %0d cycles but not the one at %0d", round,
                             issued[1-first], issued[first])));
    end

    // the static entry is untouched
    v3_mact(lookup, fixed, 0, found);
    bus.read32(address_of("LQ_UNIT_FWD + LQ_MACT_DATA"), data);
    void'(lq_tb_log::check(found[1] && data[15:0] == 16'hA006, "aging", $sformatf(
                           "static entry found %0d data 0x%04x", found[1], data[15:0])));
    lq_tb_log::note("aging", $sformatf("age 0: kept %0d, removed %0d; age 1: kept set %0d, cleared %0d",
                                       outcomes[0][0], outcomes[0][1], outcomes[1][0], outcomes[1][1]));
    for (int age = 0; age < 2; age++)
      void'(lq_tb_log::check(outcomes[age][0] > 0 && outcomes[age][1] > 0, "aging", $sformatf(
                             "inserts with age %0d met the visit on one side only", age)));
    bus.max_delay = delay;
    check_free_idle("at the end");
  endtask

  // ==========================================================================
  // Full timestamp FIFOs and PTP_TS
  // ==========================================================================
  // PTP frames between an Ethernet port and the host fill exactly one FIFO,
  // the receive FIFO of the source or the transmit FIFO of the destination.
  // A ninth frame finds it full, adds no entry and must leave PTP_TS clear.
  // After one pop a tenth frame is stamped and raises it, and the FIFO then
  // gives the seven older entries and the tenth, in order.
  task v3_tsf_full(int port, bit tx);
    bit          valid;
    bit   [31:0] seconds;
    bit   [29:0] ns;
    bit   [31:0] data;
    int          message_type;
    int          sequence_id;
    int          source = tx ? HOST : port;
    int          destination = tx ? port : HOST;
    string       what = $sformatf("port %0d %s FIFO", port, tx ? "tx" : "rx");
    lq_frame     ninth;
    irq_only("PTP_TS");
    for (int k = 0; k < V3_TSF_DEPTH; k++) send_ptp(source, destination, $urandom_range(64, 128));
    wait_quiet();
    if (tx) scan_tx(port);
    void'(lq_tb_log::check(tsf_expected[port][tx].size() == V3_TSF_DEPTH, "tsf", $sformatf(
                           "%s: %0d frames expected to be stamped", what, tsf_expected[port][tx].size())));
    expect_irq(1, 1, {what, ": PTP_TS with eight entries"});
    irq_clear("PTP_TS", {what, ": PTP_TS cleared"});

    // the ninth frame is dropped by the full FIFO
    ninth = ptp_frame(80, destination, source);
    send(source, ninth);
    wait_quiet();
    if (tx) begin
      scan_tx(port);
      void'(lq_tb_log::check(tsf_expected[port][tx].size() == V3_TSF_DEPTH + 1
                             && tsf_expected[port][tx][$] == ninth.ptp_seq, "tsf",
                             {what, ": the ninth frame not seen last on the pins"}));
      void'(tsf_expected[port][tx].pop_back());
    end
    reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
    void'(lq_tb_log::check(!(data & lq_regs::get("LQ_IRQ_PTP_TS")), "tsf", $sformatf(
                           "%s: PTP_TS raised by a frame the full FIFO dropped, LQ_IRQ_STATUS 0x%08x", what, data)));
    expect_irq(0, 1, {what, ": irq after a frame the full FIFO dropped"});

    // one pop frees one entry for the tenth frame
    tsf_pop(port, tx, valid, seconds, ns, message_type, sequence_id);
    void'(lq_tb_log::check(valid && sequence_id == tsf_expected[port][tx][0], "tsf", $sformatf(
                           "%s: first entry valid %0d seq %0d, expected seq %0d", what, valid, sequence_id,
                           tsf_expected[port][tx][0])));
    void'(tsf_expected[port][tx].pop_front());
    send_ptp(source, destination, 72);
    wait_quiet();
    expect_irq(1, 1, {what, ": PTP_TS after an entry was freed"});
    irq_clear("PTP_TS", {what, ": PTP_TS cleared"});
    tsf_drain(port, tx);
  endtask

  task test_v3_tsf_full_irq();
    time_start();
    power_up();
    host_sink.ready_percent = 100;
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    time_set(48'd20, 30'd500_000_000);
    v3_tsf_full(3, 0);
    v3_tsf_full(8, 0);
    v3_tsf_full(6, 1);
    v3_tsf_full(9, 1);
    check_host_stamps();
    report_stamps('{"rx 1G fifo", "rx 10G fifo", "tx 1G fifo", "tx 10G fifo"});
    end_check();
  endtask

  // ==========================================================================
  // Receive stamps around frames lost in the MAC
  // ==========================================================================
  // The model learns that a frame is lost before the core from its preamble
  // flag. On XGMII the flag is set once the SFD word is on the pins, so the
  // wire stays clean and the frame is lost to its short gap alone.
  task v3_mark_lost(lq_frame frame);
    wait (frame.sfd_time >= 0);
    frame.bad_preamble = 1;
    frame.preamble_len = 7;
  endtask

  task v3_read_rmon(int port, string counter, output bit [31:0] value);
    reg_read($sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_RMON + 4 * LQ_RMON_%s", port, counter), value);
  endtask

  // Port 8 starts every frame in lane 4. A PTP frame whose terminate falls in
  // lane 0, 1 or 2 is followed by a PTP frame with the terminate as its only
  // gap, which then starts in the terminate's word, 2 to 4 bytes later, and
  // must be lost and counted in RX_PREAMBLE. A frame after a gap of exactly 5
  // bytes must be received. On port 2 two bad preambles and a carrier that
  // ends before its SFD fall between PTP frames. Every FIFO entry and
  // ingress time must be its own frame's.
  task test_v3_stamp_losses();
    int        mode = xgmii_rx[0].start_mode;
    int        lost_8 = 0;
    bit [31:0] preamble_2;
    bit [31:0] preamble_8;
    bit [31:0] value;
    lq_frame   frame;
    time_start();
    power_up();
    host_sink.ready_percent = 100;
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    time_set(48'd30, 30'd250_000_000);
    v3_read_rmon(2, "RX_PREAMBLE", preamble_2);
    v3_read_rmon(8, "RX_PREAMBLE", preamble_8);

    xgmii_rx[0].start_mode = START_LANE4;
    for (int round = 0; round < 2; round++) begin
      for (int lane = 0; lane < 3; lane++) begin
        int length = 100 + lane + 8 * $urandom_range(0, 20);
        send_ptp(8, HOST, length);
        frame     = ptp_frame(90, HOST, 8);
        frame.gap = 1;
        send(8, frame);
        lost_8++;
        fork
          automatic lq_frame lost = frame;
          v3_mark_lost(lost);
        join_none
        send_ptp(8, round ? 9 : HOST, 64 + $urandom_range(0, 40));
      end
      wait_quiet();
      tsf_drain(8, 0);
      tsf_drain(9, 1);

      // a terminate in lane 7 and a gap of 5, the shortest a receiver takes
      send_ptp(8, HOST, 107 + 8 * $urandom_range(0, 20));
      frame     = ptp_frame(80, HOST, 8);
      frame.gap = 5;
      tsf_expected[8][0].push_back(frame.ptp_seq);
      send(8, frame);
      send_ptp(8, HOST, 70);
      wait_quiet();
      tsf_drain(8, 0);
      tsf_drain(9, 1);
      check_host_stamps();
    end
    xgmii_rx[0].start_mode = mode;

    // back-to-back preamble faults on a 1G port
    for (int round = 0; round < 2; round++) begin
      send_ptp(2, HOST, 80);
      frame              = ptp_frame(90, HOST, 2);
      frame.bad_preamble = 1;
      send(2, frame);
      frame        = ptp_frame(90, HOST, 2);
      frame.no_sfd = 1;
      send(2, frame);
      frame              = ptp_frame(70, HOST, 2);
      frame.bad_preamble = 1;
      send(2, frame);
      send_ptp(2, HOST, 64);
      send_ptp(2, 5, 100);
    end
    wait_quiet();
    tsf_drain(2, 0);
    tsf_drain(5, 1);
    check_host_stamps();

    v3_read_rmon(2, "RX_PREAMBLE", value);
    void'(lq_tb_log::check(value == preamble_2 + 6, "stamp", $sformatf(
                           "port 2 RX_PREAMBLE moved by %0d, expected 6", value - preamble_2)));
    v3_read_rmon(8, "RX_PREAMBLE", value);
    void'(lq_tb_log::check(value == preamble_8 + lost_8, "stamp", $sformatf(
                           "port 8 RX_PREAMBLE moved by %0d, expected %0d", value - preamble_8, lost_8)));
    report_stamps('{"rx 1G fifo", "rx 10G fifo", "rx 1G host", "rx 10G host", "tx 1G fifo", "tx 10G fifo"});
    end_check();
  endtask

  // ==========================================================================
  // Programmed PTP EtherType on the uplinks
  // ==========================================================================
  // Host PTP flag against the programmed type
  function void v3_check_host_flags(int first_seen, bit [15:0] ethertype);
    int message_type;
    int sequence_id;
    for (int i = first_seen; i < host_sink.frames.size(); i++) begin
      lq_frame frame = host_sink.frames[i];
      bit      typed = ptp_fields(frame, message_type, sequence_id);
      void'(lq_tb_log::check(frame.tuser[39] == typed, "etype", $sformatf(
                             "host frame %s of EtherType 0x%04x: m_axis_tuser[39] %0d with 0x%04x programmed",
                             frame.name, {frame.data[12], frame.data[13]}, frame.tuser[39], ethertype)));
    end
  endfunction

  // LQ_PARSE_PTP_ETYPE is set to 0x88B6. Frames of that type between the two
  // uplinks, untagged and with a C-tag, from the host to port 9 and from
  // port 8 to the host are stamped in the receive and transmit FIFOs. The
  // 0x88F7 frames among them, one of them to the host, are not, and
  // m_axis_tuser[39] follows the programmed type. A 1G pair checks tagged
  // frames too. Once 0x88F7 is written back, it is stamped again and 0x88B6
  // is not.
  task test_v3_ptp_etype();
    lq_frame frame;
    int      first_seen;
    time_start();
    power_up();
    host_sink.ready_percent = 100;
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    time_set(48'd40, 30'd100_000_000);
    reg_write("LQ_UNIT_PARSE + LQ_PARSE_PTP_ETYPE", 32'h88B6);
    ptp_ethertype = 16'h88B6;
    #(1us);

    first_seen = host_sink.frames.size();
    for (int k = 0; k < 16; k++) begin
      int source = k % 4 == 0 ? 8 : k % 4 == 1 ? 9 : k % 4 == 2 ? HOST : 8;
      int destination = k % 4 == 0 ? 9 : k % 4 == 1 ? 8 : k % 4 == 2 ? 9 : HOST;
      int vid = k % 3 == 0 && source != HOST ? 1 : -1;
      if (k % 5 == 4 || k == 15) begin
        ptp_ethertype = 16'h88F7;
        frame         = ptp_frame(70 + k, destination, source, -1, vid);
        ptp_ethertype = 16'h88B6;
        send(source, frame);
      end else send_ptp(source, destination, 70 + k, 1, vid);
      if (k == 7) begin
        wait_quiet();
        for (int port = 8; port < 10; port++) begin
          tsf_drain(port, 0);
          tsf_drain(port, 1);
        end
      end
    end
    for (int k = 0; k < 6; k++) begin
      if (k % 3 == 2) begin
        ptp_ethertype = 16'h88F7;
        frame         = ptp_frame(90, 5, 1, -1, 1);
        ptp_ethertype = 16'h88B6;
        send(1, frame);
      end else send_ptp(1, 5, 80 + k, 1, k % 2 ? 1 : -1);
    end
    wait_quiet();
    for (int port = 8; port < 10; port++) begin
      tsf_drain(port, 0);
      tsf_drain(port, 1);
    end
    tsf_drain(1, 0);
    tsf_drain(5, 1);
    check_host_stamps();
    v3_check_host_flags(first_seen, 16'h88B6);

    // the default type again
    reg_write("LQ_UNIT_PARSE + LQ_PARSE_PTP_ETYPE", 32'h88F7);
    #(1us);
    first_seen = host_sink.frames.size();
    frame      = ptp_frame(80, HOST, 8);
    send(8, frame);
    ptp_ethertype = 16'h88F7;
    send_ptp(8, 9, 72);
    send_ptp(8, HOST, 74);
    wait_quiet();
    tsf_drain(8, 0);
    tsf_drain(9, 1);
    check_host_stamps();
    v3_check_host_flags(first_seen, 16'h88F7);
    report_stamps('{"rx 10G fifo", "tx 10G fifo", "rx 1G fifo", "tx 1G fifo", "rx 10G host"});
    end_check();
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================
  task run_v3_test(string name, output bit found);
    found = 1;
    case (name)
      "v3_counter_race": test_v3_counter_race();
      "v3_aging_race":   test_v3_aging_race();
      "v3_aging_period": test_v3_aging_period();
      "v3_tsf_full_irq": test_v3_tsf_full_irq();
      "v3_stamp_losses": test_v3_stamp_losses();
      "v3_ptp_etype":    test_v3_ptp_etype();
      default:           found = 0;
    endcase
  endtask
