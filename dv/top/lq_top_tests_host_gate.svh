// ============================================================================
// lq_top_tests_host_gate.svh : gated windows on the host port
// ============================================================================
// Included in the body of lq_top_latency, after lq_top_tests_fill_ppm.svh.

  // ==========================================================================
  // Plans
  // ==========================================================================
  // Each round installs a list of four entries on port 10: all gates closed,
  // a window of class c that the planned occupancy of its frames fills
  // exactly, a class 7 window from that window's close, and all closed
  // again. Lengths are ingress lengths of tagged frames, and the host port
  // keeps the tag, so a frame on m_axis is its ingress length less the FCS.
  // Frames beyond those the window was sized for must be refused and leave
  // in the next cycle's window of their class.
  localparam int     HOST_ROUNDS = 6;
  localparam int     HOST_MOST = 5;
  localparam longint HOST_CHANGE_AHEAD_NS = 45000;
  localparam longint HOST_POST_GAP_NS = 200;

  // Host launch band of the interface specification, section 12.3: 0 to
  // three core cycles from the start time to the first beat, widened by
  // the 3 ps of the launch crossing rounding
  localparam longint HOST_LAUNCH_PS = 4505;
  localparam longint HOST_SPREAD_PS = 4505 + 3;

  typedef struct {
    int     klass;
    int     length;
    int     frames;
    int     extra;
    int     lengths   [HOST_MOST];
    int     sources   [HOST_MOST];
    int     length_7;
    int     source_7;
    longint closed_first;
    longint window;
    longint window_7;
    longint closed_last;
    longint cycle;
    longint start;
  } host_plan_t;

  // Accepted beats on m_axis, with the number of the frame they belong to
  realtime host_beat_time  [$];
  int      host_beat_frame [$];
  int      host_first_beat [int];

  // Results
  int      host_sent;
  int      host_refused;
  int      host_late_beats;
  int      host_late_frames;
  longint  host_worst_overrun;
  int      host_held_count;
  longint  host_worst_held;
  int      host_count_7;
  longint  host_worst_7;

  task watch_host_beats();
    virtual lq_axis_if vif = host_sink.vif;
    int                frame = host_sink.frame_count;
    bit                first = 1;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1 || vif.tvalid !== 1'b1 || vif.tready !== 1'b1) continue;
      if (first) host_first_beat[frame] = host_beat_time.size();
      host_beat_time.push_back($realtime);
      host_beat_frame.push_back(frame);
      first = vif.tlast === 1'b1;
      if (first) frame++;
    end
  endtask

  // The frame of the same serial on m_axis, tagged on both sides
  function lq_frame host_find(lq_frame sent);
    for (int i = host_sink.frames.size() - 1; i >= 0; i--) begin
      lq_frame seen = host_sink.frames[i];
      if (seen.data.size() >= 22 && seen.data[18] == sent.data[18] && seen.data[19] == sent.data[19] &&
          seen.data[20] == sent.data[20] && seen.data[21] == sent.data[21])
        return seen;
    end
    return null;
  endfunction

  function longint host_occupancy(int length);
    return lq_ref_sched_occupancy(HOST, length - 4);
  endfunction

  function longint host_launch_error(realtime first_beat, longint open);
    return lq_scoreboard::to_ps(first_beat) - lq_ref_sched_ps_of(open, now_ps()) - HOST_LAUNCH_PS;
  endfunction

  function bit host_on_time(lq_frame seen, longint open, string what);
    longint error_ps = host_launch_error(seen.start_time, open);
    lq_tb_log::note("tb", $sformatf("port 10: %s left %0.3f ns after its window opened, %0.3f ns off nominal", what,
                                    seen.start_time - lq_ref_sched_ps_of(open, now_ps()) / 1000.0,
                                    error_ps / 1000.0));
    return lq_tb_log::check(magnitude(error_ps) <= HOST_SPREAD_PS, "tb", $sformatf(
                            "port 10: %s launched %0.3f ns off window open plus the host launch latency", what,
                            error_ps / 1000.0));
  endfunction

  // Every beat of a frame inside its window at m_axis, which is the window
  // in the schedule count delayed by the host launch latency, within its
  // spread. Returns the last beat's time past the close at m_axis in ps.
  function longint host_in_window(lq_frame seen, longint open, longint close, bit gated, string what);
    longint open_ps = lq_ref_sched_ps_of(open, now_ps()) + HOST_LAUNCH_PS;
    longint close_ps = lq_ref_sched_ps_of(close, now_ps()) + HOST_LAUNCH_PS;
    longint first_ps = lq_scoreboard::to_ps(seen.start_time);
    longint last_ps = lq_scoreboard::to_ps(seen.end_time);
    int     beats = 0;
    int     late = 0;
    realtime last_late = 0;
    if (host_first_beat.exists(seen.index))
      for (int i = host_first_beat[seen.index]; i < host_beat_time.size() && host_beat_frame[i] == seen.index; i++)
      begin
        beats++;
        if (lq_scoreboard::to_ps(host_beat_time[i]) > close_ps + HOST_SPREAD_PS) begin
          late++;
          last_late = host_beat_time[i];
        end
      end
    void'(lq_tb_log::check(beats == (seen.data.size() + 7) / 8, "tb", $sformatf(
                           "port 10: %s has %0d beats recorded for %0d bytes", what, beats, seen.data.size())));
    if (gated) begin
      host_late_beats += late;
      if (late > 0) host_late_frames++;
      if (last_ps - close_ps > host_worst_overrun) host_worst_overrun = last_ps - close_ps;
    end
    void'(lq_tb_log::check(first_ps >= open_ps - HOST_SPREAD_PS && last_ps <= close_ps + HOST_SPREAD_PS, "tb",
                           $sformatf(
                           "port 10: %s on m_axis from %0.3f to %0.3f ns of its window, which is %0.3f ns long; %0d of its %0d beats after the close, the last %0.3f ns after it",
                           what, (first_ps - open_ps) / 1000.0, (last_ps - open_ps) / 1000.0,
                           (close_ps - open_ps) / 1000.0, late, beats,
                           late > 0 ? (lq_scoreboard::to_ps(last_late) - close_ps) / 1000.0 : 0.0)));
    return last_ps - close_ps;
  endfunction

  // Lengths of the rounds: a single frame of 1,522 bytes, of 1,000 bytes
  // with one frame too many, a train of a drawn length, a train with one
  // too many, a train of 1,000-byte frames and a single drawn frame with
  // one too many. The class differs from the round before, whose list is
  // still running while the next round's frames come in.
  function host_plan_t host_drawn(int round, int previous, int source_1g, int source_10g);
    host_plan_t plan;
    int         trains[HOST_ROUNDS] = '{1, 1, 0, 0, 0, 1};
    int         extras[HOST_ROUNDS] = '{0, 1, 0, 1, -1, 1};
    int         lengths[HOST_ROUNDS] = '{1522, 1000, 0, 0, 1000, 0};
    int         longest = 64;
    do plan.klass = draw_range(0, 6); while (plan.klass == previous);
    plan.length = lengths[round] > 0 ? lengths[round] : draw_range(64, 1522);
    plan.frames = trains[round] == 1 ? 1 : draw_range(2, 4);
    plan.extra  = extras[round] >= 0 ? extras[round] : draw_range(0, 1);
    plan.window = plan.frames * ceil_ns(host_occupancy(plan.length));

    // A frame that fits no window of its class would block its queue, so
    // the frame too many is never longer than the window holds.
    for (int length = 64; length <= 1522; length++)
      if (ceil_ns(host_occupancy(length)) <= plan.window) longest = length;
    for (int k = 0; k < plan.frames + plan.extra; k++) begin
      plan.lengths[k] = k < plan.frames ? plan.length : draw_range(64, longest);
      plan.sources[k] = (k + round) % 2 == 0 ? source_10g : source_1g;
    end
    plan.length_7    = draw_range(64, 300);
    plan.source_7    = (plan.frames + plan.extra + round) % 2 == 0 ? source_10g : source_1g;
    plan.window_7    = ceil_ns(host_occupancy(plan.length_7)) + draw_range(0, 1000);
    plan.closed_last = draw_range(100, 3000);
    return plan;
  endfunction

  // ==========================================================================
  // One round
  // ==========================================================================
  // The frames of class c come in one after another, alternating between a
  // 10G and a 1G port, each posted once the one before has ended, so that
  // they queue in that order. After the first round they come in while the
  // list before still runs, which never opens their class. The class 7
  // frame follows from the list's start. The closed entry is stretched so
  // that every frame has ended at least HELD_FILL_NS before its window and
  // the class 7 frame HELD_NS before its own, so all of them are held.
  task host_feed(lq_frame frames[$], int sources[$], lq_frame frame_7, int source_7, longint start);
    foreach (frames[k]) begin
      send(sources[k], frames[k]);
      wait (frames[k].end_time >= 0);
      #(HOST_POST_GAP_NS * 1ns);
    end
    wait_count(start + 300);
    send(source_7, frame_7);
  endtask

  task host_round(int round, ref host_plan_t plan);
    lq_frame frames[$];
    int      sources[$];
    lq_frame frame_7;
    longint  from = count_now();
    longint  ends;
    longint  end_7;
    longint  finish;
    int      total = plan.frames + plan.extra;

    plan.start = count_now() + HOST_CHANGE_AHEAD_NS + draw_range(0, 999);
    if (round == 0) from = plan.start + 300;
    ends = from;
    for (int k = 0; k < total; k++) begin
      frames.push_back(fill_frame(plan.lengths[k], HOST, plan.sources[k], plan.klass));
      sources.push_back(plan.sources[k]);
      ends += ingress_ns(plan.sources[k], plan.lengths[k]) + HOST_POST_GAP_NS;
    end
    frame_7 = fill_frame(plan.length_7, HOST, plan.source_7, 7);
    end_7   = (ends > plan.start + 300 ? ends : plan.start + 300) + ingress_ns(plan.source_7, plan.length_7);
    plan.closed_first = draw_range(2000, 5000);
    if (ends + HELD_FILL_NS + 300 - plan.start > plan.closed_first)
      plan.closed_first = ends + HELD_FILL_NS + 300 - plan.start;
    if (end_7 + HELD_NS + 300 - plan.start - plan.window > plan.closed_first)
      plan.closed_first = end_7 + HELD_NS + 300 - plan.start - plan.window;
    plan.cycle = plan.closed_first + plan.window + plan.window_7 + plan.closed_last;

    // after the first round the frames come in while the list is written
    if (round > 0) begin
      fork
        host_feed(frames, sources, frame_7, plan.source_7, plan.start);
      join_none
      #0;
    end
    gate_list(HOST, '{8'h00, 8'(1 << plan.klass), 8'h80, 8'h00}, '{plan.closed_first, plan.window, plan.window_7,
              plan.closed_last}, plan.start, plan.cycle, 0, plan.start);
    if (round == 0) gate_enable(HOST);
    void'(lq_tb_log::check(count_now() + TRAIN_CHANGE_LEAD_NS + 500 <= plan.start, "tb", $sformatf(
                           "round %0d: list requested %0d ns before its start", round, plan.start - count_now())));
    if (round == 0) begin
      wait_count(from);
      fork
        host_feed(frames, sources, frame_7, plan.source_7, plan.start);
      join_none
      #0;
    end
    lq_tb_log::note("tb", $sformatf(
                    "round %0d: closed %0d ns, class %0d %0d ns for %0d frames of %0d bytes (%0d ns each), %0d more, class 7 %0d ns for %0d bytes, closed %0d ns",
                    round, plan.closed_first, plan.klass, plan.window, plan.frames, plan.length,
                    ceil_ns(host_occupancy(plan.length)), plan.extra, plan.window_7, plan.length_7,
                    plan.closed_last));

    // until every frame has left, or long after the windows it needs
    finish = plan.start + (plan.extra > 0 ? 2 : 1) * plan.cycle + 20000;
    for (int k = 0; k < total; k++) finish += 2 * (plan.lengths[k] / 32 + 1) * 42 * 3;
    wait_count(plan.start + plan.closed_first + plan.window + plan.window_7);
    while (count_now() < finish && !host_all_seen(frames, frame_7)) wait_count(count_now() + 2000);
    wait_count(count_now() + 1000);
    host_check(round, plan, frames, frame_7);
  endtask

  function bit host_all_seen(lq_frame frames[$], lq_frame frame_7);
    if (host_find(frame_7) == null) return 0;
    foreach (frames[k]) if (host_find(frames[k]) == null) return 0;
    return 1;
  endfunction

  // A frame must leave in the window when its planned end, with every frame
  // before it back to back from the open, lies at or before the close, and
  // must be refused otherwise. The host port has no stamps, so its plan is
  // exactly the sum of the occupancies. A refused frame leaves in the next
  // cycle's window of its class, the first of them held for its open.
  task host_check(int round, host_plan_t plan, lq_frame frames[$], lq_frame frame_7);
    longint  open = plan.start + plan.closed_first;
    longint  close = open + plan.window;
    longint  later = open + plan.cycle;
    longint  later_ps = lq_ref_sched_ps_of(later, now_ps()) + HOST_LAUNCH_PS - HOST_SPREAD_PS;
    longint  planned_ps = open * 1000;
    int      last_index = -1;
    int      sent = 0;
    int      refused = 0;
    lq_frame seen_7;
    string   what_7;
    longint  error_ps;

    foreach (frames[k]) begin
      lq_frame seen = host_find(frames[k]);
      longint  planned_start = planned_ps / 1000;
      bit      must_fit;
      string   what = $sformatf("class %0d frame %0d of %0d (%0d bytes, from port %0d)", plan.klass, k + 1,
                                frames.size(), plan.lengths[k], plan.sources[k]);
      planned_ps += host_occupancy(plan.lengths[k]);
      must_fit = planned_ps <= close * 1000;

      // stimulus as planned: in well before the window
      void'(lq_tb_log::check(frames[k].end_time >= 0 &&
                             frames[k].end_time <= count_time(open - HELD_FILL_NS + 50), "tb", $sformatf(
                             "port 10: %s entered %0.1f ns before its window, not held", what,
                             count_time(open) - frames[k].end_time)));
      if (seen == null) begin
        lq_tb_log::error("tb", $sformatf("port 10: %s did not leave", what));
        continue;
      end
      void'(lq_tb_log::check(seen.index > last_index, "tb", $sformatf("port 10: %s left out of order", what)));
      last_index = seen.index;

      if (lq_scoreboard::to_ps(seen.start_time) < later_ps) begin
        longint overrun = host_in_window(seen, open, close, 1, what);
        void'(lq_tb_log::check(must_fit, "tb", $sformatf(
                               "port 10: %s left in its window, where its planned end lies %0.3f ns after the close",
                               what, planned_ps / 1000.0 - close)));
        if (k == 0) begin
          void'(host_on_time(seen, open, $sformatf("%s, held", what)));
          host_held(host_launch_error(seen.start_time, open));
        end
        lq_tb_log::note("tb", $sformatf("port 10: %s planned from %0d to %0.3f ns of the window, last beat %0.3f ns %s the close",
                                        what, planned_start - open, planned_ps / 1000.0 - open,
                                        magnitude(overrun) / 1000.0, overrun > 0 ? "after" : "before"));
        sent++;
      end else begin
        void'(lq_tb_log::check(!must_fit, "tb", $sformatf(
                               "port 10: %s was refused from its window, where its planned end lies %0.3f ns before the close",
                               what, close - planned_ps / 1000.0)));
        void'(host_in_window(seen, later, later + plan.window, 1, $sformatf("%s, refused", what)));
        if (refused == 0) begin
          void'(host_on_time(seen, later, $sformatf("%s, refused and held for the next window", what)));
          host_held(host_launch_error(seen.start_time, later));
        end
        refused++;
      end
    end
    host_sent += sent;
    host_refused += refused;
    lq_tb_log::note("tb", $sformatf("round %0d: %0d frames planned for the window, %0d left in it and %0d later",
                                    round, plan.frames, sent, refused));

    // class 7 frame
    what_7 = $sformatf("class 7 frame of %0d bytes from port %0d after the window", plan.length_7, plan.source_7);
    void'(lq_tb_log::check(frame_7.end_time >= 0 && frame_7.end_time <= count_time(close - HELD_NS + 50), "tb",
                           $sformatf("port 10: %s entered %0.1f ns before its window, not held", what_7,
                                     count_time(close) - frame_7.end_time)));
    seen_7 = host_find(frame_7);
    if (seen_7 == null) begin
      lq_tb_log::error("tb", $sformatf("port 10: %s did not leave", what_7));
      return;
    end
    void'(host_in_window(seen_7, close, close + plan.window_7, 0, what_7));
    error_ps = host_launch_error(seen_7.start_time, close);
    if (host_count_7 == 0 || magnitude(error_ps) > magnitude(host_worst_7)) host_worst_7 = error_ps;
    host_count_7++;
    void'(host_on_time(seen_7, close, what_7));
  endtask

  function void host_held(longint error_ps);
    if (host_held_count == 0 || magnitude(error_ps) > magnitude(host_worst_held)) host_worst_held = error_ps;
    host_held_count++;
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  // m_axis is ready on every cycle. The sources are one 1G and one 10G port.
  task test_sched_host_gate();
    int         source_1g;
    int         source_10g;
    int         previous = -1;
    host_plan_t plan;
    if (!$test$plusargs("simulator_draws")) own_draws();
    host_sink.ready_percent = 100;
    power_up_sched();
    vlan_set(PCP_VID, 11'h7FF, 11'h000);
    mac_static(station(HOST), PCP_VID, HOST);
    source_1g  = draw_range(0, GMII_PORTS - 1);
    source_10g = GMII_PORTS + draw_range(0, XGMII_PORTS - 1);
    host_worst_overrun = -(longint'(1) << 40);
    fork
      watch_host_beats();
    join_none

    for (int round = 0; round < HOST_ROUNDS; round++) begin
      plan = host_drawn(round, previous, source_1g, source_10g);
      host_round(round, plan);
      previous = plan.klass;
    end
    end_check();

    lq_tb_log::note("tb", $sformatf(
                    "class c frames: %0d in their window, %0d refused and sent later; %0d frames with %0d beats after the close at m_axis; last beat at most %0.3f ns %s the close",
                    host_sent, host_refused, host_late_frames, host_late_beats,
                    magnitude(host_worst_overrun) / 1000.0, host_worst_overrun > 0 ? "after" : "before"));
    lq_tb_log::note("tb", $sformatf(
                    "host launches against %0.1f ns: worst class 7 error %0.3f ns over %0d, worst first held class c error %0.3f ns over %0d (target %0.3f ns)",
                    HOST_LAUNCH_PS / 1000.0, host_worst_7 / 1000.0, host_count_7, host_worst_held / 1000.0,
                    host_held_count, HOST_SPREAD_PS / 1000.0));
    void'(lq_tb_log::check(host_count_7 == HOST_ROUNDS && host_refused > 0 && host_sent > 0, "tb", $sformatf(
                           "%0d class 7 frames, %0d class c frames in their window and %0d refused", host_count_7,
                           host_sent, host_refused)));
  endtask
