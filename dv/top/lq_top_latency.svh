// ============================================================================
// lq_top_latency.svh : latency of every port pair kind
// ============================================================================

import "DPI-C" function int lq_ref_tx_cut(
  input int port,
  input byte unsigned bytes[],
  input int nbytes
);
import "DPI-C" function longint lq_ref_sched_ps_of(
  input longint count_ns,
  input longint near_ps
);

// Bytes of a frame cut at the transmit pins, up to its first error.
class lq_cut_record;
  byte unsigned data[$];
  int           errors;
  int           after_error;
  realtime      end_time;
endclass

class lq_top_latency extends lq_top_tests;
  localparam int KIND_1G = 0;
  localparam int KIND_10G = 1;
  localparam int KIND_HOST = 2;

  function new(virtual lq_top_ctl_if ctl, lq_axil_master bus, lq_axis_source host_source, lq_axis_sink host_sink,
               int has_psfp, int has_cbs);
    super.new(ctl, bus, host_source, host_sink, has_psfp, has_cbs);
  endfunction

  function string kind_name(int kind);
    case (kind)
      KIND_1G:  return "1G";
      KIND_10G: return "10G";
      default:  return "host";
    endcase
  endfunction

  function int port_of(int kind, int except);
    int port;
    do begin
      case (kind)
        KIND_1G:  port = $urandom_range(GMII_PORTS - 1);
        KIND_10G: port = GMII_PORTS + $urandom_range(XGMII_PORTS - 1);
        default:  port = HOST;
      endcase
    end while (port == except);
    return port;
  endfunction

  function int egress_count(int port);
    if (port < GMII_PORTS) return gmii_tx[port].frame_count;
    if (port < ETH_PORTS) return xgmii_tx[port-GMII_PORTS].frame_count;
    return host_sink.frame_count;
  endfunction

  // SFD instant at the pins, or the first accepted beat on m_axis
  function realtime egress_time(int port);
    if (port < GMII_PORTS) return gmii_tx[port].frames[$].sfd_time;
    if (port < ETH_PORTS) return xgmii_tx[port-GMII_PORTS].frames[$].sfd_time;
    return host_sink.frames[$].start_time;
  endfunction

  // ==========================================================================
  // Every pair kind, one frame at a time
  // ==========================================================================
  // Last ingress byte at the pins (last accepted beat on s_axis) to egress
  // SFD at the pins (first beat on m_axis), gate open, queues empty. Each
  // frame waits a random number of core cycles first, so the last byte
  // falls on every calendar phase over the run.
  task test_latency_pairs(int sizes[$], int repeats);
    int  pairs[8][2] = '{
        '{KIND_1G, KIND_1G},
        '{KIND_1G, KIND_10G},
        '{KIND_10G, KIND_1G},
        '{KIND_10G, KIND_10G},
        '{KIND_HOST, KIND_1G},
        '{KIND_1G, KIND_HOST},
        '{KIND_HOST, KIND_10G},
        '{KIND_10G, KIND_HOST}
    };
    real worst     [8];
    int  worst_size[8];
    int  measured  [8];
    bit  phase_seen[8] [CALENDAR_SLOTS];
    int  only;

    power_up();
    host_sink.ready_percent = 100;
    host_source.gap_percent = 0;
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);

    // +pair=K runs one pair kind only, for a probe run
    if (!$value$plusargs("pair=%d", only)) only = -1;

    foreach (pairs[k]) begin
      if (only >= 0 && k != only) continue;
      foreach (sizes[s]) begin
        for (int r = 0; r < repeats; r++) begin
          int      source = port_of(pairs[k][0], -1);
          int      destination = port_of(pairs[k][1], source);
          int      count_before = egress_count(destination);
          int      phase;
          real     cycles;
          realtime limit;
          lq_frame frame;

          repeat ($urandom_range(CALENDAR_SLOTS - 1)) @(posedge ctl.clk);
          frame = make_frame(sizes[s], station(destination), station(source));
          send(source, frame);
          wait (frame.end_time >= 0);
          phase = int'(ctl.core_cycles % CALENDAR_SLOTS);
          limit = $realtime + 30us;
          while (egress_count(destination) == count_before && $realtime < limit) #(1ns);
          if (!lq_tb_log::check(egress_count(destination) != count_before, "tb", $sformatf(
                                "%0d-byte frame from %0d to %0d never left", sizes[s], source, destination)))
            continue;
          cycles = (egress_time(destination) - frame.end_time) / CORE_PERIOD_NS;
          if ($test$plusargs("lat_probe"))
            lq_tb_log::note("probe", $sformatf("frame from %0d to %0d, %0d bytes: last byte %0.3f ns, %0.1f cycles",
                                               source, destination, sizes[s], frame.end_time, cycles));
          void'(lq_tb_log::check(cycles <= LATENCY_LIMIT, "tb", $sformatf(
                                 "latency %0.1f cycles, %0d bytes from port %0d to %0d at phase %0d", cycles,
                                 sizes[s], source, destination, phase)));
          measured[k]++;
          phase_seen[k][phase] = 1;
          if (cycles > worst[k]) begin
            worst[k]      = cycles;
            worst_size[k] = sizes[s];
          end
          #(300ns);
        end
      end
    end

    foreach (pairs[k]) begin
      int phases = 0;
      if (only >= 0 && k != only) continue;
      for (int p = 0; p < CALENDAR_SLOTS; p++) phases += phase_seen[k][p];
      void'(lq_tb_log::check(measured[k] == sizes.size() * repeats, "tb", $sformatf(
                             "%s to %s: %0d frames measured", kind_name(pairs[k][0]), kind_name(pairs[k][1]),
                             measured[k])));
      lq_tb_log::note("tb", $sformatf("worst latency %s to %s: %0.1f core cycles (%0d bytes), %0d frames, %0d phases",
                                      kind_name(pairs[k][0]), kind_name(pairs[k][1]), worst[k], worst_size[k],
                                      measured[k], phases));
    end
    end_check();
  endtask

  // ==========================================================================
  // Every pair kind with aligned arrivals
  // ==========================================================================
  // Each round measures one frame from a port of the source kind to a port
  // of the destination kind, gate open and the destination's queues empty.
  // Every other port sends a frame to another egress port whose last byte
  // reaches the pins in the same core cycles as that of the measured frame,
  // so the measured frame meets the most contention at the header pipeline
  // and at commit. Round r aims the measured last byte at calendar phase
  // r mod 42. The other frames are 64 or 65 bytes, or with +aligned_mix any
  // of the four sizes.
  localparam int SIZES = 4;
  real host_lead[int];

  // Time from a post just after a receive clock edge to the frame's end.
  // A GMII frame ends one clock after its last byte, and an XGMII frame with
  // the word of its last byte, or one word earlier when the terminate falls
  // in lanes 1 to 6 of that word (the receive model's end time).
  function real lead_time(int port, int length);
    int end_lane = length % 8;
    if (port < GMII_PORTS) return (length + 10) * 8.0;
    if (port < ETH_PORTS) return (3 + (length - 1) / 8 - (end_lane >= 1 && end_lane <= 6)) * 6.4;
    if (!host_lead.exists(length)) return ((length + 3) / 8) * 7.0 / 4.0 * CORE_PERIOD_NS + 30.0;
    return host_lead[length];
  endfunction

  // Posts the frame so that its last byte enters at about target.
  task post_aligned(int port, lq_frame frame, realtime target);
    real     lead = lead_time(port, frame.data.size() + (port == HOST ? 0 : 4));
    realtime posted;
    if (target - lead - 8.0 > $realtime) #(target - lead - 8.0 - $realtime);
    if (port < GMII_PORTS) @(posedge ctl.gmii_rx_clk[port]);
    else if (port < ETH_PORTS) @(posedge ctl.xgmii_rx_clk[port-GMII_PORTS]);
    else begin
      if (target - lead - $realtime > 0) #(target - lead - $realtime);
      @(posedge ctl.clk);
    end
    #1ps;
    posted = $realtime;
    send(port, frame);
    if (port == HOST) begin
      int length = frame.data.size();
      wait (frame.end_time >= 0);
      host_lead[length] = host_lead.exists(length) ? (host_lead[length] + frame.end_time - posted) / 2.0 :
          frame.end_time - posted;
    end
  endtask

  task test_latency_aligned(int repeats);
    int      pairs[8][2] = '{
        '{KIND_1G, KIND_1G},
        '{KIND_1G, KIND_10G},
        '{KIND_10G, KIND_1G},
        '{KIND_10G, KIND_10G},
        '{KIND_HOST, KIND_1G},
        '{KIND_1G, KIND_HOST},
        '{KIND_HOST, KIND_10G},
        '{KIND_10G, KIND_HOST}
    };
    int      sizes[SIZES] = '{64, 65, 1518, 1522};
    real     worst      [8];
    int      worst_size [8];
    int      worst_phase[8];
    int      measured   [8];
    bit      phase_seen [8] [CALENDAR_SLOTS];
    bit      phase_all       [CALENDAR_SLOTS];
    real     worst_spread;
    real     worst_host_offset;
    int      missing;
    int      round;
    bit      mix = $test$plusargs("aligned_mix");

    power_up();
    host_sink.ready_percent = 100;
    host_source.gap_percent = 0;
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);

    round = 0;
    do begin
      int      k = (round / SIZES) % 8;
      int      size = sizes[round % SIZES];
      int      source = port_of(pairs[k][0], -1);
      int      destination = port_of(pairs[k][1], source);
      int      count_before = egress_count(destination);
      lq_frame frames[PORTS];
      real     longest;
      int      start_cycle;
      int      ahead;
      realtime target;
      realtime first_end;
      realtime last_end;
      int      phase;
      real     cycles;
      realtime limit;

      // one frame from every port, the others to ports other than the destination
      for (int port = 0; port < PORTS; port++) begin
        int other;
        int length = mix ? sizes[$urandom_range(3)] : $urandom_range(64, 65);
        if (port == source) begin
          frames[port] = make_frame(size, station(destination), station(source));
          continue;
        end
        do other = $urandom_range(PORTS - 1); while (other == port || other == destination);
        frames[port] = make_frame(length, station(other), station(port));
      end
      foreach (frames[port]) begin
        real lead = lead_time(port, frames[port].data.size() + (port == HOST ? 0 : 4));
        if (lead > longest) longest = lead;
      end

      // the core edge at which the measured last byte should enter
      @(posedge ctl.clk);
      start_cycle = int'(ctl.core_cycles % CALENDAR_SLOTS);
      ahead       = int'((longest + 200.0) / CORE_PERIOD_NS);
      ahead += ((round % CALENDAR_SLOTS) - (start_cycle + ahead) % CALENDAR_SLOTS + CALENDAR_SLOTS) % CALENDAR_SLOTS;
      target = $realtime + ahead * CORE_PERIOD_NS + CORE_PERIOD_NS / 2;
      for (int port = 0; port < PORTS; port++) begin
        automatic int index = port;
        fork
          post_aligned(index, frames[index], target);
        join_none
      end
      #0;

      wait (frames[source].end_time >= 0);
      phase = int'(ctl.core_cycles % CALENDAR_SLOTS);
      limit = $realtime + 30us;
      while (egress_count(destination) == count_before && $realtime < limit) #(1ns);
      if (lq_tb_log::check(egress_count(destination) == count_before + 1, "tb", $sformatf(
                           "%0d-byte frame from %0d to %0d: %0d frames left the destination, expected 1", size,
                           source, destination, egress_count(destination) - count_before))) begin
        cycles = (egress_time(destination) - frames[source].end_time) / CORE_PERIOD_NS;
        void'(lq_tb_log::check(cycles <= LATENCY_LIMIT, "tb", $sformatf(
                               "latency %0.1f cycles, %0d bytes from port %0d to %0d at phase %0d with aligned arrivals",
                               cycles, size, source, destination, phase)));
        measured[k]++;
        phase_seen[k][phase] = 1;
        phase_all[phase]     = 1;
        if (cycles > worst[k]) begin
          worst[k]       = cycles;
          worst_size[k]  = size;
          worst_phase[k] = phase;
        end
      end

      // how closely the last bytes met
      foreach (frames[port]) while (frames[port].end_time < 0) #(10ns);
      first_end = frames[0].end_time;
      last_end  = frames[0].end_time;
      for (int port = 1; port < ETH_PORTS; port++) begin
        if (frames[port].end_time < first_end) first_end = frames[port].end_time;
        if (frames[port].end_time > last_end) last_end = frames[port].end_time;
      end
      if ((last_end - first_end) / CORE_PERIOD_NS > worst_spread) worst_spread = (last_end - first_end) / CORE_PERIOD_NS;
      void'(lq_tb_log::check(last_end - first_end <= 4 * CORE_PERIOD_NS, "tb", $sformatf(
                             "Ethernet last bytes of round %0d spread over %0.1f ns", round, last_end - first_end)));
      if ((frames[HOST].end_time - target) / CORE_PERIOD_NS > worst_host_offset ||
          (target - frames[HOST].end_time) / CORE_PERIOD_NS > worst_host_offset)
        worst_host_offset = (frames[HOST].end_time > target ? frames[HOST].end_time - target :
                             target - frames[HOST].end_time) / CORE_PERIOD_NS;

      wait_rx_idle();
      board.drain(50us);
      #(300ns);
      round++;
      missing = 0;
      foreach (phase_all[p]) missing += !phase_all[p];
    end while (round < 8 * SIZES * repeats || (missing != 0 && round < 8 * SIZES * repeats + 84));

    void'(lq_tb_log::check(missing == 0, "tb", $sformatf("%0d calendar phases never reached", missing)));
    if (missing == 0) lq_tb_log::reached("calendar_phases_aligned");
    foreach (pairs[k]) begin
      int phases = 0;
      for (int p = 0; p < CALENDAR_SLOTS; p++) phases += phase_seen[k][p];
      void'(lq_tb_log::check(measured[k] >= SIZES * repeats, "tb", $sformatf(
                             "%s to %s: %0d frames measured", kind_name(pairs[k][0]), kind_name(pairs[k][1]),
                             measured[k])));
      lq_tb_log::note("tb", $sformatf(
                      "worst latency with aligned arrivals %s to %s: %0.1f core cycles (%0d bytes, phase %0d), %0d frames, %0d phases",
                      kind_name(pairs[k][0]), kind_name(pairs[k][1]), worst[k], worst_size[k], worst_phase[k],
                      measured[k], phases));
    end
    lq_tb_log::note("tb", $sformatf(
                    "%0d rounds; Ethernet last bytes within %0.1f core cycles of each other, host last beat within %0.1f of the aim",
                    round, worst_spread, worst_host_offset));
    end_check();
  endtask

  // ==========================================================================
  // Order of two ports' frames around the order window
  // ==========================================================================
  // Serial number of a frame of make_frame, untagged
  function bit [31:0] serial_of(lq_frame frame);
    return {frame.data[14], frame.data[15], frame.data[16], frame.data[17]};
  endfunction

  // Whether the later frame left port 8 ahead of the earlier one
  function bit left_before(lq_frame later, lq_frame earlier, int from);
    for (int i = from; i < xgmii_tx[0].frames.size(); i++) begin
      if (serial_of(xgmii_tx[0].frames[i]) == serial_of(earlier)) return 0;
      if (serial_of(xgmii_tx[0].frames[i]) == serial_of(later)) return 1;
    end
    return 0;
  endfunction

  localparam int BURST = 4;

  // Pairs of frames from two ports to class 0 of port 8. The last byte of the
  // second reaches the pins 25 to 40 core cycles after that of the first,
  // which fixes their order, or within 24 cycles, which leaves it free. The
  // model checks the order of every pair. Every other Ethernet port sends a
  // frame of 64 to 128 bytes to the same queue that ends within 10 cycles
  // before and 30 after the first of the pair, and an uplink that sends the
  // first frame sends four 64-byte frames back to back ahead of it. Each
  // round aims the first last byte at a random calendar phase.
  task test_order_window(int repeats);
    int      kinds[4][2] = '{'{KIND_1G, KIND_HOST}, '{KIND_10G, KIND_HOST}, '{KIND_1G, KIND_10G}, '{KIND_HOST, KIND_1G}};
    int      aims[$] = '{25, 26, 27, 28, 30, 33, 36, 40, 5, 15, 21};
    int      destination = GMII_PORTS;
    int      fixed      [4];
    int      free_pairs [4];
    int      swapped    [4];
    real     closest    [4];
    real     widest     [4];
    bit      phase_seen [CALENDAR_SLOTS];
    int      phases;

    power_up();
    host_sink.ready_percent = 100;
    host_source.gap_percent = 0;
    vlan_all(11'h7FF);
    for (int port = 0; port <= GMII_PORTS; port++) mac_static(station(port), 1, port);
    foreach (closest[k]) closest[k] = 1000.0;

    // The host's lead from post to last beat is learned from its first
    // frames, so host frames keep one length.
    repeat (2) begin
      post_aligned(HOST, make_frame(64, station(destination), station(HOST)), $realtime + 500ns);
      wait_rx_idle();
    end

    for (int round = 0; round < 4 * aims.size() * repeats; round++) begin
      int      k = round % 4;
      real     aim = aims[(round / 4) % aims.size()];
      int      ports[2];
      lq_frame frames[2];
      lq_frame others[$];
      int      sources[$];
      int      count_before = egress_count(destination);
      realtime target;
      real     longest;
      real     gap;
      int      start_cycle;
      int      ahead;
      int      phase;

      ports[0] = port_of(kinds[k][0], destination);
      ports[1] = port_of(kinds[k][1], destination);
      if (ports[1] == ports[0]) ports[1] = port_of(kinds[k][1], ports[0]);
      for (int port = 0; port < ETH_PORTS; port++) begin
        if (port == destination || port == ports[0] || port == ports[1]) continue;
        sources.push_back(port);
        others.push_back(make_frame($urandom_range(64, 128), station(destination), station(port)));
        if (lead_time(port, others[$].data.size() + 4) > longest) longest = lead_time(port, others[$].data.size() + 4);
      end
      foreach (frames[i]) begin
        frames[i] = make_frame(ports[i] >= GMII_PORTS ? 64 : $urandom_range(64, 128), station(destination),
                               station(ports[i]));
        if (lead_time(ports[i], frames[i].data.size() + (ports[i] == HOST ? 0 : 4)) > longest)
          longest = lead_time(ports[i], frames[i].data.size() + (ports[i] == HOST ? 0 : 4));
      end

      // first last byte on the core edge of the round's phase
      @(posedge ctl.clk);
      start_cycle = int'(ctl.core_cycles % CALENDAR_SLOTS);
      ahead       = int'((longest + 200.0) / CORE_PERIOD_NS);
      ahead += ($urandom_range(CALENDAR_SLOTS - 1) - (start_cycle + ahead) % CALENDAR_SLOTS + CALENDAR_SLOTS) %
          CALENDAR_SLOTS;
      target = $realtime + ahead * CORE_PERIOD_NS + CORE_PERIOD_NS / 2;
      for (int i = 0; i < 2; i++) begin
        automatic int      index = i;
        automatic realtime when = target + index * aim * CORE_PERIOD_NS;
        fork
          post_aligned(ports[index], frames[index], when);
        join_none
      end

      // a burst of short frames ahead of an uplink's first frame
      if (ports[0] >= GMII_PORTS && ports[0] < ETH_PORTS) begin
        automatic realtime burst_start = target - lead_time(ports[0], 64) - BURST * 67.2 - 16.0;
        automatic lq_frame burst[$];
        repeat (BURST) burst.push_back(make_frame(64, station(destination), station(ports[0])));
        fork
          begin
            if (burst_start > $realtime) #(burst_start - $realtime);
            @(posedge ctl.xgmii_rx_clk[ports[0]-GMII_PORTS]);
            foreach (burst[i]) send(ports[0], burst[i]);
          end
        join_none
      end
      foreach (others[i]) begin
        automatic int index = i;
        fork
          post_aligned(sources[index], others[index], target + ($urandom_range(0, 40) - 10.0) * CORE_PERIOD_NS);
        join_none
      end
      #0;

      wait (frames[0].end_time >= 0);
      phase = int'(ctl.core_cycles % CALENDAR_SLOTS);
      wait (frames[1].end_time >= 0);
      gap = (frames[1].end_time - frames[0].end_time) / CORE_PERIOD_NS;
      wait_rx_idle();
      board.drain(20us);
      #(300ns);

      // which left first, for the summary
      if (gap >= 0.0 && gap < 25.0 && left_before(frames[1], frames[0], count_before)) swapped[k]++;
      if (gap >= 25.0 && gap <= 40.0) begin
        fixed[k]++;
        phase_seen[phase] = 1;
      end else if (gap >= 0.0 && gap < 25.0) free_pairs[k]++;
      lq_tb_log::note("tb", $sformatf("pair %0d: %s %0d then %s %0d, phase %0d, gap %0.1f, %0d out", round,
                                      kind_name(kinds[k][0]), ports[0], kind_name(kinds[k][1]), ports[1], phase, gap,
                                      egress_count(destination) - count_before));
      if (gap < closest[k]) closest[k] = gap;
      if (gap > widest[k]) widest[k] = gap;
    end

    foreach (phase_seen[p]) phases += phase_seen[p];
    foreach (kinds[k]) begin
      void'(lq_tb_log::check(fixed[k] >= 5 * repeats && free_pairs[k] >= 2 * repeats, "tb", $sformatf(
                             "%s then %s: %0d pairs 25 to 40 cycles apart and %0d within 24", kind_name(kinds[k][0]),
                             kind_name(kinds[k][1]), fixed[k], free_pairs[k])));
      lq_tb_log::note("tb", $sformatf(
                      "%s then %s: %0d pairs 25 to 40 cycles apart, %0d within 24 (%0d of them swapped), gaps %0.1f to %0.1f cycles",
                      kind_name(kinds[k][0]), kind_name(kinds[k][1]), fixed[k], free_pairs[k], swapped[k], closest[k],
                      widest[k]));
    end
    lq_tb_log::note("tb", $sformatf("fixed-order pairs on %0d calendar phases", phases));
    end_check();
  endtask

  `include "lq_top_tests_held.svh"
  `include "lq_top_tests_fill.svh"

  task run_test(string name);
    int value;
    case (name)
      "latency_pairs":      test_latency_pairs('{64, 65, 1518, 1522}, 1);
      "latency_pairs_long": test_latency_pairs('{64, 65, 1518, 1522}, 12);
      "latency_short":      test_latency_pairs('{64, 65}, 4);
      "latency_aligned":    test_latency_aligned($value$plusargs("repeats=%d", value) ? value : 2);
      "order_window":       test_order_window($value$plusargs("repeats=%d", value) ? value : 1);
      "tx_enable":          test_tx_enable();
      "gate_past":          test_gate_past();
      "sched_late_window":  test_sched_late_window();
      "sched_fill":         test_sched_fill();
      default:              super.run_test(name);
    endcase
  endtask
endclass
