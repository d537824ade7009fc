// ============================================================================
// tb_lq_meter_pipe.sv : flow meter pipeline, bypass and counter testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_lq_meter_pipe;

  `include "lq_defs.vh"
  `include "lq_regs.vh"
  `include "lq_meter.vh"

  localparam longint CAP = 64'd1 << 46;
  localparam longint TOL_MAX = (64'd1 << 46) - 1;

  logic        clk = 1'b0;
  logic        rst_n;

  // Reset falls before the first clock edge, so the design is in reset
  // from that edge on rather than only after it
  initial begin
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
  end
  logic [31:0] time_mono;
  logic        req_valid = 1'b0;
  logic        req_metered = 1'b0;
  logic [ 7:0] req_meter = '0;
  logic [10:0] req_len = '0;
  logic        req_dei = 1'b0;
  logic        rsp_valid;
  logic        rsp_drop;
  logic        rsp_de;
  logic [ 1:0] rsp_colour;
  logic        hold;
  logic        rb_req = 1'b0;
  logic        rb_wr = 1'b0;
  logic [11:0] rb_addr = '0;
  logic [31:0] rb_wdata = '0;
  logic        rb_mapped;
  logic [31:0] rb_rdata;
  logic        init_done;

  always #1.5 clk = ~clk;

  lq_psfp_meter dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .time_mono  (time_mono),
      .req_valid  (req_valid),
      .req_metered(req_metered),
      .req_meter  (req_meter),
      .req_len    (req_len),
      .req_dei    (req_dei),
      .rsp_valid  (rsp_valid),
      .rsp_drop   (rsp_drop),
      .rsp_de     (rsp_de),
      .rsp_colour (rsp_colour),
      .hold       (hold),
      .rb_req     (rb_req),
      .rb_wr      (rb_wr),
      .rb_addr    (rb_addr),
      .rb_wdata   (rb_wdata),
      .rb_mapped  (rb_mapped),
      .rb_rdata   (rb_rdata),
      .init_done  (init_done)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int errors = 0;
  int checks = 0;
  int frames = 0;
  int seen_colour[4] = '{0, 0, 0, 0};
  int bypass_cases = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // ==========================================================================
  // Model of the interface specification, in unbounded time
  // ==========================================================================
  typedef struct {
    bit [23:0] cir, cbs, eir, ebs;
    bit [4:0]  cfg;
    longint    inc_c, inc_e, tol_c, tol_e, ratio;
    longint    tat_c, tat_e;
    bit        full_c, full_e;
    bit        marked;
    longint    count[3];
  } meter_t;

  meter_t mdl[256];

  function automatic longint rate_eff(bit [23:0] r);
    if (r == 0) return 0;
    if (r < 128) return 128;
    return longint'(r);
  endfunction

  function automatic void model_write(int m, bit [23:0] cir, bit [23:0] cbs, bit [23:0] eir,
                                      bit [23:0] ebs, bit [4:0] cfg);
    longint rc = rate_eff(cir);
    longint re = rate_eff(eir);
    mdl[m].cir = cir;
    mdl[m].cbs = cbs;
    mdl[m].eir = eir;
    mdl[m].ebs = ebs;
    mdl[m].cfg = cfg;
    mdl[m].inc_c = (rc == 0) ? 0 : 64'd524288000000 / rc;
    mdl[m].inc_e = (re == 0) ? 0 : 64'd524288000000 / re;
    mdl[m].tol_c = longint'(cbs) * mdl[m].inc_c;
    mdl[m].tol_e = longint'(ebs) * mdl[m].inc_e;
    if (mdl[m].tol_c > TOL_MAX) mdl[m].tol_c = TOL_MAX;
    if (mdl[m].tol_e > TOL_MAX) mdl[m].tol_e = TOL_MAX;
    if (rc == 0 || re == 0) mdl[m].ratio = 0;
    else begin
      mdl[m].ratio = (rc << 16) / re;
      if (mdl[m].ratio > 64'hFFFF_FFFF) mdl[m].ratio = 64'hFFFF_FFFF;
    end
    mdl[m].full_c = 1'b1;
    mdl[m].full_e = 1'b1;
    mdl[m].marked = 1'b0;
  endfunction

  // colour of one frame, 3 when the meter is off
  function automatic int model_frame(int m, int len, bit dei, longint t_ns, output bit drop,
                                     output bit de);
    longint now = t_ns <<< 16;
    longint dc, de_, de_eff, credit, delta;
    bit aware, couple, green, yellow;
    int colour;
    drop = 1'b0;
    de   = 1'b0;
    if (!mdl[m].cfg[0]) return 3;
    aware  = mdl[m].cfg[1];
    couple = mdl[m].cfg[2];
    dc     = (mdl[m].full_c || mdl[m].tat_c <= now) ? 0 : mdl[m].tat_c - now;
    de_    = (mdl[m].full_e || mdl[m].tat_e <= now) ? 0 : mdl[m].tat_e - now;
    credit = 0;
    if (couple && mdl[m].ratio != 0) begin
      delta = mdl[m].full_c ? CAP : now - mdl[m].tat_c;
      if (delta >= CAP) credit = CAP;
      else if (delta > 0) begin
        credit = (delta >>> 16) * mdl[m].ratio;
        if (credit > CAP) credit = CAP;
      end
    end
    de_eff = couple ? ((de_ > credit) ? de_ - credit : 0) : de_;
    green = 1'b0;
    yellow = 1'b0;
    if (!(mdl[m].cfg[4] && mdl[m].marked)) begin
      green  = !(aware && dei) && mdl[m].inc_c != 0 && dc + len * mdl[m].inc_c <= mdl[m].tol_c;
      yellow = !green && mdl[m].inc_e != 0 && de_eff + len * mdl[m].inc_e <= mdl[m].tol_e;
    end
    if (green || (yellow && couple)) begin
      mdl[m].tat_c  = now + dc + (green ? len * mdl[m].inc_c : 0);
      mdl[m].full_c = 1'b0;
    end
    if (yellow || (green && couple)) begin
      mdl[m].tat_e  = now + de_eff + (yellow ? len * mdl[m].inc_e : 0);
      mdl[m].full_e = 1'b0;
    end
    colour = green ? 0 : yellow ? 1 : 2;
    if (colour == 2 && mdl[m].cfg[4]) mdl[m].marked = 1'b1;
    drop = (colour == 2) || (colour == 1 && mdl[m].cfg[3]);
    de   = (colour == 1) && !drop;
    mdl[m].count[colour]++;
    return colour;
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic reg_write(bit [31:0] addr, bit [31:0] data);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_wr    <= 1'b1;
    rb_addr  <= addr[11:0];
    rb_wdata <= data;
    @(posedge clk);
    rb_req <= 1'b0;
    rb_wr  <= 1'b0;
  endtask

  task automatic reg_read(bit [31:0] addr, output bit [31:0] data);
    @(posedge clk);
    rb_addr <= addr[11:0];
    @(negedge clk);
    check(rb_mapped, $sformatf("register 0x%03h not mapped", addr));
    data = rb_rdata;
  endtask

  task automatic wait_idle();
    bit [31:0] status;
    int polls = 0;
    do begin
      reg_read(LQ_MTR_STATUS, status);
      polls++;
    end while (status[0] && polls < 400);
    check(!status[0], "meter command did not end");
  endtask

  task automatic meter_write(int m, bit [23:0] cir, bit [23:0] cbs, bit [23:0] eir,
                             bit [23:0] ebs, bit [4:0] cfg);
    reg_write(LQ_MTR_ADDR, m);
    reg_write(LQ_MTR_CIR, cir);
    reg_write(LQ_MTR_CBS, cbs);
    reg_write(LQ_MTR_EIR, eir);
    reg_write(LQ_MTR_EBS, ebs);
    reg_write(LQ_MTR_CFG, cfg);
    reg_write(LQ_MTR_CMD, 1);
    wait_idle();
    model_write(m, cir, cbs, eir, ebs, cfg);
  endtask

  task automatic meter_check_read(int m);
    bit [31:0] value;
    reg_write(LQ_MTR_ADDR, m);
    reg_write(LQ_MTR_CMD, 0);
    wait_idle();
    reg_read(LQ_MTR_CIR, value);
    check(value == mdl[m].cir, $sformatf("meter %0d CIR %0d/%0d", m, value, mdl[m].cir));
    reg_read(LQ_MTR_CBS, value);
    check(value == mdl[m].cbs, $sformatf("meter %0d CBS", m));
    reg_read(LQ_MTR_EIR, value);
    check(value == mdl[m].eir, $sformatf("meter %0d EIR", m));
    reg_read(LQ_MTR_EBS, value);
    check(value == mdl[m].ebs, $sformatf("meter %0d EBS", m));
    reg_read(LQ_MTR_CFG, value);
    check(value == {26'd0, mdl[m].marked, mdl[m].cfg},
          $sformatf("meter %0d CFG 0x%02h/0x%02h", m, value, {mdl[m].marked, mdl[m].cfg}));
  endtask

  task automatic counter_check(int m);
    bit [31:0] value;
    for (int c = 0; c < 3; c++) begin
      reg_write(LQ_MTR_CNT_ADDR, {22'd0, 2'(c), 8'(m)});
      wait_idle();
      reg_read(LQ_MTR_CNT_DATA, value);
      check(value == 32'(mdl[m].count[c]),
            $sformatf("meter %0d counter %0d: %0d/%0d", m, c, value, mdl[m].count[c]));
    end
  endtask

  // ==========================================================================
  // Time and requests
  // ==========================================================================
  longint now_ns = 0;
  int     step_lo = 3;
  int     step_hi = 3;
  bit     jump_req = 1'b0;
  longint jump_ns = 64'd1610612736;

  // the monotonic count of the cycle, wrapping at 2^32
  assign time_mono = now_ns[31:0];

  always @(posedge clk) begin
    if (jump_req) begin
      now_ns   <= now_ns + jump_ns;
      jump_req = 1'b0;
    end else begin
      now_ns <= now_ns + longint'($urandom_range(step_hi, step_lo));
    end
  end

  typedef struct {
    int colour;
    bit drop;
    bit de;
  } answer_t;

  answer_t expect_q[$];
  int      last_meter = -1;
  bit      last_metered = 1'b0;

  // the request is sampled with the time the design sees in the same cycle
  task automatic send(bit metered, int m, int len, bit dei);
    answer_t a;
    @(posedge clk);
    while (hold) @(posedge clk);
    if (metered && last_metered && last_meter == m) @(posedge clk);
    while (hold) @(posedge clk);
    req_valid   <= 1'b1;
    req_metered <= metered;
    req_meter   <= 8'(m);
    req_len     <= 11'(len);
    req_dei     <= dei;
    a.drop = 1'b0;
    a.de = 1'b0;
    a.colour = 3;
    #1;
    if (metered) a.colour = model_frame(m, len, dei, longint'(now_ns), a.drop, a.de);
    expect_q.push_back(a);
    last_meter   = m;
    last_metered = metered;
    @(posedge clk);
    req_valid    <= 1'b0;
    last_metered = 1'b0;
  endtask

  // back-to-back requests, two cycles apart on one meter when spacing is 2
  task automatic burst(int m0, int m1, int n, int gap);
    rotate('{m0, m1}, n, gap);
  endtask

  // back-to-back requests over a list of meters in turn, so that a meter
  // comes back after as many cycles as the list is long
  task automatic rotate(int meters[], int n, int gap);
    answer_t a;
    for (int i = 0; i < n; i++) begin
      int m = meters[i%meters.size()];
      int len = $urandom_range(60, 1514);
      bit dei = 1'($urandom);
      @(posedge clk);
      // a command may pause the burst, which then stops requesting
      if (hold) begin
        req_valid <= 1'b0;
        while (hold) @(posedge clk);
      end
      req_valid   <= 1'b1;
      req_metered <= 1'b1;
      req_meter   <= 8'(m);
      req_len     <= 11'(len);
      req_dei     <= dei;
      #1;
      a.colour = model_frame(m, len, dei, longint'(now_ns), a.drop, a.de);
      expect_q.push_back(a);
      if (gap > 0) begin
        @(posedge clk);
        req_valid <= 1'b0;
        repeat (gap - 1) @(posedge clk);
      end
    end
    @(posedge clk);
    req_valid <= 1'b0;
  endtask

  // A counter read in the middle of a burst on its own meter. The count
  // holds every frame requested before the write and none requested after
  // busy has cleared.
  int mid_reads = 0;
  task automatic counter_mid_burst(int m, int other, int colour, int delay);
    longint at_write;
    longint at_clear;
    bit [31:0] value;
    fork
      rotate('{m, other}, 200, 0);
      begin
        repeat (delay) @(posedge clk);
        at_write = mdl[m].count[colour];
        reg_write(LQ_MTR_CNT_ADDR, {22'd0, 2'(colour), 8'(m)});
        wait_idle();
        at_clear = mdl[m].count[colour];
        reg_read(LQ_MTR_CNT_DATA, value);
        check(longint'(value) >= at_write && longint'(value) <= at_clear,
              $sformatf("meter %0d counter %0d read in a burst: %0d, not in %0d to %0d", m,
                        colour, value, at_write, at_clear));
        mid_reads++;
      end
    join
  endtask

  // Requests made as commit makes them, in every cycle whose own hold is
  // low, so one can follow the last hold cycle at once. Two meters take
  // turns, so neither is requested in two cycles running.
  bit commit_stop;
  int commit_after_hold = 0;

  task automatic commit_like(int m, int other);
    answer_t a;
    bit turn = 1'b0;
    bit held = 1'b0;
    int meter;
    int len;
    commit_stop = 1'b0;
    while (!commit_stop) begin
      @(posedge clk);
      #0.1;
      if (hold) begin
        req_valid <= 1'b0;
        held = 1'b1;
        continue;
      end
      if (held) commit_after_hold++;
      held        = 1'b0;
      meter       = turn ? other : m;
      len         = $urandom_range(64, 600);
      req_valid   <= 1'b1;
      req_metered <= 1'b1;
      req_meter   <= 8'(meter);
      req_len     <= 11'(len);
      req_dei     <= 1'b0;
      a.colour    = model_frame(meter, len, 1'b0, longint'(now_ns), a.drop, a.de);
      expect_q.push_back(a);
      turn = !turn;
    end
    @(posedge clk);
    req_valid <= 1'b0;
  endtask

  // Counter reads, each written again as soon as the last has ended, and
  // meter reads, all under the requests above
  task automatic commands_under_commit(int m, int other);
    longint at_write;
    longint at_clear;
    bit [31:0] value;
    fork
      commit_like(m, other);
      begin
        repeat (20) @(posedge clk);
        for (int n = 0; n < 30; n++) begin
          int colour = n % 3;
          if (n % 5 == 4) begin
            meter_check_read((n % 2 == 0) ? m : other);
          end else begin
            at_write = mdl[m].count[colour];
            reg_write(LQ_MTR_CNT_ADDR, {22'd0, 2'(colour), 8'(m)});
            wait_idle();
            at_clear = mdl[m].count[colour];
            reg_read(LQ_MTR_CNT_DATA, value);
            check(longint'(value) >= at_write && longint'(value) <= at_clear,
                  $sformatf("meter %0d counter %0d read under commit: %0d, not in %0d to %0d", m,
                            colour, value, at_write, at_clear));
          end
        end
        commit_stop = 1'b1;
      end
    join
  endtask

  always @(posedge clk) begin
    if (rst_n && rsp_valid) begin
      answer_t a;
      if (expect_q.size() == 0) begin
        check(1'b0, "answer without request");
      end else begin
        a = expect_q.pop_front();
        frames++;
        seen_colour[a.colour]++;
        check(rsp_colour == 2'(a.colour) && rsp_drop == a.drop && rsp_de == a.de,
              $sformatf("frame %0d: colour %0d/%0d drop %0b/%0b de %0b/%0b", frames, rsp_colour,
                        a.colour, rsp_drop, a.drop, rsp_de, a.de));
      end
    end
  end

  // Count the frames that take their meter's state from a frame two, three
  // or four cycles ahead instead of the state RAM, and the rebuilds of the
  // full time from the frame two ahead.
  int ahead_cases[2:4] = '{0, 0, 0};
  always @(posedge clk) begin
    if (rst_n && dut.valid_m1 && dut.metered_m1) begin
      if (dut.ahead_m3 && dut.write_c_m3) bypass_cases++;
      if (dut.ahead_m3) ahead_cases[2]++;
      if (dut.near_m4) ahead_cases[3]++;
      if (dut.near_m5) ahead_cases[4]++;
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================
  initial begin : watchdog
    repeat (400000) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  bit [31:0] value;

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int m = 0; m < 256; m++) begin
      model_write(m, 0, 0, 0, 0, 0);
      for (int c = 0; c < 3; c++) mdl[m].count[c] = 0;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    repeat (2) @(posedge clk);

    // reset state reads as zeros
    meter_check_read(17);
    reg_read(LQ_MTR_CNT_DATA, value);
    check(value == 0, "counter data after reset");

    // disabled meter and unmetered requests pass uncoloured
    send(1'b1, 17, 100, 1'b0);
    send(1'b0, 17, 100, 1'b0);

    // 1: committed bucket only, 1 Gbit/s, 3,000 bytes, blind
    meter_write(1, 1000000, 3000, 0, 0, 5'b00001);
    // 2: dual bucket, colour aware, drop on yellow
    meter_write(2, 500000, 2000, 500000, 4000, 5'b01011);
    // 3: coupled, aware
    meter_write(3, 2000000, 1600, 400000, 3000, 5'b00111);
    // 4: mark all red
    meter_write(4, 300000, 1600, 0, 0, 5'b10001);
    // 5: coupled, tiny rates that round up to 128 kbit/s, large bursts
    meter_write(5, 5, 3000000, 77, 9000000, 5'b00101);
    // 6: coupled, ratio clamped, excess rate 0
    meter_write(6, 16777215, 1518, 0, 5000, 5'b00101);
    // 7: coupled with equal rates
    meter_write(7, 800000, 1518, 800000, 1518, 5'b00101);
    for (int m = 1; m <= 7; m++) meter_check_read(m);

    // spacing and the two-ahead rebuild: alternate two meters every cycle,
    // so each meter sees a request every second cycle
    step_lo = 3;
    step_hi = 3;
    burst(3, 7, 400, 0);
    burst(1, 2, 400, 0);
    burst(3, 3, 300, 1);
    step_lo = 0;
    step_hi = 40;
    burst(7, 3, 600, 0);
    burst(5, 6, 300, 0);

    // counter reads that meet the increments of a burst on their meter
    for (int n = 0; n < 24; n++) begin
      counter_mid_burst((n % 2 == 0) ? 3 : 1, (n % 2 == 0) ? 7 : 2, n % 3, 10 + 7 * n);
    end
    repeat (10) @(posedge clk);
    for (int m = 1; m <= 7; m++) counter_check(m);

    // the same meter three and four cycles apart, and mixed spacings
    step_lo = 2;
    step_hi = 5;
    rotate('{3, 7, 2}, 600, 0);
    rotate('{1, 3, 7, 5}, 800, 0);
    rotate('{2, 3, 2, 7, 3, 1, 7}, 700, 0);
    rotate('{6, 3, 5, 3, 7}, 500, 0);
    repeat (10) @(posedge clk);

    // counters after traffic has drained
    for (int m = 1; m <= 7; m++) counter_check(m);

    // random traffic over a few meters, with commands in between
    for (int n = 0; n < 3000; n++) begin
      int m = $urandom_range(1, 7);
      step_lo = 0;
      step_hi = (n % 500 < 250) ? 10 : 200;
      send($urandom_range(0, 9) != 0, m, $urandom_range(60, 1514), 1'($urandom));
      if (n % 700 == 350) begin
        meter_write(m, 24'($urandom_range(100, 3000000)), 24'($urandom_range(0, 20000)),
                    24'($urandom_range(0, 3000000)), 24'($urandom_range(0, 20000)),
                    5'($urandom) | 5'b00001);
      end
    end
    repeat (10) @(posedge clk);
    for (int m = 1; m <= 7; m++) counter_check(m);
    meter_check_read(4);

    // idle across the count's wrap and far past half its range: the sweep
    // must expire every TAT before it aliases
    for (int jump = 0; jump < 4; jump++) begin
      step_lo = 3;
      step_hi = 3;
      @(negedge clk);
      jump_req = 1'b1;
      repeat (600) @(posedge clk);
    end
    burst(3, 7, 40, 0);
    burst(1, 2, 40, 0);
    for (int n = 0; n < 200; n++) begin
      step_hi = 100;
      send(1'b1, $urandom_range(1, 7), $urandom_range(60, 1514), 1'($urandom));
    end
    repeat (10) @(posedge clk);
    for (int m = 1; m <= 7; m++) counter_check(m);

    // coupling credit between 2^45 and the cap: a committed rate four times
    // the excess rate, the excess bucket emptied by pre-coloured frames
    meter_write(8, 512, 3000, 128, 20000, 5'b00111);
    step_lo = 0;
    step_hi = 3;
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < 12; n++) send(1'b1, 8, 1514, 1'b1);
      @(negedge clk);
      jump_ns  = 64'd150000000 + 64'd20000000 * round;
      jump_req = 1'b1;
      repeat (2) @(posedge clk);
      for (int n = 0; n < 12; n++) send(1'b1, 8, 1514, 1'b1);
    end
    repeat (10) @(posedge clk);
    counter_check(8);

    // commands under requests that follow each hold at once
    meter_write(9, 100000, 2000, 50000, 2000, 5'b00001);
    step_lo = 3;
    step_hi = 40;
    commands_under_commit(9, 3);
    repeat (10) @(posedge clk);
    counter_check(9);
    check(commit_after_hold == 30, $sformatf("%0d requests right after a hold, 30 expected",
                                             commit_after_hold));

    // a meter write clears marked and refills the buckets
    meter_write(4, 300000, 1600, 0, 0, 5'b10001);
    meter_check_read(4);
    send(1'b1, 4, 1000, 1'b0);
    repeat (10) @(posedge clk);

    check(expect_q.size() == 0, "answers missing");
    check(seen_colour[0] > 100 && seen_colour[1] > 100 && seen_colour[2] > 100,
          $sformatf("colour mix %0d/%0d/%0d", seen_colour[0], seen_colour[1], seen_colour[2]));
    check(bypass_cases > 200, $sformatf("two-ahead rebuild used %0d times", bypass_cases));
    check(mid_reads == 24, $sformatf("%0d counter reads within bursts", mid_reads));
    for (int d = 2; d <= 4; d++) begin
      check(ahead_cases[d] > 200, $sformatf("state of the frame %0d ahead taken %0d times", d,
                                            ahead_cases[d]));
    end
    $display("tb_lq_meter_pipe: %0d checks, %0d frames (%0d/%0d/%0d/%0d), %0d rebuilds, %0d errors",
             checks, frames, seen_colour[0], seen_colour[1], seen_colour[2], seen_colour[3],
             bypass_cases, errors);
    $display("tb_lq_meter_pipe: state taken from the frame 2, 3 and 4 ahead %0d, %0d, %0d times",
             ahead_cases[2], ahead_cases[3], ahead_cases[4]);
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
