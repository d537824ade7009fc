// ============================================================================
// lq_top_tests_sched.svh : gate list, time step and launch tests
// ============================================================================

import "DPI-C" function void lq_ref_sched_anchor(
  input longint sim_ps,
  input longint sched_ns,
  input int     sched_frac,
  input int     jump
);
import "DPI-C" function int lq_ref_sched_launches(
  input  int     kind,
  output longint min_ps,
  output longint max_ps,
  output longint mean_ps,
  output longint nominal_ps
);
import "DPI-C" function longint lq_ref_sched_launch_spread(input int kind);
import "DPI-C" function real lq_ref_sched_launch_variance(input int kind);
import "DPI-C" function int lq_ref_sched_gate(
  input int     port,
  input int     klass,
  input longint sim_ps
);
import "DPI-C" function longint lq_ref_sched_occupancy(
  input int port,
  input int egress_len
);
import "DPI-C" function longint lq_ref_sched_window(
  input  int     port,
  input  int     klass,
  input  longint from_ps,
  output longint close_ps
);

class lq_top_sched extends lq_top_env;
  localparam longint NS_PER_SECOND = 64'd1_000_000_000;
  localparam longint ADDEND_FRAC = 64'h00C4_CE08;
  localparam int ANCHOR_CYCLES = 256;
  localparam int PCP_VID = 1;

  // schedule count the testbench expects, counted on core edges by
  // track_schedule alone
  longint  sched_ns;
  longint  sched_frac;
  bit      tracking;
  bit [31:0] set_sec_hi;
  bit [31:0] set_sec_lo;
  bit [31:0] set_ns;
  longint  capture_expected;
  longint  set_operand;
  bit      flows_stop;
  bit      sender_stop[8];
  int      flows_running;
  int      flow_queue_limit;

  function new(virtual lq_top_ctl_if ctl, lq_axil_master bus, lq_axis_source host_source, lq_axis_sink host_sink,
               int has_psfp, int has_cbs);
    super.new(ctl, bus, host_source, host_sink, has_psfp, has_cbs);
  endfunction

  // ==========================================================================
  // Schedule count
  // ==========================================================================
  // A set makes the count equal to its operand in the cycle the command is
  // written, and a step adds its offset (interface specification, section
  // 16). The write cycle is taken at the pins: the edge at which the later
  // of the address and data handshakes completes. The count is kept here and
  // published to the other processes through ctl.schedule_ns.
  task track_schedule();
    virtual lq_axil_if vif = bus.vif;
    bit [15:0] address;
    bit [31:0] data;
    bit        address_seen;
    bit        data_seen;
    int        cycles;
    bit [15:0] cmd_address = address_of("LQ_UNIT_TIME + LQ_TIME_CMD");
    bit [15:0] sec_hi_address = address_of("LQ_UNIT_TIME + LQ_TIME_SET_SEC_HI");
    bit [15:0] sec_lo_address = address_of("LQ_UNIT_TIME + LQ_TIME_SET_SEC_LO");
    bit [15:0] ns_address = address_of("LQ_UNIT_TIME + LQ_TIME_SET_NS");
    forever begin
      bit jump;
      @(posedge vif.clk);
      jump = 0;
      if (vif.rst_n !== 1'b1) begin
        tracking     = 0;
        address_seen = 0;
        data_seen    = 0;
        continue;
      end

      if (tracking) begin
        sched_frac += ADDEND_FRAC;
        sched_ns   += 3 + (sched_frac >> 32);
        sched_frac &= 64'hFFFF_FFFF;
      end

      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        address      = vif.awaddr;
        address_seen = 1;
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        data      = vif.wdata;
        data_seen = 1;
      end
      if (address_seen && data_seen) begin
        address_seen = 0;
        data_seen    = 0;
        if (address == sec_hi_address) set_sec_hi = data;
        if (address == sec_lo_address) set_sec_lo = data;
        if (address == ns_address) set_ns = data;
        if (address == cmd_address) begin
          longint operand = longint'({set_sec_hi[15:0], set_sec_lo}) * NS_PER_SECOND + longint'(set_ns[29:0]);
          if (data[2]) begin
            sched_ns   = operand;
            sched_frac = 0;
            tracking   = 1;
            jump       = 1;
          end else if (data[1]) begin
            sched_ns += set_ns[31] ? -operand : operand;
            jump = 1;
          end
          if (data[0]) capture_expected = sched_ns;
        end
      end

      if (tracking && (jump || ++cycles >= ANCHOR_CYCLES)) begin
        cycles = 0;
        lq_ref_sched_anchor(lq_scoreboard::to_ps($realtime), sched_ns, int'(sched_frac), int'(jump));
      end
      ctl.schedule_ns <= sched_ns;
    end
  endtask

  function longint sched_now();
    return ctl.schedule_ns;
  endfunction

  task wait_sched(longint target);
    while (target - ctl.schedule_ns > 200) #((target - ctl.schedule_ns - 100) * 1ns);
    while (ctl.schedule_ns < target) @(posedge ctl.clk);
  endtask

  function longint now_ps();
    return lq_scoreboard::to_ps($realtime);
  endfunction

  task time_operand(longint value, bit backward = 0);
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_SEC_HI", 32'(value / NS_PER_SECOND >> 32));
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_SEC_LO", 32'(value / NS_PER_SECOND));
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_NS", {backward, 1'b0, 30'(value % NS_PER_SECOND)});
  endtask

  task time_wait_done();
    bit [31:0] status;
    wait_not_busy("LQ_UNIT_TIME + LQ_TIME_STATUS", status);
  endtask

  task time_set(longint value);
    time_operand(value);
    reg_write("LQ_UNIT_TIME + LQ_TIME_CMD", 32'h4);
    time_wait_done();
  endtask

  // Writes the operand first, so the command itself can be timed.
  task time_step(longint offset);
    time_operand(offset < 0 ? -offset : offset, offset < 0);
  endtask

  task time_step_go();
    reg_write("LQ_UNIT_TIME + LQ_TIME_CMD", 32'h2);
  endtask

  // The captured schedule count against the testbench's count at the write.
  task time_capture_check();
    bit [31:0] low;
    bit [31:0] high;
    longint    captured;
    reg_write("LQ_UNIT_TIME + LQ_TIME_CMD", 32'h1);
    reg_read("LQ_UNIT_TIME + LQ_TIME_CAP_SCHED_LO", low);
    reg_read("LQ_UNIT_TIME + LQ_TIME_CAP_SCHED_HI", high);
    captured = longint'({high, low});
    lq_tb_log::note("tb", $sformatf("schedule count captured %0d, counted %0d at the write", captured,
                                    capture_expected));
    void'(lq_tb_log::check(captured - capture_expected <= 60 && capture_expected - captured <= 60, "tb",
                           $sformatf("captured schedule count %0d differs from %0d by more than 60 ns", captured,
                                     capture_expected)));
  endtask

  // ==========================================================================
  // Gate lists
  // ==========================================================================
  function string gate_reg(int port, string name);
    return $sformatf("LQ_UNIT_GATE + LQ_GATE_PORT(%0d) + LQ_GATE_%s", port, name);
  endfunction

  task gate_list(int port, bit [7:0] masks[$], longint intervals[$], longint base, longint cycle,
                 longint extension, longint change);
    bit [31:0] status;
    foreach (masks[i]) begin
      reg_write(gate_reg(port, "LIST_ADDR"), i);
      reg_write(gate_reg(port, "LIST_MASK"), masks[i]);
      reg_write(gate_reg(port, "LIST_IVL"), 32'(intervals[i]));
      reg_write(gate_reg(port, "LIST_CMD"), 1);
      wait_not_busy(gate_reg(port, "LIST_STATUS"), status);
    end
    reg_write(gate_reg(port, "ADMIN_LEN"), masks.size());
    reg_write(gate_reg(port, "ADMIN_BASE_LO"), base[31:0]);
    reg_write(gate_reg(port, "ADMIN_BASE_HI"), base[63:32]);
    reg_write(gate_reg(port, "ADMIN_CYCLE"), 32'(cycle));
    reg_write(gate_reg(port, "ADMIN_EXT"), 32'(extension));
    reg_write(gate_reg(port, "CHANGE_LO"), change[31:0]);
    reg_write(gate_reg(port, "CHANGE_HI"), change[63:32]);
    reg_write(gate_reg(port, "CMD"), 1);
  endtask

  task gate_enable(int port);
    reg_write(gate_reg(port, "CTRL"), 32'h0000_FF01);
  endtask

  task gate_status(int port, output bit [31:0] status);
    reg_read(gate_reg(port, "STATUS"), status);
  endtask

  // After a change time has passed: no change pending, the new cycle time
  // operational and GATE_SWITCH raised (interface specification, 10.2).
  task check_switched(int port, longint cycle, string what);
    bit [31:0] data;
    gate_status(port, data);
    void'(lq_tb_log::check(data[0] == 0, "tb", $sformatf("port %0d: change still pending after %s", port, what)));
    reg_read(gate_reg(port, "OPER_CYCLE"), data);
    void'(lq_tb_log::check(data == 32'(cycle), "tb", $sformatf(
                           "port %0d: operational cycle %0d after %s, expected %0d", port, data, what, cycle)));
    reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
    void'(lq_tb_log::check(data[6], "tb", $sformatf("GATE_SWITCH not raised after %s", what)));
    reg_write("LQ_UNIT_CSR + LQ_IRQ_STATUS", 32'h40);
  endtask

  // Polls the current gate states of LQ_GATE_STATUS until the count reaches
  // limit and compares each class with the model wherever the model's state
  // is the same from the read's address handshake to its data. With a
  // stretch given (counts from and to), some of the compared states must lie
  // wholly inside it.
  task watch_gates(int port, longint limit, longint stretch_from = 0, longint stretch_to = 0);
    bit [31:0] data;
    int        compared;
    int        wrong;
    int        stretch_count;
    while (sched_now() < limit) begin
      longint from_ps = now_ps() - 10000;
      longint from_count = sched_now() - 10;
      longint to_ps;
      gate_status(port, data);
      to_ps = now_ps() + 10000;
      for (int klass = 0; klass < 8; klass++) begin
        int state = lq_ref_sched_gate(port, klass, from_ps);
        if (state == 2 || state != lq_ref_sched_gate(port, klass, to_ps)) continue;
        if (state != lq_ref_sched_gate(port, klass, (from_ps + to_ps) / 2)) continue;
        compared++;
        if (from_count >= stretch_from && sched_now() + 10 < stretch_to) stretch_count++;
        if (data[8+klass] != state[0]) begin
          wrong++;
          if (wrong <= 5)
            lq_tb_log::error("tb", $sformatf("port %0d class %0d gate %0d at %0.1f ns, model %0d", port, klass,
                                             data[8+klass], to_ps / 1000.0, state));
        end
      end
    end
    lq_tb_log::note("tb", $sformatf("port %0d: %0d gate states compared with the model, %0d differ", port, compared,
                                    wrong));
    void'(lq_tb_log::check(compared > 0, "tb", "no gate state was compared"));
    if (stretch_to > stretch_from) begin
      lq_tb_log::note("tb", $sformatf("port %0d: %0d of them between the counts %0d and %0d", port, stretch_count,
                                      stretch_from, stretch_to));
      void'(lq_tb_log::check(stretch_count > 0, "tb", $sformatf(
                             "port %0d: no gate state compared between the counts %0d and %0d", port, stretch_from,
                             stretch_to)));
    end
  endtask

  task check_pending(int port, string what);
    bit [31:0] data;
    gate_status(port, data);
    void'(lq_tb_log::check(data[0] == 1, "tb", $sformatf("port %0d: change no longer pending %s", port, what)));
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================
  function int rx_backlog(int port);
    if (port < GMII_PORTS) return gmii_rx[port].pending.num() + gmii_rx[port].busy;
    return xgmii_rx[port-GMII_PORTS].pending.num() + xgmii_rx[port-GMII_PORTS].busy;
  endfunction

  // Class c frame in VLAN 1 at PCP c. VLAN 1 is untagged on every port, so
  // the tag is removed at egress and the stored egress length is four bytes
  // shorter than the stored ingress length.
  function lq_frame class_frame(int length, int destination, int source, int klass);
    return make_frame(length, station(destination), station(source), PCP_VID, klass);
  endfunction

  function int egress_length(int length);
    return length - 8;
  endfunction

  // Back-to-back best-effort frames from source to destination until the
  // flows are stopped, never more than one frame queued in the PHY model.
  // A flow also waits while flow_queue_limit frames are owed at the
  // destination, when a test or +flow_queue=N sets it (0 for no limit), so
  // that a gated egress has no long backlog left to drain at the end.
  //
  // The count is read without moving the model's time on. A frame reaches
  // the model only once it has ended at the pins, so a time reported while
  // it is on the wire would put its start in the past.
  function bit flow_held(int source, int destination);
    if (rx_backlog(source) > 1) return 1;
    return flow_queue_limit > 0 && lq_ref_pending(destination) >= flow_queue_limit;
  endfunction

  task best_effort_flow(int source, int destination, int shortest, int longest);
    lq_random flow_draw = stream($sformatf("flow%0d_%0d", source, destination));
    flows_running++;
    while (!flows_stop) begin
      while (flow_held(source, destination) && !flows_stop) #(source < GMII_PORTS ? 200ns : 40ns);
      if (flows_stop) break;
      send(source, make_frame(lq_random::pick(flow_draw, shortest, longest), station(destination), station(source),
                              .payload_draw(flow_draw)));
      #1ns;
    end
    flows_running--;
  endtask

  task start_flow(int source, int destination, int shortest = 64, int longest = 1518);
    fork
      best_effort_flow(source, destination, shortest, longest);
    join_none
    #0;
  endtask

  task stop_flows();
    flows_stop = 1;
    while (flows_running != 0) #(100ns);
    flows_stop = 0;
  endtask

  // The serial that make_frame writes after the EtherType, at byte 14 of an
  // untagged egress frame.
  function int serial_of(lq_frame frame, int offset);
    if (frame.data.size() < offset + 4) return -1;
    return {frame.data[offset], frame.data[offset+1], frame.data[offset+2], frame.data[offset+3]};
  endfunction

  function lq_frame find_tx(int port, lq_frame sent);
    int     serial = serial_of(sent, sent.data.size() > 18 && sent.data[12] == 8'h81 ? 18 : 14);
    lq_frame seen[$];
    seen = port < GMII_PORTS ? gmii_tx[port].frames : xgmii_tx[port-GMII_PORTS].frames;
    for (int i = seen.size() - 1; i >= 0; i--) if (serial_of(seen[i], 14) == serial) return seen[i];
    return null;
  endfunction

  function realtime port_clock(int port);
    return port < GMII_PORTS ? 8.0 : 6.4;
  endfunction

  function realtime byte_time(int port);
    return port < GMII_PORTS ? 8.0 : 0.8;
  endfunction

  // Common start: ports learned, the time base set and counted.
  task sched_setup(longint start_time);
    flow_queue_limit = 0;
    void'($value$plusargs("flow_queue=%d", flow_queue_limit));
    power_up();
    fork
      track_schedule();
    join_none
    vlan_all(11'h3FF);
    learn_ports(11'h3FF);
    time_set(start_time);
    set_operand = start_time;
    repeat (20) @(posedge ctl.clk);
    time_capture_check();
  endtask

  // A change time at least 40 us ahead, past the range the gates scan ahead.
  function longint change_ahead(longint cycle, longint ahead = 40000);
    return sched_now() + ahead + draw_range(0, int'(cycle - 1));
  endfunction

  // ==========================================================================
  // Launch results
  // ==========================================================================
  // Held launches against the launch latency of the interface specification,
  // section 12.3, which the model checks frame by frame. The worst error and
  // the spread are reported here.
  function void report_launches(int kind, int least);
    longint low;
    longint high;
    longint mean;
    longint nominal;
    int     count = lq_ref_sched_launches(kind, low, high, mean, nominal);
    real    spread = lq_ref_sched_launch_spread(kind) / 1000.0;
    real    worst;
    string  what = kind == 0 ? "1G" : "10G";
    if (count == 0) begin
      lq_tb_log::error("tb", $sformatf("%s: no held launch was measured", what));
      return;
    end
    worst = (high - nominal > nominal - low ? high - nominal : nominal - low) / 1000.0;
    lq_tb_log::note("tb", $sformatf(
                    "%s held launches: %0d, SFD after window open %0.3f to %0.3f ns, mean %0.3f ns, spread %0.3f ns",
                    what, count, low / 1000.0, high / 1000.0, mean / 1000.0, (high - low) / 1000.0));
    lq_tb_log::note("tb", $sformatf("%s worst launch error against %0.1f ns: %0.3f ns (target %0.3f ns)", what,
                                    nominal / 1000.0, worst, spread));
    void'(lq_tb_log::check(count >= least, "tb", $sformatf("%s: %0d held launches measured, expected at least %0d",
                                                           what, count, least)));
    void'(lq_tb_log::check(worst <= spread, "tb", $sformatf("%s: worst launch error %0.3f ns", what, worst)));
  endfunction

  // ==========================================================================
  // Launch target under full best-effort load
  // ==========================================================================
  // Port 1 (1G) and port 9 (10G) run lists with a class 7 window and a
  // best-effort window. Every GMII port sends to the next one at line rate
  // and the XGMII ports to each other, so every egress is fully loaded.
  // Class 7 frames ride on the XGMII ingress streams, one a cycle, posted
  // well before their window. Best-effort frames run to 1,522 bytes on every
  // port, so each best-effort window is sized from the planned occupancy of
  // the longest one (an untagged 1,522-byte frame keeps 1,518 bytes at
  // egress) plus 1 us. A shorter window would hold a long head for good.
  //
  // Each flow waits while LAUNCH_QUEUE frames are owed at its egress. A
  // flow refills at the line rate its egress drains at, and one frame of
  // up to 1,542 byte times comes in while at most 19 of the shortest leave,
  // so the queue does not run dry and every egress stays fully loaded. The
  // bound keeps the gated backlog far below the admission threshold, where
  // the model leaves frames free, and short enough to drain at the end.
  localparam int LAUNCH_QUEUE = 24;

  lq_frame held_1g  [$];
  lq_frame held_10g [$];
  lq_frame no_frames[$];

  task test_sched_launch(int windows_1g);
    longint window_1g = 2000;
    longint window_10g = 1000;
    longint best_effort_1g = lq_ref_sched_occupancy(1, 1518) / 1000 + 1000;
    longint best_effort_10g = lq_ref_sched_occupancy(9, 1518) / 1000 + 1000;
    longint cycle_1g = window_1g + best_effort_1g;
    longint cycle_10g = window_10g + best_effort_10g;
    longint start_1g;
    longint start_10g;
    longint finish;
    longint drain_ns;
    power_up_sched();
    if (!$test$plusargs("flow_queue=")) flow_queue_limit = LAUNCH_QUEUE;
    lq_tb_log::note("tb", $sformatf("cycles of %0d ns (1G) and %0d ns (10G), best-effort windows of %0d and %0d ns",
                                    cycle_1g, cycle_10g, best_effort_1g, best_effort_10g));
    start_1g  = change_ahead(cycle_1g);
    start_10g = change_ahead(cycle_10g);
    gate_list(1, '{8'h80, 8'h7F}, '{window_1g, best_effort_1g}, start_1g, cycle_1g, 0, start_1g);
    gate_list(9, '{8'h80, 8'h7F}, '{window_10g, best_effort_10g}, start_10g, cycle_10g, 0, start_10g);
    gate_enable(1);
    gate_enable(9);

    for (int port = 0; port < GMII_PORTS; port++) start_flow(port, (port + 1) % GMII_PORTS, 64, 1522);
    start_flow(8, 9, 64, 1522);
    start_flow(9, 8, 64, 1522);

    // One frame of the longest length into each scheduled port and uplink,
    // because a port with a long cycle sees too few random lengths for one
    // of them to be sure.
    send(0, make_frame(1522, station(1), station(0)));
    send(8, make_frame(1522, station(9), station(8)));
    send(9, make_frame(1522, station(8), station(9)));

    finish = start_1g + windows_1g * cycle_1g;
    fork
      for (longint open = start_1g + cycle_1g; open < finish; open += cycle_1g) begin
        wait_sched(open - 5000);
        held_1g.push_back(class_frame($urandom_range(64, 200), 1, 9, 7));
        send(9, held_1g[$]);
      end
      for (longint open = start_10g + cycle_10g; open < finish; open += cycle_10g) begin
        wait_sched(open - 3000);
        held_10g.push_back(class_frame($urandom_range(64, 200), 9, 8, 7));
        send(8, held_10g[$]);
      end
    join
    wait_sched(finish);
    stop_flows();

    // drain bound at the end
    // Every best-effort window passes at least one frame, because it holds
    // the longest. A gated port is left with the owed frames, two more from
    // its ingress PHY and its class 7 frame, one cycle each.
    if (flow_queue_limit > 0) begin
      drain_ns = longint'(flow_queue_limit + 3) * (cycle_1g > cycle_10g ? cycle_1g : cycle_10g);
      lq_tb_log::note("tb", $sformatf("end check waits up to %0d ns for %0d frames a port, one a cycle", drain_ns,
                                      flow_queue_limit + 3));
      end_check(.timeout(drain_ns * 1ns));
    end else end_check();
    report_longest(1, held_1g);
    report_longest(8, no_frames);
    report_longest(9, held_10g);
    report_launches(0, windows_1g / 2);
    report_launches(1, windows_1g);
  endtask

  // The longest frame that left the port, which must be 1,522 bytes for the
  // test to have run the longest best-effort frames there, and the held class
  // 7 frames that followed a frame of 1,000 bytes or more within 1 us.
  function void report_longest(int port, lq_frame held[$]);
    lq_frame seen[$] = port < GMII_PORTS ? gmii_tx[port].frames : xgmii_tx[port-GMII_PORTS].frames;
    int      longest;
    int      behind_long;
    foreach (seen[i]) if (seen[i].data.size() + 4 > longest) longest = seen[i].data.size() + 4;
    foreach (held[h]) begin
      lq_frame frame = find_tx(port, held[h]);
      if (frame == null || frame.index == 0) continue;
      if (seen[frame.index-1].data.size() + 4 >= 1000 && frame.start_time - seen[frame.index-1].end_time < 1000.0)
        behind_long++;
    end
    lq_tb_log::note("tb", $sformatf("port %0d: longest frame %0d bytes, %0d held class 7 frames right behind a frame of 1,000 bytes or more",
                                    port, longest, behind_long));
    void'(lq_tb_log::check(longest == 1522, "tb", $sformatf("port %0d: no frame of 1,522 bytes left", port)));
  endfunction

  task power_up_sched();
    sched_setup(64'd1_000_000_000 + 64'(draw_range(0, 999_999)));
  endtask

  // ==========================================================================
  // Mean held launch at random window phases
  // ==========================================================================
  // Every Ethernet port runs a list of class 7 windows that each hold one
  // frame of 64 to 100 bytes, and each window is followed by a closed gap
  // of a fixed part and a part drawn to the nanosecond from 0 to 999 ns.
  // The schedule count reaches whole nanoseconds at phases of the core
  // clock that repeat only every 3,000 ns (999 cycles), so 1,000
  // consecutive nanoseconds place a window anywhere in a core cycle, and
  // anywhere in a port clock. One class 7 frame is sent ahead of every
  // window, from a source port of the same speed, and no other frame is
  // sent. The model checks the launch band on every frame.
  localparam int  PHASE_DRAW_NS    = 1000;
  localparam real MEAN_ERROR_LIMIT = 0.3;

  task test_sched_phase(int windows_1g, int windows_10g, int cycles);
    longint opens[ETH_PORTS][$];
    longint window[2];
    longint shortest = 0;
    longint longest = 0;
    int     sent[2];
    longint finish = 0;
    int     delay = bus.max_delay;
    power_up_sched();

    // one frame of up to 100 bytes and a port clock, never two of 64 bytes
    foreach (window[kind])
      window[kind] = (lq_ref_sched_occupancy(kind * GMII_PORTS, egress_length(100)) + 999) / 1000 +
          longint'(port_clock(kind * GMII_PORTS));

    // lists
    // The bus runs without random delays here, because the lead of the
    // last request sets the length of the run.
    bus.max_delay = 0;
    for (int port = 0; port < ETH_PORTS; port++) begin
      int       kind = port < GMII_PORTS ? 0 : 1;
      int       windows = kind == 0 ? windows_1g : windows_10g;
      longint   closed = kind == 0 ? 300 : 100;
      longint   cycle = 0;
      longint   start;
      longint   offsets[$];
      bit [7:0] masks[$];
      longint   intervals[$];
      for (int index = 0; index < windows; index++) begin
        longint gap = closed + draw_range(0, PHASE_DRAW_NS - 1);
        offsets.push_back(cycle);
        masks.push_back(8'h80);
        masks.push_back(8'h7F);
        intervals.push_back(window[kind]);
        intervals.push_back(gap);
        cycle += window[kind] + gap;
      end
      start = change_ahead(cycle);
      gate_list(port, masks, intervals, start, cycle, 0, start);
      gate_enable(port);
      for (int round = 0; round < cycles; round++)
        foreach (offsets[index]) opens[port].push_back(start + round * cycle + offsets[index]);
      sent[kind] += opens[port].size();
      if (start + cycles * cycle > finish) finish = start + cycles * cycle;
      if (shortest == 0 || cycle < shortest) shortest = cycle;
      if (cycle > longest) longest = cycle;
    end
    bus.max_delay = delay;
    lq_tb_log::note("tb", $sformatf("class 7 windows of %0d ns (1G) and %0d ns (10G), cycles of %0d to %0d ns",
                                    window[0], window[1], shortest, longest));
    check_phases(opens);

    // class 7 frames
    // Each frame is sent 3 us (1G) or 1.5 us (10G) ahead of its window, so
    // that it is committed over 1 us before the window opens.
    for (int port = 0; port < ETH_PORTS; port++) begin
      fork
        automatic int     destination = port;
        automatic int     source = port < GMII_PORTS ? (port + 1) % GMII_PORTS : 17 - port;
        automatic longint lead = port < GMII_PORTS ? 3000 : 1500;
        for (int index = 0; index < opens[destination].size(); index++) begin
          wait_sched(opens[destination][index] - lead);
          send(source, class_frame($urandom_range(64, 100), destination, source, 7));
        end
      join_none
    end
    wait_sched(finish);
    end_check();

    // results
    report_launches(0, sent[0] - GMII_PORTS);
    report_launches(1, sent[1] - XGMII_PORTS);
    check_launch_mean(0);
    check_launch_mean(1);
  endtask

  // Window opens by third of the core cycle in which the schedule count
  // reaches them, counted from the set, where the count starts on a core
  // edge. Each third must hold at least a fifth of the windows.
  function void check_phases(longint opens[ETH_PORTS][$]);
    real period = 3.0 + real'(ADDEND_FRAC) / 4294967296.0;
    int  thirds[3];
    int  total;
    for (int port = 0; port < ETH_PORTS; port++) begin
      for (int index = 0; index < opens[port].size(); index++) begin
        real cycles = real'(opens[port][index] - set_operand) / period;
        int  third = int'($floor((cycles - $floor(cycles)) * 3.0));
        thirds[third > 2 ? 2 : third]++;
        total++;
      end
    end
    lq_tb_log::note("tb", $sformatf("window opens by third of the core cycle: %0d, %0d, %0d", thirds[0], thirds[1],
                                    thirds[2]));
    foreach (thirds[third])
      void'(lq_tb_log::check(thirds[third] * 5 >= total, "tb", $sformatf(
                             "%0d of %0d window opens in third %0d of the core cycle", thirds[third], total, third)));
  endfunction

  // The mean held launch of a port kind against the nominal latency. With
  // the crossing spread evenly over a core cycle and the edge to the SFD
  // evenly over its 8 ns (1G) or 6.4 ns (10G), the deviation of one launch
  // is the root of the sum of their squares over 12. The mean must lie
  // within three standard errors of that deviation, plus 1.5 ps because
  // half a core cycle exceeds the 1.5 ns of the crossing, plus a drift of
  // 100 ppm of the latency. The measured standard error must be below 0.3 ns.
  function void check_launch_mean(int kind);
    longint low;
    longint high;
    longint mean;
    longint nominal;
    int     count = lq_ref_sched_launches(kind, low, high, mean, nominal);
    real    deviation = $sqrt(lq_ref_sched_launch_variance(kind)) / 1000.0;
    real    edge_range = kind == 0 ? 8.0 : 6.4;
    real    expected = $sqrt((3.003 * 3.003 + edge_range * edge_range) / 12.0);
    real    error;
    real    offset;
    real    bound;
    string  what = kind == 0 ? "1G" : "10G";
    if (count < 2) begin
      lq_tb_log::error("tb", $sformatf("%s: %0d held launches, too few for a mean", what, count));
      return;
    end
    error  = deviation / $sqrt(count);
    offset = (mean - nominal) / 1000.0;
    bound  = 3.0 * expected / $sqrt(count) + 0.0015 + nominal * 1.0e-7;
    lq_tb_log::note("tb", $sformatf(
                    "%s held launch mean %0.3f ns, standard deviation %0.3f ns (%0.3f ns expected) over %0d frames, standard error %0.3f ns",
                    what, mean / 1000.0, deviation, expected, count, error));
    lq_tb_log::note("tb", $sformatf("%s mean %0.3f ns off the nominal %0.1f ns, bound %0.3f ns", what, offset,
                                    nominal / 1000.0, bound));
    void'(lq_tb_log::check(error < MEAN_ERROR_LIMIT, "tb", $sformatf(
                           "%s: standard error of the mean %0.3f ns, expected below %0.1f ns", what, error,
                           MEAN_ERROR_LIMIT)));
    void'(lq_tb_log::check(offset <= bound && -offset <= bound, "tb", $sformatf(
                           "%s: mean held launch %0.3f ns off the nominal %0.1f ns, bound %0.3f ns", what, offset,
                           nominal / 1000.0, bound)));
  endfunction

  // ==========================================================================
  // Fit rule and back-to-back launch
  // ==========================================================================
  // One cycle of 20 us holds a class 6 window just long enough for a frame
  // of length, a longer class 6 window, and a class 5 window for two frames
  // back to back with one port clock to spare. Frame A of length leaves in
  // the first window, frame B one byte longer in the second, and C and D
  // leave back to back in the third.
  task test_sched_fit(int port, int length);
    int      source = port < GMII_PORTS ? (port + 1) % GMII_PORTS : (port == 8 ? 9 : 8);
    longint  cycle = 20000;
    longint  fill;
    longint  pair;
    longint  start;
    lq_frame a;
    lq_frame b;
    lq_frame c;
    lq_frame d;
    lq_frame seen_a;
    lq_frame seen_b;
    lq_frame seen_c;
    lq_frame seen_d;
    longint  intervals[$];
    bit [7:0] masks[$];
    longint  open_ps [3];
    longint  close_ps[3];
    longint  cycle_ps;
    realtime cycle_1_at;
    power_up_sched();

    fill = (lq_ref_sched_occupancy(port, egress_length(length)) + 999) / 1000;
    pair = (lq_ref_sched_occupancy(port, egress_length(length)) + lq_ref_sched_occupancy(
        port, egress_length(length + 20)) + 999) / 1000 + longint'(port_clock(port)) + 1;
    lq_tb_log::note("tb", $sformatf("port %0d: window of %0d ns for %0d bytes, %0d ns for two frames", port, fill,
                                    length, pair));
    masks     = '{8'h40, 8'h00, 8'h40, 8'h00, 8'h20, 8'h00};
    intervals = '{fill, 3000 - fill, 3000, 2000, pair, cycle - 8000 - pair};
    start     = change_ahead(cycle);
    gate_list(port, masks, intervals, start, cycle, 0, start);
    gate_enable(port);

    // cycle 1: A and the pair, cycle 2: B
    wait_sched(start + cycle - 4000);
    a = class_frame(length, port, source, 6);
    c = class_frame(length, port, source, 5);
    d = class_frame(length + 20, port, source, 5);
    send(source, a);
    send(source, c);
    send(source, d);
    wait_sched(start + cycle);
    cycle_1_at = $realtime;
    watch_gates(port, start + 2 * cycle - 5000);
    wait_sched(start + 2 * cycle - 4000);
    b = class_frame(length + 1, port, source, 6);
    send(source, b);
    wait_sched(start + 3 * cycle);
    end_check();

    seen_a = find_tx(port, a);
    seen_b = find_tx(port, b);
    seen_c = find_tx(port, c);
    seen_d = find_tx(port, d);
    lq_tb_log::note("tb", $sformatf("cycle 1 starts at %0.3f ns; SFD less cycle start: A %0.1f, B %0.1f (next cycle), C %0.1f, D %0.1f ns",
                                    cycle_1_at, seen_a == null ? -1.0 : seen_a.sfd_time - cycle_1_at,
                                    seen_b == null ? -1.0 : seen_b.sfd_time - cycle_1_at - cycle,
                                    seen_c == null ? -1.0 : seen_c.sfd_time - cycle_1_at,
                                    seen_d == null ? -1.0 : seen_d.sfd_time - cycle_1_at));
    if (seen_a == null || seen_b == null || seen_c == null || seen_d == null) begin
      lq_tb_log::error("tb", "a frame of the fit test was not found on the wire");
      return;
    end

    // windows of cycle 1 for A, C, D and of cycle 2 for B, as the model has them
    open_ps[0] = lq_ref_sched_window(port, 6, lq_scoreboard::to_ps(seen_a.sfd_time) - 3000000, close_ps[0]);
    open_ps[1] = lq_ref_sched_window(port, 6, close_ps[0], close_ps[1]);
    open_ps[2] = lq_ref_sched_window(port, 5, open_ps[0], close_ps[2]);
    lq_tb_log::note("tb", $sformatf("A SFD %0.1f ns after the first window opens, C %0.1f ns after the third",
                                    seen_a.sfd_time - open_ps[0] / 1000.0, seen_c.sfd_time - open_ps[2] / 1000.0));
    void'(lq_tb_log::check(lq_scoreboard::to_ps(seen_a.sfd_time) < open_ps[1], "tb", $sformatf(
                           "frame A of %0d bytes, which fills its window exactly, did not leave in it", length)));
    cycle_ps = lq_scoreboard::to_ps(seen_b.sfd_time) - lq_scoreboard::to_ps(seen_a.sfd_time);
    void'(lq_tb_log::check(cycle_ps > (cycle + 3000 - fill) * 1000 - 1000000 && cycle_ps < (cycle + 3000) * 1000 +
                           1000000, "tb", $sformatf(
                           "frame B of %0d bytes left %0.1f ns after A, not in the second window of the next cycle",
                           length + 1, cycle_ps / 1000.0)));
    void'(lq_tb_log::check(seen_c.sfd_time < seen_d.sfd_time, "tb", "C and D out of order"));
    void'(lq_tb_log::check(seen_d.start_time - seen_c.end_time <= 12 * byte_time(port) + 2 * port_clock(port), "tb",
                           $sformatf("D started %0.1f ns after C ended, not back to back",
                                     seen_d.start_time - seen_c.end_time)));
    void'(lq_tb_log::check(lq_scoreboard::to_ps(seen_d.sfd_time) < close_ps[2] + 2000000, "tb",
                           "D did not leave in the window of C"));
  endtask

  // ==========================================================================
  // List changes
  // ==========================================================================
  // List A (class 7 window, 10 us) and list B (class 6 window, 7 us) take
  // turns on port 3: first a cut in mid-cycle, then a change 1 us before the
  // end of the running cycle, then one 1 us after a cycle start, both within
  // a cycle extension of 3 us. Best-effort frames and the scheduled frames
  // of both classes run throughout. Each request is written at least 40 us
  // before its change time, so that the change time is the one written.
  // +extra_cycles=N runs N more cycles of each list between the changes.
  task scheduled_sender(int source, int port, int klass, longint period);
    flows_running++;
    while (!sender_stop[klass]) begin
      send(source, class_frame($urandom_range(64, 100), port, source, klass));
      wait_sched(sched_now() + period);
    end
    flows_running--;
  endtask

  task test_sched_change();
    int     port = 3;
    int     source = 4;
    longint cycle_a = 10000;
    longint cycle_b = 7000;
    longint change;
    longint base;
    int     extra = 0;
    void'($value$plusargs("extra_cycles=%d", extra));
    power_up_sched();
    if (!$test$plusargs("flow_queue=")) flow_queue_limit = 4;
    start_flow(5, port, 64, 300);

    change = change_ahead(cycle_a);
    gate_list(port, '{8'h80, 8'h01}, '{3000, 7000}, change, cycle_a, 0, change);
    gate_enable(port);
    fork
      scheduled_sender(source, port, 7, 20000);
      scheduled_sender(source, port, 6, 14000);
    join_none
    wait_sched(change + 1000);
    check_switched(port, cycle_a, "the first change");

    // cut in mid-cycle
    base = change + (4 + extra) * cycle_a + 4000;
    gate_list(port, '{8'h40, 8'h01}, '{2500, 4500}, base, cycle_b, 3000, base);
    check_pending(port, "before the mid-cycle change");
    wait_sched(base + 1000);
    check_switched(port, cycle_b, "the mid-cycle change");

    // the running B cycle ends 1 us after the change time
    change = base + (5 + extra) * cycle_b + 6000;
    gate_list(port, '{8'h80, 8'h01}, '{3000, 7000}, change, cycle_a, 3000, change);
    wait_sched(change + cycle_b + 1000);
    check_switched(port, cycle_a, "the change within the extension before a cycle end");

    // 1 us after an A cycle start, which would leave a short last cycle
    base = change + 5 * cycle_a + 1000;
    gate_list(port, '{8'h40, 8'h01}, '{2500, 4500}, base, cycle_b, 3000, base);
    wait_sched(base - 2 * cycle_a);
    sender_stop[7] = 1;
    wait_sched(base + cycle_a + 1000);
    check_switched(port, cycle_b, "the change 1 us after a cycle start");
    wait_sched(base + (3 + extra) * cycle_b);
    sender_stop[6] = 1;
    stop_flows();
    end_check();
    report_launches(0, 8);
  endtask

  // ==========================================================================
  // Time steps
  // ==========================================================================
  // Port 5 (1G) holds one class 7 frame for a window 1.2 us after the step
  // and nothing else, so the step surely discards it. Port 8 (10G) has
  // best-effort traffic and scheduled frames at once, so its discards are a
  // range. After each step a class 7 frame for port 5 must leave in the first
  // window of the restarted list. The test draws from the testbench's own
  // streams, so every simulator runs the same frames for one seed, or from
  // the simulator's generator with +simulator_draws.
  task test_sched_step();
    longint    cycle_1g = 10000;
    longint    cycle_10g = 5000;
    longint    start_1g;
    longint    start_10g;
    longint    offsets[2] = '{-5000, 5000};
    bit [31:0] drops;
    bit [31:0] data;
    if (!$test$plusargs("simulator_draws")) own_draws();
    power_up_sched();
    start_1g  = change_ahead(cycle_1g);
    start_10g = change_ahead(cycle_10g);
    gate_list(5, '{8'h80, 8'h01}, '{1500, cycle_1g - 1500}, start_1g, cycle_1g, 0, start_1g);
    gate_list(8, '{8'h80, 8'h01}, '{1000, cycle_10g - 1000}, start_10g, cycle_10g, 0, start_10g);
    gate_enable(5);
    gate_enable(8);
    start_flow(9, 8, 64, 1518);
    wait_sched(start_1g + 2 * cycle_1g);

    foreach (offsets[i]) begin
      longint  open = start_1g + ((sched_now() - start_1g) / cycle_1g + 2) * cycle_1g;
      longint  first_open;
      longint  first_close;
      lq_frame held;
      lq_frame after;
      lq_frame seen;
      realtime sent_at;
      time_step(offsets[i]);
      held = class_frame(draw_range(64, 128), 5, 6, 7);
      wait_sched(open - 5000);
      send(6, held);
      send(9, class_frame(100, 8, 9, 7));
      wait_sched(open - 1200);
      time_step_go();
      lq_tb_log::note("tb", $sformatf("step of %0d ns written 1.2 us before a class 7 window of port 5", offsets[i]));
      time_wait_done();
      after = class_frame(80, 5, 6, 7);
      send(6, after);
      sent_at = $realtime;

      // The held frame is queued ahead of the later one, so it would have
      // left first. With +step_early the wait ends 2 us after the later
      // frame has left, which moves the second step against the traffic of
      // port 8 and fails (known issues).
      if ($test$plusargs("step_early")) begin
        while ($realtime < sent_at + 28us && find_tx(5, after) == null) #(100ns);
        #(2us);
      end else #(30us);
      void'(lq_tb_log::check(find_tx(5, held) == null, "tb", "the held frame of port 5 left after the step"));
      seen = find_tx(5, after);
      first_open = lq_ref_sched_window(5, 7, lq_scoreboard::to_ps(sent_at) + 1000000, first_close);
      if (seen == null) lq_tb_log::error("tb", "port 5 sent nothing in the first window after the step");
      else
        void'(lq_tb_log::check(lq_scoreboard::to_ps(seen.sfd_time) < first_close + 2000000, "tb", $sformatf(
                               "port 5 resumed at %0.1f ns, after the first restarted window (%0.1f to %0.1f ns)",
                               seen.sfd_time, first_open / 1000.0, first_close / 1000.0)));
      time_capture_check();
    end

    stop_flows();
    end_check();
    reg_read("LQ_UNIT_EGR + LQ_EGR_PORT(5) + LQ_EGR_STEP_DROPS", drops);
    lq_tb_log::note("tb", $sformatf("time step drops: port 5 %0d, model at least %0d over all ports", drops,
                                    lq_ref_drops(int'(lq_regs::get("LQ_REASON_TIME_STEP")))));
    void'(lq_tb_log::check(drops == 2, "tb", $sformatf("port 5 counted %0d time step drops, expected 2", drops)));
    void'(lq_tb_log::check(lq_ref_drops(int'(lq_regs::get("LQ_REASON_TIME_STEP"))) >= 2, "tb",
                           "the model predicted fewer than two sure time step drops"));
    if (drops > 0 && lq_ref_drops(int'(lq_regs::get("LQ_REASON_TIME_STEP"))) > 0) lq_tb_log::reached("drop_TIME_STEP");
    reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
    void'(lq_tb_log::check(data[5], "tb", "TIME_STEP cause not raised"));
    report_launches(0, 2);
  endtask

  // ==========================================================================
  // Far times
  // ==========================================================================
  // The count starts just below 2^32 ns. A change is requested 3 s ahead
  // and must stay pending while the old list runs; the time is then set
  // 30 us before it. The gate states are compared from the set to 100 us
  // after the change time, some of them under the new list. The new list
  // keeps class 7 open for 50 us and closed for 2.2 s, and a frame queued
  // in the closed part must wait until a set brings the count to the next
  // cycle.
  task test_sched_far();
    int      port = 6;
    int      source = 7;
    longint  cycle_a = 10000;
    longint  cycle_b = 64'd2_200_050_000;
    longint  start;
    longint  far;
    lq_frame waiting;
    lq_frame early;
    sched_setup(64'd4_294_900_000);
    start = change_ahead(cycle_a);
    gate_list(port, '{8'h80, 8'h01}, '{1500, 8500}, start, cycle_a, 0, start);
    gate_enable(port);
    start_flow(source, port, 64, 300);
    wait_sched(start + 1000);
    check_switched(port, cycle_a, "the first change");

    far = start + 64'd3_000_000_000;
    gate_list(port, '{8'h80, 8'h01}, '{50000, 2_200_000_000}, far, cycle_b, 0, far);
    for (int i = 0; i < 6; i++) begin
      longint open = start + ((sched_now() - start) / cycle_a + 1) * cycle_a;
      wait_sched(open - 4000);
      send(source, class_frame(100, port, source, 7));
    end
    check_pending(port, "3 s before its change time");
    lq_tb_log::note("tb", $sformatf("schedule count %0d, past 2^32 ns: %0d", sched_now(), sched_now() > 64'hFFFF_FFFF));

    time_set(far - 30000);
    fork
      watch_gates(port, far + 100000, far, far + 100000);
    join_none
    wait_sched(far + 1000);
    check_switched(port, cycle_b, "the change 3 s ahead");
    early = class_frame(100, port, source, 7);
    send(source, early);
    wait_sched(far + 60000);
    waiting = class_frame(100, port, source, 7);
    send(source, waiting);
    wait_sched(far + 100000);
    void'(lq_tb_log::check(find_tx(port, early) != null, "tb", "no class 7 frame left in the 50 us window"));
    void'(lq_tb_log::check(find_tx(port, waiting) == null, "tb", "a class 7 frame left while its gate is closed for 2.2 s"));

    time_set(far + cycle_b - 30000);
    wait_sched(far + cycle_b + 10000);
    void'(lq_tb_log::check(find_tx(port, waiting) != null, "tb", "the waiting class 7 frame did not leave in the next cycle"));
    stop_flows();
    end_check();
    report_launches(0, 1);
  endtask

  // ==========================================================================
  // 10G line rate under a running list
  // ==========================================================================
  // Ports 8 and 9 send 64- and 65-byte frames to each other back to back
  // with the deficit idle count, while both egresses run a list that keeps
  // every gate open. At the start every GMII port also sends six 64-byte
  // frames, alternately to port 8 and 9, so that each uplink egress holds a
  // backlog of 24 frames more, which traffic at line rate keeps. No drop,
  // the egress rate is checked, and the last frame leaves within 3 us of its
  // arrival.
  localparam int  LINE_PRELOAD_FRAMES = 6;
  localparam real LINE_WAIT_NS        = 1000.0;
  localparam real LINE_SETTLE_NS      = 4000.0;
  localparam real LINE_CLOCK_PPM      = 100.0;
  localparam int  LINE_DEFICIT_BYTES  = 3;

  lq_frame line_sent[int];

  function void line_record(lq_frame frame);
    line_sent[serial_of(frame, 14)] = frame;
  endfunction

  task test_sched_line_10g(longint duration_ns);
    longint  cycle = 5000;
    longint  start;
    int      sent [2];
    lq_frame last [2];
    power_up_sched();
    start = change_ahead(cycle);
    gate_list(8, '{8'hFF, 8'hFF}, '{3000, 2000}, start, cycle, 0, start);
    gate_list(9, '{8'hFF, 8'hFF}, '{3000, 2000}, start, cycle, 0, start);
    gate_enable(8);
    gate_enable(9);
    wait_sched(start + 1000);
    xgmii_rx[0].start_mode = START_DIC;
    xgmii_rx[1].start_mode = START_DIC;

    // backlog from the GMII ports
    for (int port = 0; port < GMII_PORTS; port++)
      for (int count = 0; count < LINE_PRELOAD_FRAMES; count++) begin
        lq_frame frame = make_frame(64, station(GMII_PORTS + (port + count) % 2), station(port));
        line_record(frame);
        send(port, frame);
      end

    for (int side = 0; side < 2; side++) begin
      automatic int index = side;
      fork
        begin
          int source = 8 + index;
          int destination = 9 - index;
          flows_running++;
          while (sched_now() < start + duration_ns) begin
            while (rx_backlog(source) > 2) #(30ns);
            last[index] = make_frame(64 + sent[index] % 2, station(destination), station(source));
            line_record(last[index]);
            send(source, last[index]);
            sent[index]++;
          end
          flows_running--;
        end
      join_none
    end
    #0;
    while (flows_running != 0) #(100ns);
    wait_rx_idle();
    #(3us);
    for (int side = 0; side < 2; side++) begin
      lq_frame seen = find_tx(9 - side, last[side]);
      lq_tb_log::note("tb", $sformatf("port %0d: %0d frames of 64 and 65 bytes sent", 8 + side, sent[side]));
      if (seen == null) lq_tb_log::error("tb", $sformatf("port %0d: last frame not sent within 3 us", 9 - side));
      else
        lq_tb_log::note("tb", $sformatf("port %0d: last frame left %0.1f ns after its arrival", 9 - side,
                                        seen.sfd_time - last[side].end_time));
    end
    for (int uplink = 0; uplink < XGMII_PORTS; uplink++)
      check_line_rate(uplink, real'(duration_ns) - LINE_SETTLE_NS);
    end_check();
  endtask

  // Wire bytes of an uplink egress (preamble, frame and a 12-byte gap each)
  // against the time from the SFD of one frame to that of a later one, over
  // the longest run of frames that each had entered LINE_WAIT_NS before
  // the frame ahead of it left. That is far more than the 120 core cycles
  // of the interface specification, section 11.4, so every gap in the run
  // is one the egress chose. Every Ethernet port sends at line rate while it
  // has eligible frames (section 11.1), so the limit gives way only to a
  // transmit clock 100 ppm slow and to the 3 bytes that the deficit idle
  // count may still owe at the end of the run. The gaps are also summed in
  // byte times of the port's own clock, which no clock offset can excuse.
  task check_line_rate(int uplink, real least_ns);
    int      port = GMII_PORTS + uplink;
    lq_frame egress [$];
    lq_frame ingress [$];
    realtime arrivals [$];
    int      run_from = 0;
    int      run_to = 0;
    int      from = -1;
    int      arrived = 0;
    int      least_backlog = -1;
    int      most_backlog = 0;
    int      widest = 0;
    real     bytes = 0;
    real     gaps = 0;
    int      excess;
    real     span;
    real     rate;
    real     limit;

    foreach (xgmii_tx[uplink].frames[i]) begin
      int serial = serial_of(xgmii_tx[uplink].frames[i], 14);
      if (!line_sent.exists(serial)) continue;
      egress.push_back(xgmii_tx[uplink].frames[i]);
      ingress.push_back(line_sent[serial]);
      arrivals.push_back(line_sent[serial].end_time);
    end
    arrivals.sort();

    // longest run of waiting frames
    for (int i = 1; i < egress.size(); i++) begin
      if (ingress[i].end_time + LINE_WAIT_NS > egress[i-1].sfd_time) begin
        from = -1;
        continue;
      end
      if (from < 0) from = i - 1;
      if (i - from > run_to - run_from) begin
        run_from = from;
        run_to   = i;
      end
    end
    if (run_to - run_from < 20) begin
      lq_tb_log::error("tb", $sformatf("port %0d: only %0d frames in a row waited, too few to measure the rate", port,
                                       run_to - run_from));
      return;
    end

    // frames received and not yet sent at each SFD of the run, the least
    // while frames still arrive
    for (int i = run_from + 1; i <= run_to; i++) begin
      int backlog;
      while (arrived < arrivals.size() && arrivals[arrived] <= egress[i].sfd_time) arrived++;
      backlog = arrived - i;
      if (arrived < arrivals.size() && (least_backlog < 0 || backlog < least_backlog)) least_backlog = backlog;
      if (backlog > most_backlog) most_backlog = backlog;
      gaps += egress[i].gap_before;
      if (egress[i].gap_before > widest) widest = egress[i].gap_before;
    end

    for (int i = run_from; i < run_to; i++) bytes += 8 + egress[i].data.size() + 4 + 12;
    span  = egress[run_to].sfd_time - egress[run_from].sfd_time;
    rate  = bytes * 8.0 / span;
    limit = 10.0 * (1.0 - LINE_CLOCK_PPM * 1e-6) * bytes / (bytes + LINE_DEFICIT_BYTES);
    excess = int'(gaps) - 12 * (run_to - run_from);
    lq_tb_log::note("tb", $sformatf(
                    "port %0d: egress %.4f Gb/s (limit %.4f) over %0d waiting frames and %.3f us from %.1f ns, backlog %0d to %0d frames, mean gap %.3f bytes, widest %0d, %0d idle bytes beyond 12 a gap",
                    port, rate, limit, run_to - run_from, span / 1000.0, egress[run_from].sfd_time, least_backlog,
                    most_backlog, gaps / (run_to - run_from), widest, excess));
    void'(lq_tb_log::check(excess <= LINE_DEFICIT_BYTES, "tb", $sformatf(
                           "port %0d: %0d idle bytes beyond 12 a gap over %0d waiting frames, at most %0d allowed", port,
                           excess, run_to - run_from, LINE_DEFICIT_BYTES)));
    void'(lq_tb_log::check(span >= least_ns, "tb", $sformatf(
                           "port %0d: frames waited in a row for only %.3f us, at least %.3f us needed", port,
                           span / 1000.0, least_ns / 1000.0)));
    void'(lq_tb_log::check(rate >= limit, "tb", $sformatf("port %0d: egress %.4f Gb/s below %.4f Gb/s", port, rate,
                                                         limit)));
  endtask

  // ==========================================================================
  // Transmit clocks at the ppm limits
  // ==========================================================================
  // Run with +lq_tx_ppm=100 or -100. Ports 1 (1G) and 9 (10G) carry
  // back-to-back best-effort frames for be_ns, then a class 7 window. The
  // model checks that no best-effort byte overruns its gate and that the
  // scheduled frames launch at one latency.
  task test_sched_ppm(longint be_ns, int cycles);
    longint start_1g;
    longint start_10g;
    longint cycle_1g = be_ns + 3000;
    longint cycle_10g = be_ns + 2000;
    longint finish;
    power_up_sched();
    start_1g  = change_ahead(cycle_1g);
    start_10g = change_ahead(cycle_10g);
    gate_list(1, '{8'h01, 8'h80}, '{be_ns, 3000}, start_1g, cycle_1g, 0, start_1g);
    gate_list(9, '{8'h01, 8'h80}, '{be_ns, 2000}, start_10g, cycle_10g, 0, start_10g);
    gate_enable(1);
    gate_enable(9);
    start_flow(0, 1);
    start_flow(8, 9);
    finish = (start_1g > start_10g ? start_1g : start_10g) + cycles * (cycle_1g > cycle_10g ? cycle_1g : cycle_10g);
    fork
      for (longint open = start_1g + be_ns; open < finish; open += cycle_1g) begin
        wait_sched(open - 5000);
        send(2, class_frame($urandom_range(64, 200), 1, 2, 7));
      end
      for (longint open = start_10g + be_ns; open < finish; open += cycle_10g) begin
        wait_sched(open - 5000);
        send(3, class_frame($urandom_range(64, 200), 9, 3, 7));
      end
    join
    wait_sched(finish);
    stop_flows();
    end_check();
    report_launches(0, cycles - 1);
    report_launches(1, cycles - 1);
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================
  task run_sched(string name, output bit found);
    int value;
    found = 1;
    case (name)
      "sched_launch":      test_sched_launch($value$plusargs("windows=%d", value) ? value : 6);
      "sched_phase":       test_sched_phase(4, 10, $value$plusargs("cycles=%d", value) ? value : 4);
      "sched_fit_1g":      test_sched_fit(2, 100);
      "sched_fit_10g":     test_sched_fit(8, 102);
      "sched_change":      test_sched_change();
      "sched_step":        test_sched_step();
      "sched_far":         test_sched_far();
      "sched_line_10g":    test_sched_line_10g($value$plusargs("duration_ns=%d", value) ? value : 10000);
      "sched_ppm": begin
        int cycles = 3;
        void'($value$plusargs("cycles=%d", cycles));
        test_sched_ppm($value$plusargs("be_ns=%d", value) ? value : 60000, cycles);
      end
      default:             found = 0;
    endcase
  endtask
endclass
