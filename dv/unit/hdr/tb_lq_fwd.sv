// ============================================================================
// tb_lq_fwd.sv : MAC table and forwarding testbench with table model
// ============================================================================

`timescale 1ns / 1ps

module tb_lq_fwd;

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam int NSET = 2048;
  localparam int NWAY = 4;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         in_valid = 1'b0;
  logic [335:0] in_rec = '0;
  logic         out_valid;
  logic [335:0] out_rec;
  logic         learn_valid = 1'b0;
  logic [ 47:0] learn_mac = '0;
  logic [ 11:0] learn_vid = '0;
  logic [  3:0] learn_port = '0;
  logic         rb_req = 1'b0;
  logic         rb_wr = 1'b0;
  logic [ 11:0] rb_addr = '0;
  logic [ 31:0] rb_wdata = '0;
  logic         rb_ack;
  logic         rb_err;
  logic [ 31:0] rb_rdata;
  logic [ 15:0] irq_evt;
  logic         init_done;

  always #1.5 clk = ~clk;

  lq_fwd dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_rec     (in_rec),
      .out_valid  (out_valid),
      .out_rec    (out_rec),
      .learn_valid(learn_valid),
      .learn_mac  (learn_mac),
      .learn_vid  (learn_vid),
      .learn_port (learn_port),
      .rb_req     (rb_req),
      .rb_wr      (rb_wr),
      .rb_addr    (rb_addr),
      .rb_wdata   (rb_wdata),
      .rb_ack     (rb_ack),
      .rb_err     (rb_err),
      .rb_rdata   (rb_rdata),
      .irq_evt    (irq_evt),
      .init_done  (init_done)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================
  typedef struct packed {
    bit        valid;
    bit        age;
    bit        stat;
    bit        grp;
    bit [7:0]  group;
    bit [3:0]  port;
    bit [11:0] vid;
    bit [47:0] mac;
  } way_t;

  way_t        table_m           [NSET] [NWAY];
  bit   [10:0] vlan_member_m     [4096];
  bit   [10:0] vlan_untag_m      [4096];
  bit   [10:0] group_m           [ 256];
  bit   [ 2:0] port_cfg_m        [  11];
  bit          learn_en_m = 1'b1;
  int          learned_m = 0;
  int          learn_fail_m = 0;
  int          entries_m = 0;
  int          aged_m = 0;
  int          errors = 0;
  int          checks = 0;
  int          fail_irqs = 0;

  // set index: XOR of the 66-bit key {6'b0, VID, MAC} folded in 11-bit slices
  function automatic int model_hash(bit [47:0] mac, bit [11:0] vid);
    bit [65:0] key;
    bit [10:0] h;
    key = {6'b0, vid, mac};
    h   = '0;
    for (int bitpos = 0; bitpos < 66; bitpos++) begin
      h[bitpos%11] ^= key[bitpos];
    end
    return int'(h);
  endfunction

  function automatic int model_find(bit [47:0] mac, bit [11:0] vid);
    int set = model_hash(mac, vid);
    for (int w = 0; w < NWAY; w++) begin
      if (table_m[set][w].valid && table_m[set][w].mac == mac && table_m[set][w].vid == vid)
        return w;
    end
    return -1;
  endfunction

  function automatic int model_free(int set);
    for (int w = 0; w < NWAY; w++) if (!table_m[set][w].valid) return w;
    return -1;
  endfunction

  function automatic void model_learn(bit [47:0] mac, bit [11:0] vid, bit [3:0] port);
    int set = model_hash(mac, vid);
    int w = model_find(mac, vid);
    if (w >= 0) begin
      if (!table_m[set][w].stat) begin
        table_m[set][w].port  = port;
        table_m[set][w].age   = 1'b1;
        table_m[set][w].grp   = 1'b0;
        table_m[set][w].group = '0;
      end
    end else begin
      w = model_free(set);
      if (w < 0) begin
        learn_fail_m++;
      end else begin
        table_m[set][w] = '{
            valid: 1'b1,
            age: 1'b1,
            stat: 1'b0,
            grp: 1'b0,
            group: 8'd0,
            port: port,
            vid: vid,
            mac: mac
        };
        learned_m++;
        entries_m++;
      end
    end
  endfunction

  // ==========================================================================
  // Bus and stimulus helpers
  // ==========================================================================
  task automatic rb_write(input bit [11:0] addr, input bit [31:0] data);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_wr    <= 1'b1;
    rb_addr  <= addr;
    rb_wdata <= data;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    if (rb_err) begin
      $error("write to 0x%03h answered with an error", addr);
      errors++;
    end
  endtask

  task automatic rb_read(input bit [11:0] addr, output bit [31:0] data,
                         input bit expect_err = 1'b0);
    @(posedge clk);
    rb_req  <= 1'b1;
    rb_wr   <= 1'b0;
    rb_addr <= addr;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    data = rb_rdata;
    checks++;
    if (rb_err !== expect_err) begin
      $error("read of 0x%03h: error %0b, expected %0b", addr, rb_err, expect_err);
      errors++;
    end
  endtask

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      $error("%s", what);
      errors++;
    end
  endtask

  task automatic wait_mact_idle();
    bit [31:0] status;
    do rb_read(LQ_MACT_STATUS[11:0], status); while (status[0]);
  endtask

  // table operation; returns the status word and leaves data in DATA
  task automatic mact_op(input bit [2:0] op, input bit [47:0] mac, input bit [11:0] vid,
                         input bit [15:0] data, input bit [12:0] index, output bit [31:0] status);
    rb_write(LQ_MACT_KEY0[11:0], mac[31:0]);
    rb_write(LQ_MACT_KEY1[11:0], {4'd0, vid, mac[47:32]});
    rb_write(LQ_MACT_DATA[11:0], {16'd0, data});
    rb_write(LQ_MACT_CMD[11:0], {3'd0, index, 13'd0, op});
    do rb_read(LQ_MACT_STATUS[11:0], status); while (status[0]);
  endtask

  task automatic model_insert(bit [47:0] mac, bit [11:0] vid, bit [15:0] data, output bit ok);
    int set = model_hash(mac, vid);
    int w = model_find(mac, vid);
    ok = 1'b1;
    if (w < 0) begin
      w = model_free(set);
      if (w < 0) begin
        ok = 1'b0;
        return;
      end
      entries_m++;
    end
    table_m[set][w] = '{
        valid: 1'b1,
        age: data[14],
        stat: data[13],
        grp: data[12],
        group: data[11:4],
        port: data[3:0],
        vid: vid,
        mac: mac
    };
  endtask

  task automatic insert_entry(bit [47:0] mac, bit [11:0] vid, bit [15:0] data);
    bit [31:0] status;
    bit ok;
    model_insert(mac, vid, data, ok);
    mact_op(LQ_TBL_OP_INSERT[2:0], mac, vid, data, '0, status);
    check(status[1] == ok && status[2] == !ok, $sformatf("insert %012h: status %08h", mac, status));
  endtask

  // compare one key against the model by a lookup operation
  task automatic check_entry(bit [47:0] mac, bit [11:0] vid, string what);
    bit [31:0] status;
    bit [31:0] data;
    int set = model_hash(mac, vid);
    int w = model_find(mac, vid);
    mact_op(LQ_TBL_OP_LOOKUP[2:0], mac, vid, '0, '0, status);
    rb_read(LQ_MACT_DATA[11:0], data);
    if (w < 0) begin
      check(!status[1], $sformatf("%s: %012h/%0d found, model has none", what, mac, vid));
    end else begin
      way_t e = table_m[set][w];
      check(
          status[1] && status[28:16] == 13'(set * 4 + w) &&
            data[15:0] == {e.valid, e.age, e.stat, e.grp, e.group, e.port},
          $sformatf(
          "%s: %012h/%0d status %08h data %04h, model way %0d data %04h",
          what,
          mac,
          vid,
          status,
          data[15:0],
          w,
          {
            e.valid, e.age, e.stat, e.grp, e.group, e.port
          }
          ));
    end
  endtask

  task automatic check_counters(string what);
    bit [31:0] value;
    rb_read(LQ_FWD_LEARNED[11:0], value);
    check(value == learned_m, $sformatf("%s: LEARNED %0d, model %0d", what, value, learned_m));
    rb_read(LQ_FWD_LEARN_FAIL[11:0], value);
    check(value == learn_fail_m, $sformatf(
          "%s: LEARN_FAIL %0d, model %0d", what, value, learn_fail_m));
    rb_read(LQ_FWD_ENTRIES[11:0], value);
    check(value == entries_m, $sformatf("%s: ENTRIES %0d, model %0d", what, value, entries_m));
    rb_read(LQ_FWD_AGED[11:0], value);
    check(value == aged_m, $sformatf("%s: AGED %0d, model %0d", what, value, aged_m));
  endtask

  task automatic set_vlan(bit [11:0] vid, bit [10:0] members, bit [10:0] untag);
    bit [31:0] status;
    vlan_member_m[vid] = members;
    vlan_untag_m[vid]  = untag;
    rb_write(LQ_VLAN_ADDR[11:0], {20'd0, vid});
    rb_write(LQ_VLAN_DATA[11:0], {5'd0, untag, 5'd0, members});
    rb_write(LQ_VLAN_CMD[11:0], 32'd1);
    do rb_read(LQ_VLAN_STATUS[11:0], status); while (status[0]);
  endtask

  task automatic set_group(bit [7:0] group, bit [10:0] mask);
    bit [31:0] status;
    group_m[group] = mask;
    rb_write(LQ_GRP_ADDR[11:0], {24'd0, group});
    rb_write(LQ_GRP_DATA[11:0], {21'd0, mask});
    rb_write(LQ_GRP_CMD[11:0], 32'd1);
    do rb_read(LQ_GRP_STATUS[11:0], status); while (status[0]);
  endtask

  task automatic set_port(int port, bit [2:0] cfg);
    idle(12);
    port_cfg_m[port] = cfg;
    rb_write(12'(LQ_FWD_PORT_BASE + 4 * port), {29'd0, cfg});
  endtask

  task automatic learn(bit [47:0] mac, bit [11:0] vid, bit [3:0] port, bit update_model = 1'b1);
    if (update_model) model_learn(mac, vid, port);
    @(posedge clk);
    learn_valid <= 1'b1;
    learn_mac   <= mac;
    learn_vid   <= vid;
    learn_port  <= port;
    @(posedge clk);
    learn_valid <= 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  always @(posedge clk) if (rst_n && irq_evt[LQ_IRQB_LEARN_FAIL]) fail_irqs++;

  // ==========================================================================
  // Header model and checker
  // ==========================================================================
  bit [335:0] expected_q[$];

  function automatic bit [335:0] model_forward(bit [335:0] rec);
    bit [  3:0] src = rec[LQ_PREC_PORT_LSB+:4];
    bit [ 47:0] da = rec[LQ_PREC_DA_LSB+:48];
    bit [ 47:0] sa = rec[LQ_PREC_SA_LSB+:48];
    bit [ 11:0] vid = rec[LQ_PREC_VID_LSB+:12];
    bit         direct = rec[LQ_PREC_DIRECT_BIT];
    bit         short_hdr = rec[LQ_PREC_SHORT_BIT];
    bit [ 10:0] members = vlan_member_m[vid];
    bit [ 10:0] fwd = '0;
    bit [ 10:0] mask;
    bit [  4:0] drop;
    bit         learn_bit;
    int         dw;
    int         sw;
    int         dset;
    int         sset;
    bit [335:0] out = rec;
    for (int p = 0; p < 11; p++) fwd[p] = port_cfg_m[p][0];
    dset = model_hash(da, vid);
    sset = model_hash(sa, vid);
    dw   = model_find(da, vid);
    sw   = model_find(sa, vid);
    if (direct) begin
      mask = rec[LQ_PREC_DMASK_LSB+:11];
    end else if (!da[40] && dw >= 0 && !table_m[dset][dw].grp) begin
      mask = 11'(1) << table_m[dset][dw].port;
    end else if (da[40] && dw >= 0 && table_m[dset][dw].grp) begin
      mask = group_m[table_m[dset][dw].group];
    end else begin
      mask = members;
    end
    if (!direct) mask &= members;
    mask &= fwd;
    mask &= ~(11'(1) << src);
    if (rec[LQ_PREC_DROP_LSB+:5] != 0) drop = rec[LQ_PREC_DROP_LSB+:5];
    else if (!port_cfg_m[src][0]) drop = LQ_DROP_PORT_OFF;
    else if (!direct && port_cfg_m[src][2] && !members[src]) drop = LQ_DROP_VLAN;
    else if (mask == 0) drop = LQ_DROP_NO_DEST;
    else drop = LQ_DROP_NONE;
    learn_bit = !direct && !short_hdr && !sa[40] && learn_en_m && port_cfg_m[src][1] &&
                (sw < 0 || (!table_m[sset][sw].stat &&
                            (table_m[sset][sw].port != src || !table_m[sset][sw].age)));
    out[LQ_PREC_DMASK_LSB+:11] = (drop == 0) ? mask : 11'd0;
    out[LQ_PREC_UNTAG_LSB+:11] = vlan_untag_m[vid];
    out[LQ_PREC_LEARN_BIT] = learn_bit;
    out[LQ_PREC_DROP_LSB+:5] = drop;
    return out;
  endfunction

  function automatic bit [335:0] make_rec(bit [3:0] port, bit [47:0] da, bit [47:0] sa,
                                          bit [11:0] vid, bit direct = 0, bit [10:0] dmask = 0,
                                          bit short_hdr = 0);
    bit [335:0] rec = '0;
    rec[LQ_PREC_PORT_LSB+:4]   = port;
    rec[LQ_PREC_DA_LSB+:48]    = da;
    rec[LQ_PREC_SA_LSB+:48]    = sa;
    rec[LQ_PREC_VID_LSB+:12]   = vid;
    rec[LQ_PREC_CLASS_LSB+:3]  = 3'($urandom);
    rec[LQ_PREC_STAMP_LSB+:32] = $urandom;
    rec[LQ_PREC_DIRECT_BIT]    = direct;
    rec[LQ_PREC_DMASK_LSB+:11] = dmask;
    rec[LQ_PREC_SHORT_BIT]     = short_hdr;
    return rec;
  endfunction

  // One header per 4 cycles at the fastest; the expected record is taken
  // from the model at the time the header is sent.
  task automatic send(bit [335:0] rec, int gap = 4);
    expected_q.push_back(model_forward(rec));
    @(posedge clk);
    in_valid <= 1'b1;
    in_rec   <= rec;
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (gap - 2) @(posedge clk);
  endtask

  int headers_checked = 0;
  int last_in = 0;
  int cycle = 0;
  int max_latency = 0;
  int in_times[$];
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && in_valid) in_times.push_back(cycle);
    if (rst_n && out_valid) begin
      bit [335:0] exp;
      int latency;
      latency = cycle - in_times.pop_front();
      if (latency > max_latency) max_latency = latency;
      if (latency > 10) begin
        $error("header latency %0d cycles", latency);
        errors++;
      end
      if (expected_q.size() == 0) begin
        $error("unexpected header out");
        errors++;
      end else begin
        exp = expected_q.pop_front();
        checks++;
        headers_checked++;
        if (out_rec !== exp) begin
          $error(
              "header %0d: port %0d da %012h: dmask %03h/%03h untag %03h/%03h learn %0b/%0b drop %0d/%0d",
              headers_checked, exp[LQ_PREC_PORT_LSB+:4], exp[LQ_PREC_DA_LSB+:48],
              out_rec[LQ_PREC_DMASK_LSB+:11], exp[LQ_PREC_DMASK_LSB+:11],
              out_rec[LQ_PREC_UNTAG_LSB+:11], exp[LQ_PREC_UNTAG_LSB+:11],
              out_rec[LQ_PREC_LEARN_BIT], exp[LQ_PREC_LEARN_BIT], out_rec[LQ_PREC_DROP_LSB+:5],
              exp[LQ_PREC_DROP_LSB+:5]);
          errors++;
        end
      end
    end
  end

  // MACs that share one set with a given key
  function automatic bit [47:0] same_set_mac(bit [47:0] base, bit [11:0] vid, int nth);
    int target = model_hash(base, vid);
    int found = 0;
    bit [47:0] m = base;
    while (found < nth) begin
      m++;
      if (model_hash(m, vid) == target && !m[40]) found++;
    end
    return m;
  endfunction

  function automatic bit [47:0] rand_ucast(bit [7:0] prefix);
    return {prefix & 8'hFE, 8'($urandom), 32'($urandom)};
  endfunction

  int op_cycles_max = 0;
  int flush_cycles[int];
  int step_list[2] = '{8, 1};

  // one table operation, timed from the command write to the first idle status
  task automatic timed_op(input bit [2:0] op, input bit [47:0] mac, input bit [11:0] vid,
                          input bit [15:0] data, input bit [12:0] index, input int step,
                          output bit [31:0] status, input int limit = 64);
    int start;
    int polls;
    int polled;
    rb_write(LQ_MACT_KEY0[11:0], mac[31:0]);
    rb_write(LQ_MACT_KEY1[11:0], {4'd0, vid, mac[47:32]});
    rb_write(LQ_MACT_DATA[11:0], {16'd0, data});
    start = cycle + 1;
    rb_write(LQ_MACT_CMD[11:0], {3'd0, index, 13'd0, op});
    polls = 0;
    do begin
      polled = cycle + 1;
      rb_read(LQ_MACT_STATUS[11:0], status);
      polls++;
    end while (status[0] && polls < limit);
    if (op != LQ_TBL_OP_FLUSH[2:0] && polled - start > op_cycles_max)
      op_cycles_max = polled - start;
    if (op == LQ_TBL_OP_FLUSH[2:0]) flush_cycles[step] = polled - start;
    check(!status[0] && polled - start <= limit, $sformatf(
          "AGE_STEP %0d: operation %0d on %012h busy for %0d cycles, status %08h",
          step,
          op,
          mac,
          polled - start,
          status
          ));
  endtask

  // ==========================================================================
  // Turns of aging and learning
  // ==========================================================================
  localparam int TURN_TRIES = 32;

  // the low 11 MAC bits feed the set index straight, so they pick the set
  function automatic bit [47:0] set_mac(int set, bit [11:0] vid, bit [15:0] tag);
    bit [47:0] m = {8'h02, 8'h35, tag, 16'h0000};
    bit [10:0] h = 11'(model_hash(m, vid));
    m[10:0] = h ^ 11'(set);
    return m;
  endfunction

  function automatic int turn_set(int group, int try_index);
    return 64 + 128 * group + 2 * try_index;
  endfunction

  int turn_learn_first[2];

  task automatic fwd_age_turn();
    bit [31:0] status;
    int enable_cycle;
    int when;
    string pattern[2];
    rb_write(LQ_FWD_CTRL[11:0], 32'h1);
    rb_write(LQ_FWD_AGE_STEP[11:0], 32'd16);

    // four dynamic entries with the age flag clear in every target set
    for (int group = 0; group < 2; group++)
      for (int n = 0; n < TURN_TRIES; n++)
        for (int w = 0; w < NWAY; w++)
          insert_entry(set_mac(turn_set(group, n), 12'd1, 16'(w)), 12'd1, 16'h0003);

    @(posedge clk);
    enable_cycle = cycle;
    rb_write(LQ_FWD_CTRL[11:0], 32'h3);

    // Set s is visited about 16 x s cycles after aging starts. The tries open
    // 12 cycles ahead of that and step one cycle each, so that every group
    // holds both the last learn served first and the first one served after.
    // The second group sends a learn to set 1500 or above, which the sweep
    // does not reach here, two cycles ahead of each try.
    for (int group = 0; group < 2; group++)
      for (int n = 0; n < TURN_TRIES; n++) begin
        int set = turn_set(group, n);
        when = enable_cycle + 16 * set + n - 12;
        if (group == 1) begin
          while (cycle < when - 2) @(posedge clk);
          learn(set_mac(1500 + n, 12'd1, 16'hD000), 12'd1, 4'd5, 1'b0);
        end else begin
          while (cycle < when) @(posedge clk);
        end
        learn(set_mac(set, 12'd1, 16'hBEEF), 12'd1, 4'd6, 1'b0);
      end

    while (cycle < enable_cycle + 16 * 300) @(posedge clk);
    rb_write(LQ_FWD_CTRL[11:0], 32'h1);

    // a refused learn leaves its key out, a learn after the visit keeps it
    for (int group = 0; group < 2; group++) begin
      turn_learn_first[group] = 0;
      pattern[group] = "";
      for (int n = 0; n < TURN_TRIES; n++) begin
        mact_op(LQ_TBL_OP_LOOKUP[2:0], set_mac(turn_set(group, n), 12'd1, 16'hBEEF), 12'd1, '0, '0,
                status);
        if (!status[1]) turn_learn_first[group]++;
        pattern[group] = {pattern[group], status[1] ? "V" : "L"};
      end
      $display("tb_lq_fwd: turns, %s before: %s", group ? "learn" : "visit", pattern[group]);
      for (int n = 1; n < TURN_TRIES; n++)
      check(!(pattern[group][n] == "L" && pattern[group][n-1] == "V"), $sformatf(
            "turns: a later try was served before the visit, %s", pattern[group]));
      check(turn_learn_first[group] > 0 && turn_learn_first[group] < TURN_TRIES, $sformatf(
            "turns: the tries miss the visit, %s", pattern[group]));
    end

    // A try's learn first waits one slot later every four tries. When it
    // waits in the visit's own slot it goes first in the first group, where
    // a visit was the last grant, and last in the second, where the leading
    // learn was. The leading learn must also be served one slot before the
    // try and starts two cycles earlier. The first group therefore wins
    // exactly six more tries than the second (one slot of four, plus two).
    check(turn_learn_first[0] == turn_learn_first[1] + 6, $sformatf(
          "turns: learn served first in %0d tries after a visit and %0d after a learn",
          turn_learn_first[0],
          turn_learn_first[1]
          ));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  bit [31:0] value;
  bit [31:0] status;
  bit [47:0] mac_a = 48'h02_00_00_00_00_0A;
  bit [47:0] mac_b = 48'h02_00_00_00_00_0B;
  bit [47:0] mac_c = 48'h02_00_00_00_00_0C;
  bit [47:0] mac_mc = 48'h01_00_5E_00_00_05;
  bit [47:0] bcast = 48'hFF_FF_FF_FF_FF_FF;
  bit [47:0] full_set[5];
  bit [47:0] pool_mac[64];
  bit [11:0] pool_vid[64];

  initial begin
    for (int s = 0; s < NSET; s++) for (int w = 0; w < NWAY; w++) table_m[s][w] = '0;
    for (int v = 0; v < 4096; v++) begin
      vlan_member_m[v] = '0;
      vlan_untag_m[v]  = '0;
    end
    for (int g = 0; g < 256; g++) group_m[g] = '0;
    for (int p = 0; p < 11; p++) port_cfg_m[p] = 3'b111;

    idle(5);
    rst_n <= 1'b1;
    wait (init_done);
    idle(4);

    if ($test$plusargs("age_turn")) begin
      fwd_age_turn();
      $display("tb_lq_fwd: %0d checks, %0d errors", checks, errors);
      if (errors != 0) begin
        $display("TEST FAILED");
        $fatal(1, "%0d errors", errors);
      end
      $display("TEST PASSED");
      $finish;
    end

    // ------------------------------------------------------------------------
    // reset values and unmapped offsets
    // ------------------------------------------------------------------------
    rb_read(LQ_FWD_CTRL[11:0], value);
    check(value == 32'h3, "CTRL reset");
    rb_read(LQ_FWD_AGE_STEP[11:0], value);
    check(value == 32'h10000, "AGE_STEP reset");
    rb_read(12'h010 + 12'd40, value);
    check(value == 32'h7, "port 10 reset");
    rb_read(12'h03C, value, 1'b1);
    rb_read(12'h500, value, 1'b1);
    check_counters("after reset");

    // ------------------------------------------------------------------------
    // VLAN 1 all ports, VLAN 10 ports 0 to 3, group 5
    // ------------------------------------------------------------------------
    rb_write(LQ_FWD_CTRL[11:0], 32'h1);
    set_vlan(12'd1, 11'h7FF, 11'h0F0);
    set_vlan(12'd10, 11'h00F, 11'h001);
    set_group(8'd5, 11'h0C3);
    rb_write(LQ_VLAN_ADDR[11:0], 32'd10);
    rb_write(LQ_VLAN_CMD[11:0], 32'd0);
    do rb_read(LQ_VLAN_STATUS[11:0], status); while (status[0]);
    rb_read(LQ_VLAN_DATA[11:0], value);
    check(value == {5'd0, 11'h001, 5'd0, 11'h00F}, $sformatf("VLAN read back %08h", value));
    rb_write(LQ_GRP_ADDR[11:0], 32'd5);
    rb_write(LQ_GRP_CMD[11:0], 32'd0);
    do rb_read(LQ_GRP_STATUS[11:0], status); while (status[0]);
    rb_read(LQ_GRP_DATA[11:0], value);
    check(value == 32'h0C3, $sformatf("group read back %08h", value));

    // ------------------------------------------------------------------------
    // learning, moves, static entries, duplicates
    // ------------------------------------------------------------------------
    send(make_rec(4'd0, mac_a, mac_b, 12'd1));
    learn(mac_a, 12'd1, 4'd2);
    idle(40);
    check_entry(mac_a, 12'd1, "learned");
    send(make_rec(4'd0, mac_a, mac_b, 12'd1));
    send(make_rec(4'd2, mac_a, mac_c, 12'd1));
    learn(mac_a, 12'd1, 4'd3);
    idle(40);
    check_entry(mac_a, 12'd1, "moved");
    send(make_rec(4'd3, mac_c, mac_a, 12'd1));
    send(make_rec(4'd5, mac_c, mac_a, 12'd1));
    insert_entry(mac_b, 12'd1, 16'h2004);
    learn(mac_b, 12'd1, 4'd5);
    idle(40);
    check_entry(mac_b, 12'd1, "static kept");
    send(make_rec(4'd5, mac_b, mac_b, 12'd1));
    learn(mac_c, 12'd10, 4'd1);
    learn(mac_c, 12'd10, 4'd1);
    learn(mac_c, 12'd10, 4'd2);
    idle(60);
    check_entry(mac_c, 12'd10, "duplicate learn");
    check_counters("after learning");

    // ------------------------------------------------------------------------
    // flooding, groups, VLAN filtering, source pruning, port state
    // ------------------------------------------------------------------------
    insert_entry(mac_mc, 12'd1, 16'h3050);
    send(make_rec(4'd0, bcast, mac_a, 12'd1));
    send(make_rec(4'd1, mac_mc, mac_a, 12'd1));
    send(make_rec(4'd6, mac_mc, mac_a, 12'd1));
    send(make_rec(4'd1, 48'h01_00_5E_00_00_77, mac_a, 12'd1));
    send(make_rec(4'd1, 48'h02_12_34_56_78_9A, mac_a, 12'd1));
    send(make_rec(4'd5, mac_c, 48'h02_00_00_00_11_11, 12'd10));
    send(make_rec(4'd2, mac_c, 48'h02_00_00_00_11_11, 12'd10));
    send(make_rec(4'd1, mac_c, 48'h02_00_00_00_11_11, 12'd10));
    send(make_rec(4'd3, mac_a, mac_b, 12'd1));
    send(make_rec(4'd7, mac_a, mac_b, 12'd77));
    set_port(7, 3'b011);
    send(make_rec(4'd7, mac_a, mac_b, 12'd77));
    set_port(3, 3'b110);
    send(make_rec(4'd3, mac_c, mac_b, 12'd1));
    send(make_rec(4'd0, mac_a, mac_b, 12'd1));
    send(make_rec(4'd10, mac_a, mac_b, 12'd1, 1'b1, 11'h00C));
    send(make_rec(4'd10, mac_a, mac_b, 12'd1, 1'b1, 11'h400));
    send(make_rec(4'd4, mac_a, 48'h02_55_55_55_55_55, 12'd1, 1'b0, 11'h000, 1'b1));
    idle(12);
    rb_write(LQ_FWD_CTRL[11:0], 32'h0);
    learn_en_m = 1'b0;
    send(make_rec(4'd4, mac_a, 48'h02_55_55_55_55_55, 12'd1));
    idle(12);
    rb_write(LQ_FWD_CTRL[11:0], 32'h1);
    learn_en_m = 1'b1;
    set_port(3, 3'b111);
    set_port(7, 3'b111);
    idle(20);

    // ------------------------------------------------------------------------
    // full set
    // ------------------------------------------------------------------------
    for (int n = 0; n < 5; n++) full_set[n] = same_set_mac(48'h02_AA_00_00_00_00, 12'd1, n + 1);
    for (int n = 0; n < 5; n++) learn(full_set[n], 12'd1, 4'(n));
    idle(60);
    for (int n = 0; n < 5; n++) check_entry(full_set[n], 12'd1, "set full");
    check(fail_irqs == 1, $sformatf("LEARN_FAIL pulses %0d", fail_irqs));
    check_counters("after set full");
    // a register insert fails the same way
    mact_op(LQ_TBL_OP_INSERT[2:0], full_set[4], 12'd1, 16'h0001, '0, status);
    check(status[2] && !status[1], $sformatf("insert into full set: status %08h", status));
    // read by index agrees with the model
    begin
      int set;
      bit [31:0] k0, k1, d;
      set = model_hash(full_set[2], 12'd1);
      mact_op(LQ_TBL_OP_READ[2:0], '0, '0, '0, 13'(set * 4 + 2), status);
      rb_read(LQ_MACT_KEY0[11:0], k0);
      rb_read(LQ_MACT_KEY1[11:0], k1);
      rb_read(LQ_MACT_DATA[11:0], d);
      check(
          status[1] && {k1[15:0], k0} == table_m[set][2].mac && k1[27:16] == 12'd1 &&
            d[3:0] == table_m[set][2].port,
          $sformatf("read by index: %08h %08h %08h", k1, k0, d));
    end
    // delete frees the way for a later learn
    begin
      int set;
      int w;
      set = model_hash(full_set[1], 12'd1);
      w   = model_find(full_set[1], 12'd1);
      mact_op(LQ_TBL_OP_DELETE[2:0], full_set[1], 12'd1, '0, '0, status);
      check(status[1], "delete found");
      table_m[set][w].valid = 1'b0;
      entries_m--;
      mact_op(LQ_TBL_OP_DELETE[2:0], full_set[1], 12'd1, '0, '0, status);
      check(!status[1] && !status[2], "delete of a missing key");
      learn(full_set[4], 12'd1, 4'd9);
      idle(40);
      check_entry(full_set[4], 12'd1, "learn after delete");
    end

    // ------------------------------------------------------------------------
    // register operation and learn on one set at once
    // ------------------------------------------------------------------------
    begin
      bit [47:0] m1;
      bit [47:0] m2;
      bit ok;
      m1 = same_set_mac(48'h02_BB_00_00_00_00, 12'd3, 1);
      m2 = same_set_mac(48'h02_BB_00_00_00_00, 12'd3, 2);
      rb_write(LQ_MACT_KEY0[11:0], m1[31:0]);
      rb_write(LQ_MACT_KEY1[11:0], {4'd0, 12'd3, m1[47:32]});
      rb_write(LQ_MACT_DATA[11:0], 32'h0006);
      fork
        rb_write(LQ_MACT_CMD[11:0], {29'd0, LQ_TBL_OP_INSERT[2:0]});
        begin
          learn(m2, 12'd3, 4'd7, 1'b0);
          learn(m1, 12'd3, 4'd8, 1'b0);
        end
      join
      wait_mact_idle();
      idle(40);
      // The order is free: the learn of m1 either moves the inserted entry
      // or is overwritten by the insert. Check the set holds each key once.
      begin
        bit [31:0] st1;
        bit [31:0] d1;
        mact_op(LQ_TBL_OP_LOOKUP[2:0], m1, 12'd3, '0, '0, st1);
        rb_read(LQ_MACT_DATA[11:0], d1);
        check(st1[1] && (d1[15:0] == 16'h8006 || d1[15:0] == 16'hC008), $sformatf(
              "insert and learn on one set: %08h %04h", st1, d1));
        // bring the model to the observed outcome, then compare counts
        model_insert(m1, 12'd3, 16'h0006, ok);
        model_learn(m2, 12'd3, 4'd7);
        if (d1[15:0] == 16'h8006) learned_m++;
        else model_learn(m1, 12'd3, 4'd8);
        mact_op(LQ_TBL_OP_LOOKUP[2:0], m2, 12'd3, '0, '0, st1);
        rb_read(LQ_MACT_DATA[11:0], d1);
        check(st1[1] && d1[15:0] == 16'hC007, $sformatf("learn beside insert: %08h %04h", st1, d1));
        check_counters("insert and learn");
      end
    end

    // ------------------------------------------------------------------------
    // back-to-back headers with learn traffic
    // ------------------------------------------------------------------------
    for (int n = 0; n < 64; n++) begin
      pool_mac[n] = rand_ucast(8'h0E);
      pool_vid[n] = (n % 3 == 0) ? 12'd10 : 12'd1;
      if (n < 40) begin
        learn(pool_mac[n], pool_vid[n], 4'($urandom_range(0, 10)));
        idle(4);
      end
    end
    idle(200);
    for (int p = 0; p < 11; p++) set_port(p, (p == 6) ? 3'b011 : (p == 9) ? 3'b101 : 3'b111);
    fork
      for (int n = 0; n < 400; n++) begin
        int dai;
        int sai;
        int kind;
        bit [47:0] da;
        bit [11:0] vid;
        dai  = $urandom_range(0, 63);
        sai  = $urandom_range(0, 63);
        kind = $urandom_range(0, 9);
        da   = pool_mac[dai];
        vid  = pool_vid[dai];
        if (kind == 0) da = bcast;
        if (kind == 1) da = mac_mc;
        if (kind == 2) vid = 12'($urandom_range(0, 15));
        send(make_rec(4'($urandom_range(0, 10)), da, pool_mac[sai], vid, kind == 3, 11'($urandom)),
             4 + ((n % 7 == 0) ? $urandom_range(0, 5) : 0));
      end
      begin
        // learn keys disjoint from the header pool, spaced to keep the queue short
        for (int n = 0; n < 150; n++) begin
          learn(rand_ucast(8'h2A), 12'd1, 4'($urandom_range(0, 10)));
          idle($urandom_range(4, 10));
        end
      end
    join
    idle(200);
    check(expected_q.size() == 0, $sformatf("%0d headers missing", expected_q.size()));
    check_counters("after header load");
    for (int n = 0; n < 64; n++) check_entry(pool_mac[n], pool_vid[n], "pool");

    // ------------------------------------------------------------------------
    // learn queue refusals: a burst longer than the queue
    // ------------------------------------------------------------------------
    begin
      bit [31:0] fails_before;
      bit [31:0] fails_after;
      int refused;
      rb_read(LQ_FWD_LEARN_FAIL[11:0], fails_before);
      @(posedge clk);
      for (int n = 0; n < 40; n++) begin
        learn_valid <= 1'b1;
        learn_mac   <= {8'h4C, 8'(n), 32'h0};
        learn_vid   <= 12'd1;
        learn_port  <= 4'd1;
        @(posedge clk);
      end
      learn_valid <= 1'b0;
      idle(300);
      rb_read(LQ_FWD_LEARN_FAIL[11:0], fails_after);
      rb_read(LQ_FWD_LEARNED[11:0], value);
      refused = fails_after - fails_before;
      // at most one queue entry leaves per 4-cycle slot, so 40 back-to-back
      // requests overflow a queue of 16
      check(refused >= 40 - 16 - 11 && refused <= 40 - 16, $sformatf("queue refusals %0d", refused
            ));
      check(value - learned_m + refused == 40, $sformatf(
            "burst learned %0d refused %0d", value - learned_m, refused));
      // The first 16 always enter; which later ones enter depends on the slot
      // phase, so the model takes the ones found.
      for (int n = 0; n < 40; n++) begin
        bit [47:0] m;
        m = {8'h4C, 8'(n), 32'h0};
        mact_op(LQ_TBL_OP_LOOKUP[2:0], m, 12'd1, '0, '0, status);
        if (n < 16) check(status[1], $sformatf("burst request %0d lost", n));
        if (status[1]) model_learn(m, 12'd1, 4'd1);
      end
      learn_fail_m += refused;
      for (int n = 0; n < 40; n++) check_entry({8'h4C, 8'(n), 32'h0}, 12'd1, "burst");
      check_counters("after burst");
    end

    // ------------------------------------------------------------------------
    // flush
    // ------------------------------------------------------------------------
    mact_op(LQ_TBL_OP_FLUSH[2:0], '0, '0, '0, '0, status);
    check(status[1], "flush status");
    for (int s = 0; s < NSET; s++)
    for (int w = 0; w < NWAY; w++) begin
      if (table_m[s][w].valid && !table_m[s][w].stat) begin
        table_m[s][w].valid = 1'b0;
        entries_m--;
      end
    end
    check_counters("after flush");
    check_entry(mac_a, 12'd1, "flushed");
    check_entry(mac_b, 12'd1, "static after flush");
    check_entry(mac_mc, 12'd1, "group after flush");

    // ------------------------------------------------------------------------
    // aging: one entry refreshed, one left alone, statics untouched
    // ------------------------------------------------------------------------
    learn(mac_a, 12'd1, 4'd1);
    learn(mac_c, 12'd10, 4'd2);
    insert_entry(48'h02_00_00_00_00_D1, 12'd1, 16'h0003);
    idle(40);
    rb_write(LQ_FWD_AGE_STEP[11:0], 32'd1);
    rb_write(LQ_FWD_CTRL[11:0], 32'h3);
    // AGE_STEP 1 acts as 16, so a pass takes 32,768 cycles and two passes
    // remove an idle entry. mac_a is refreshed every 3,000 cycles.
    for (int n = 0; n < 23; n++) begin
      idle(3000);
      learn(mac_a, 12'd1, 4'd1);
    end
    rb_write(LQ_FWD_CTRL[11:0], 32'h1);
    idle(20);
    begin
      int set;
      int w;
      set = model_hash(mac_c, 12'd10);
      w = model_find(mac_c, 12'd10);
      table_m[set][w].valid = 1'b0;
      entries_m--;
      aged_m++;
      set = model_hash(48'h02_00_00_00_00_D1, 12'd1);
      w = model_find(48'h02_00_00_00_00_D1, 12'd1);
      table_m[set][w].valid = 1'b0;
      entries_m--;
      aged_m++;
    end
    check_entry(mac_c, 12'd10, "aged out");
    check_entry(48'h02_00_00_00_00_D1, 12'd1, "inserted dynamic aged out");
    check_entry(mac_b, 12'd1, "static through aging");
    begin
      bit [31:0] st;
      bit [31:0] d;
      mact_op(LQ_TBL_OP_LOOKUP[2:0], mac_a, 12'd1, '0, '0, st);
      rb_read(LQ_MACT_DATA[11:0], d);
      check(st[1] && d[15] && d[3:0] == 4'd1, $sformatf("refreshed entry: %08h %04h", st, d));
    end
    check_counters("after aging");

    // update in place, an unknown operation, and a reason set upstream
    insert_entry(mac_b, 12'd1, 16'h2005);
    check_entry(mac_b, 12'd1, "static updated");
    mact_op(3'd6, mac_b, 12'd1, '0, '0, status);
    check(status[2] && !status[1], $sformatf("unknown operation: status %08h", status));
    begin
      bit [335:0] rec;
      rec = make_rec(4'd2, mac_a, mac_c, 12'd1);
      rec[LQ_PREC_DROP_LSB+:5] = LQ_DROP_OVERSIZE;
      send(rec);
    end
    idle(20);
    check_counters("after update");

    // ------------------------------------------------------------------------
    // core reset in mid-traffic, a register access in the first cycle after it
    // ------------------------------------------------------------------------
    fork
      begin : g_traffic
        for (int n = 0; n < 20; n++) begin
          send(make_rec(4'($urandom_range(0, 10)), pool_mac[n], pool_mac[n+1], 12'd1));
          learn(rand_ucast(8'h6A), 12'd1, 4'd2);
        end
      end
    join_none
    idle(37);
    rst_n <= 1'b0;
    disable g_traffic;
    in_valid    <= 1'b0;
    learn_valid <= 1'b0;
    idle(3);
    // records in flight are lost with the reset
    expected_q.delete();
    in_times.delete();
    rst_n   <= 1'b1;
    // first cycle after the reset: a register read is answered at once
    rb_req  <= 1'b1;
    rb_wr   <= 1'b0;
    rb_addr <= LQ_FWD_CTRL[11:0];
    @(posedge clk);
    rb_req <= 1'b0;
    @(posedge clk);
    check(rb_ack && !rb_err && rb_rdata == 32'h3 && !init_done, $sformatf(
          "access after reset: ack %0b data %08h", rb_ack, rb_rdata));
    wait (init_done);
    idle(4);
    // every table is clear again
    for (int s = 0; s < NSET; s++) for (int w = 0; w < NWAY; w++) table_m[s][w] = '0;
    for (int v = 0; v < 4096; v++) begin
      vlan_member_m[v] = '0;
      vlan_untag_m[v]  = '0;
    end
    for (int g = 0; g < 256; g++) group_m[g] = '0;
    for (int p = 0; p < 11; p++) port_cfg_m[p] = 3'b111;
    learned_m = 0;
    learn_fail_m = 0;
    entries_m = 0;
    aged_m = 0;
    learn_en_m = 1'b1;
    check_counters("after reset");
    check_entry(mac_b, 12'd1, "static after reset");
    check_entry(pool_mac[0], pool_vid[0], "learned after reset");
    rb_write(LQ_VLAN_ADDR[11:0], 32'd1);
    rb_write(LQ_VLAN_CMD[11:0], 32'd0);
    do rb_read(LQ_VLAN_STATUS[11:0], status); while (status[0]);
    rb_read(LQ_VLAN_DATA[11:0], value);
    check(value == 32'd0, $sformatf("VLAN 1 after reset %08h", value));
    send(make_rec(4'd0, mac_a, mac_c, 12'd1));
    set_vlan(12'd1, 11'h7FF, 11'h000);
    send(make_rec(4'd0, mac_a, mac_c, 12'd1));
    learn(mac_c, 12'd1, 4'd0);
    idle(40);
    check_entry(mac_c, 12'd1, "learn after reset");
    check_counters("traffic after reset");

    // ------------------------------------------------------------------------
    // table operations against fast aging, with headers and learns flowing
    // ------------------------------------------------------------------------
    foreach (step_list[i]) begin
      bit [47:0] static_mac[8];
      bit traffic_on;
      int step;
      step = step_list[i];
      for (int n = 0; n < 8; n++) static_mac[n] = {8'h5A, 8'(i), 8'(n), 24'h00C0DE};
      rb_write(LQ_FWD_AGE_STEP[11:0], step);
      rb_write(LQ_FWD_CTRL[11:0], 32'h3);
      traffic_on = 1'b1;
      fork
        begin : g_headers
          while (traffic_on)
          send(make_rec(4'($urandom_range(0, 10)), rand_ucast(8'h7A), rand_ucast(8'h7A), 12'd1),
               $urandom_range(4, 7));
        end
        begin : g_learns
          while (traffic_on) begin
            learn(rand_ucast(8'h7C), 12'd1, 4'($urandom_range(0, 10)), 1'b0);
            idle($urandom_range(0, 6));
          end
        end
        begin : g_ops
          for (int n = 0; n < 8; n++) begin
            timed_op(LQ_TBL_OP_INSERT[2:0], static_mac[n], 12'd1, 16'h2003 + 16'(n), '0, step,
                     status);
            check(status[1], $sformatf(
                  "AGE_STEP %0d: static insert %0d status %08h", step, n, status));
            timed_op(LQ_TBL_OP_LOOKUP[2:0], static_mac[n], 12'd1, '0, '0, step, status);
            rb_read(LQ_MACT_DATA[11:0], value);
            check(status[1] && value[15:0] == 16'hA003 + 16'(n), $sformatf(
                  "AGE_STEP %0d: static lookup %0d status %08h data %04h",
                  step,
                  n,
                  status,
                  value[15:0]
                  ));
            timed_op(LQ_TBL_OP_READ[2:0], '0, '0, '0, status[28:16], step, status);
            rb_read(LQ_MACT_DATA[11:0], value);
            check(
                status[1] && value[15:0] == 16'hA003 + 16'(n), $sformatf(
                "AGE_STEP %0d: static read %0d status %08h data %04h", step, n, status, value[15:0]
                ));
            idle($urandom_range(0, 11));
          end
          for (int n = 0; n < 8; n += 2) begin
            timed_op(LQ_TBL_OP_DELETE[2:0], static_mac[n], 12'd1, '0, '0, step, status);
            check(status[1], $sformatf("AGE_STEP %0d: delete %0d status %08h", step, n, status));
          end
          // flush bound with learns flowing
          timed_op(LQ_TBL_OP_FLUSH[2:0], '0, '0, '0, '0, step, status, 16384);
          check(status[1], $sformatf("AGE_STEP %0d: flush status %08h", step, status));
          for (int s = 0; s < NSET; s++)
          for (int w = 0; w < NWAY; w++) begin
            if (table_m[s][w].valid && !table_m[s][w].stat) begin
              table_m[s][w].valid = 1'b0;
              entries_m--;
            end
          end
          traffic_on = 1'b0;
        end
      join
      rb_write(LQ_FWD_CTRL[11:0], 32'h1);
      idle(40);
      for (int n = 0; n < 8; n++) begin
        timed_op(LQ_TBL_OP_LOOKUP[2:0], static_mac[n], 12'd1, '0, '0, step, status);
        check(status[1] == n[0], $sformatf(
              "AGE_STEP %0d: entry %0d after deletes status %08h", step, n, status));
      end
    end
    $display(
        "tb_lq_fwd: longest table operation %0d cycles, flush %0d cycles (AGE_STEP 8), %0d cycles (AGE_STEP 1)",
        op_cycles_max, flush_cycles[8], flush_cycles[1]);

    idle(20);
    $display("tb_lq_fwd: %0d checks, %0d headers, max latency %0d, %0d errors", checks,
             headers_checked, max_latency, errors);
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #5ms;
    $display("TEST FAILED");
    $fatal(1, "timeout");
  end

endmodule
