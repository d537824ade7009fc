// ============================================================================
// lq_top_tests_shaper.svh : credit shaper tests at the pins
// ============================================================================

import "DPI-C" function void lq_ref_shaper_watch(
  input int port,
  input int on
);
import "DPI-C" function int lq_ref_shaper_tally(
  input int port,
  input int klass,
  input int which
);

// Frames of one shaped class sent back to back, with the shaper's settings.
class lq_shaper_burst;
  int      port;
  int      klass;
  longint  average;
  longint  peak;
  int      burst;
  longint  arrival;
  bit      fresh;
  lq_frame frames[$];
endclass

class lq_top_shaper extends lq_top_sched;
  localparam longint UNITS_PER_NS = 65536;
  localparam longint INTERVAL_1_MBPS = 64'd524_288_000;
  localparam int TALLY_SHAPED = 0;
  localparam int TALLY_EARLIEST = 1;
  localparam int TALLY_LATEST = 2;
  localparam int TALLY_UNSHAPED = 3;
  localparam int TALLY_WAITED = 4;
  localparam int TALLY_FREE = 5;

  bit [1:0]       shaper_response;
  lq_shaper_burst shaper_bursts  [$];
  lq_frame        shaper_others  [$];
  int             shaper_sent    [PORTS][8];
  bit             shaper_on      [PORTS][8];
  longint         shaper_average [PORTS][8];
  longint         shaper_peak    [PORTS][8];
  int             shaper_size    [PORTS][8];

  function new(virtual lq_top_ctl_if ctl, lq_axil_master bus, lq_axis_source host_source, lq_axis_sink host_sink,
               int has_psfp, int has_cbs);
    super.new(ctl, bus, host_source, host_sink, has_psfp, has_cbs);
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  function longint rate_interval(int mbps);
    return mbps == 0 ? 0 : INTERVAL_1_MBPS / mbps;
  endfunction

  function string shaper_reg(int port, int klass, string field);
    return $sformatf("LQ_UNIT_TSEL + LQ_TSEL_PORT(%0d) + LQ_TSEL_SHAPER(%0d) + LQ_TSEL_SH_%s", port, klass, field);
  endfunction

  function string shaper_ctrl(int port);
    return $sformatf("LQ_UNIT_TSEL + LQ_TSEL_PORT(%0d) + LQ_TSEL_CTRL", port);
  endfunction

  // Writes and reads back one class's intervals and burst. The reduced
  // build answers every access with SLVERR.
  task shaper_program(int port, int klass, int average_mbps, int peak_mbps, int burst);
    bit [31:0] data;
    longint    values[3] = '{rate_interval(average_mbps), rate_interval(peak_mbps), burst};
    string     fields[3] = '{"TA", "TP", "M"};
    foreach (fields[i]) begin
      reg_write(shaper_reg(port, klass, fields[i]), 32'(values[i]), shaper_response);
      reg_read(shaper_reg(port, klass, fields[i]), data, shaper_response);
      if (shaper_response == AXI_OKAY)
        void'(lq_tb_log::check(data == 32'(values[i]), "tb", $sformatf(
                               "port %0d class %0d %s reads 0x%08x, written 0x%08x", port, klass, fields[i], data,
                               32'(values[i]))));
    end
    shaper_average[port][klass] = values[0];
    shaper_peak[port][klass]    = values[1];
    shaper_size[port][klass]    = burst;
  endtask

  task shaper_enable(int port, bit [7:0] mask);
    bit [31:0] data;
    reg_write(shaper_ctrl(port), mask, shaper_response);
    reg_read(shaper_ctrl(port), data, shaper_response);
    if (shaper_response == AXI_OKAY)
      void'(lq_tb_log::check(data == 32'(mask), "tb", $sformatf("port %0d shaper enable reads 0x%08x", port, data)));
    for (int klass = 0; klass < 8; klass++) shaper_on[port][klass] = mask[klass] && has_cbs;
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================
  // Charged length of a class frame: the tag is removed at egress.
  function int charged_length(lq_frame frame);
    int egress = frame.data.size() - 4;
    return (egress < 60 ? 60 : egress) + 24;
  endfunction

  task shaper_burst(int source, int port, int klass, int lengths[$], output lq_shaper_burst burst);
    burst         = new();
    burst.port    = port;
    burst.klass   = klass;
    burst.average = shaper_average[port][klass];
    burst.peak    = shaper_peak[port][klass];
    burst.burst   = shaper_size[port][klass];
    burst.arrival = source < GMII_PORTS ? 8 * UNITS_PER_NS : 4 * UNITS_PER_NS / 5;
    burst.fresh   = shaper_sent[port][klass] == 0;
    foreach (lengths[i]) begin
      lq_frame frame = class_frame(lengths[i], port, source, klass);
      send(source, frame);
      burst.frames.push_back(frame);
      shaper_sent[port][klass]++;
    end
    shaper_bursts.push_back(burst);
  endtask

  // Unshaped frames spread over a span, one every period.
  task shaper_background(int source, int port, int klass, int count, realtime period);
    for (int i = 0; i < count; i++) begin
      lq_frame frame = class_frame($urandom_range(64, 600), port, source, klass);
      send(source, frame);
      shaper_others.push_back(frame);
      shaper_sent[port][klass]++;
      #(period);
    end
  endtask

  // ==========================================================================
  // Results
  // ==========================================================================
  function realtime wire_end(lq_frame frame);
    return frame.sfd_time + (frame.data.size() + 4) * byte_time(frame.port);
  endfunction

  // 1 when the frame followed another one on its port's wire at the minimum
  // gap, so it may have waited for the wire.
  function bit wire_waited(int port, lq_frame seen);
    lq_frame on_wire[$] = port < GMII_PORTS ? gmii_tx[port].frames : xgmii_tx[port-GMII_PORTS].frames;
    foreach (on_wire[i])
      if (on_wire[i] == seen)
        return i > 0 && seen.sfd_time - wire_end(on_wire[i-1]) <= 20 * byte_time(port) + 100.0 + port_clock(port);
    return 1;
  endfunction

  // The frames of a burst wait for the average bucket once the bytes before
  // them, charged at Ta less the faster of Tp and their arrival, exceed the
  // bucket size. An ingress frame takes four bytes more than its charge and
  // an uplink egress waits for a frame's last chunk, so four bytes a frame
  // and 2 us are added as margins.
  function bit average_bound(lq_shaper_burst burst, int count, longint preceding);
    longint faster = burst.peak > burst.arrival ? burst.peak : burst.arrival;
    longint bucket = longint'(burst.burst > 65535 ? 65535 : burst.burst) * (burst.average > burst.peak ?
                                                                           burst.average - burst.peak : 0);
    longint margin = 2000 * UNITS_PER_NS + count * 4 * burst.arrival;
    return burst.average > faster && preceding * (burst.average - faster) > bucket + margin;
  endfunction

  // A burst that starts from empty levels and stays queued leaves its last
  // frame at the largest of t_j + sum(L) x Ta - B, where t_j is the
  // departure of frame j and the sum runs from frame j to the frame before
  // the last. Frame 0 gives the spacing sum(L) x Ta - B after the first. A
  // later frame j gives more when the average level emptied before its
  // charge, because the drain stops at zero and the idle time is lost
  // (interface specification, section 13.3). The departure of each frame
  // lies 6 to 85 ns after its due time and 120 to 265 ns (1G) or 84 to
  // 124 ns (10G) before its SFD. That holds at the lower end only for a
  // frame that found the wire free and was completely written, which it is
  // once it has sat 600 ns in the queue. Any other frame is known only to
  // leave after its last byte came in, the switch being store-and-forward.
  task shaper_rate(lq_shaper_burst burst);
    lq_frame first = find_tx(burst.port, burst.frames[0]);
    int      last_index = burst.frames.size() - 1;
    lq_frame last;
    longint  charged = 0;
    longint  before_last = 0;
    longint  remaining;
    real     allowance;
    real     expected;
    real     lowest;
    real     highest;
    int      restart = 0;
    real     elapsed;
    real     spread = burst.port < GMII_PORTS ? 145.0 : 40.0;
    real     latest = burst.port < GMII_PORTS ? 265.0 : 124.0;
    bit      listed = $test$plusargs("shaper_frames");
    string   what = $sformatf("port %0d class %0d burst of %0d", burst.port, burst.klass, burst.frames.size());

    // the last frame that did not wait for the wire
    while (last_index > 0) begin
      last = find_tx(burst.port, burst.frames[last_index]);
      if (last != null && !wire_waited(burst.port, last)) break;
      last_index--;
    end
    for (int i = 0; i < last_index; i++) begin
      charged += charged_length(burst.frames[i]);
      if (i < last_index - 1) before_last += charged_length(burst.frames[i]);
    end
    if (!burst.fresh || first == null || wire_waited(burst.port, first)) begin
      lq_tb_log::note("tb", $sformatf("%s: no rate measured, the levels may not start empty", what));
      return;
    end
    if (last_index == 0 || !average_bound(burst, last_index - 1, before_last)) begin
      lq_tb_log::note("tb", $sformatf("%s: no rate measured (%0d bytes before the last unblocked frame)", what,
                                      before_last));
      return;
    end

    allowance = real'(burst.burst > 65535 ? 65535 : burst.burst) * (burst.average > burst.peak ? burst.average -
                                                                     burst.peak : 0) / UNITS_PER_NS;
    expected = real'(charged) * burst.average / UNITS_PER_NS - allowance;
    elapsed  = last.sfd_time - first.sfd_time;
    lq_tb_log::note("tb", $sformatf(
                    "%s: %0d bytes in %0.1f ns, %0.1f Mbit/s after the burst allowance, Ta %0.1f Mbit/s, expected %0.1f ns",
                    what, charged, elapsed, 8.0 * charged / (elapsed + allowance) * 1000.0, 8000.0 * UNITS_PER_NS /
                    burst.average, expected));

    // due time of the last frame from each earlier departure, after the first
    lowest    = 0.0;
    highest   = expected;
    remaining = charged;
    for (int i = 0; i < last_index; i++) begin
      lq_frame seen = find_tx(burst.port, burst.frames[i]);
      real     due;
      real     slack;
      bit      waited;
      string   after = "";
      if (seen == null) begin
        remaining -= charged_length(burst.frames[i]);
        continue;
      end
      due    = seen.sfd_time - first.sfd_time + real'(remaining) * burst.average / UNITS_PER_NS - allowance;
      waited = wire_waited(burst.port, seen);
      slack  = seen.sfd_time - burst.frames[i].end_time - latest;
      if (waited) after = " after the wire";
      if (listed)
        lq_tb_log::note("tb", $sformatf(
                        "%s: frame %0d of %0d bytes charged, in at %0.1f ns, SFD at %0.1f ns%s, last due %0.1f ns on",
                        what, i, charged_length(burst.frames[i]), burst.frames[i].end_time, seen.sfd_time, after,
                        due));
      remaining -= charged_length(burst.frames[i]);
      if (due > highest) begin
        highest = due;
        restart = i;
      end
      if (waited || slack <= 600.0) due -= slack > 0.0 ? slack : 0.0;
      if (due > lowest) lowest = due;
    end
    if (highest > expected)
      lq_tb_log::note("tb", $sformatf("%s: the average level may have emptied before frame %0d, due %0.1f to %0.1f ns",
                                      what, restart, lowest, highest));
    void'(lq_tb_log::check(elapsed >= lowest - spread - 15.0 - 2e-4 * lowest && elapsed <= highest + spread +
                           85.0 + 2e-4 * highest, "tb", $sformatf(
                           "%s: last frame %0.1f ns after the first, expected %0.1f to %0.1f ns", what, elapsed,
                           lowest, highest)));
  endtask

  // Once a frame of a queued burst waits for the average bucket, it and
  // every later one do, so two of them leave
  // sum(L) x Ta apart, the sum running from the earlier up to the frame
  // before the later. The longest run of frames that did not wait for the
  // wire is measured.
  task shaper_rate_steady(lq_shaper_burst burst);
    int      best_first = -1;
    int      best_last = -1;
    int      first = -1;
    longint  preceding = 0;
    longint  charged = 0;
    real     expected;
    real     elapsed;
    real     spread = burst.port < GMII_PORTS ? 145.0 : 40.0;
    lq_frame seen_first;
    lq_frame seen_last;
    string   what = $sformatf("port %0d class %0d burst of %0d", burst.port, burst.klass, burst.frames.size());

    foreach (burst.frames[i]) begin
      lq_frame seen = find_tx(burst.port, burst.frames[i]);
      bit      usable = i >= 1 && average_bound(burst, i - 1, preceding) && seen != null &&
          !wire_waited(burst.port, seen);
      if (i >= 1) preceding += charged_length(burst.frames[i-1]);
      if (!usable) begin
        first = -1;
        continue;
      end
      if (first < 0) first = i;
      if (i - first > best_last - best_first) begin
        best_first = first;
        best_last  = i;
      end
    end
    if (best_last - best_first < 3) begin
      lq_tb_log::note("tb", $sformatf("%s: no steady rate measured, longest run %0d frames", what,
                                      best_last - best_first + 1));
      return;
    end

    for (int i = best_first; i < best_last; i++) charged += charged_length(burst.frames[i]);
    seen_first = find_tx(burst.port, burst.frames[best_first]);
    seen_last  = find_tx(burst.port, burst.frames[best_last]);
    expected   = real'(charged) * burst.average / UNITS_PER_NS;
    elapsed    = seen_last.sfd_time - seen_first.sfd_time;
    lq_tb_log::note("tb", $sformatf(
                    "%s: frames %0d to %0d, %0d bytes in %0.1f ns, %0.1f Mbit/s, Ta %0.1f Mbit/s", what, best_first,
                    best_last, charged, elapsed, 8000.0 * charged / elapsed, 8000.0 * UNITS_PER_NS / burst.average));
    void'(lq_tb_log::check(elapsed >= expected - spread - 80.0 - 2e-4 * expected && elapsed <= expected + spread +
                           80.0 + 2e-4 * expected, "tb", $sformatf(
                           "%s: frame %0d left %0.1f ns after frame %0d, expected %0.1f ns", what, best_last, elapsed,
                           best_first, expected)));
  endtask

  // Every frame of a shaped queue was checked by the model against its due
  // time, and every frame of the watched unshaped queues against its arrival.
  task shaper_tallies(int ports[$]);
    foreach (ports[i]) begin
      int port = ports[i];
      for (int klass = 0; klass < 8; klass++) begin
        int shaped = lq_ref_shaper_tally(port, klass, TALLY_SHAPED);
        int unshaped = lq_ref_shaper_tally(port, klass, TALLY_UNSHAPED);
        if (shaper_sent[port][klass] == 0) continue;
        lq_tb_log::note("tb", $sformatf(
                        "port %0d class %0d: %0d frames sent, %0d shaped (%0d earliest, %0d latest checked), %0d unshaped, %0d after a wait",
                        port, klass, shaper_sent[port][klass], shaped, lq_ref_shaper_tally(
                        port, klass, TALLY_EARLIEST), lq_ref_shaper_tally(port, klass, TALLY_LATEST), unshaped,
                        lq_ref_shaper_tally(port, klass, TALLY_WAITED)));
        if (shaper_on[port][klass] && has_cbs)
          void'(lq_tb_log::check(shaped + lq_ref_shaper_tally(port, klass, TALLY_FREE) + unshaped == shaper_sent[port][klass] &&
                                 lq_ref_shaper_tally(port, klass, TALLY_EARLIEST) >= shaped / 2, "tb", $sformatf(
                                 "port %0d class %0d: %0d of %0d frames checked against the shaper", port, klass,
                                 shaped, shaper_sent[port][klass])));
        else
          void'(lq_tb_log::check(unshaped == shaper_sent[port][klass], "tb", $sformatf(
                                 "port %0d class %0d: %0d of %0d frames checked as unshaped", port, klass, unshaped,
                                 shaper_sent[port][klass])));
      end
    end
  endtask

  // Waits for every expected frame and ends the test at once when some
  // never leave, rather than in the longer waits of the end check.
  task shaper_drain();
    int stuck = 0;
    wait_rx_idle();
    board.drain(150us);
    for (int port = 0; port < PORTS; port++)
      if (board.pending(port) != 0) begin
        stuck++;
        lq_tb_log::error("tb", $sformatf("port %0d: %0d frames not sent 150 us after the last arrival", port,
                                         board.pending(port)));
      end
    if (stuck == 0) return;

    // frames still owed per class, with the last frame each class sent
    for (int port = 0; port < PORTS; port++)
      for (int klass = 0; klass < 8; klass++) begin
        int      missing = 0;
        realtime last_sfd = -1;
        lq_frame sent[$];
        foreach (shaper_bursts[i])
          if (shaper_bursts[i].port == port && shaper_bursts[i].klass == klass) sent = {sent, shaper_bursts[i].frames};
        foreach (shaper_others[i])
          if (shaper_others[i].data[14] >> 5 == klass && shaper_others[i].data[5] == port)
            sent.push_back(shaper_others[i]);
        foreach (sent[i]) begin
          lq_frame seen = find_tx(port, sent[i]);
          if (seen == null) missing++;
          else if (seen.sfd_time > last_sfd) last_sfd = seen.sfd_time;
        end
        if (missing != 0)
          lq_tb_log::note("tb", $sformatf("port %0d class %0d: %0d of %0d frames not sent, the last sent at %0.1f ns",
                                          port, klass, missing, sent.size(), last_sfd));
      end
    lq_tb_log::finish();
  endtask


  task shaper_setup();
    shaper_response = has_cbs ? AXI_OKAY : AXI_SLVERR;
    sched_setup(64'd1_000_000_000 + 64'($urandom_range(0, 999_999)));
  endtask

  // ==========================================================================
  // Several shapers on a 1G and a 10G port
  // ==========================================================================
  // Port 2 (1G) shapes class 5 from port 0 and class 3 from port 1, port 9
  // (10G) class 4 from port 8 and class 6 from port 4, the last with no peak
  // bucket. Classes 1 and 2 of the two ports and port 7 carry unshaped
  // frames. The reduced build runs the same stimulus, and then no frame may
  // be held back.
  task test_shaper_mix();
    int short_run[$] = '{64, 65, 64, 65, 128, 64, 65, 200, 64, 65, 100, 64};
    int long_run[$] = '{1518, 64, 65, 1518, 64, 65, 1518};
    int uplink_run[$];
    int peakless_run[$];
    lq_shaper_burst burst;
    shaper_setup();
    for (int i = 0; i < 40; i++) uplink_run.push_back(i == 10 || i == 30 ? 1518 : 64 + i % 2);
    for (int i = 0; i < 15; i++) peakless_run.push_back(i % 3 == 0 ? 65 : $urandom_range(64, 300));

    shaper_program(2, 5, 200, 640, 400);
    shaper_program(2, 3, 400, 640, 3200);
    shaper_program(9, 4, 1000, 1600, 3000);
    shaper_program(9, 6, 500, 0, 600);
    shaper_enable(2, 8'h28);
    shaper_enable(9, 8'h50);
    lq_ref_shaper_watch(2, 1);
    lq_ref_shaper_watch(7, 1);
    lq_ref_shaper_watch(9, 1);

    fork
      begin
        shaper_burst(0, 2, 5, short_run, burst);
        #(40us);
        shaper_burst(0, 2, 5, short_run, burst);
      end
      begin
        #(5us);
        shaper_burst(1, 2, 3, long_run, burst);
        #(60us);
        shaper_burst(1, 2, 3, '{65, 64, 1518}, burst);
      end
      begin
        shaper_burst(8, 9, 4, uplink_run, burst);
        #(45us);
        shaper_burst(8, 9, 4, uplink_run, burst);
      end
      begin
        #(10us);
        shaper_burst(4, 9, 6, peakless_run, burst);
        #(45us);
        shaper_burst(4, 9, 6, peakless_run, burst);
      end
      shaper_background(3, 2, 1, 10, 8us);
      shaper_background(5, 9, 2, 10, 8us);
      shaper_background(6, 7, 0, 16, 5us);
    join

    shaper_drain();
    end_check();
    if (has_cbs)
      foreach (shaper_bursts[i]) begin
        shaper_rate(shaper_bursts[i]);
        shaper_rate_steady(shaper_bursts[i]);
      end
    shaper_tallies('{2, 7, 9});
  endtask

  // ==========================================================================
  // Gates across shaped traffic
  // ==========================================================================
  // Port 1 runs a 20 us cycle in which class 3 is open for 14 us and closed
  // for 6 us. Class 3 is shaped and kept queued across several closings, so
  // its levels drain while the gate is closed and each opening starts with a
  // burst at the peak rate. Class 0 carries unshaped frames throughout.
  // +shaper_off runs the same traffic with the shaper disabled.
  task test_shaper_gate();
    longint         cycle = 20000;
    longint         start;
    int             lengths[$];
    lq_shaper_burst burst;
    shaper_setup();
    shaper_program(1, 3, 400, 640, 1500);
    shaper_enable(1, $test$plusargs("shaper_off") ? 8'h00 : 8'h08);
    lq_ref_shaper_watch(1, 1);
    start = change_ahead(cycle);
    gate_list(1, '{8'hFF, 8'hF7}, '{14000, 6000}, start, cycle, 0, start);
    gate_enable(1);
    wait_sched(start + 1000);
    check_switched(1, cycle, "the first change");

    for (int i = 0; i < 24; i++) lengths.push_back(i == 12 ? 1518 : (i % 2 ? 65 : 64) + 40 * (i % 3));
    fork
      shaper_burst(0, 1, 3, lengths, burst);
      shaper_background(2, 1, 0, 10, 8us);
    join
    shaper_drain();
    end_check();
    shaper_tallies('{1});
  endtask

  // ==========================================================================
  // Register writes and enable changes under traffic
  // ==========================================================================
  // Class 5 of port 2 is kept queued while its intervals and burst are
  // raised and then lowered. Class 3 of port 2 and class 4 of port 9 are
  // switched off with frames queued, which then leave unshaped, and on again
  // before a second burst, which finds the levels kept.
  task test_shaper_writes();
    int             short_frames[$];
    int             mixed[$];
    int             uplink[$];
    lq_shaper_burst burst;
    shaper_setup();
    for (int i = 0; i < 28; i++) short_frames.push_back(64 + (i % 3) * 32);
    for (int i = 0; i < 12; i++) mixed.push_back(i == 6 ? 1518 : $urandom_range(64, 300));
    for (int i = 0; i < 50; i++) uplink.push_back(i % 20 == 10 ? 1518 : 64 + i % 2);
    shaper_program(2, 5, 200, 640, 400);
    shaper_program(2, 3, 300, 640, 2000);
    shaper_program(9, 4, 800, 1600, 1500);
    shaper_enable(2, 8'h28);
    shaper_enable(9, 8'h10);
    lq_ref_shaper_watch(2, 1);
    lq_ref_shaper_watch(9, 1);

    shaper_burst(0, 2, 5, short_frames, burst);
    shaper_burst(1, 2, 3, mixed, burst);
    shaper_burst(8, 9, 4, uplink, burst);
    #(15us);
    shaper_program(2, 5, 400, 800, 800);
    shaper_program(9, 4, 2000, 1600, 4000);
    #(15us);
    shaper_enable(2, 8'h20);
    shaper_enable(9, 8'h00);
    #(10us);
    shaper_enable(2, 8'h28);
    shaper_enable(9, 8'h10);
    shaper_burst(1, 2, 3, '{64, 65, 300, 1518, 64}, burst);
    shaper_burst(8, 9, 4, uplink[0:19], burst);
    #(10us);
    shaper_program(2, 5, 150, 400, 100);
    shaper_program(9, 4, 500, 1000, 200);

    shaper_drain();
    end_check();
    shaper_tallies('{2, 9});
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================
  task run_shaper_test(string name, output bit found);
    found = 1;
    case (name)
      "shaper_mix":    test_shaper_mix();
      "shaper_gate":   test_shaper_gate();
      "shaper_writes": test_shaper_writes();
      default:         found = 0;
    endcase
  endtask
endclass
