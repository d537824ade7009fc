// ============================================================================
// lq_top_env.svh : models, scoreboard routing and tasks of the top-level bench
// ============================================================================

class lq_top_env;
  localparam int GMII_PORTS = 8;
  localparam int XGMII_PORTS = 2;
  localparam int ETH_PORTS = 10;
  localparam int HOST = 10;
  localparam int PORTS = 11;
  localparam int CHUNKS = 16384;
  // idle free count: every write engine holds two chunk numbers (spec 8.1)
  localparam int IDLE_FREE = CHUNKS - 22;
  localparam int IDLE_ATTEMPTS = 5;
  localparam int FREE_POLLS = 80;
  localparam int FREE_POLL_CYCLES = 50;
  localparam int CALENDAR_SLOTS = 42;
  localparam real CORE_PERIOD_NS = 1000.0 / 333.0;
  localparam int LATENCY_LIMIT = 120;
  localparam bit [47:0] BROADCAST = 48'hFFFF_FFFF_FFFF;

  virtual lq_top_ctl_if ctl;
  int                   has_psfp;
  int                   has_cbs;

  lq_gmii_rx_phy        gmii_rx          [GMII_PORTS];
  lq_gmii_tx_phy        gmii_tx          [GMII_PORTS];
  lq_xgmii_rx_phy       xgmii_rx         [XGMII_PORTS];
  lq_xgmii_tx_phy       xgmii_tx         [XGMII_PORTS];
  lq_axil_master        bus;
  lq_axis_source        host_source;
  lq_axis_sink          host_sink;
  lq_scoreboard         board;
  lq_pcap_writer        capture;

  mailbox #(lq_frame)   rx_seen          [PORTS];
  mailbox #(lq_frame)   tx_seen          [PORTS];
  mailbox #(lq_frame)   host_queue;
  int                   host_busy;
  int unsigned          tx_count         [PORTS];
  int unsigned          ignored_rx;
  int unsigned          ignored_tx;
  bit                   init_seen;
  int unsigned          frame_serial;
  bit                   idle_checked;
  bit                   buffer_settled;
  string                idle_exempt;

  // Own draws of the frames, the resets and every model, when a test asks
  // for them with own_draws(). Without them the simulator's generator draws.
  lq_random             draw;
  int                   draw_seed;

  // Frames that overlap a core reset, from its assertion to the end of the
  // reconfiguration, are left out because the model starts again from reset.
  realtime              core_blind_from  = -1;
  realtime              core_blind_to    = -1;
  realtime              core_release_at  = -1;
  realtime              rx_reset_at      [PORTS];
  realtime              rx_release_at    [PORTS];

  // Bytes after the SFD of the frame on each GMII transmit pin, kept for a
  // frame that a transmit reset cuts off.
  byte unsigned         tx_partial       [GMII_PORTS][$];
  bit                   tx_after_sfd     [GMII_PORTS];

  function new(virtual lq_top_ctl_if ctl, lq_axil_master bus, lq_axis_source host_source, lq_axis_sink host_sink,
               int has_psfp, int has_cbs);
    this.ctl         = ctl;
    this.bus         = bus;
    this.host_source = host_source;
    this.host_sink   = host_sink;
    this.has_psfp    = has_psfp;
    this.has_cbs     = has_cbs;
    host_queue       = new();
    board            = new("scoreboard", bus, has_psfp, has_cbs);
    for (int port = 0; port < PORTS; port++) begin
      rx_seen[port]       = new();
      tx_seen[port]       = new();
      rx_reset_at[port]   = -1;
      rx_release_at[port] = -1;
    end
  endfunction

  // Connects the observers of the PHY models built by the testbench.
  function void attach();
    for (int port = 0; port < GMII_PORTS; port++) begin
      gmii_rx[port].observer = rx_seen[port];
      gmii_tx[port].observer = tx_seen[port];
    end
    for (int port = 0; port < XGMII_PORTS; port++) begin
      xgmii_rx[port].observer = rx_seen[GMII_PORTS+port];
      xgmii_tx[port].observer = tx_seen[GMII_PORTS+port];
    end
    host_sink.observer = tx_seen[HOST];
  endfunction

  // ==========================================================================
  // Scoreboard routing
  // ==========================================================================
  function bit core_blind(lq_frame frame);
    if (core_blind_from < 0) return 0;
    if (frame.end_time < core_blind_from) return 0;
    if (core_blind_to >= 0 && frame.start_time > core_blind_to) return 0;
    return 1;
  endfunction

  // A frame cut by its port's receive reset is lost with status ABORT, and one
  // whose preamble starts within three clocks of the release is lost before
  // the crossing is usable.
  function int rx_reset_kind(int port, lq_frame frame);
    realtime period = port < GMII_PORTS ? 8.0 : 6.4;
    if (rx_reset_at[port] < 0) return -1;
    if (frame.start_time < rx_reset_at[port] && frame.end_time >= rx_reset_at[port])
      return lq_scoreboard::LOST_ABORT;
    if (frame.start_time >= rx_reset_at[port] && rx_release_at[port] < 0) return lq_scoreboard::LOST_RESTART;
    if (frame.start_time >= rx_reset_at[port] && frame.start_time <= rx_release_at[port] + 3 * period)
      return lq_scoreboard::LOST_RESTART;
    return -1;
  endfunction

  task forward_rx(int port);
    lq_frame frame;
    int      kind;
    forever begin
      rx_seen[port].get(frame);
      if (core_blind(frame)) begin
        ignored_rx++;
        continue;
      end
      kind = rx_reset_kind(port, frame);
      if (kind >= 0) begin
        lq_tb_log::note("tb", $sformatf("port %0d: frame %s lost to the receive reset (kind %0d)", port,
                                        frame.name, kind));
        board.rx_lost(port, kind);
        continue;
      end
      board.rx(frame);
    end
  endtask

  task forward_tx(int port);
    lq_frame frame;
    forever begin
      tx_seen[port].get(frame);
      if (core_blind(frame)) begin
        ignored_tx++;
        if (core_release_at >= 0 && frame.start_time > core_release_at)
          lq_tb_log::error("tb", $sformatf("port %0d: frame %s sent before the switch was set up again", port,
                                           frame.name));
        continue;
      end
      tx_count[port]++;
      board.tx(frame);
    end
  endtask

  // Host frames are reported once the last beat is accepted.
  task run_host();
    lq_frame frame;
    forever begin
      host_queue.get(frame);
      host_busy = 1;
      host_source.send(frame);
      if (!core_blind(frame)) board.rx_host(frame);
      else ignored_rx++;
      host_busy = 0;
    end
  endtask

  function void own_draws();
    draw_seed = 1;
    void'($value$plusargs("seed=%d", draw_seed));
    draw             = new("env", draw_seed);
    bus.write_draw   = new("axil_write", draw_seed);
    bus.read_draw    = new("axil_read", draw_seed);
    host_source.draw = new("s_axis", draw_seed);
    host_sink.draw   = new("m_axis", draw_seed);
    foreach (gmii_rx[port]) gmii_rx[port].draw = new(gmii_rx[port].name, draw_seed);
    foreach (xgmii_rx[port]) xgmii_rx[port].draw = new(xgmii_rx[port].name, draw_seed);
  endfunction

  function int unsigned draw_range(int unsigned low, int unsigned high);
    return lq_random::pick(draw, low, high);
  endfunction

  // A stream for one process, none without own draws
  function lq_random stream(string name);
    lq_random result;
    if (draw != null) result = new(name, draw_seed);
    return result;
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================
  task count_cycles();
    forever begin
      @(posedge ctl.clk or negedge ctl.rst_n);
      if (ctl.rst_n !== 1'b1) ctl.core_cycles <= 0;
      else ctl.core_cycles <= ctl.core_cycles + 1;
    end
  endtask

  task watch_tx_partial(int port);
    virtual lq_gmii_if vif = gmii_tx[port].vif;
    bit                in_frame;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1 || vif.valid !== 1'b1) begin
        in_frame           = 0;
        tx_after_sfd[port] = 0;
      end else begin
        if (!in_frame) begin
          in_frame           = 1;
          tx_after_sfd[port] = 0;
          tx_partial[port].delete();
        end
        if (tx_after_sfd[port]) tx_partial[port].push_back(vif.data);
        else if (vif.data == SFD_BYTE) tx_after_sfd[port] = 1;
      end
    end
  endtask

  // ==========================================================================
  // Models
  // ==========================================================================
  task start_models();
    for (int port = 0; port < GMII_PORTS; port++) begin
      automatic int index = port;
      fork
        gmii_rx[index].run();
        gmii_tx[index].run();
      join_none
    end
    for (int port = 0; port < XGMII_PORTS; port++) begin
      automatic int index = port;
      fork
        xgmii_rx[index].run();
        xgmii_tx[index].run();
      join_none
    end
    for (int port = 0; port < PORTS; port++) begin
      automatic int index = port;
      fork
        forward_rx(index);
        forward_tx(index);
      join_none
    end
    fork
      host_sink.run();
      run_host();
      count_cycles();
    join_none
    for (int port = 0; port < GMII_PORTS; port++) begin
      automatic int index = port;
      fork
        watch_tx_partial(index);
      join_none
    end
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================
  function bit [15:0] address_of(string expression);
    return 16'(lq_regs::get(expression));
  endfunction

  task reg_write(string expression, bit [31:0] data, bit [1:0] expected = AXI_OKAY);
    board.write_reg(expression, data, expected);
  endtask

  task reg_read(string expression, output bit [31:0] data, input bit [1:0] expected = AXI_OKAY);
    bus.read_reg(expression, data, expected);
  endtask

  // Polls a status register until bit 0 (busy) clears.
  // A table operation ends within 64 core cycles, a MAC table flush within
  // 16,384 (spec 15.2); the reads themselves take a few cycles each.
  task wait_not_busy(string expression, output bit [31:0] status, input int reads = 200);
    for (int attempt = 0; attempt < reads; attempt++) begin
      reg_read(expression, status);
      if (!status[0]) return;
    end
    lq_tb_log::error("tb", $sformatf("%s still busy after %0d reads", expression, reads));
  endtask

  task vlan_set(int vid, bit [10:0] members, bit [10:0] untagged);
    bit [31:0] status;
    reg_write("LQ_UNIT_FWD + LQ_VLAN_ADDR", 32'(vid));
    reg_write("LQ_UNIT_FWD + LQ_VLAN_DATA", {5'd0, untagged, 5'd0, members});
    reg_write("LQ_UNIT_FWD + LQ_VLAN_CMD", 32'd1);
    wait_not_busy("LQ_UNIT_FWD + LQ_VLAN_STATUS", status);
  endtask

  task mac_table(int operation, bit [47:0] mac, int vid, bit [15:0] data, output bit [31:0] status);
    reg_write("LQ_UNIT_FWD + LQ_MACT_KEY0", mac[31:0]);
    reg_write("LQ_UNIT_FWD + LQ_MACT_KEY1", {4'd0, 12'(vid), mac[47:32]});
    reg_write("LQ_UNIT_FWD + LQ_MACT_DATA", 32'(data));
    reg_write("LQ_UNIT_FWD + LQ_MACT_CMD", 32'(operation));
    wait_not_busy("LQ_UNIT_FWD + LQ_MACT_STATUS", status,
                  (operation == int'(lq_regs::get("LQ_TBL_OP_FLUSH"))) ? 3000 : 200);
  endtask

  // Static unicast entry: port, static and valid flags.
  task mac_static(bit [47:0] mac, int vid, int port);
    bit [31:0] status;
    mac_table(lq_regs::get("LQ_TBL_OP_INSERT"), mac, vid, 16'(port) | 16'h2000 | 16'h8000, status);
    void'(lq_tb_log::check(status[1] && !status[2], "tb", $sformatf("static entry insert status 0x%08x", status)));
  endtask

  task stream_insert(bit [47:0] mac, int vid, bit source, int handle);
    bit [31:0] status;
    reg_write("LQ_UNIT_PARSE + LQ_STR_KEY0", mac[31:0]);
    reg_write("LQ_UNIT_PARSE + LQ_STR_KEY1", {3'd0, source, 12'(vid), mac[47:32]});
    reg_write("LQ_UNIT_PARSE + LQ_STR_DATA", 32'(handle));
    reg_write("LQ_UNIT_PARSE + LQ_STR_CMD", lq_regs::get("LQ_TBL_OP_INSERT"));
    wait_not_busy("LQ_UNIT_PARSE + LQ_STR_STATUS", status);
    void'(lq_tb_log::check(status[1] && !status[2], "tb", $sformatf("stream insert status 0x%08x", status)));
  endtask

  task filter_set(int index, bit [31:0] data0, bit [31:0] data1);
    bit [31:0] status;
    reg_write("LQ_UNIT_PSFP + LQ_FLT_ADDR", 32'(index));
    reg_write("LQ_UNIT_PSFP + LQ_FLT_DATA0", data0);
    reg_write("LQ_UNIT_PSFP + LQ_FLT_DATA1", data1);
    reg_write("LQ_UNIT_PSFP + LQ_FLT_CMD", 32'd1);
    wait_not_busy("LQ_UNIT_PSFP + LQ_FLT_STATUS", status);
  endtask

  // Gates disabled with fixed states, bit c open for class c.
  task gate_fixed(int port, bit [7:0] open);
    reg_write($sformatf("LQ_UNIT_GATE + LQ_GATE_PORT(%0d) + LQ_GATE_CTRL", port), {16'd0, open, 8'd0});
  endtask

  function string q_reg(string name, int queue);
    return $sformatf("%s(%0d)", name, queue);
  endfunction

  // ==========================================================================
  // Resets
  // ==========================================================================
  // Each port domain is released at an edge of its own clock, in random order,
  // then the core.
  task power_up();
    bit [31:0] data;
    ctl.rst_n          <= 1'b0;
    ctl.gmii_rx_rst_n  <= '0;
    ctl.gmii_tx_rst_n  <= '0;
    ctl.xgmii_rx_rst_n <= '0;
    ctl.xgmii_tx_rst_n <= '0;
    #(100ns + draw_range(0, 1000) * 1ps);
    fork
      for (int port = 0; port < GMII_PORTS; port++) begin
        automatic int       index = port;
        automatic lq_random rx_draw = stream($sformatf("gmii_rx_reset%0d", port));
        automatic lq_random tx_draw = stream($sformatf("gmii_tx_reset%0d", port));
        fork
          begin
            repeat (lq_random::pick(rx_draw, 1, 6)) @(posedge ctl.gmii_rx_clk[index]);
            ctl.gmii_rx_rst_n[index] <= 1'b1;
          end
          begin
            repeat (lq_random::pick(tx_draw, 1, 6)) @(posedge ctl.gmii_tx_clk[index]);
            ctl.gmii_tx_rst_n[index] <= 1'b1;
          end
        join_none
      end
      for (int port = 0; port < XGMII_PORTS; port++) begin
        automatic int       index = port;
        automatic lq_random rx_draw = stream($sformatf("xgmii_rx_reset%0d", port));
        automatic lq_random tx_draw = stream($sformatf("xgmii_tx_reset%0d", port));
        fork
          begin
            repeat (lq_random::pick(rx_draw, 1, 6)) @(posedge ctl.xgmii_rx_clk[index]);
            ctl.xgmii_rx_rst_n[index] <= 1'b1;
          end
          begin
            repeat (lq_random::pick(tx_draw, 1, 6)) @(posedge ctl.xgmii_tx_clk[index]);
            ctl.xgmii_tx_rst_n[index] <= 1'b1;
          end
        join_none
      end
    join
    @(posedge ctl.clk);
    ctl.rst_n <= 1'b1;
    wait_init_done();

    // identification and build
    bus.read_check(address_of("LQ_UNIT_CSR + LQ_ID"), lq_regs::get("LQ_ID_VALUE"));
    bus.read_check(address_of("LQ_UNIT_CSR + LQ_CAPABILITY"), {8'd0, 8'd8, 8'd11, 6'd0, 1'(has_cbs), 1'(has_psfp)},
                   32'h00FF_FF03);
    check_free_idle("after initialization", 0);
  endtask

  task wait_init_done();
    bit [31:0] data;
    for (int attempt = 0; attempt < 2000; attempt++) begin
      bus.read_reg("LQ_UNIT_CSR + LQ_STATUS", data);
      if (data[0]) begin
        init_seen = 1;
        lq_tb_log::note("tb", $sformatf("init done %0d cycles after the core reset", ctl.core_cycles));
        return;
      end
      repeat (50) @(posedge ctl.clk);
    end
    lq_tb_log::error("tb", "init done never set");
    lq_tb_log::finish();
  endtask

  localparam int  CHUNK_BYTES   = 32;
  localparam real GMII_BYTE_NS  = 8.0;
  localparam real XGMII_BYTE_NS = 0.8;
  localparam int  QUIET_SAMPLES = 50;

  // Every chunk is back in the free list once the switch is idle. The model
  // learns from it that the chunks of dropped frames are free, because the
  // specification gives no time for that.
  task wait_free_idle(output bit [31:0] data, input bit traffic = 1);
    bit quiet = 1;
    for (int attempt = 0; attempt < FREE_POLLS; attempt++) begin
      bus.read_reg("LQ_UNIT_BUF + LQ_BUF_FREE", data);
      if (data == IDLE_FREE) begin
        if (traffic) wait_tx_pins_idle(quiet);
        board.sync();
        if (quiet) begin
          note_sure_refusals();
          lq_ref_buffer_idle();
          buffer_settled = 1;
        end
        return;
      end
      repeat (FREE_POLL_CYCLES) @(posedge ctl.clk);
    end
    lq_tb_log::note("tb", $sformatf("free count %0d after %0d polls", data, FREE_POLLS));
  endtask

  // Threshold refusals the model is sure of before the idle buffer settles
  // the free ones
  task note_sure_refusals();
    int sure;
    int most;
    lq_ref_copy_drops(0, sure, most);
    if (most == 0) return;
    lq_tb_log::note("tb", $sformatf("before the idle buffer: %0d THRESH drops sure, %0d of at most %0d copy refusals",
                                    lq_ref_drops(lq_regs::get("LQ_REASON_THRESH")), sure, most));
  endtask

  // A frame whose chunks are all read can still be on the wire, and the
  // model must have seen it before it learns that the queues are empty.
  // Every transmit pin and m_axis must be idle for 500 ns, which no gap
  // inside a frame lasts, within 50 us.
  task wait_tx_pins_idle(output bit quiet);
    int samples = 0;
    for (int step = 0; step < 5000 && samples < QUIET_SAMPLES; step++) begin
      #(10ns);
      samples = tx_pins_busy() ? 0 : samples + 1;
    end
    quiet = samples >= QUIET_SAMPLES;
    if (!quiet) lq_tb_log::note("tb", "transmit pins not idle 50 us after the buffer read idle");
  endtask

  function bit tx_pins_busy();
    bit busy = host_sink.vif.tvalid === 1'b1;
    for (int port = 0; port < GMII_PORTS; port++) busy |= gmii_tx[port].vif.valid !== 1'b0;
    for (int port = 0; port < XGMII_PORTS; port++) busy |= xgmii_tx[port].vif.ctrl !== 8'hFF;
    return busy;
  endfunction

  // ==========================================================================
  // Quiet point
  // ==========================================================================
  // The bound is the test's own drain bound, which covers its gate cycles,
  // plus twice the time the most loaded port takes to send the chunks
  // charged to its queues when the wait finds them held. The host is given
  // the 1G byte time because m_axis stalls. +quiet_us=N raises the bound to
  // N us.
  task quiet_bound(realtime timeout, output realtime bound);
    bit [31:0] data;
    real       longest_ns = 0;
    int        quiet_us;
    for (int port = 0; port < PORTS; port++) begin
      real    byte_ns = port >= GMII_PORTS && port < ETH_PORTS ? XGMII_BYTE_NS : GMII_BYTE_NS;
      longint chunks = 0;
      for (int traffic_class = 0; traffic_class < 8; traffic_class++) begin
        bus.read_reg(q_reg("LQ_UNIT_BUF + LQ_BUF_Q_CHUNKS", port * 8 + traffic_class), data);
        chunks += data;
      end
      if (chunks * CHUNK_BYTES * byte_ns > longest_ns) longest_ns = chunks * CHUNK_BYTES * byte_ns;
    end
    bound = timeout + 2.0 * longest_ns * 1ns;
    if ($value$plusargs("quiet_us=%d", quiet_us) && quiet_us * 1us > bound) bound = quiet_us * 1us;
  endtask

  // Registers of LQ_BUF_SHARED_USED, LQ_BUF_Q_CHUNKS and LQ_OQ_DEPTH not 0
  task count_held(output int held);
    bit [31:0] data;
    bus.read_reg("LQ_UNIT_BUF + LQ_BUF_SHARED_USED", data);
    held = int'(data != 0);
    for (int queue = 0; queue < PORTS * 8; queue++) begin
      bus.read_reg(q_reg("LQ_UNIT_BUF + LQ_BUF_Q_CHUNKS", queue), data);
      held += int'(data != 0);
      bus.read_reg(q_reg("LQ_UNIT_OQ + LQ_OQ_DEPTH", queue), data);
      held += int'(data != 0);
    end
  endtask

  // Waits for LQ_BUF_FREE at its idle value, no shared use, queue charge or
  // queued frame, and then every transmit pin and m_axis idle for 500 ns.
  // The model then settles the outcomes it had left free. A quiet point not
  // reached within the bound fails the test.
  task wait_quiet_point(string when, realtime timeout);
    bit [31:0] free;
    int        held = 0;
    int        samples = 0;
    int        delay = bus.max_delay;
    bit        backlog_read = 0;
    realtime   start = $realtime;
    realtime   bound;
    realtime   limit;

    // no random bus delays while polling
    bus.max_delay = 0;
    bound         = timeout;
    limit         = start + bound;
    while (samples < QUIET_SAMPLES && $realtime < limit) begin
      bus.read_reg("LQ_UNIT_BUF + LQ_BUF_FREE", free);
      if (free == IDLE_FREE) count_held(held);
      if (free != IDLE_FREE || held != 0) begin
        if (!backlog_read) begin
          quiet_bound(timeout, bound);
          limit        = start + bound;
          backlog_read = 1;
        end
        repeat (FREE_POLL_CYCLES) @(posedge ctl.clk);
        continue;
      end
      while (samples < QUIET_SAMPLES && $realtime < limit) begin
        #(10ns);
        samples = tx_pins_busy() ? 0 : samples + 1;
      end
    end

    if (samples < QUIET_SAMPLES) begin
      bus.read_reg("LQ_UNIT_BUF + LQ_BUF_FREE", free);
      count_held(held);
      bus.max_delay = delay;
      lq_tb_log::error("tb", $sformatf("no quiet point %s within %0.1f us: %0d of %0d chunks free, %0d %s, %s", when,
                                       bound / 1us, free, IDLE_FREE, held, "queue registers not 0",
                                       tx_pins_busy() ? "transmit pins busy" : "transmit pins idle"));
      return;
    end
    bus.max_delay = delay;
    board.sync();
    lq_ref_buffer_idle();
    buffer_settled = 1;
    lq_tb_log::note("tb", $sformatf("quiet point %s after %0.3f us, bound %0.1f us", when, ($realtime - start) / 1us,
                                    bound / 1us));

    // The last frame's transmit counters are due 2 us after its FCS
    // (interface specification, section 15.1), so the comparison waits out
    // the rest of that time.
    #(1500ns);
  endtask

  // Every chunk free, and with it no shared use, queue charge or queued
  // frame left (interface specification, section 8.1). The charges get the
  // same bounded wait as the free count, because the specification gives no
  // order between a release and the return to the free list. Before any
  // traffic only the free count is read, so that the instants of every test
  // stay as they were.
  task check_free_idle(string when, bit traffic = 1);
    bit [31:0] data;
    int        held = 0;
    wait_free_idle(data, traffic);
    void'(lq_tb_log::check(data == IDLE_FREE, "tb", $sformatf(
                           "free chunks %s: %0d, expected %0d", when, data, IDLE_FREE)));
    if (traffic) wait_charges_idle(when, held);
    if (data != IDLE_FREE || held != 0) report_buffer_held();
    else if (traffic)
      lq_tb_log::note("tb", $sformatf("idle %s: %0d chunks free, no shared use, charge or queued frame", when, data));
    idle_checked = 1;
  endtask

  // Reads LQ_BUF_SHARED_USED and every LQ_BUF_Q_CHUNKS and LQ_OQ_DEPTH, up
  // to five times 1,000 core cycles apart, and fails each one still not 0.
  task wait_charges_idle(string when, output int held);
    bit [31:0] data;
    int        delay = bus.max_delay;

    // no random bus delays over the 177 reads of each attempt
    bus.max_delay = 0;
    for (int attempt = 0; attempt < IDLE_ATTEMPTS; attempt++) begin
      bit last = attempt == IDLE_ATTEMPTS - 1;
      held = 0;
      bus.read_reg("LQ_UNIT_BUF + LQ_BUF_SHARED_USED", data);
      if (data != 0) begin
        held++;
        if (last) lq_tb_log::error("tb", $sformatf("idle %s: LQ_BUF_SHARED_USED %0d, expected 0", when, data));
      end
      for (int queue = 0; queue < PORTS * 8; queue++) begin
        bus.read_reg(q_reg("LQ_UNIT_BUF + LQ_BUF_Q_CHUNKS", queue), data);
        if (data != 0) begin
          held++;
          if (last)
            lq_tb_log::error("tb", $sformatf("idle %s: port %0d class %0d LQ_BUF_Q_CHUNKS %0d, expected 0", when,
                                             queue / 8, queue % 8, data));
        end
        bus.read_reg(q_reg("LQ_UNIT_OQ + LQ_OQ_DEPTH", queue), data);
        if (data != 0) begin
          held++;
          if (last)
            lq_tb_log::error("tb", $sformatf("idle %s: port %0d class %0d LQ_OQ_DEPTH %0d, expected 0", when,
                                             queue / 8, queue % 8, data));
        end
      end
      if (held == 0) break;
      if (!last) repeat (1000) @(posedge ctl.clk);
    end
    bus.max_delay = delay;
  endtask

  // A test that returns without having run the idle check since its last
  // frame gets it here, after its input is idle and the model expects no
  // more frames. A test that must end with frames held names the reason.
  task final_idle_check();
    if (!init_seen || idle_checked) return;
    if (idle_exempt != "") begin
      lq_tb_log::note("tb", {"no idle check at the end: ", idle_exempt});
      return;
    end
    wait_quiet();
    wait_quiet_point("at the end of the test", 200us);
    check_free_idle("at the end of the test");
  endtask

  // Queues still charged or holding frames, and the free count 100 us
  // later, tell a frame stuck in a queue from a late free and from a leak.
  task report_buffer_held();
    bit [31:0] chunks;
    bit [31:0] depth;
    for (int queue = 0; queue < PORTS * 8; queue++) begin
      bus.read_reg(q_reg("LQ_UNIT_BUF + LQ_BUF_Q_CHUNKS", queue), chunks);
      bus.read_reg(q_reg("LQ_UNIT_OQ + LQ_OQ_DEPTH", queue), depth);
      if (chunks != 0 || depth != 0)
        lq_tb_log::note("tb", $sformatf("port %0d class %0d: %0d chunks charged, %0d frames queued", queue / 8,
                                        queue % 8, chunks, depth));
    end
    bus.read_reg("LQ_UNIT_BUF + LQ_BUF_SHARED_USED", chunks);
    lq_tb_log::note("tb", $sformatf("shared chunks in use: %0d", chunks));
    #(100us);
    bus.read_reg("LQ_UNIT_BUF + LQ_BUF_FREE", chunks);
    lq_tb_log::note("tb", $sformatf("free chunks 100 us later: %0d", chunks));
  endtask

  // ==========================================================================
  // Frames
  // ==========================================================================
  function bit [47:0] station(int port, int index = 0);
    return {8'h02, 8'h00, 8'h5A, 8'(index >> 8), 8'(index), 8'(port)};
  endfunction

  // Frame of the given length with FCS, with an optional S-tag (outer_vid) and
  // C-tag (vid). The payload starts with a serial number.
  function lq_frame make_frame(int length, bit [47:0] destination, bit [47:0] source, int vid = -1,
                                         int pcp = 0, int outer_vid = -1, int outer_pcp = 0,
                                         bit [15:0] ethertype = 16'h88B5, lq_random payload_draw = null);
    lq_frame frame = new($sformatf("f%0d", frame_serial));
    bit [15:0] stag = 16'h88A8;
    for (int i = 5; i >= 0; i--) frame.data.push_back(destination[8*i+:8]);
    for (int i = 5; i >= 0; i--) frame.data.push_back(source[8*i+:8]);
    if (outer_vid >= 0) begin
      frame.data.push_back(stag[15:8]);
      frame.data.push_back(stag[7:0]);
      frame.data.push_back({3'(outer_pcp), 1'b0, 4'(outer_vid >> 8)});
      frame.data.push_back(8'(outer_vid));
    end
    if (vid >= 0) begin
      frame.data.push_back(8'h81);
      frame.data.push_back(8'h00);
      frame.data.push_back({3'(pcp), 1'b0, 4'(vid >> 8)});
      frame.data.push_back(8'(vid));
    end
    frame.data.push_back(ethertype[15:8]);
    frame.data.push_back(ethertype[7:0]);
    for (int i = 3; i >= 0; i--) frame.data.push_back(8'(frame_serial >> (8 * i)));
    if (payload_draw == null) payload_draw = draw;
    while (frame.data.size() < length - 4) frame.data.push_back(8'(lq_random::word(payload_draw)));
    while (frame.data.size() > length - 4 && length >= 4) void'(frame.data.pop_back());
    frame_serial++;
    return frame;
  endfunction

  task send(int port, lq_frame frame);
    idle_checked = 0;
    if (port < GMII_PORTS) gmii_rx[port].post(frame);
    else if (port < ETH_PORTS) xgmii_rx[port-GMII_PORTS].post(frame);
    else void'(host_queue.try_put(frame));
  endtask

  function bit rx_idle(int port);
    if (port < GMII_PORTS) return gmii_rx[port].pending.num() == 0 && gmii_rx[port].busy == 0;
    if (port < ETH_PORTS) return xgmii_rx[port-GMII_PORTS].pending.num() == 0 && xgmii_rx[port-GMII_PORTS].busy == 0;
    return host_queue.num() == 0 && host_busy == 0;
  endfunction

  task wait_rx_idle();
    bit idle;
    do begin
      #(50ns);
      idle = 1;
      for (int port = 0; port < PORTS; port++) idle &= rx_idle(port);
    end while (!idle);
    #(20ns);
  endtask

  // Waits until every frame the model expects has left, then lets the last
  // learn requests reach the table. The specification bounds no learn
  // latency and the model allows 2 us from commit, so a lookup of a station
  // learned just before would be a race the model cannot predict.
  task wait_quiet(realtime timeout = 200us);
    wait_rx_idle();
    board.drain(timeout);
    #(2500ns);
  endtask

  // A broadcast from the first station of each listed port, so that every
  // one of them is learned.
  task learn_ports(bit [10:0] ports, int vid = -1);
    for (int port = 0; port < PORTS; port++)
      if (ports[port]) send(port, make_frame(64, BROADCAST, station(port), vid));
    wait_quiet();
  endtask

  // VLAN 1 with every listed port an untagged member.
  task vlan_all(bit [10:0] ports);
    vlan_set(1, ports, ports);
  endtask

  // ==========================================================================
  // End of test
  // ==========================================================================
  // Sum of a counter over ports or queues, as read from the switch.
  task read_sum(string format, int count, output longint total);
    bit [31:0] data;
    total = 0;
    for (int index = 0; index < count; index++) begin
      reg_read($sformatf(format, index), data);
      total += data;
    end
  endtask

  task drop_total(int reason, output longint total);
    if (reason == lq_regs::get("LQ_REASON_RESIDENCE"))
      read_sum("LQ_UNIT_OQ + LQ_OQ_RES_DROPS(%0d)", 88, total);
    else if (reason == lq_regs::get("LQ_REASON_TX_ABORT"))
      read_sum("LQ_UNIT_EGR + LQ_EGR_PORT(%0d) + LQ_EGR_ABORTS", PORTS, total);
    else read_sum($sformatf("LQ_UNIT_BUF + LQ_BUF_DROP(%%0d, %0d)", reason), PORTS, total);
  endtask

  // A frame cut on the wire, by a transmit reset or a cleared transmit
  // enable, counts in both TX_ABORT and LQ_EGR_ABORTS. Each frame lost whole
  // counts in at least one of the two, which the model's separate counter
  // ranges cannot express.
  task check_tx_losses(int port);
    int        cut;
    int        lost_sure;
    int        lost_free;
    bit [31:0] mac;
    bit [31:0] egress;
    lq_ref_tx_losses(port, cut, lost_sure, lost_free);
    if (cut + lost_sure + lost_free == 0) return;
    reg_read($sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_RMON + 4 * LQ_RMON_TX_ABORT", port), mac);
    reg_read($sformatf("LQ_UNIT_EGR + LQ_EGR_PORT(%0d) + LQ_EGR_ABORTS", port), egress);
    lq_tb_log::note("tb", $sformatf(
                    "port %0d transmit resets and disables: %0d cut, %0d lost, %0d never seen; TX_ABORT %0d, LQ_EGR_ABORTS %0d",
                    port, cut, lost_sure, lost_free, mac, egress));
    void'(lq_tb_log::check(int'(mac) >= cut && int'(egress) >= cut, "tb", $sformatf(
                           "port %0d: %0d frames cut, TX_ABORT %0d, LQ_EGR_ABORTS %0d", port, cut, mac, egress)));
    void'(lq_tb_log::check(int'(mac) + int'(egress) - 2 * cut >= lost_sure + lost_free, "tb", $sformatf(
                           "port %0d: %0d frames lost at transmit resets or disables but only %0d counted", port,
                           lost_sure + lost_free, int'(mac) + int'(egress) - 2 * cut)));
  endtask

  function string reason_name(int code);
    string names[$] = '{"FCS", "RUNT", "OVERSIZE", "PHY", "OVERFLOW", "RX_ABORT", "PORT_OFF", "VLAN", "NO_DEST",
                        "SDU", "SGATE", "METER", "THRESH", "DESC", "PPD", "RESIDENCE", "TIME_STEP", "TX_ABORT"};
    foreach (names[i]) if (lq_regs::get({"LQ_REASON_", names[i]}) == code) return names[i];
    return $sformatf("%0d", code);
  endfunction

  // Nothing pending, every predicted register as predicted, the reasons the
  // test set out to cause seen both in the model and in the switch, no
  // receive overflow unless expected, and the buffer back to all free.
  task end_check(bit [31:0] reasons = 0, bit allow_overflow = 0, realtime timeout = 200us);
    longint    total;
    bit        settled_early;
    wait_quiet(timeout);
    buffer_settled = 0;
    wait_quiet_point("before the register comparison", timeout);
    settled_early = buffer_settled;
    board.final_check(2 * timeout);

    for (int reason = 1; reason < 32; reason++) begin
      if (!reasons[reason]) continue;
      drop_total(reason, total);
      void'(lq_tb_log::check(lq_ref_drops(reason) > 0, "tb", $sformatf(
                             "the model counted no drop of reason %0d, the test did not cause it", reason)));
      void'(lq_tb_log::check(total > 0, "tb", $sformatf("the switch counted no drop of reason %0d", reason)));
      lq_tb_log::note("tb", $sformatf("reason %0d: %0d drops counted, model %0d", reason, total,
                                      lq_ref_drops(reason)));
      if (total > 0 && lq_ref_drops(reason) > 0) lq_tb_log::reached({"drop_", reason_name(reason)});
    end
    if (reasons[lq_regs::get("LQ_REASON_THRESH")]) note_copy_drops("");
    if (!allow_overflow) begin
      drop_total(lq_regs::get("LQ_REASON_OVERFLOW"), total);
      void'(lq_tb_log::check(total == 0, "tb", $sformatf("%0d receive overflow drops", total)));
    end

    // Faults flagged while a model was quiet were planted by the test, which checks them itself.
    for (int port = 0; port < GMII_PORTS; port++)
      void'(lq_tb_log::check(gmii_tx[port].error_count == gmii_tx[port].quiet_count || gmii_tx[port].quiet, "tb",
                             $sformatf("port %0d transmit faults: %0d, %0d of them planted", port,
                                       gmii_tx[port].error_count, gmii_tx[port].quiet_count)));
    for (int port = 0; port < ETH_PORTS; port++) check_tx_losses(port);
    check_free_idle("at the end");
    if (!settled_early && buffer_settled) check_drops_settled(reasons);
    lq_tb_log::note("tb", $sformatf("frames left out around resets: %0d in, %0d out", ignored_rx, ignored_tx));
  endtask

  // The buffer read idle only after the register comparison, and the model
  // has since settled the outcomes it had left free, so the drop counters
  // are compared again.
  task check_drops_settled(bit [31:0] reasons);
    string  names[$] = '{"THRESH", "DESC", "PPD", "QUEUE_SDU"};
    longint total;
    board.sync();
    for (int port = 0; port < PORTS; port++) begin
      foreach (names[i])
        compare_settled($sformatf("LQ_UNIT_BUF + LQ_BUF_DROP(%0d, %0d)", port, lq_regs::get({"LQ_REASON_", names[i]})));
      for (int kind = 0; kind < 4; kind++) compare_settled($sformatf("LQ_UNIT_BUF + LQ_BUF_COPY_DROP(%0d, %0d)", port, kind));
    end
    for (int queue = 0; queue < PORTS * 8; queue++) compare_settled(q_reg("LQ_UNIT_OQ + LQ_OQ_RES_DROPS", queue));
    for (int reason = 1; reason < 32; reason++) begin
      if (!reasons[reason]) continue;
      drop_total(reason, total);
      lq_tb_log::note("tb", $sformatf("reason %0d after the idle buffer: %0d drops counted, model %0d", reason, total,
                                      lq_ref_drops(reason)));
    end
    if (reasons[lq_regs::get("LQ_REASON_THRESH")]) note_copy_drops(" after the idle buffer");
  endtask

  // Threshold refusals of copies: counted, sure in the model, and free
  task note_copy_drops(string when);
    longint total;
    int     sure;
    int     most;
    read_sum("LQ_UNIT_BUF + LQ_BUF_COPY_DROP(%0d, 0)", PORTS, total);
    lq_ref_copy_drops(0, sure, most);
    lq_tb_log::note("tb", $sformatf("threshold copy drops%s: %0d counted, model %0d sure, %0d free", when, total,
                                    sure, most - sure));
  endtask

  task compare_settled(string expression);
    bit [31:0] data;
    reg_read(expression, data);
    void'(lq_tb_log::check(lq_ref_reg_check(int'(address_of(expression)), int'(data)) != 0, "tb",
                           {"after the idle buffer: ", lq_ref_error()}));
  endtask
endclass
