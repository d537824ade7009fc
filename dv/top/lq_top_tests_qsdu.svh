// ============================================================================
// lq_top_tests_qsdu.svh : queue maximum SDU tests
// ============================================================================

  // limits and refusals the test expects, from the specification alone
  int qsdu_limit   [88];
  int qsdu_refused [11];
  int qsdu_dropped;

  task qsdu_set(int port, int klass, int limit);
    qsdu_limit[port*8+klass] = limit;
    reg_write(q_reg("LQ_UNIT_BUF + LQ_BUF_MAX_SDU", port * 8 + klass), limit);
  endtask

  // A frame from source to every port of copies, each with its egress
  // length. The frame is dropped once when no copy is left.
  task qsdu_send(int source, lq_frame frame, int klass, bit [10:0] copies, int egress_len[11]);
    int kept = 0;
    for (int port = 0; port < PORTS; port++) begin
      int limit = qsdu_limit[port*8+klass];
      if (!copies[port]) continue;
      if (limit != 0 && egress_len[port] > limit) qsdu_refused[port]++;
      else kept++;
    end
    if (kept == 0) qsdu_dropped++;
    send(source, frame);
  endtask

  function automatic void qsdu_lengths(int value, output int egress_len[11]);
    for (int port = 0; port < PORTS; port++) egress_len[port] = value;
  endfunction

  task qsdu_check_counters(string when);
    bit [31:0] data;
    longint    total;
    for (int port = 0; port < PORTS; port++) begin
      reg_read($sformatf("LQ_UNIT_BUF + LQ_BUF_COPY_DROP(%0d, 3)", port), data);
      void'(lq_tb_log::check(data == qsdu_refused[port], "qsdu", $sformatf(
                             "port %0d: %0d copies refused for the queue maximum SDU %s, expected %0d", port, data,
                             when, qsdu_refused[port])));
    end
    drop_total(reason("QUEUE_SDU"), total);
    void'(lq_tb_log::check(total == qsdu_dropped, "qsdu", $sformatf(
                           "%0d frames dropped with reason QUEUE_SDU %s, expected %0d", total, when, qsdu_dropped)));
  endtask

  // ==========================================================================
  // Unicast on 1G, 10G and host egress
  // ==========================================================================
  // Port 1 removes the tag of VLAN 1, port 9 keeps the tag of VLAN 2 and the
  // host port inserts one into the untagged frames of VLAN 3, so each egress
  // kind is limited on a different edit.
  task qsdu_unicast();
    int lengths[11];
    int sizes[$];
    vlan_set(2, 11'h7FF, 11'h000);
    vlan_set(3, 11'h7FF, 11'h3FF);
    mac_static(station(9), 2, 9);
    mac_static(station(10), 3, 10);
    reg_write("LQ_UNIT_PARSE + LQ_PARSE_PORT(4) + LQ_PARSE_CFG", 3 | 6 << 12);
    qsdu_set(1, 3, 200);
    qsdu_set(9, 5, 300);
    qsdu_set(10, 6, 400);

    // port 0 to port 1, class 3, egress length = length - 8
    sizes = '{208, 209, 708, 100, 207, 1522};
    foreach (sizes[i]) begin
      qsdu_lengths(sizes[i] - 8, lengths);
      qsdu_send(0, class_frame(sizes[i], 1, 0, 3), 3, 11'h002, lengths);
    end
    qsdu_lengths(700, lengths);
    qsdu_send(0, class_frame(708, 1, 0, 2), 2, 11'h002, lengths);

    // port 8 to port 9, class 5, egress length = length - 4
    sizes = '{304, 305, 1304, 64, 303, 1522};
    foreach (sizes[i]) begin
      qsdu_lengths(sizes[i] - 4, lengths);
      qsdu_send(8, make_frame(sizes[i], station(9), station(8), 2, 5), 5, 11'h200, lengths);
    end

    // port 4 to the host, class 6 from the port's default PCP, egress length = length
    sizes = '{400, 401, 1500, 64, 399};
    foreach (sizes[i]) begin
      qsdu_lengths(sizes[i], lengths);
      qsdu_send(4, make_frame(sizes[i], station(10), station(4)), 6, 11'h400, lengths);
    end
    wait_quiet();
    qsdu_check_counters("after unicast");
  endtask

  // ==========================================================================
  // Multicast with mixed limits
  // ==========================================================================
  // Broadcasts of VLAN 1 from port 0 reach the ten other ports, all with the
  // tag removed. Class 4 is limited on some of them, class 1 on all.
  task qsdu_multicast();
    int lengths[11];
    int sizes[$];
    qsdu_set(2, 4, 150);
    qsdu_set(3, 4, 500);
    qsdu_set(8, 4, 150);
    qsdu_set(10, 4, 1000);
    for (int port = 1; port < PORTS; port++) qsdu_set(port, 1, 100);

    sizes = '{100, 158, 159, 600, 1500, 508, 509};
    foreach (sizes[i]) begin
      qsdu_lengths(sizes[i] - 8, lengths);
      qsdu_send(0, make_frame(sizes[i], BROADCAST, station(0), PCP_VID, 4), 4, 11'h7FE, lengths);
    end
    sizes = '{108, 109, 1000, 64};
    foreach (sizes[i]) begin
      qsdu_lengths(sizes[i] - 8, lengths);
      qsdu_send(0, make_frame(sizes[i], BROADCAST, station(0), PCP_VID, 1), 1, 11'h7FE, lengths);
    end
    wait_quiet();
    qsdu_check_counters("after multicast");

    // limits back to none
    for (int port = 1; port < PORTS; port++) qsdu_set(port, 1, 0);
    qsdu_lengths(992, lengths);
    qsdu_send(0, make_frame(1000, BROADCAST, station(0), PCP_VID, 1), 1, 11'h7FE, lengths);
    wait_quiet();
    qsdu_check_counters("after the class 1 limits were cleared");
  endtask

  // ==========================================================================
  // Gated queues with frames longer than their window
  // ==========================================================================
  // Class 7 of port 2 (1G) and of port 9 (10G) has a window that a frame of
  // egress length fill just fits, and its maximum SDU is set to fill. Each
  // round sends a frame far over it, one at it, one a byte over and a short
  // one, with a best-effort frame for the other window. Without the limit
  // the first long frame would stay at the head for good and the frames
  // behind it would never leave.
  task qsdu_gate_setup(int port, longint cycle, int fill);
    longint window = (lq_ref_sched_occupancy(port, fill) + 999) / 1000;
    longint start = change_ahead(cycle);
    lq_tb_log::note("qsdu", $sformatf("port %0d: class 7 window of %0d ns in a %0d ns cycle for %0d bytes", port,
                                      window, cycle, fill));
    qsdu_set(port, 7, fill);
    gate_list(port, '{8'h80, 8'h7F}, '{window, cycle - window}, start, cycle, 0, start);
    gate_enable(port);
  endtask

  task qsdu_gate_rounds(int port, int source, longint cycle, int fill, int longest, int rounds);
    int lengths[11];
    int sizes[4];
    sizes = '{1500, fill + 8, fill + 9, 80};
    for (int round = 0; round < rounds; round++) begin
      foreach (sizes[i]) begin
        qsdu_lengths(sizes[i] - 8, lengths);
        qsdu_send(source, class_frame(sizes[i], port, source, 7), 7, 11'(1 << port), lengths);
      end
      send(source, class_frame($urandom_range(64, longest), port, source, 0));
      wait_sched(sched_now() + cycle);
    end
  endtask

  task qsdu_gated();
    qsdu_gate_setup(2, 10000, 300);
    qsdu_gate_setup(9, 5000, 600);
    wait_sched(sched_now() + 50000);
    fork
      qsdu_gate_rounds(2, 0, 10000, 300, 800, 3);
      qsdu_gate_rounds(9, 8, 5000, 600, 1500, 3);
    join
    wait_quiet();
    qsdu_check_counters("after the gated rounds");
  endtask

  task test_qsdu();
    power_up_sched();
    vlan_all(11'h7FF);
    learn_ports(11'h400);
    qsdu_unicast();
    qsdu_multicast();
    qsdu_gated();
    end_check(reasons('{"QUEUE_SDU"}));
  endtask

  task run_qsdu_test(string name, output bit found);
    found = 1;
    case (name)
      "qsdu":  test_qsdu();
      default: found = 0;
    endcase
  endtask
