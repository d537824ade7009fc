  // ==========================================================================
  // lq_top_tests_regs.svh : register map, interrupt and reset tests
  // ==========================================================================

  // One row of dv/tests/cases/reg_map.txt, written by dv/scripts/gen_reg_map.py
  typedef struct {
    string       name;
    string       position;
    string       expression;
    string       access;
    string       build;
    bit [15:0]   address;
    bit [31:0]   fields;
    bit [31:0]   writable;
    bit          reset_known;
    bit [31:0]   reset;
    bit [31:0]   probe;
    string       reason;
    bit          present;
    bit [31:0]   power_up;
    bit [31:0]   expected;
  } reg_row_t;

  reg_row_t reg_rows[$];
  bit       reg_mapped[int];

  function bit [31:0] hex_word(string text);
    bit [31:0] value;
    void'($sscanf(text, "0x%h", value));
    return value;
  endfunction

  task load_reg_map();
    string path = lq_case_file::find("reg_map.txt");
    string line;
    string words[$];
    int    handle;
    int    line_number = 0;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      lq_tb_log::error("regs", {"register table not found: ", path});
      lq_tb_log::finish();
    end
    while ($fgets(line, handle)) begin
      reg_row_t row;
      line_number++;
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#") continue;
      words.delete();
      lq_case_file::split(line, words);
      if (words.size() < 10) begin
        lq_tb_log::error("regs", $sformatf("%s line %0d not parsed: %s", path, line_number, line));
        continue;
      end
      row.name        = words[0];
      row.position    = words[1];
      row.expression  = words[2];
      row.access      = words[3];
      row.build       = words[4];
      row.fields      = hex_word(words[5]);
      row.writable    = hex_word(words[6]);
      row.reset_known = words[7] != "-";
      row.reset       = row.reset_known ? hex_word(words[7]) : 0;
      row.probe       = words[8].atoi();
      row.reason      = words[9];
      for (int i = 10; i < words.size(); i++) row.reason = {row.reason, " ", words[i]};
      row.address     = address_of(row.expression);
      row.present     = row.build == "all" || (row.build == "psfp" && has_psfp) || (row.build == "cbs" && has_cbs);
      if (!(row.access inside {"RO", "RW", "WO", "W1C"}))
        lq_tb_log::error("regs", $sformatf("%s line %0d: unknown access %s", path, line_number, row.access));
      if (reg_mapped.exists(row.address))
        lq_tb_log::error("regs", $sformatf("%s %s at 0x%04x overlaps another register", row.name, row.position,
                                           row.address));
      if (row.present) reg_mapped[row.address] = 1;
      reg_rows.push_back(row);
    end
    $fclose(handle);
    lq_tb_log::note("regs", $sformatf("%0d register instances from %s", reg_rows.size(), path));
  endtask

  // Register accesses without the model's mirror, for the walk only. Every
  // register is put back to its power-up value before frames are sent.
  task raw_write(bit [15:0] address, bit [31:0] data, bit [1:0] expected = AXI_OKAY);
    bus.write32(address, data, 4'hF, expected);
  endtask

  task raw_read(bit [15:0] address, output bit [31:0] data, input bit [1:0] expected = AXI_OKAY);
    bus.read32(address, data, expected);
  endtask

  function string row_label(reg_row_t row);
    return $sformatf("%s %s (0x%04x)", row.name, row.position, row.address);
  endfunction

  // ==========================================================================
  // Register map walk
  // ==========================================================================
  task test_regs_map();
    bit [31:0] data;
    bit [31:0] value;
    bit        skipped[string];
    int        unmapped[$];
    int        checked_resets;
    int        skipped_resets;
    int        read_backs;
    power_up();
    load_reg_map();
    bus.max_delay = 1;

    // reset values and reserved bits
    foreach (reg_rows[i]) begin
      reg_row_t row = reg_rows[i];
      if (!row.present) begin
        raw_read(row.address, data, AXI_SLVERR);
        continue;
      end
      raw_read(row.address, data);
      reg_rows[i].power_up = data;
      if (row.access == "WO") begin
        if (!skipped.exists(row.name))
          lq_tb_log::note("regs", {"no read value checked for ", row.name, ": ", row.reason});
        skipped[row.name] = 1;
        continue;
      end
      void'(lq_tb_log::check((data & ~row.fields) == 0, "regs", $sformatf(
                             "%s reads 0x%08x, reserved bits outside 0x%08x not 0", row_label(row), data,
                             row.fields)));
      if (row.reset_known) begin
        checked_resets++;
        void'(lq_tb_log::check(data == row.reset, "regs", $sformatf(
                               "%s reads 0x%08x after power-up, expected 0x%08x (%s)", row_label(row), data,
                               row.reset, row.reason)));
      end else begin
        skipped_resets++;
        if (!skipped.exists(row.name))
          lq_tb_log::note("regs", {"reset value of ", row.name, " not checked: ", row.reason});
        skipped[row.name] = 1;
      end
    end

    // write one to clear, on the INIT_DONE cause that power-up left set
    check_irq_status(32'h1, "after power-up");
    raw_write(address_of("LQ_UNIT_CSR + LQ_IRQ_STATUS"), 32'h0);
    check_irq_status(32'h1, "after writing 0 to LQ_IRQ_STATUS");
    raw_write(address_of("LQ_UNIT_CSR + LQ_IRQ_STATUS"), 32'hFFFF_FFFE);
    check_irq_status(32'h1, "after writing 1 to every bit but INIT_DONE");
    raw_write(address_of("LQ_UNIT_CSR + LQ_IRQ_STATUS"), lq_regs::get("LQ_IRQ_INIT_DONE"));
    check_irq_status(32'h0, "after writing 1 to INIT_DONE");

    // Write-only commands with an operand that only reads or looks up, so
    // that no table changes. Each ends within 256 core cycles.
    foreach (reg_rows[i]) begin
      reg_row_t row = reg_rows[i];
      if (row.access != "WO") continue;
      raw_write(row.address, row.probe, row.present ? AXI_OKAY : AXI_SLVERR);
      if (!row.present) continue;
      repeat (300) @(posedge ctl.clk);
    end

    // every writable bit both ways, reserved bits written as ones
    foreach (reg_rows[i]) begin
      reg_row_t row = reg_rows[i];
      if (row.access != "RW") continue;
      if (!row.present) begin
        raw_write(row.address, $urandom, AXI_SLVERR);
        continue;
      end
      value = $urandom;
      for (int pass = 0; pass < 2; pass++) begin
        raw_write(row.address, pass ? ~value : value);
        if (row.name inside {"LQ_FLT_CNT_ADDR", "LQ_MTR_CNT_ADDR"}) repeat (300) @(posedge ctl.clk);
        raw_read(row.address, data);
        read_backs++;
        void'(lq_tb_log::check((data & row.writable) == ((pass ? ~value : value) & row.writable), "regs",
                               $sformatf("%s reads 0x%08x after writing 0x%08x, writable bits 0x%08x",
                                         row_label(row), data, pass ? ~value : value, row.writable)));
        void'(lq_tb_log::check((data & ~row.fields) == 0, "regs", $sformatf(
                               "%s reads 0x%08x, reserved bits outside 0x%08x not 0", row_label(row), data,
                               row.fields)));
      end
      reg_rows[i].expected = ~value & row.writable;
    end

    // byte strobes are ignored
    for (int attempt = 0; attempt < 8; attempt++) begin
      value = $urandom;
      bus.write32(address_of("LQ_UNIT_CSR + LQ_SCRATCH"), value, 4'($urandom_range(0, 14)));
      raw_read(address_of("LQ_UNIT_CSR + LQ_SCRATCH"), data);
      void'(lq_tb_log::check(data == value, "regs", $sformatf(
                             "LQ_SCRATCH reads 0x%08x after a partial-strobe write of 0x%08x", data, value)));
    end
    raw_write(address_of("LQ_UNIT_CSR + LQ_SCRATCH"), reg_rows[scratch_row()].expected);

    // unmapped offsets answer SLVERR and a write there changes nothing
    pick_unmapped(unmapped);
    foreach (unmapped[i]) begin
      raw_read(16'(unmapped[i]), data, AXI_SLVERR);
      raw_write(16'(unmapped[i]), 32'hFFFF_FFFF, AXI_SLVERR);
    end
    foreach (reg_rows[i]) begin
      reg_row_t row = reg_rows[i];
      if (row.access != "RW" || !row.present) continue;
      raw_read(row.address, data);
      void'(lq_tb_log::check((data & row.writable) == row.expected, "regs", $sformatf(
                             "%s reads 0x%08x after the unmapped writes, expected 0x%08x", row_label(row), data,
                             row.expected)));
    end

    // power-up values back, then frames against the model
    foreach (reg_rows[i]) begin
      reg_row_t row = reg_rows[i];
      if (row.access != "RW" || !row.present) continue;
      raw_write(row.address, row.power_up);
    end
    raw_write(address_of("LQ_UNIT_CSR + LQ_IRQ_STATUS"), 32'hFFFF_FFFF);
    lq_tb_log::note("regs", $sformatf(
                    "%0d reset values checked, %0d not given, %0d read-backs, %0d unmapped addresses",
                    checked_resets, skipped_resets, read_backs, unmapped.size()));
    bus.max_delay = 3;
    vlan_all(11'h4FF);
    learn_ports(11'h4FF);
    random_unicast(11'h4FF, 60);
    end_check();
  endtask

  function int scratch_row();
    foreach (reg_rows[i]) if (reg_rows[i].name == "LQ_SCRATCH") return i;
    lq_tb_log::error("regs", "LQ_SCRATCH missing from the register table");
    return 0;
  endfunction

  task check_irq_status(bit [31:0] expected, string when);
    bit [31:0] data;
    raw_read(address_of("LQ_UNIT_CSR + LQ_IRQ_STATUS"), data);
    void'(lq_tb_log::check(data == expected, "regs", $sformatf("LQ_IRQ_STATUS 0x%08x %s, expected 0x%08x", data,
                                                               when, expected)));
  endtask

  // Every unused word that follows a register, 16 random unused words of
  // each unit window and 20 words above the map. The drop counters of
  // reasons the header does not define are left out, because the
  // specification does not say whether they are mapped.
  task pick_unmapped(ref int addresses[$]);
    int unit_base;
    int candidates[$];
    int undecided_from = int'(lq_regs::get("LQ_UNIT_BUF + LQ_BUF_DROP(0, 0)"));
    int undecided_to   = int'(lq_regs::get("LQ_UNIT_BUF + LQ_BUF_COPY_DROP(10, 3)"));
    for (int unit = 0; unit < 11; unit++) begin
      unit_base = unit * 'h1000;
      candidates.delete();
      for (int offset = 0; offset < 'h1000; offset += 4) begin
        int address = unit_base + offset;
        if (reg_mapped.exists(address)) continue;
        if (address >= undecided_from && address <= undecided_to) continue;
        candidates.push_back(address);
        if (offset > 0 && reg_mapped.exists(address - 4)) addresses.push_back(address);
      end
      if (candidates.size() == 0) continue;
      for (int i = 0; i < 16; i++) addresses.push_back(candidates[$urandom_range(candidates.size() - 1)]);
    end
    addresses.push_back('hB000);
    addresses.push_back('hFFFC);
    for (int i = 0; i < 18; i++) addresses.push_back($urandom_range('hB000 / 4, 'hFFFF / 4) * 4);
  endtask

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  localparam bit [31:0] IRQ_CAUSES = 32'h1FFF;

  function int cause_bit(string name);
    bit [31:0] mask = lq_regs::get({"LQ_IRQ_", name});
    for (int index = 0; index < 32; index++) if (mask[index]) return index;
    return 0;
  endfunction

  // The irq pin follows a mask write within a few core cycles of its
  // response, because both are registered.
  task check_irq_pin(bit expected, string when);
    repeat (4) @(posedge ctl.clk);
    void'(lq_tb_log::check(ctl.irq === expected, "irq", $sformatf("irq %b %s, expected %b", ctl.irq, when,
                                                                 expected)));
  endtask

  // Clears every cause with the mask at 0, so that the next cause is seen alone.
  task irq_quiet();
    bit [31:0] data;
    reg_write("LQ_UNIT_CSR + LQ_IRQ_MASK", 0);
    reg_write("LQ_UNIT_CSR + LQ_IRQ_STATUS", IRQ_CAUSES);
    reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
    void'(lq_tb_log::check(data == 0, "irq", $sformatf("LQ_IRQ_STATUS 0x%08x after clearing every cause", data)));
    check_irq_pin(0, "with every cause clear");
  endtask

  // Waits for the cause, then checks the pin masked and unmasked, the clear
  // by writing one, and that the pin falls with the clear.
  task irq_expect(string name, realtime timeout = 20us);
    bit [31:0] data;
    realtime   start = $realtime;
    int        index = cause_bit(name);
    do begin
      reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
      if (data[index]) break;
      #(200ns);
    end while ($realtime - start < timeout);
    if (!lq_tb_log::check(data[index], "irq", $sformatf("%s not raised within %0t", name, timeout))) return;
    lq_tb_log::note("irq", $sformatf("%s raised, LQ_IRQ_STATUS 0x%08x", name, data));

    check_irq_pin(0, {"with ", name, " set and the mask clear"});
    reg_write("LQ_UNIT_CSR + LQ_IRQ_MASK", 1 << index);
    check_irq_pin(1, {"with ", name, " set and unmasked"});
    reg_write("LQ_UNIT_CSR + LQ_IRQ_MASK", IRQ_CAUSES & ~(1 << index) & ~data);
    check_irq_pin(0, {"with only ", name, "'s mask bit clear"});
    reg_write("LQ_UNIT_CSR + LQ_IRQ_MASK", 1 << index);
    check_irq_pin(1, {"with ", name, " unmasked again"});

    reg_write("LQ_UNIT_CSR + LQ_IRQ_STATUS", IRQ_CAUSES & ~(1 << index));
    reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
    void'(lq_tb_log::check(data[index], "irq", {name, " cleared by writing one to the other causes"}));
    reg_write("LQ_UNIT_CSR + LQ_IRQ_STATUS", 1 << index);
    reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
    void'(lq_tb_log::check(!data[index], "irq", $sformatf("%s still set after writing one, 0x%08x", name, data)));
    check_irq_pin(0, {"after ", name, " was cleared"});
    reg_write("LQ_UNIT_CSR + LQ_IRQ_MASK", 0);
  endtask

  // Every cause at once unmasked, for causes that can come back by
  // themselves (PPS), to show them in the log.
  task regs_time_capture(string when);
    bit [31:0] seconds;
    bit [31:0] nanoseconds;
    reg_write("LQ_UNIT_TIME + LQ_TIME_CMD", 1);
    repeat (8) @(posedge ctl.clk);
    reg_read("LQ_UNIT_TIME + LQ_TIME_CAP_SEC_LO", seconds);
    reg_read("LQ_UNIT_TIME + LQ_TIME_CAP_NS", nanoseconds);
    lq_tb_log::note("irq", $sformatf("PTP time %s: %0d s %0d ns", when, seconds, nanoseconds));
  endtask

  task test_regs_irq();
    bit [31:0] data;
    bit [31:0] status;
    bit [47:0] crowd[5];
    int        set;
    power_up();
    regs_time_capture("after power-up");

    // INIT_DONE, left by power-up
    reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
    lq_tb_log::note("irq", $sformatf("LQ_IRQ_STATUS 0x%08x after power-up", data));
    reg_write("LQ_UNIT_CSR + LQ_IRQ_STATUS", IRQ_CAUSES & ~32'h1);
    irq_expect("INIT_DONE");
    irq_quiet();

    // SLEW_DONE: 1 ns at the largest rate takes 2^16 core cycles, so the
    // slew is started here and runs under the causes below, which take about
    // half of that. A slew changes only the rate, so the sets and steps
    // below leave it going. Its cause is awaited after them.
    reg_write("LQ_UNIT_TIME + LQ_TIME_SLEW_NS", 1);
    reg_write("LQ_UNIT_TIME + LQ_TIME_SLEW_RATE", 16'hFFFF);
    reg_write("LQ_UNIT_TIME + LQ_TIME_CMD", 8);

    vlan_all(11'h4FF);
    learn_ports(11'h4FF);
    irq_quiet();

    // TIME_STEP: a step of zero
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_SEC_HI", 0);
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_SEC_LO", 0);
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_NS", 0);
    reg_write("LQ_UNIT_TIME + LQ_TIME_CMD", 2);
    irq_expect("TIME_STEP");
    irq_quiet();

    // PPS: a set to 5 us before a second, which raises TIME_STEP as well
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_SEC_LO", 7);
    reg_write("LQ_UNIT_TIME + LQ_TIME_SET_NS", 999_995_000);
    reg_write("LQ_UNIT_TIME + LQ_TIME_CMD", 4);
    irq_expect("TIME_STEP");
    irq_expect("PPS");
    regs_time_capture("after the second advanced");
    irq_quiet();

    // EVENT_TS: rising edge of event input 2
    reg_write("LQ_UNIT_TIME + LQ_TIME_EVT(2) + LQ_TIME_EVT_CTRL", 1);
    #(200ns);
    ctl.evt_in[2] <= 1'b1;
    #(300ns);
    ctl.evt_in[2] <= 1'b0;
    irq_expect("EVENT_TS");
    reg_read("LQ_UNIT_TIME + LQ_TIME_EVT(2) + LQ_TIME_EVT_NS", data);
    void'(lq_tb_log::check(data[31], "irq", $sformatf("event 2 entry not valid: 0x%08x", data)));
    reg_write("LQ_UNIT_TIME + LQ_TIME_EVT(2) + LQ_TIME_EVT_CTRL", 0);
    irq_quiet();

    // PTP_TS: a PTP frame into port 1's receive timestamp FIFO
    send(1, make_frame(90, station(2), station(1), -1, 0, -1, 0, 16'h88F7));
    irq_expect("PTP_TS");
    wait_quiet();
    reg_read("LQ_UNIT_TIME + LQ_TIME_TSF(1, 0) + LQ_TIME_TSF_ID", data);
    void'(lq_tb_log::check(data[31], "irq", $sformatf("port 1 receive timestamp entry not valid: 0x%08x", data)));
    irq_quiet();

    // LEARN_FAIL: four static entries fill the set of a new source
    crowd[0] = station(0, 'h300);
    for (int way = 1; way < 5; way++) crowd[way] = crowd[0] ^ (48'h801 << way);
    set = mac_set(crowd[0], 1);
    for (int way = 1; way < 5; way++) begin
      void'(lq_tb_log::check(mac_set(crowd[way], 1) == set, "irq", "crowded keys fall in different sets"));
      mac_static(crowd[way], 1, 5);
    end
    send(0, make_frame(64, BROADCAST, crowd[0]));
    irq_expect("LEARN_FAIL");
    wait_quiet();
    reg_read("LQ_UNIT_FWD + LQ_FWD_LEARN_FAIL", data);
    void'(lq_tb_log::check(data == 1, "irq", $sformatf("LQ_FWD_LEARN_FAIL %0d, expected 1", data)));
    irq_quiet();

    // BUF_LOW: the mark at the idle free count, then one frame
    reg_write("LQ_UNIT_BUF + LQ_BUF_LOW_MARK", IDLE_FREE);
    #(1us);
    reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
    void'(lq_tb_log::check(!data[cause_bit("BUF_LOW")], "irq", "BUF_LOW raised with the free count at the mark"));
    send(0, make_frame(1518, station(2), station(0)));
    irq_expect("BUF_LOW");
    wait_quiet();
    reg_write("LQ_UNIT_BUF + LQ_BUF_LOW_MARK", 256);
    irq_quiet();

    // RESIDENCE: 1.024 us bound on port 3 class 0 behind a closed gate
    reg_write(q_reg("LQ_UNIT_OQ + LQ_OQ_BOUND", 3 * 8), 16);
    gate_fixed(3, 8'hFE);
    send(0, make_frame(64, station(3), station(0)));
    irq_expect("RESIDENCE");
    gate_fixed(3, 8'hFF);
    reg_write(q_reg("LQ_UNIT_OQ + LQ_OQ_BOUND", 3 * 8), 0);
    wait_quiet();
    irq_quiet();

    // GATE_SWITCH: a one-entry list, all open, on port 6
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_LIST_ADDR", 0);
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_LIST_MASK", 8'hFF);
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_LIST_IVL", 1000);
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_LIST_CMD", 1);
    wait_not_busy("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_LIST_STATUS", status);
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_ADMIN_LEN", 1);
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_ADMIN_BASE_LO", 0);
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_ADMIN_BASE_HI", 0);
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_ADMIN_CYCLE", 1000);
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_ADMIN_EXT", 0);
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_CHANGE_LO", 0);
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_CHANGE_HI", 0);
    // The model predicts fixed gate states only, so the list runs without
    // its knowledge while no frame is queued to port 6.
    raw_write(address_of("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_CTRL"), 32'hFF01);
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_CMD", 1);
    // A change time in the past is taken as the request plus 36,864 ns, and
    // the list starts at its next cycle start, so the switch comes within
    // 37.9 us of the request.
    irq_expect("GATE_SWITCH", 40us);
    irq_quiet();

    // GATE_ERROR: the same change with a cycle time of 0
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_ADMIN_CYCLE", 0);
    reg_write("LQ_UNIT_GATE + LQ_GATE_PORT(6) + LQ_GATE_CMD", 1);
    irq_expect("GATE_ERROR");
    reg_read("LQ_UNIT_CSR + LQ_IRQ_STATUS", data);
    void'(lq_tb_log::check(!data[cause_bit("GATE_SWITCH")], "irq", "GATE_SWITCH raised by a refused change"));
    gate_fixed(6, 8'hFF);
    irq_quiet();

    // PSFP_DROP: a stream filter with a maximum SDU of 100 bytes
    if (has_psfp) begin
      stream_insert(station(2), 1, 0, 9);
      filter_set(9, 100, 0);
      send(0, make_frame(200, station(2), station(0)));
      irq_expect("PSFP_DROP");
      wait_quiet();
      irq_quiet();
    end else lq_tb_log::note("irq", "PSFP_DROP not raised: no stream filters in this build");

    // frames while the slew goes on, then SLEW_DONE
    random_unicast(11'h4FF, 40);
    wait_quiet();
    irq_quiet();
    irq_expect("SLEW_DONE", 400us);
    irq_quiet();

    lq_tb_log::note("irq", "RX_OVERFLOW not raised: the receive FIFO never overflows in this design (spec 4.2)");
    end_check(has_psfp ? reasons('{"RESIDENCE", "SDU"}) : reasons('{"RESIDENCE"}));
  endtask

  // Set of the MAC table, the XOR fold of the specification's hash
  function int mac_set(bit [47:0] mac, int vid);
    bit [65:0] key = {6'd0, 12'(vid), mac};
    return int'(key[10:0] ^ key[21:11] ^ key[32:22] ^ key[43:33] ^ key[54:44] ^ key[65:55]);
  endfunction

  // ==========================================================================
  // Port domain resets
  // ==========================================================================
  // Each port's MAC status reads both domains up once the crossing is usable
  // again, 8 cycles of each clock after the release.
  task check_port_up(int port);
    bit [31:0] data;
    reg_read($sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_STATUS", port), data);
    void'(lq_tb_log::check(data[1:0] == 2'b11, "reset", $sformatf("port %0d status 0x%08x after its reset", port,
                                                                  data)));
  endtask

  task wait_rx_clock(int port, int cycles = 1);
    if (port < GMII_PORTS) repeat (cycles) @(posedge ctl.gmii_rx_clk[port]);
    else repeat (cycles) @(posedge ctl.xgmii_rx_clk[port-GMII_PORTS]);
  endtask

  task wait_tx_clock(int port, int cycles = 1);
    if (port < GMII_PORTS) repeat (cycles) @(posedge ctl.gmii_tx_clk[port]);
    else repeat (cycles) @(posedge ctl.xgmii_tx_clk[port-GMII_PORTS]);
  endtask

  // Frames between the other Ethernet ports and the host, so that every
  // reset meets traffic elsewhere.
  task background(int except, int frames);
    random_unicast(11'h7FF & ~(11'd1 << except), frames);
  endtask

  // Frames of the background at each reset (+reset_background=N), after
  // each receive reset (+after_frames=N) and after the last reset
  // (+end_background=N).
  int reset_background = 12;
  int rx_after_frames  = 3;
  int end_background   = 30;

  task reset_rx_domain(int port);
    lq_frame frame;
    background(port, reset_background);
    for (int i = 0; i < 2; i++) send(port, make_frame(random_length(64, 300), station(pick_other(11'h7FF, port)),
                                                      station(port)));
    frame = make_frame(1200, station(pick_other(11'h7FF, port)), station(port));
    send(port, frame);
    wait (frame.start_time >= 0);
    wait_rx_clock(port, $urandom_range(20, 120));
    #($urandom_range(5999) * 1ps);
    rx_reset_at[port] = $realtime;
    if (port < GMII_PORTS) ctl.gmii_rx_rst_n[port] <= 1'b0;
    else ctl.xgmii_rx_rst_n[port-GMII_PORTS] <= 1'b0;
    lq_tb_log::note("reset", $sformatf("port %0d receive reset in frame %s of %0d bytes, %.1f ns after its first preamble byte",
                                       port, frame.name, frame.data.size() + 4, $realtime - frame.start_time));
    wait (frame.end_time >= 0);
    wait_rx_clock(port, 16);

    wait_rx_clock(port);
    if (port < GMII_PORTS) ctl.gmii_rx_rst_n[port] <= 1'b1;
    else ctl.xgmii_rx_rst_n[port-GMII_PORTS] <= 1'b1;
    rx_release_at[port] = $realtime;
    send(port, make_frame(64, station(pick_other(11'h7FF, port)), station(port)));
    @(posedge ctl.clk);
    first_cycle_access($sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_STATUS", port));
    #(2us);
    check_port_up(port);
    for (int i = 0; i < rx_after_frames; i++) send(port, make_frame(random_length(), station(pick_other(11'h7FF, port)),
                                                                 station(port)));
    wait_quiet();
  endtask

  // The bytes that an XGMII transmit model has taken after the SFD are the
  // part of the frame on the wire when the reset cuts it.
  task regs_xgmii_tx_reset_assert(int port);
    lq_frame cut;
    int      index = port - GMII_PORTS;
    #($urandom_range(6399) * 1ps);
    ctl.xgmii_tx_rst_n[index] <= 1'b0;
    if (xgmii_tx[index].state == lq_xgmii_tx_phy::STATE_DATA) begin
      cut      = new($sformatf("cut%0d", port));
      cut.data = xgmii_tx[index].bytes;
      cut.port = port;
      lq_tb_log::note("reset", $sformatf("port %0d: transmit reset cuts a frame after %0d bytes", port,
                                         cut.data.size()));
      board.tx_abort(cut);
    end
    board.tx_hold(port, 1);
  endtask

  // Frames cut on the wire and frames lost behind them, as the switch counts them
  task log_tx_aborts(int port);
    bit [31:0] egress;
    bit [31:0] mac;
    reg_read($sformatf("LQ_UNIT_EGR + LQ_EGR_PORT(%0d) + LQ_EGR_ABORTS", port), egress);
    reg_read($sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_RMON + 4 * LQ_RMON_TX_ABORT", port), mac);
    lq_tb_log::note("reset", $sformatf("port %0d after its transmit reset: LQ_EGR_ABORTS %0d, TX_ABORT %0d", port,
                                       egress, mac));
  endtask

  // A GMII port gets less background traffic and fewer long frames, which
  // keeps the eight resets of its kind within a continuous integration run.
  task reset_tx_domain(int port);
    int count_before = tx_count[port];
    int source;
    background(port, port < GMII_PORTS ? 10 : reset_background);
    for (int i = 0; i < (port < GMII_PORTS ? 4 : 8); i++) begin
      source = pick_other(11'h7FF, port);
      send(source, make_frame(1000, station(port), station(source)));
    end
    while (tx_count[port] < count_before + 2) #(10ns);
    if (port < GMII_PORTS) wait (tx_after_sfd[port] && tx_partial[port].size() >= 100);
    else wait (xgmii_tx[port-GMII_PORTS].state == lq_xgmii_tx_phy::STATE_DATA
               && xgmii_tx[port-GMII_PORTS].bytes.size() >= 100);
    wait_tx_clock(port, $urandom_range(0, 60));
    if (port < GMII_PORTS) tx_reset_assert(port);
    else regs_xgmii_tx_reset_assert(port);
    #(3us);

    tx_reset_release(port);
    source = pick_other(11'h7FF, port);
    send(source, make_frame(64, station(port), station(source)));
    @(posedge ctl.clk);
    first_cycle_access($sformatf("LQ_UNIT_MAC + LQ_MAC_PORT(%0d) + LQ_MAC_STATUS", port));
    #(2us);
    check_port_up(port);
    log_tx_aborts(port);
    for (int i = 0; i < 4; i++) begin
      source = pick_other(11'h7FF, port);
      send(source, make_frame(random_length(), station(port), station(source)));
    end
    wait_quiet();
  endtask

  // Every receive or every transmit domain of one port kind, one at a time.
  task test_regs_reset(bit transmit, bit uplinks);
    int first = uplinks ? GMII_PORTS : 0;
    int last  = uplinks ? ETH_PORTS - 1 : GMII_PORTS - 1;
    void'($value$plusargs("reset_background=%d", reset_background));
    void'($value$plusargs("after_frames=%d", rx_after_frames));
    void'($value$plusargs("end_background=%d", end_background));
    power_up();
    vlan_all(11'h7FF);
    learn_ports(11'h7FF);
    for (int port = first; port <= last; port++) begin
      if (transmit) reset_tx_domain(port);
      else reset_rx_domain(port);
    end
    background(-1, end_background);
    end_check(reasons('{transmit ? "TX_ABORT" : "RX_ABORT"}));
  endtask

  // ==========================================================================
  // Bus against pipeline
  // ==========================================================================
  // MAC table operation through raw accesses, which the model does not see.
  task mact_raw(int operation, bit [47:0] mac, int vid, bit [15:0] data, output bit [31:0] status);
    raw_write(address_of("LQ_UNIT_FWD + LQ_MACT_KEY0"), mac[31:0]);
    raw_write(address_of("LQ_UNIT_FWD + LQ_MACT_KEY1"), {4'd0, 12'(vid), mac[47:32]});
    raw_write(address_of("LQ_UNIT_FWD + LQ_MACT_DATA"), 32'(data));
    raw_write(address_of("LQ_UNIT_FWD + LQ_MACT_CMD"), 32'(operation));
    wait_not_busy("LQ_UNIT_FWD + LQ_MACT_STATUS", status);
  endtask

  // A learn and a software insert that need the last free way of one set.
  // The order is free (spec 6.5), so exactly one of the two keys must end
  // in the table, and LQ_FWD_LEARN_FAIL counts the learn only when it lost.
  // The model sees neither the insert nor the lookups, so the test ends
  // without the model's register comparison.
  task test_regs_race();
    bit [47:0] crowd[5];
    bit [31:0] status;
    bit [31:0] found;
    bit [31:0] data;
    bit [31:0] count_before;
    bit [31:0] previous;
    int        learn_won;
    int        insert_won;
    int        sent;
    int        lookup = int'(lq_regs::get("LQ_TBL_OP_LOOKUP"));
    int        insert = int'(lq_regs::get("LQ_TBL_OP_INSERT"));
    bit        used_sets[int];
    lq_frame   frame;
    power_up();
    vlan_all(11'h4FF);
    learn_ports(11'h4FF);

    for (int port = 0; port < PORTS; port++) used_sets[mac_set(station(port), 1)] = 1;
    for (int round = 0; round < 12; round++) begin
      int index = 'h400 + 16 * round;
      while (used_sets.exists(mac_set(station(0, index), 1))) index++;
      crowd[0] = station(0, index);
      used_sets[mac_set(crowd[0], 1)] = 1;
      for (int way = 1; way < 5; way++) crowd[way] = crowd[0] ^ (48'h801 << way);
      for (int way = 1; way < 4; way++) mac_static(crowd[way], 1, 5);
      reg_read("LQ_UNIT_FWD + LQ_FWD_LEARN_FAIL", count_before);

      // the insert is written within the learn window of the frame
      raw_write(address_of("LQ_UNIT_FWD + LQ_MACT_KEY0"), crowd[4][31:0]);
      raw_write(address_of("LQ_UNIT_FWD + LQ_MACT_KEY1"), {4'd0, 12'd1, crowd[4][47:32]});
      raw_write(address_of("LQ_UNIT_FWD + LQ_MACT_DATA"), 32'h8006);
      frame = make_frame(64, BROADCAST, crowd[0]);
      send(0, frame);
      wait (frame.end_time >= 0);
      #(round * 90ns + $urandom_range(0, 89) * 1ns);
      raw_write(address_of("LQ_UNIT_FWD + LQ_MACT_CMD"), insert);
      wait_not_busy("LQ_UNIT_FWD + LQ_MACT_STATUS", status);
      #(2us);

      mact_raw(lookup, crowd[0], 1, 0, found);
      reg_read("LQ_UNIT_FWD + LQ_FWD_LEARN_FAIL", data);
      if (status[1] && !status[2]) begin
        insert_won++;
        void'(lq_tb_log::check(!found[1], "race", $sformatf("round %0d: insert took the way and the learn too", round)));
        void'(lq_tb_log::check(data == count_before + 1, "race", $sformatf(
                               "round %0d: the learn lost but LQ_FWD_LEARN_FAIL went from %0d to %0d", round, count_before,
                               data)));
      end else begin
        learn_won++;
        void'(lq_tb_log::check(status[2], "race", $sformatf("round %0d: insert status 0x%08x", round, status)));
        void'(lq_tb_log::check(found[1], "race", $sformatf("round %0d: neither the insert nor the learn took the way",
                                                           round)));
        void'(lq_tb_log::check(data == count_before, "race", $sformatf(
                               "round %0d: the learn won but LQ_FWD_LEARN_FAIL went from %0d to %0d", round, count_before,
                               data)));
      end
    end
    lq_tb_log::note("race", $sformatf("learn first %0d times, insert first %0d times", learn_won, insert_won));

    // a receive counter read while it counts never goes back and ends at
    // the number of frames sent
    reg_read("LQ_UNIT_MAC + LQ_MAC_PORT(1) + LQ_MAC_RMON + 4 * LQ_RMON_RX_FRAMES", count_before);
    previous = count_before;
    for (int i = 0; i < 40; i++) begin
      send(1, make_frame(64, station(2), station(1)));
      sent++;
    end
    while (!rx_idle(1)) begin
      reg_read("LQ_UNIT_MAC + LQ_MAC_PORT(1) + LQ_MAC_RMON + 4 * LQ_RMON_RX_FRAMES", data);
      void'(lq_tb_log::check(data >= previous && data <= count_before + sent, "race", $sformatf(
                             "port 1 receive count read %0d after %0d, at most %0d", data, previous, count_before + sent)));
      previous = data;
    end
    wait_quiet();
    reg_read("LQ_UNIT_MAC + LQ_MAC_PORT(1) + LQ_MAC_RMON + 4 * LQ_RMON_RX_FRAMES", data);
    void'(lq_tb_log::check(data == count_before + sent, "race", $sformatf("port 1 receive count %0d, expected %0d", data,
                                                                    count_before + sent)));
    check_free_idle("at the end");
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================
  task run_regs_test(string name);
    case (name)
      "regs_map":            test_regs_map();
      "regs_irq":            test_regs_irq();
      "regs_reset_gmii_rx":  test_regs_reset(0, 0);
      "regs_reset_gmii_tx":  test_regs_reset(1, 0);
      "regs_reset_xgmii_rx": test_regs_reset(0, 1);
      "regs_reset_xgmii_tx": test_regs_reset(1, 1);
      "regs_race":           test_regs_race();
      default:               lq_tb_log::error("tb", {"unknown test ", name});
    endcase
  endtask
