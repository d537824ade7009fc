// ============================================================================
// lq_top_tests_fill.svh : held frame after a frame that fills its window
// ============================================================================
// Included in the body of lq_top_latency.

  // ==========================================================================
  // Plans
  // ==========================================================================
  // A list of four entries: all gates closed, a window of one class that the
  // planned occupancy of its frame, rounded up to the nanosecond, fills
  // exactly, a class 7 window from that window's close, and all closed
  // again. Lengths are ingress lengths of tagged frames, four bytes longer
  // than the frames at the egress pins.
  typedef struct {
    int     port;
    int     source;
    int     klass;
    int     length;
    int     longest;
    longint closed_first;
    longint window;
    longint window_7;
    longint closed_last;
    longint cycle;
    longint start;
    int     rounds;
    bit     given;
  } fill_plan_t;

  // Each frame's last byte enters at least HELD_NS before its window opens,
  // well past the latest presentation, so both frames are held. A class 7
  // frame sent after the stamp ends at least LATE_1G_NS or LATE_10G_NS after
  // the other frame's window opened, once that frame's SFD has left.
  localparam longint HELD_NS = 1000;
  localparam longint HELD_FILL_NS = 1500;
  localparam longint LATE_1G_NS = 150;
  localparam longint LATE_10G_NS = 100;
  localparam longint FILL_SPAN_NS = 60000;

  int     fill_count     [2][2];
  longint fill_worst     [2][2];
  int     fill_worst_port[2][2];

  function longint fill_window(int port, int length);
    return (lq_ref_sched_occupancy(port, egress_length(length)) + 999) / 1000;
  endfunction

  function lq_frame fill_frame(int length, int port, int source, int klass);
    lq_frame frame = class_frame(length, port, source, klass);
    if (source == HOST) frame.tuser = {48'd0, 1'b1, 2'b00, 3'(klass), 10'(1 << port)};
    return frame;
  endfunction

  // Time from the post to the last byte at the pins, as post_aligned uses it.
  function longint fill_lead(int source, int length);
    return longint'(lead_time(source, source == HOST ? length - 4 : length)) + 1;
  endfunction

  function realtime count_time(longint count);
    return lq_ref_sched_ps_of(count, now_ps()) / 1000.0;
  endfunction

  function longint draw_between(longint low, longint high);
    if (high <= low) return low;
    return low + longint'(draw_range(0, int'(high - low)));
  endfunction

  // The shortest frame whose window leaves room for a class 7 frame sent
  // after the stamp to still be held.
  function int shortest_late(int port);
    longint late = port < GMII_PORTS ? LATE_1G_NS : LATE_10G_NS;
    for (int length = 64; length < 1522; length++) if (fill_window(port, length) >= late + HELD_NS) return length;
    return 1522;
  endfunction

  function longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  function fill_plan_t fill_given(int port, int source, int klass, int length, int length_7, longint closed_first,
                                  longint window, longint window_7, longint closed_last);
    fill_plan_t plan;
    plan.port         = port;
    plan.source       = source;
    plan.klass        = klass;
    plan.length       = length;
    plan.longest      = length_7;
    plan.closed_first = closed_first;
    plan.window       = window;
    plan.window_7     = window_7;
    plan.closed_last  = closed_last;
    plan.cycle        = closed_first + window + window_7 + closed_last;
    plan.given        = 1;
    void'(lq_tb_log::check(fill_window(port, length) == window, "tb", $sformatf(
                           "port %0d: a %0d-byte frame needs a %0d ns window, the list gives %0d ns", port,
                           length - 4, fill_window(port, length), window)));
    return plan;
  endfunction

  // The closed part before the window is stretched where the ingress port
  // could not carry a class 7 frame sent after the stamp and the next
  // filling frame in time for the next window.
  function fill_plan_t fill_drawn(int port, int source);
    fill_plan_t plan;
    longint     carry;
    plan.port         = port;
    plan.source       = source;
    plan.klass        = draw_range(0, 6);
    plan.length       = draw_range(shortest_late(port), 1522);
    plan.longest      = draw_range(64, 300);
    plan.window       = fill_window(port, plan.length);
    plan.window_7     = fill_window(port, plan.longest) + draw_range(0, 1000);
    plan.closed_last  = draw_range(100, 3000);
    plan.closed_first = draw_range(2000, 5000);
    carry             = (port < GMII_PORTS ? LATE_1G_NS : LATE_10G_NS) + fill_lead(source, plan.length) +
        fill_lead(source, plan.longest) + HELD_FILL_NS + 300;
    if (plan.closed_first + plan.window + plan.window_7 + plan.closed_last < carry)
      plan.closed_first = carry - plan.window - plan.window_7 - plan.closed_last;
    plan.cycle = plan.closed_first + plan.window + plan.window_7 + plan.closed_last;
    return plan;
  endfunction

  // Sources for the drawn ports, none of them its own egress.
  function void fill_sources(int ports[$], output int sources[$]);
    int pool[$] = '{0, 1, 2, 3, 4, 5, 6, 7, HOST};
    bit clash;
    do begin
      for (int i = pool.size() - 1; i > 0; i--) begin
        int j = draw_range(0, i);
        int swap = pool[i];
        pool[i] = pool[j];
        pool[j] = swap;
      end
      clash = 0;
      foreach (ports[i]) clash |= pool[i] == ports[i];
    end while (clash);
    sources = pool[0:ports.size()-1];
  endfunction

  // ==========================================================================
  // One port
  // ==========================================================================
  // Rounds alternate between a class 7 frame that arrives after the stamp
  // and one that arrives before the other frame's launch. A round's frames
  // arrive after the window of the round before has opened, and the ingress
  // port carries one frame at a time.
  task fill_run(fill_plan_t plan);
    int      gmii = plan.port < GMII_PORTS;
    longint  late = gmii ? LATE_1G_NS : LATE_10G_NS;
    longint  opens[$];
    int      sent_late[$];
    lq_frame fills[$];
    lq_frame held[$];
    longint  last_end = 0;

    for (int round = 1; round <= plan.rounds; round++) begin
      longint  open = plan.start + round * plan.cycle + plan.closed_first;
      longint  close = open + plan.window;
      bit      after_stamp = round % 2 == 1;
      int      length_7 = plan.given ? plan.longest : draw_range(64, plan.longest);
      lq_frame fill = fill_frame(plan.length, plan.port, plan.source, plan.klass);
      lq_frame frame = fill_frame(length_7, plan.port, plan.source, 7);
      longint  lead_7 = fill_lead(plan.source, length_7);
      longint  early_7 = open - 100 < close - HELD_NS ? open - 100 : close - HELD_NS;
      longint  late_7 = open + plan.cycle - fill_lead(plan.source, plan.length) - HELD_FILL_NS -
          fill_lead(plan.source, plan.longest) - 300;
      longint  low = open - plan.cycle + 200;
      longint  high = open - HELD_FILL_NS;
      longint  fill_end;
      longint  frame_end;

      // last bytes of both frames
      if (last_end + fill_lead(plan.source, plan.length) + 100 > low)
        low = last_end + fill_lead(plan.source, plan.length) + 100;
      if (!after_stamp && early_7 - lead_7 - 100 < high) high = early_7 - lead_7 - 100;
      if (plan.given) fill_end = low > open - plan.closed_first + 300 ? low : open - plan.closed_first + 300;
      else fill_end = draw_between(low, high);
      if (plan.given) frame_end = after_stamp ? open + (gmii ? 743 : 73) : open - 500;
      else if (after_stamp) frame_end = draw_between(open + late, close - HELD_NS < late_7 ? close - HELD_NS : late_7);
      else frame_end = draw_between(fill_end + lead_7 + 50, early_7);
      last_end = frame_end;

      post_aligned(plan.source, fill, count_time(fill_end));
      post_aligned(plan.source, frame, count_time(frame_end));
      opens.push_back(open);
      sent_late.push_back(after_stamp);
      fills.push_back(fill);
      held.push_back(frame);
    end

    wait_count(opens[$] + plan.window + plan.window_7 + 500);
    foreach (opens[k]) fill_check(plan, k + 1, opens[k], sent_late[k], fills[k], held[k]);
  endtask

  // The frame that fills its window and the class 7 frame after it must both
  // start on time, and the stimulus must be the one planned: both frames in
  // well before their windows, the class 7 frame after the other's SFD or
  // before its launch.
  task fill_check(fill_plan_t plan, int round, longint open, bit after_stamp, lq_frame fill, lq_frame frame);
    int      kind = plan.port < GMII_PORTS ? 0 : 1;
    longint  open_7 = open + plan.window;
    realtime open_at = count_time(open);
    realtime open_7_at = count_time(open_7);
    lq_frame seen_fill = find_tx(plan.port, fill);
    lq_frame seen = find_tx(plan.port, frame);
    string   what = $sformatf("class 7 frame of %0d bytes %s, round %0d", frame.data.size(),
                              after_stamp ? "after the stamp" : "before the launch", round);
    longint  error_ps;

    void'(lq_tb_log::check(fill.end_time >= 0 && fill.end_time <= open_at - (HELD_FILL_NS - 50), "tb", $sformatf(
                           "port %0d: class %0d frame of round %0d ended %0.1f ns before its window, not held",
                           plan.port, plan.klass, round, open_at - fill.end_time)));
    void'(lq_tb_log::check(frame.end_time >= 0 && frame.end_time <= open_7_at - (HELD_NS - 50), "tb", $sformatf(
                           "port %0d: %s ended %0.1f ns before its window, not held", plan.port, what,
                           open_7_at - frame.end_time)));
    if (seen_fill == null) begin
      lq_tb_log::error("tb", $sformatf("port %0d: class %0d frame of round %0d did not leave", plan.port, plan.klass,
                                       round));
      return;
    end
    void'(check_sfd_on_time(plan.port, seen_fill.sfd_time, open, $sformatf(
                            "class %0d frame of %0d bytes filling its window, round %0d", plan.klass,
                            fill.data.size(), round)));
    if (after_stamp)
      void'(lq_tb_log::check(frame.end_time > seen_fill.sfd_time, "tb", $sformatf(
                             "port %0d: %s ended %0.1f ns before the other frame's SFD", plan.port, what,
                             seen_fill.sfd_time - frame.end_time)));
    else
      void'(lq_tb_log::check(frame.end_time < open_at, "tb", $sformatf(
                             "port %0d: %s ended %0.1f ns after the other frame's start time", plan.port, what,
                             frame.end_time - open_at)));

    if (seen == null) begin
      lq_tb_log::error("tb", $sformatf("port %0d: %s did not leave", plan.port, what));
      return;
    end
    error_ps = launch_error_ps(plan.port, seen.sfd_time, open_7);
    if (fill_count[kind][after_stamp] == 0 || magnitude(error_ps) > magnitude(fill_worst[kind][after_stamp])) begin
      fill_worst[kind][after_stamp]      = error_ps;
      fill_worst_port[kind][after_stamp] = plan.port;
    end
    fill_count[kind][after_stamp]++;
    void'(check_sfd_on_time(plan.port, seen.sfd_time, open_7, what));
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  // Port 1 (1G, from port 8) and port 8 (10G, from port 9) run the given
  // lists. Every other Ethernet port runs a drawn one, fed from a 1G port
  // or the host, all at once.
  task test_sched_fill();
    int         drawn[$] = '{0, 2, 3, 4, 5, 6, 7, 9};
    int         sources[$];
    fill_plan_t plans[$];
    longint     span = FILL_SPAN_NS;
    void'($value$plusargs("span_ns=%d", span));
    if (!$test$plusargs("simulator_draws")) own_draws();
    power_up_sched();

    plans.push_back(fill_given(1, 8, 0, 464, 160, 4797, 3841, 1709, 2748));
    plans.push_back(fill_given(8, 9, 6, 1388, 111, 3880, 1126, 405, 2785));
    fill_sources(drawn, sources);
    foreach (drawn[i]) plans.push_back(fill_drawn(drawn[i], sources[i]));

    foreach (plans[i]) begin
      plans[i].rounds = span / plans[i].cycle > 2 ? span / plans[i].cycle : 2;
      plans[i].start  = count_now() + 40000 + draw_range(0, 999);
      gate_list(plans[i].port, '{8'h00, 8'(1 << plans[i].klass), 8'h80, 8'h00},
                '{plans[i].closed_first, plans[i].window, plans[i].window_7, plans[i].closed_last}, plans[i].start,
                plans[i].cycle, 0, plans[i].start);
      gate_enable(plans[i].port);
      lq_tb_log::note("tb", $sformatf(
                      "port %0d from %0d: closed %0d ns, class %0d %0d ns for %0d bytes, class 7 %0d ns for up to %0d bytes, closed %0d ns, %0d rounds",
                      plans[i].port, plans[i].source, plans[i].closed_first, plans[i].klass, plans[i].window,
                      plans[i].length - 4, plans[i].window_7, plans[i].longest - 4, plans[i].closed_last,
                      plans[i].rounds));
    end

    fork
      begin
        foreach (plans[i]) begin
          automatic fill_plan_t plan = plans[i];
          fork
            fill_run(plan);
          join_none
        end
        wait fork;
      end
    join
    end_check();

    for (int kind = 0; kind < 2; kind++) begin
      real spread = lq_ref_sched_launch_spread(kind) / 1000.0;
      for (int after_stamp = 0; after_stamp < 2; after_stamp++) begin
        string what = $sformatf("%s class 7 frames %s", kind == 0 ? "1G" : "10G",
                                after_stamp ? "after the stamp" : "before the launch");
        if (!lq_tb_log::check(fill_count[kind][after_stamp] > 0, "tb", $sformatf("%s: none left", what))) continue;
        lq_tb_log::note("tb", $sformatf("%s: %0d, worst launch error %0.3f ns on port %0d (target %0.3f ns)", what,
                                        fill_count[kind][after_stamp], fill_worst[kind][after_stamp] / 1000.0,
                                        fill_worst_port[kind][after_stamp], spread));
      end
    end
    report_launches(0, 1);
    report_launches(1, 1);
  endtask
