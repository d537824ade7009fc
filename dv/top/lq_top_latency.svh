// ============================================================================
// lq_top_latency.svh : latency of every port pair kind
// ============================================================================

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
          while (frame.end_time < 0) @(posedge ctl.clk);
          phase = int'(core_cycle % CALENDAR_SLOTS);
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

  task run_test(string name);
    case (name)
      "latency_pairs":      test_latency_pairs('{64, 65, 1518, 1522}, 1);
      "latency_pairs_long": test_latency_pairs('{64, 65, 1518, 1522}, 12);
      "latency_short":      test_latency_pairs('{64, 65}, 4);
      default:              super.run_test(name);
    endcase
  endtask
endclass
