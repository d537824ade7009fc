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
  // Posts by estimated lead
  // ==========================================================================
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

  // ==========================================================================
  // Every pair kind with aligned arrivals
  // ==========================================================================
  // Each round measures one frame from a port of the source kind to a port
  // of the destination kind, gate open and the destination's queues empty.
  // Every other port sends a frame to another egress port whose last byte
  // reaches the pins in the same core cycle as that of the measured frame,
  // so the measured frame meets the most contention at the header pipeline
  // and at commit. The other frames are 64 or 65 bytes, or with +aligned_mix
  // any of the four sizes.
  //
  // The receive models end a frame a fixed number of receive clocks after
  // the clock edge it was posted on, so each round measures every clock and
  // posts each frame on the edge that puts its end where it is wanted. The
  // measured last byte is put at least a fifth of a cycle inside a core
  // cycle of the round's phase. The phases are taken in turn with a stride
  // of PHASE_STRIDE, shifted by one after every 42 aimed rounds, so that
  // each pair kind meets more phases in a long run. A host frame takes a
  // number of core cycles that can depend on the calendar phase it starts
  // in, so these are learned per length and start phase and each host
  // frame starts in the cycle that puts its last beat nearest the wanted
  // cycle. A host frame of 1,518 or 1,522 bytes ends in one calendar phase
  // whatever its start, so a round that measures one takes that phase.
  localparam int SIZES = 4;
  localparam int CLOCK_EDGES = 64;
  localparam int PHASE_STRIDE = 5;
  localparam real EDGE_TOLERANCE_NS = 0.1;
  localparam int HOST_TOLERANCE = 1;
  localparam real PHASE_MARGIN = 0.2;
  // Receive clock of each port, the core clock for the host, with one edge,
  // the period and, for the core, the cycle count after that edge
  realtime clock_edge    [PORTS];
  real     clock_period  [PORTS];
  longint  core_count;
  int      clocks_pending;

  // Core edges from the post of a host frame to its last beat, per length
  // and calendar phase of the post cycle
  int      host_cycles   [int] [int];
  bit      host_steady   [int];

  task wait_edge(int port);
    if (port < GMII_PORTS) @(posedge ctl.gmii_rx_clk[port]);
    else if (port < ETH_PORTS) @(posedge ctl.xgmii_rx_clk[port-GMII_PORTS]);
    else @(posedge ctl.clk);
  endtask

  task measure_clock(int port);
    realtime first;
    wait_edge(port);
    first = $realtime;
    repeat (CLOCK_EDGES) wait_edge(port);
    if (port == HOST) core_count = ctl.core_cycles + 1;
    clock_edge[port]   = $realtime;
    clock_period[port] = ($realtime - first) / CLOCK_EDGES;
    clocks_pending--;
  endtask

  task measure_clocks();
    clocks_pending = PORTS;
    for (int port = 0; port < PORTS; port++) begin
      automatic int index = port;
      fork
        measure_clock(index);
      join_none
    end
    wait (clocks_pending == 0);
  endtask

  // Edge predictions from the last measurement
  function realtime edge_after(int port, realtime when);
    return clock_edge[port] + $ceil((when - clock_edge[port]) / clock_period[port]) * clock_period[port];
  endfunction

  function realtime edge_nearest(int port, realtime when);
    return clock_edge[port] + $floor((when - clock_edge[port]) / clock_period[port] + 0.5) * clock_period[port];
  endfunction

  // core edge after which the cycle count is cycle
  function realtime core_edge(longint cycle);
    return clock_edge[HOST] + (cycle - core_count) * clock_period[HOST];
  endfunction

  function longint cycle_at(realtime when);
    return core_count + longint'($floor((when - clock_edge[HOST]) / clock_period[HOST]));
  endfunction

  // Receive clocks from the post edge to the end of a frame of length bytes
  // with FCS. A GMII frame ends one clock after its last byte. An XGMII
  // frame ends with the last word the model fills, which holds the
  // terminate only when it falls in lane 7.
  function int end_edges(int port, int length);
    if (port < GMII_PORTS) return length + 10;
    return 2 + (length + 1) / 8;
  endfunction

  function longint phase_up(longint cycle, int phase);
    return cycle + ((phase - cycle % CALENDAR_SLOTS) % CALENDAR_SLOTS + CALENDAR_SLOTS) % CALENDAR_SLOTS;
  endfunction

  // Lead of a host frame posted in the given phase, -1 when not known
  function int host_lead_at(int length, int phase);
    int any;
    if (!host_cycles.exists(length)) return -1;
    if (host_cycles[length].exists(phase)) return host_cycles[length][phase];
    if (!host_steady[length] || !host_cycles[length].first(any)) return -1;
    return host_cycles[length][any];
  endfunction

  function int host_lead_most(int length);
    int most = 0;
    for (int phase = 0; phase < CALENDAR_SLOTS; phase++)
      if (host_lead_at(length, phase) > most) most = host_lead_at(length, phase);
    return most;
  endfunction

  // Post cycle of a host frame whose last beat falls nearest cycle wanted,
  // posted no earlier than first_post and ending no earlier than first_end.
  function bit host_plan(int length, longint wanted, longint first_post, longint first_end, output longint post,
                         output longint last);
    bit found = 0;
    for (int phase = 0; phase < CALENDAR_SLOTS; phase++) begin
      int     lead = host_lead_at(length, phase);
      longint lowest;
      longint start;
      longint base;
      if (lead < 0) continue;
      lowest = first_end - lead + 1 > first_post ? first_end - lead + 1 : first_post;
      start  = phase_up(lowest, phase);
      base   = wanted - lead + 1;
      if (base > start) start += (base - start) / CALENDAR_SLOTS * CALENDAR_SLOTS;
      if (base > start && base - start > start + CALENDAR_SLOTS - base) start += CALENDAR_SLOTS;
      if (!found || (start + lead - 1 - wanted) ** 2 < (last - wanted) ** 2) begin
        found = 1;
        post  = start;
        last  = start + lead - 1;
      end
    end
    return found;
  endfunction

  // Records the lead of a host frame posted after the core edge of cycle
  // start, and returns the cycle of its last beat.
  function longint host_learn(int length, longint start, lq_frame frame);
    int lead = int'((frame.end_time - core_edge(start)) / clock_period[HOST]);
    host_cycles[length][int'(start % CALENDAR_SLOTS)] = lead;
    return start + lead - 1;
  endfunction

  // Posts a frame just after the predicted edge of its port's clock.
  task post_on_edge(int port, lq_frame frame, realtime tick);
    if (tick - clock_period[port] / 2 > $realtime) #(tick - clock_period[port] / 2 - $realtime);
    wait_edge(port);
    void'(lq_tb_log::check($realtime - tick <= EDGE_TOLERANCE_NS && tick - $realtime <= EDGE_TOLERANCE_NS, "tb",
                           $sformatf("port %0d clock edge at %0.3f ns, predicted at %0.3f ns", port, $realtime, tick)));
    #1ps;
    send(port, frame);
  endtask

  // Two host frames of each length to the uplinks, posted in consecutive
  // phases. The lead is taken as independent of the phase when both took
  // the same, and every later host frame checks it.
  task learn_host_leads(int lengths[$]);
    foreach (lengths[i]) begin
      int leads[2];
      int bytes;
      int phase = $urandom_range(CALENDAR_SLOTS - 1);
      for (int step = 0; step < 2; step++) begin
        lq_frame frame = make_frame(lengths[i], station(GMII_PORTS + step), station(HOST));
        longint  start;
        longint  last;
        measure_clocks();
        start = phase_up(cycle_at($realtime) + 4, phase + step);
        post_on_edge(HOST, frame, core_edge(start));
        wait (frame.end_time >= 0);
        last        = host_learn(frame.data.size(), start, frame);
        leads[step] = int'(last - start + 1);
        bytes       = frame.data.size();
        wait_rx_idle();
        board.drain(50us);
      end
      host_steady[bytes] = leads[0] == leads[1];
      lq_tb_log::note("tb", $sformatf("host frame of %0d bytes: last beat %0d and %0d core edges after posts in phases %0d and %0d",
                                      bytes, leads[0], leads[1], phase, (phase + 1) % CALENDAR_SLOTS));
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
    real     worst       [8];
    int      worst_size  [8];
    int      worst_phase [8];
    int      measured    [8];
    bit      phase_seen  [8] [CALENDAR_SLOTS];
    bit      phase_all        [CALENDAR_SLOTS];
    real     worst_spread;
    int      worst_host_miss;
    int      worst_host_offset;
    int      missing;
    int      round;
    int      steered;
    int      fixed;
    bit      mix = $test$plusargs("aligned_mix");

    power_up();
    host_sink.ready_percent = 100;
    host_source.gap_percent = 0;
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    learn_host_leads('{64, 65, 1518, 1522});

    round   = 0;
    missing = CALENDAR_SLOTS;
    do begin
      int      k = (round / SIZES) % 8;
      int      size = sizes[round % SIZES];
      int      source = port_of(pairs[k][0], -1);
      int      destination = port_of(pairs[k][1], source);
      int      count_before = egress_count(destination);
      lq_frame frames      [PORTS];
      realtime edges       [PORTS];
      realtime ends        [PORTS];
      longint  host_start;
      longint  host_last;
      realtime longest;
      realtime earliest;
      int      aim;
      longint  aim_cycle;
      realtime aim_time;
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

      // latest end that still leaves time to post every frame
      measure_clocks();
      longest = 0;
      for (int port = 0; port < PORTS; port++) begin
        realtime lead = port == HOST ? (host_lead_most(frames[port].data.size()) + CALENDAR_SLOTS) *
            clock_period[HOST] : end_edges(port, frames[port].data.size() + 4) * clock_period[port];
        if (lead > longest) longest = lead;
      end
      earliest = $realtime + longest + 100ns;

      // the measured frame's end, in the round's phase or the only one a host frame can take
      aim = (PHASE_STRIDE * steered + steered / CALENDAR_SLOTS) % CALENDAR_SLOTS;
      if (round >= 8 * SIZES * repeats)
        for (int p = CALENDAR_SLOTS - 1; p >= 0; p--) if (!phase_all[p]) aim = p;
      if (source == HOST) begin
        if (!lq_tb_log::check(host_plan(frames[source].data.size(), phase_up(cycle_at(earliest), aim), cycle_at($realtime) + 4,
                                        cycle_at(earliest), host_start, host_last), "tb",
                              $sformatf("no start known for a %0d-byte host frame", size)))
          break;
        aim_cycle = host_last;
        aim_time  = core_edge(aim_cycle) + clock_period[HOST] / 2;
      end else begin
        int      count = end_edges(source, frames[source].data.size() + 4);
        realtime post_time = edge_after(source, earliest - count * clock_period[source]);
        repeat (100 * CALENDAR_SLOTS) begin
          realtime last = post_time + count * clock_period[source];
          aim_cycle = cycle_at(last);
          if (aim_cycle % CALENDAR_SLOTS == aim && last - core_edge(aim_cycle) >= PHASE_MARGIN * clock_period[HOST] &&
              core_edge(aim_cycle + 1) - last >= PHASE_MARGIN * clock_period[HOST])
            break;
          post_time += clock_period[source];
        end
        edges[source] = post_time;
        aim_time      = post_time + count * clock_period[source];
      end
      if (aim_cycle % CALENDAR_SLOTS == aim) steered++;
      else begin
        fixed++;
        void'(lq_tb_log::check(source == HOST && !host_steady[frames[source].data.size()], "tb", $sformatf(
                               "round %0d: measured last byte from port %0d planned in phase %0d, aimed at %0d",
                               round, source, aim_cycle % CALENDAR_SLOTS, aim)));
      end

      // every other frame ending as close to it as its clock allows
      for (int port = 0; port < PORTS; port++) begin
        if (port == source) continue;
        if (port == HOST)
          void'(lq_tb_log::check(host_plan(frames[port].data.size(), aim_cycle, cycle_at($realtime) + 4, 0,
                                           host_start, host_last), "tb",
                                 $sformatf("no start known for a %0d-byte host frame", frames[port].data.size())));
        else
          edges[port] = edge_nearest(port, aim_time - end_edges(port, frames[port].data.size() + 4) *
                                     clock_period[port]);
      end
      for (int port = 0; port < PORTS; port++) begin
        automatic int      index = port;
        automatic realtime post_time = port == HOST ? core_edge(host_start) : edges[port];
        if (port != HOST) ends[port] = edges[port] + end_edges(port, frames[port].data.size() + 4) * clock_period[port];
        fork
          post_on_edge(index, frames[index], post_time);
        join_none
      end
      #0;

      // latency of the measured frame
      wait (frames[source].end_time >= 0);
      phase = int'(ctl.core_cycles % CALENDAR_SLOTS);
      void'(lq_tb_log::check(phase == aim_cycle % CALENDAR_SLOTS, "tb", $sformatf(
                             "round %0d: measured last byte from port %0d at phase %0d, aimed at %0d", round, source,
                             phase, aim_cycle % CALENDAR_SLOTS)));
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

      // how closely every end met its aim
      foreach (frames[port]) while (frames[port].end_time < 0) #(10ns);
      first_end = frames[0].end_time;
      last_end  = frames[0].end_time;
      for (int port = 0; port < ETH_PORTS; port++) begin
        void'(lq_tb_log::check(frames[port].end_time - ends[port] <= EDGE_TOLERANCE_NS &&
                               ends[port] - frames[port].end_time <= EDGE_TOLERANCE_NS, "tb", $sformatf(
                               "round %0d: port %0d frame ended at %0.3f ns, predicted at %0.3f ns", round, port,
                               frames[port].end_time, ends[port])));
        if (frames[port].end_time < first_end) first_end = frames[port].end_time;
        if (frames[port].end_time > last_end) last_end = frames[port].end_time;
      end
      if ((last_end - first_end) / CORE_PERIOD_NS > worst_spread) worst_spread = (last_end - first_end) / CORE_PERIOD_NS;
      void'(lq_tb_log::check(last_end - first_end <= 4 * CORE_PERIOD_NS, "tb", $sformatf(
                             "Ethernet last bytes of round %0d spread over %0.1f ns", round, last_end - first_end)));
      begin
        longint planned = host_last;
        longint last = host_learn(frames[HOST].data.size(), host_start, frames[HOST]);
        int     miss = int'(last > planned ? last - planned : planned - last);
        int     offset = int'(last > aim_cycle ? last - aim_cycle : aim_cycle - last);
        void'(lq_tb_log::check(miss <= HOST_TOLERANCE, "tb", $sformatf(
                               "round %0d: %0d-byte host frame ended in cycle %0d, aimed at %0d", round,
                               frames[HOST].data.size(), last, planned)));
        if (miss > worst_host_miss) worst_host_miss = miss;
        if (offset > worst_host_offset) worst_host_offset = offset;
      end

      wait_rx_idle();
      board.drain(50us);
      #(300ns);
      round++;
      missing = 0;
      foreach (phase_all[p]) missing += !phase_all[p];
    end while (round < 8 * SIZES * repeats || (missing != 0 && round < 8 * SIZES * repeats + CALENDAR_SLOTS));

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
                    "%0d rounds, %0d in the aimed phase and %0d in the phase of a long host frame; Ethernet last bytes within %0.1f core cycles of each other, host last beat within %0d cycles of its aim and %0d of the measured last byte",
                    round, steered, fixed, worst_spread, worst_host_miss, worst_host_offset));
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
  `include "lq_top_tests_fill_ppm.svh"
  `include "lq_top_tests_host_gate.svh"
  `include "lq_top_tests_train.svh"
  `include "lq_top_tests_step_handoff.svh"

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
      "sched_fill_ppm":     test_sched_fill_ppm();
      "sched_host_gate":    test_sched_host_gate();
      "sched_train":        test_sched_train();
      "sched_step_handoff": test_sched_step_handoff();
      default:              super.run_test(name);
    endcase
  endtask
endclass
