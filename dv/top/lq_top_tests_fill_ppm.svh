// ============================================================================
// lq_top_tests_fill_ppm.svh : trains that fill a window at clock offsets
// ============================================================================
// Included in the body of lq_top_latency, after lq_top_tests_fill.svh.

  // ==========================================================================
  // Plans
  // ==========================================================================
  // One train of frames of one class and length per Ethernet port, held for
  // a window that is sized for the whole train, then a class 7 frame held
  // for the window that opens at that window's close. Lengths are ingress
  // lengths of tagged frames, and the egress ports keep the tag, so the
  // egress length is the length less the FCS. A drawn list has a second
  // window of the train's class later in the cycle for frames that do not
  // fit the first, and the given list is the four entries of port 1, where
  // such frames wait for the next cycle.
  typedef struct {
    int     port;
    int     source;
    int     klass;
    int     length;
    int     frames;
    int     length_7;
    bit     at_100ppm;
    bit     given;
    longint closed_first;
    longint window;
    longint window_7;
    longint closed_middle;
    longint window_late;
    longint closed_last;
    longint cycle;
    longint start;
    longint later;
    longint arrival;
  } train_plan_t;

  localparam int     TRAIN_GIVEN_PORT = 1;
  localparam int     TRAIN_GIVEN_SOURCE = 8;
  localparam int     TRAIN_GIVEN_LENGTH = 1477;
  localparam int     TRAIN_GIVEN_FRAMES = 11;
  localparam longint TRAIN_CHANGE_AHEAD_NS = 52000;
  localparam longint TRAIN_CHANGE_LEAD_NS = 36864;
  localparam longint TRAIN_ARRIVAL_GAP_NS = 300;
  localparam longint TRAIN_PLAN_MARGIN_PS = 500;
  localparam longint TRAIN_DEFICIT_PS = 3 * 800;

  real         core_ppm;
  real         tx_ppm;
  train_plan_t train_plans        [ETH_PORTS];
  int          train_feeders;
  lq_frame     train_frames       [ETH_PORTS][$];
  lq_frame     train_held         [ETH_PORTS];

  // Results per offset pair and port kind
  int          train_count_7      [2][2];
  longint      train_worst_7      [2][2];
  int          train_port_7       [2][2];
  int          train_beyond_7     [2][2];
  int          train_beyond_clock [2][2];
  int          train_sent         [2][2];
  int          train_refused      [2][2];
  int          train_refused_sure [2][2];
  int          train_free_sent    [2][2];
  int          train_free_refused [2][2];
  longint      train_least_margin [2][2];

  function int train_egress(int length);
    return length - 4;
  endfunction

  function longint train_occupancy(int port, int length);
    return lq_ref_sched_occupancy(port, train_egress(length));
  endfunction

  // Occupancy planned with only 100 ppm on top of the wire, the rule the
  // given list was sized by, in ps
  function longint occupancy_100ppm(int port, int length);
    longint bytes = 8 + (train_egress(length) < 60 ? 60 : train_egress(length)) + 4 + 12;
    if (port < GMII_PORTS) return bytes * 8000 + bytes * 8000 / 10000;
    return bytes * 800 + bytes * 800 / 10000 + 3 * 800;
  endfunction

  function longint ceil_ns(longint ps);
    return (ps + 999) / 1000;
  endfunction

  // Wire time of a frame and its gap at the transmit clock in use, in ps of
  // the schedule count at the core clock in use
  function real wire_ps(int port, int length);
    real bytes = 8 + (train_egress(length) < 60 ? 60 : train_egress(length)) + 4 + 12;
    return bytes * (port < GMII_PORTS ? 8000.0 : 800.0) * (1.0 + tx_ppm * 1.0e-6) / (1.0 + core_ppm * 1.0e-6);
  endfunction

  // Time an ingress port takes for a frame and its gap, with room for the
  // receive clock's offset and the word alignment of XGMII
  function longint ingress_ns(int source, int length);
    return longint'((length + 28) * (source < GMII_PORTS ? 8.0 : 0.8) * 1.0002) + 1;
  endfunction

  function train_plan_t train_given();
    train_plan_t plan;
    plan.port          = TRAIN_GIVEN_PORT;
    plan.source        = TRAIN_GIVEN_SOURCE;
    plan.klass         = 5;
    plan.length        = TRAIN_GIVEN_LENGTH;
    plan.frames        = TRAIN_GIVEN_FRAMES;
    plan.length_7      = 150;
    plan.at_100ppm     = 1;
    plan.given         = 1;
    plan.closed_first  = 4375;
    plan.window        = 131758;
    plan.window_7      = 1661;
    plan.closed_last   = 2097;
    plan.cycle         = plan.closed_first + plan.window + plan.window_7 + plan.closed_last;
    plan.later         = plan.cycle + plan.closed_first;
    plan.window_late   = plan.window;
    void'(lq_tb_log::check(plan.window == plan.frames * ceil_ns(occupancy_100ppm(plan.port, plan.length)), "tb",
                           $sformatf("port %0d: the list gives %0d ns for %0d frames of %0d ns", plan.port, plan.window,
                                     plan.frames, ceil_ns(occupancy_100ppm(plan.port, plan.length)))));
    return plan;
  endfunction

  // A window for the whole train, each frame's occupancy rounded up to the
  // nanosecond, at the occupancy of the reference model or at 100 ppm
  function train_plan_t train_drawn(int port, int source, bit at_100ppm);
    train_plan_t plan;
    longint      each;
    plan.port          = port;
    plan.source        = source;
    plan.klass         = draw_range(0, 6);
    plan.length        = draw_range(1450, 1522);
    plan.frames        = draw_range(8, 12);
    plan.length_7      = draw_range(64, 300);
    plan.at_100ppm     = at_100ppm;
    each               = ceil_ns(at_100ppm ? occupancy_100ppm(port, plan.length) : train_occupancy(port, plan.length));
    plan.window        = plan.frames * each;
    plan.window_7      = ceil_ns(train_occupancy(port, plan.length_7)) + draw_range(0, 1000);
    plan.closed_first  = draw_range(2000, 5000);
    plan.closed_middle = draw_range(100, 3000);
    plan.window_late   = 2 * ceil_ns(train_occupancy(port, plan.length)) + draw_range(0, 1000);
    plan.closed_last   = draw_range(100, 3000);
    return plan;
  endfunction

  function train_plan_t train_cycle(train_plan_t plan);
    if (plan.given) return plan;
    plan.cycle = plan.closed_first + plan.window + plan.window_7 + plan.closed_middle + plan.window_late +
        plan.closed_last;
    plan.later = plan.closed_first + plan.window + plan.window_7 + plan.closed_middle;
    return plan;
  endfunction

  // ==========================================================================
  // Clocks
  // ==========================================================================
  // The core clock and every transmit clock are fixed at the offsets; the
  // receive clocks keep drifting within 100 ppm.
  task set_offsets(real core, real transmit);
    core_ppm      = core;
    tx_ppm        = transmit;
    ctl.core_ppm  = core;
    ctl.tx_ppm    = transmit;
    ctl.offsets_asked++;
    #(1ns);
    lq_tb_log::note("tb", $sformatf("core clock at %0.0f ppm, every transmit clock at %0.0f ppm", core, transmit));
  endtask

  // ==========================================================================
  // Arrivals
  // ==========================================================================
  // Trains of one source arrive one after another, the given train first
  // and then the longest windows, and every window of a train's class opens
  // at least HELD_FILL_NS after its first frame has entered. A 10G port fed
  // from a 1G port needs every frame of its train before the window opens,
  // because it starts a frame only once the frame is written.
  task train_arrivals(longint start, int ports[$]);
    int     order[$] = ports;
    longint free_at[PORTS];
    foreach (free_at[port]) free_at[port] = start + TRAIN_ARRIVAL_GAP_NS;
    for (int i = 0; i < order.size(); i++)
      for (int j = order.size() - 1; j > i; j--) begin
        train_plan_t a = train_plans[order[j-1]];
        train_plan_t b = train_plans[order[j]];
        if (b.given || (!a.given && b.window > a.window)) begin
          int swap = order[j];
          order[j]   = order[j-1];
          order[j-1] = swap;
        end
      end

    foreach (order[i]) begin
      int     port = order[i];
      int     source = train_plans[port].source;
      longint from = train_plans[port].given ? start : free_at[source];
      longint need;
      train_plans[port].arrival = from + fill_lead(source, train_plans[port].length);
      if (port >= GMII_PORTS && source < GMII_PORTS)
        need = from + train_plans[port].frames * ingress_ns(source, train_plans[port].length) + HELD_FILL_NS + 300;
      else need = train_plans[port].arrival + HELD_FILL_NS + 300;
      if (train_plans[port].given)
        void'(lq_tb_log::check(need <= start + train_plans[port].closed_first, "tb", $sformatf(
                               "port %0d: first frame enters %0d ns after the cycle start", port,
                               train_plans[port].arrival - start)));
      else if (need - start > train_plans[port].closed_first) train_plans[port].closed_first = need - start;
      train_plans[port] = train_cycle(train_plans[port]);
      free_at[source] = from + train_plans[port].frames * ingress_ns(source, train_plans[port].length) +
          ingress_ns(source, train_plans[port].length_7) + TRAIN_ARRIVAL_GAP_NS;
    end
  endtask

  task train_feed(int source, int ports[$]);
    int order[$];
    foreach (ports[i]) if (train_plans[ports[i]].source == source) order.push_back(ports[i]);
    train_feeders++;
    while (order.size() > 0) begin
      int first = 0;
      int port;
      foreach (order[i]) if (train_plans[order[i]].arrival < train_plans[order[first]].arrival) first = i;
      port = order[first];
      order.delete(first);
      post_aligned(source, train_frames[port][0], count_time(train_plans[port].arrival));
      for (int k = 1; k < train_frames[port].size(); k++) send(source, train_frames[port][k]);
      send(source, train_held[port]);
    end
    train_feeders--;
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  // The frame of the same serial at the transmit pins, tagged on both sides
  function lq_frame train_find(int port, lq_frame sent);
    lq_frame seen[$];
    seen = port < GMII_PORTS ? gmii_tx[port].frames : xgmii_tx[port-GMII_PORTS].frames;
    for (int i = seen.size() - 1; i >= 0; i--)
      if (seen[i].data.size() >= 22 && seen[i].data[18] == sent.data[18] && seen[i].data[19] == sent.data[19] &&
          seen[i].data[20] == sent.data[20] && seen[i].data[21] == sent.data[21])
        return seen[i];
    return null;
  endfunction

  // Whether the bytes of a frame, planned from its start time (SFD less the
  // fixed latency), lie inside the window at the pins, within the launch
  // spread; returns the margin to the close in ps.
  function longint gate_margin(int port, lq_frame seen, longint open, longint close, string what);
    longint spread = lq_ref_sched_launch_spread(port < GMII_PORTS ? 0 : 1);
    longint start_ps = lq_scoreboard::to_ps(seen.sfd_time) - launch_nominal_ps(port);
    longint end_ps = start_ps + longint'((8 + seen.data.size() + 4) * (port < GMII_PORTS ? 8000.0 : 800.0) *
                                         (1.0 + tx_ppm * 1.0e-6));
    longint open_ps = lq_ref_sched_ps_of(open, now_ps());
    longint close_ps = lq_ref_sched_ps_of(close, now_ps());
    void'(lq_tb_log::check(start_ps >= open_ps - spread && end_ps <= close_ps + spread, "tb", $sformatf(
                           "port %0d: %s on the wire from %0.3f to %0.3f ns of its window, which is %0.3f ns long",
                           port, what, (start_ps - open_ps) / 1000.0, (end_ps - open_ps) / 1000.0,
                           (close_ps - open_ps) / 1000.0)));
    return close_ps - end_ps;
  endfunction

  // A frame must leave in its train's window when its planned end, with every
  // frame before it back to back from the window's open, is at or before the
  // close. It must be refused when it cannot end by the close even from the
  // earliest wire-free time that a stamp allows, the real end of the frame
  // before it, which starts no earlier than back to back on the wire from
  // the open (less the deficit idle count on 10G). Between the two either
  // is right. A refused frame leaves in the later window, the first of them
  // held for its open.
  task train_check(int phase, int port);
    train_plan_t plan = train_plans[port];
    int          kind = port < GMII_PORTS ? 0 : 1;
    longint      open = plan.start + plan.closed_first;
    longint      close = open + plan.window;
    longint      later = plan.start + plan.later;
    longint      later_ps = lq_ref_sched_ps_of(later, now_ps());
    longint      planned_ps = open * 1000;
    real         wire_at_ps = open * 1000.0;
    int          fits = 0;
    int          sent = 0;
    int          refused = 0;
    realtime     previous_sfd = -1;
    lq_frame     seen_7;
    string       what_7;
    longint      error_ps;

    for (int k = 0; k < plan.frames; k++) begin
      lq_frame seen = train_find(port, train_frames[port][k]);
      longint  occupancy = train_occupancy(port, plan.length);
      bit      must_fit = planned_ps + occupancy <= close * 1000;
      real     earliest_ps = k == 0 ? open * 1000.0 : wire_at_ps - wire_ps(port, plan.length) + occupancy -
          (port < GMII_PORTS ? 0 : TRAIN_DEFICIT_PS);
      bit      must_refuse = !must_fit && earliest_ps + occupancy > close * 1000 + TRAIN_PLAN_MARGIN_PS;
      string   what = $sformatf("class %0d frame %0d of %0d", plan.klass, k + 1, plan.frames);
      longint  planned_start = planned_ps / 1000;
      planned_ps += occupancy;
      wire_at_ps += wire_ps(port, plan.length);
      fits += must_fit;

      // stimulus as planned: in before its planned start, the first one held
      void'(lq_tb_log::check(train_frames[port][k].end_time >= 0 &&
                             train_frames[port][k].end_time <= count_time(k == 0 ? open - HELD_FILL_NS + 50 :
                                                                          planned_start - HELD_NS + 50), "tb",
                             $sformatf("port %0d: %s entered %0.1f ns before its planned start", port, what,
                                       count_time(planned_start) - train_frames[port][k].end_time)));
      if (seen == null) begin
        lq_tb_log::error("tb", $sformatf("port %0d: %s did not leave", port, what));
        continue;
      end
      void'(lq_tb_log::check(seen.sfd_time > previous_sfd, "tb", $sformatf("port %0d: %s left out of order", port,
                                                                           what)));
      previous_sfd = seen.sfd_time;

      if (lq_scoreboard::to_ps(seen.sfd_time) < later_ps) begin
        longint margin = gate_margin(port, seen, open, close, what);
        void'(lq_tb_log::check(!must_refuse, "tb", $sformatf(
                               "port %0d: %s left in its window, where even back to back on the wire it would end %0.3f ns after the close",
                               port, what, (earliest_ps + occupancy) / 1000.0 - close)));
        if (k == 0) void'(check_sfd_on_time(port, seen.sfd_time, open, $sformatf("%s, held", what)));
        if (train_sent[phase][kind] == 0 || margin < train_least_margin[phase][kind])
          train_least_margin[phase][kind] = margin;
        train_sent[phase][kind]++;
        if (!must_fit) train_free_sent[phase][kind]++;
        sent++;
      end else begin
        void'(lq_tb_log::check(!must_fit, "tb", $sformatf(
                               "port %0d: %s was refused from its window, where its planned end lies %0.3f ns before the close",
                               port, what, close - (planned_ps / 1000.0))));
        void'(gate_margin(port, seen, later, later + plan.window_late, $sformatf("%s, refused", what)));
        if (refused == 0) void'(check_sfd_on_time(port, seen.sfd_time, later, $sformatf(
                                                  "%s, refused and held for the later window", what)));
        train_refused[phase][kind]++;
        if (must_refuse) train_refused_sure[phase][kind]++;
        else train_free_refused[phase][kind]++;
        refused++;
      end
    end

    // class 7 frame
    what_7 = $sformatf("class 7 frame of %0d bytes after the train", plan.length_7);
    void'(lq_tb_log::check(train_held[port].end_time >= 0 &&
                           train_held[port].end_time <= count_time(close - HELD_NS + 50), "tb", $sformatf(
                           "port %0d: %s entered %0.1f ns before its window, not held", port, what_7,
                           count_time(close) - train_held[port].end_time)));
    seen_7 = train_find(port, train_held[port]);
    lq_tb_log::note("tb", $sformatf(
                    "port %0d from %0d: %0d frames fit the plan, %0d left in the window and %0d in the later one",
                    port, plan.source, fits, sent, refused));
    if (seen_7 == null) begin
      lq_tb_log::error("tb", $sformatf("port %0d: %s did not leave", port, what_7));
      return;
    end
    void'(gate_margin(port, seen_7, close, close + plan.window_7, what_7));
    error_ps = launch_error_ps(port, seen_7.sfd_time, close);
    if (train_count_7[phase][kind] == 0 || magnitude(error_ps) > magnitude(train_worst_7[phase][kind])) begin
      train_worst_7[phase][kind] = error_ps;
      train_port_7[phase][kind]  = port;
    end
    train_count_7[phase][kind]++;
    if (magnitude(error_ps) > lq_ref_sched_launch_spread(kind)) train_beyond_7[phase][kind]++;
    if (magnitude(error_ps) > longint'(port_clock(port) * 1000.0)) train_beyond_clock[phase][kind]++;
    void'(check_sfd_on_time(port, seen_7.sfd_time, close, what_7));
  endtask

  function bit train_all_seen(int ports[$]);
    foreach (ports[i]) begin
      int port = ports[i];
      if (train_find(port, train_held[port]) == null) return 0;
      for (int k = 0; k < train_frames[port].size(); k++) if (train_find(port, train_frames[port][k]) == null) return 0;
    end
    return 1;
  endfunction

  // ==========================================================================
  // One offset pair
  // ==========================================================================
  // Port 1 runs the given list, fed from port 8. Every other 1G port runs a
  // drawn list, four of them fed from port 9 and three from port 8. One 10G
  // port is fed from a 1G port and the other from that 10G port. The rules
  // of the drawn windows alternate, so that both rules meet both port kinds.
  task train_phase(int phase);
    int     ports[$] = '{TRAIN_GIVEN_PORT};
    int     others[$] = '{0, 2, 3, 4, 5, 6, 7};
    int     from_1g = GMII_PORTS + draw_range(0, 1);
    int     from_10g = from_1g == GMII_PORTS ? GMII_PORTS + 1 : GMII_PORTS;
    bit     rule = draw_range(0, 1);
    longint start = count_now() + TRAIN_CHANGE_AHEAD_NS + draw_range(0, 999);
    longint finish = 0;

    train_plans[TRAIN_GIVEN_PORT] = train_given();
    for (int i = others.size() - 1; i > 0; i--) begin
      int j = draw_range(0, i);
      int swap = others[i];
      others[i] = others[j];
      others[j] = swap;
    end
    foreach (others[i]) begin
      train_plans[others[i]] = train_drawn(others[i], GMII_PORTS + 1 - i % 2, (i + rule) % 2);
      ports.push_back(others[i]);
    end
    train_plans[from_1g]  = train_drawn(from_1g, draw_range(0, GMII_PORTS - 1), rule);
    train_plans[from_10g] = train_drawn(from_10g, from_1g, !rule);
    ports.push_back(from_1g);
    ports.push_back(from_10g);
    foreach (ports[i]) train_plans[ports[i]].start = start;
    train_arrivals(start, ports);

    // lists
    foreach (ports[i]) begin
      int       port = ports[i];
      bit [7:0] gate = 8'(1 << train_plans[port].klass);
      if (train_plans[port].given)
        gate_list(port, '{8'h00, gate, 8'h80, 8'h00}, '{train_plans[port].closed_first, train_plans[port].window,
                  train_plans[port].window_7, train_plans[port].closed_last}, start, train_plans[port].cycle, 0, start);
      else
        gate_list(port, '{8'h00, gate, 8'h80, 8'h00, gate, 8'h00}, '{train_plans[port].closed_first,
                  train_plans[port].window, train_plans[port].window_7, train_plans[port].closed_middle,
                  train_plans[port].window_late, train_plans[port].closed_last}, start, train_plans[port].cycle, 0,
                  start);
      if (phase == 0) gate_enable(port);
      void'(lq_tb_log::check(count_now() + TRAIN_CHANGE_LEAD_NS + 500 <= start, "tb", $sformatf(
                             "port %0d: list requested %0d ns before its start", port, start - count_now())));
      lq_tb_log::note("tb", $sformatf(
                      "port %0d from %0d: closed %0d ns, class %0d %0d ns for %0d frames of %0d bytes (%s), class 7 %0d ns for %0d bytes, later window %0d ns",
                      port, train_plans[port].source, train_plans[port].closed_first, train_plans[port].klass,
                      train_plans[port].window, train_plans[port].frames, train_plans[port].length,
                      train_plans[port].at_100ppm ? "at 100 ppm" : "at the model's occupancy",
                      train_plans[port].window_7, train_plans[port].length_7, train_plans[port].window_late));
    end

    // frames, fed from every source at once
    foreach (ports[i]) begin
      int port = ports[i];
      train_frames[port].delete();
      for (int k = 0; k < train_plans[port].frames; k++)
        train_frames[port].push_back(fill_frame(train_plans[port].length, port, train_plans[port].source,
                                                train_plans[port].klass));
      train_held[port] = fill_frame(train_plans[port].length_7, port, train_plans[port].source, 7);
      if (start + train_plans[port].later + train_plans[port].window_late > finish)
        finish = start + train_plans[port].later + train_plans[port].window_late;
    end
    train_feeders = 0;
    for (int source = 0; source < ETH_PORTS; source++) begin
      automatic int index = source;
      automatic int feeding[$] = ports;
      fork
        train_feed(index, feeding);
      join_none
    end
    #0;

    // until every frame has left, or every later window has closed
    wait_count(start + 20000);
    while (count_now() < finish + 1000 && !train_all_seen(ports)) wait_count(count_now() + 5000);
    wait_count(count_now() + 1000);
    wait (train_feeders == 0);
    foreach (ports[i]) train_check(phase, ports[i]);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  task test_sched_fill_ppm();
    real offsets[2][2] = '{'{-100.0, 100.0}, '{100.0, -100.0}};
    if (!$test$plusargs("simulator_draws")) own_draws();
    power_up_sched();
    vlan_set(1, 11'h3FF, 11'h000);

    foreach (offsets[phase]) begin
      set_offsets(offsets[phase][0], offsets[phase][1]);
      train_phase(phase);
    end
    end_check();

    foreach (offsets[phase]) begin
      string pair = $sformatf("core period %0.0f ppm, transmit period %0.0f ppm", offsets[phase][0], offsets[phase][1]);
      for (int kind = 0; kind < 2; kind++) begin
        string what = $sformatf("%s, %s", pair, kind == 0 ? "1G" : "10G");
        real   spread = lq_ref_sched_launch_spread(kind) / 1000.0;
        if (!lq_tb_log::check(train_count_7[phase][kind] > 0, "tb", $sformatf("%s: no class 7 frame left", what)))
          continue;
        lq_tb_log::note("tb", $sformatf(
                        "%s: %0d class 7 frames, worst launch error %0.3f ns on port %0d (target %0.3f ns), %0d beyond the spread, %0d beyond one port clock",
                        what, train_count_7[phase][kind], train_worst_7[phase][kind] / 1000.0,
                        train_port_7[phase][kind], spread, train_beyond_7[phase][kind],
                        train_beyond_clock[phase][kind]));
        lq_tb_log::note("tb", $sformatf(
                        "%s: %0d train frames in their window (%0d beyond the plan), least margin to the close %0.3f ns, %0d refused (%0d that could not fit, %0d that could)",
                        what, train_sent[phase][kind], train_free_sent[phase][kind],
                        train_least_margin[phase][kind] / 1000.0, train_refused[phase][kind],
                        train_refused_sure[phase][kind], train_free_refused[phase][kind]));
      end
    end
    report_launches(0, 1);
    report_launches(1, 1);
  endtask
