// ============================================================================
// tb_lq_psfp_sgate.sv : stream gate and filter counter testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_lq_psfp_sgate;

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam longint unsigned SETTLE = 64'd65536;
  localparam bit [31:0] MONO_OFFSET = 32'h5A5A_0000;
  localparam int unsigned US = 1000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         in_valid = 1'b0;
  logic [335:0] in_rec = '0;
  logic         out_valid;
  logic [335:0] out_rec;
  logic         cm_valid = 1'b0;
  logic         cm_filtv = 1'b0;
  logic [  7:0] cm_filter = '0;
  logic [  4:0] cm_drop = '0;
  logic         cm_rsp_valid;
  logic         cm_rsp_drop;
  logic         cm_rsp_de;
  logic         cm_hold;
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

  // ==========================================================================
  // Time base: 3 ns per cycle, a step applied in one cycle
  // ==========================================================================
  longint unsigned now_ns = 64'h0000_0123_4567_0000;
  longint unsigned step_delta = 0;
  logic            step_req = 1'b0;
  logic            time_step = 1'b0;

  always @(posedge clk) begin
    time_step <= step_req;
    now_ns    <= now_ns + 64'd3 + (step_req ? step_delta : 64'd0);
    step_req  <= 1'b0;
  end

  lq_psfp #(
      .LQ_HAS_PSFP(1)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_sched  (now_ns),
      .time_mono   (now_ns[31:0] + MONO_OFFSET),
      .time_step   (time_step),
      .in_valid    (in_valid),
      .in_rec      (in_rec),
      .out_valid   (out_valid),
      .out_rec     (out_rec),
      .cm_valid    (cm_valid),
      .cm_filtv    (cm_filtv),
      .cm_filter   (cm_filter),
      .cm_metv     (1'b0),
      .cm_meter    (8'd0),
      .cm_len      (11'd64),
      .cm_drop     (cm_drop),
      .cm_dei      (1'b0),
      .cm_late     (1'b0),
      .cm_rsp_valid(cm_rsp_valid),
      .cm_rsp_drop (cm_rsp_drop),
      .cm_rsp_de   (cm_rsp_de),
      .cm_hold     (cm_hold),
      .rb_req      (rb_req),
      .rb_wr       (rb_wr),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_ack      (rb_ack),
      .rb_err      (rb_err),
      .rb_rdata    (rb_rdata),
      .irq_evt     (irq_evt),
      .init_done   (init_done)
  );

  int errors = 0;
  int checks = 0;

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // ==========================================================================
  // Register access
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
    check(!rb_err, $sformatf("write 0x%03h refused", addr));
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
    check(rb_err == expect_err, $sformatf("read 0x%03h: error %0b", addr, rb_err));
  endtask

  task automatic wait_status(input bit [11:0] addr);
    bit [31:0] status;
    int polls = 0;
    do begin
      rb_read(addr, status);
      polls++;
    end while (status[0] && polls < 100);
    check(!status[0], $sformatf("status 0x%03h stays busy", addr));
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct {
    longint unsigned start;
    bit              list;
    longint unsigned base;
    int unsigned     cycle;
    int unsigned     ext;
    int unsigned     first;
    int unsigned     count;
    bit              tail;
    longint unsigned tail_from;
    longint unsigned change;
  } epoch_t;

  epoch_t          ep         [128][$];
  bit     [   6:0] ctrl_m     [128];
  bit              latch_m    [128];
  bit              blocked_m  [128];
  bit              pending_m  [128];
  longint unsigned switch_m   [128];
  bit     [   4:0] pool_st_m  [1024];
  int unsigned     pool_ivl_m [1024];
  int              n_open = 0;
  int              n_closed = 0;
  int              n_ipv = 0;
  int              n_switch = 0;
  int              n_error = 0;

  function automatic longint unsigned first_start(longint unsigned base, int unsigned cycle,
                                                  longint unsigned t);
    if (base >= t) return base;
    return base + ((t - base + cycle - 1) / cycle) * cycle;
  endfunction

  function automatic bit [4:0] list_state(epoch_t e, longint unsigned t);
    longint unsigned offset = (t - e.base) % e.cycle;
    longint unsigned acc = 0;
    for (int k = 0; k < int'(e.count); k++) begin
      if (k == int'(e.count) - 1) return pool_st_m[e.first+k];
      if (offset < acc + pool_ivl_m[e.first+k]) return pool_st_m[e.first+k];
      acc += pool_ivl_m[e.first+k];
    end
    return 5'd0;
  endfunction

  function automatic bit [4:0] gate_state(int g, longint unsigned t);
    int pick = -1;
    if (latch_m[g]) return 5'd0;
    if (!ctrl_m[g][0]) return ctrl_m[g][5:1];
    for (int i = 0; i < ep[g].size(); i++) if (ep[g][i].start <= t) pick = i;
    if (pick < 0) return 5'd0;
    if (!ep[g][pick].list) return 5'd0;
    if (ep[g][pick].tail && t >= ep[g][pick].tail_from) begin
      return list_state(ep[g][pick], ep[g][pick].tail_from - 1);
    end
    return list_state(ep[g][pick], t);
  endfunction

  // running list: the newest list epoch that has started by the request
  function automatic int running(int g, longint unsigned t);
    int pick = -1;
    for (int i = 0; i < ep[g].size(); i++) if (ep[g][i].list && ep[g][i].start <= t) pick = i;
    return pick;
  endfunction

  // The old list is the newest list epoch: the running one, or after a step
  // the one that restarts.
  function automatic void model_change(int g, epoch_t e, longint unsigned change,
                                       longint unsigned request);
    int old = -1;
    longint unsigned old_cycle;
    longint unsigned t;
    for (int i = 0; i < ep[g].size(); i++) if (ep[g][i].list) old = i;
    old_cycle = (old >= 0) ? ep[g][old].cycle : 0;
    t = request + SETTLE + 2 * old_cycle;
    if (change > t) t = change;
    e.start = first_start(e.base, e.cycle, t);
    e.change = change;
    e.list = 1'b1;
    e.tail = 1'b0;
    if (old >= 0) begin
      longint unsigned b = ep[g][old].base +
          ((e.start - 1 - ep[g][old].base) / ep[g][old].cycle) * ep[g][old].cycle;
      if (e.start - b < ep[g][old].ext && e.start - b < ep[g][old].cycle) begin
        ep[g][old].tail = 1'b1;
        ep[g][old].tail_from = b;
      end
    end
    ep[g].push_back(e);
    pending_m[g] = 1'b1;
    switch_m[g]  = e.start;
  endfunction

  // A step restarts every running list at its first cycle start after
  // x + SETTLE, and a change in flight is timed again from x.
  function automatic void model_step(longint unsigned prior, longint unsigned x);
    for (int g = 0; g < 128; g++) begin
      int old = running(g, prior);
      epoch_t keep;
      epoch_t change;
      bit has_change = 1'b0;
      if (ep[g].size() != 0 && ep[g][$].list && ep[g][$].start > prior) begin
        change = ep[g][$];
        has_change = 1'b1;
      end
      if (old >= 0) keep = ep[g][old];
      ep[g].delete();
      if (old >= 0) begin
        keep.start = first_start(keep.base, keep.cycle, x + SETTLE);
        keep.tail  = 1'b0;
        ep[g].push_back(keep);
      end
      if (has_change) begin
        model_change(g, change, change.change, x);
      end
    end
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================
  task automatic set_filter(int f, int g, bit gatev, bit block, bit blocked);
    blocked_m[f] = blocked;
    rb_write(LQ_FLT_ADDR[11:0], 32'(f));
    rb_write(LQ_FLT_DATA0[11:0], 32'd0);
    rb_write(LQ_FLT_DATA1[11:0], {21'd0, blocked, block, gatev, 1'b0, 7'(g)});
    rb_write(LQ_FLT_CMD[11:0], 32'd1);
    wait_status(LQ_FLT_STATUS[11:0]);
  endtask

  task automatic pool_write(int idx, bit open, bit [2:0] ipv, bit ipvv, int unsigned ivl);
    pool_st_m[idx]  = {ipvv, ipv, open};
    pool_ivl_m[idx] = ivl;
    rb_write(LQ_SGP_ADDR[11:0], 32'(idx));
    rb_write(LQ_SGP_DATA0[11:0], {27'd0, ipvv, ipv, open});
    rb_write(LQ_SGP_DATA1[11:0], ivl);
    rb_write(LQ_SGP_CMD[11:0], 32'd1);
    wait_status(LQ_SGP_STATUS[11:0]);
  endtask

  task automatic sg_control(int g, bit [6:0] ctrl);
    ctrl_m[g] = ctrl;
    rb_write(LQ_SG_ADDR[11:0], 32'(g));
    rb_write(LQ_SG_CTRL[11:0], {25'd0, ctrl});
    rb_write(LQ_SG_CMD[11:0], 32'd1);
    wait_status(LQ_SG_STATUS[11:0]);
  endtask

  // Writes the admin configuration and, with request, asks for a change. The
  // request time is the time base in the cycle the command reaches the unit.
  task automatic sg_install(int g, bit [6:0] ctrl, longint unsigned base, int unsigned cycle,
                            int unsigned ext, int unsigned first, int unsigned count,
                            longint unsigned change, bit request, bit expect_refusal = 1'b0);
    epoch_t          e;
    longint unsigned request_time;
    rb_write(LQ_SG_ADDR[11:0], 32'(g));
    rb_write(LQ_SG_CTRL[11:0], {25'd0, ctrl});
    rb_write(LQ_SG_BASE_LO[11:0], base[31:0]);
    rb_write(LQ_SG_BASE_HI[11:0], base[63:32]);
    rb_write(LQ_SG_CYCLE[11:0], cycle);
    rb_write(LQ_SG_EXT[11:0], ext);
    rb_write(LQ_SG_LIST[11:0], {5'd0, 11'(count), 6'd0, 10'(first)});
    rb_write(LQ_SG_CHANGE_LO[11:0], change[31:0]);
    rb_write(LQ_SG_CHANGE_HI[11:0], change[63:32]);
    request_time = now_ns + 6;
    rb_write(LQ_SG_CMD[11:0], request ? 32'd3 : 32'd1);
    ctrl_m[g] = ctrl;
    if (request && !pending_m[g] && !expect_refusal) begin
      e.base  = base;
      e.cycle = cycle;
      e.ext   = ext;
      e.first = first;
      e.count = count;
      model_change(g, e, change, request_time);
    end
    wait_status(LQ_SG_STATUS[11:0]);
  endtask

  // ==========================================================================
  // Frames
  // ==========================================================================
  typedef struct {
    bit [4:0] drop;
    bit [2:0] cls;
    bit [10:0] dmask;
    int gate;
    longint unsigned t;
  } expect_t;

  expect_t exp_q[$];
  int frames = 0;

  task automatic send_frame(int g, int unsigned age, bit [4:0] drop = 5'd0);
    bit [351:0] raw;
    bit [335:0] rec;
    bit [4:0] state;
    expect_t e;
    longint unsigned t;
    for (int w = 0; w < 11; w++) raw[w*32+:32] = $urandom;
    rec = raw[335:0];
    rec[LQ_PREC_W-1:LQ_PREC_MAXSDU_LSB] = '0;
    rec[LQ_PREC_STRV_BIT] = 1'b1;
    rec[LQ_PREC_STRH_LSB+:8] = 8'(g);
    rec[LQ_PREC_DROP_LSB+:5] = drop;
    @(negedge clk);
    t = now_ns - age;
    rec[LQ_PREC_STAMP_LSB+LQ_STAMP_MONO_LSB+:32] = t[31:0] + MONO_OFFSET;
    state = gate_state(g, t);
    e.gate = g;
    e.t = t;
    e.drop = drop;
    e.cls = rec[LQ_PREC_CLASS_LSB+:3];
    e.dmask = rec[LQ_PREC_DMASK_LSB+:11];
    if (!state[0]) begin
      n_closed++;
      if (drop == 5'd0) begin
        e.drop  = LQ_DROP_SGATE;
        e.dmask = '0;
        if (ctrl_m[g][6]) latch_m[g] = 1'b1;
      end
    end else begin
      n_open++;
      if (blocked_m[g] && drop == 5'd0) begin
        e.drop  = LQ_DROP_SDU;
        e.dmask = '0;
      end
      if (state[4]) begin
        e.cls = state[3:1];
        n_ipv++;
      end
    end
    exp_q.push_back(e);
    in_valid = 1'b1;
    in_rec   = rec;
    @(negedge clk);
    in_valid = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      expect_t e;
      frames++;
      if (exp_q.size() == 0) begin
        check(1'b0, "record without a frame");
      end else begin
        e = exp_q.pop_front();
        check(out_rec[LQ_PREC_DROP_LSB+:5] == e.drop &&
                  out_rec[LQ_PREC_CLASS_LSB+:3] == e.cls &&
                  out_rec[LQ_PREC_DMASK_LSB+:11] == e.dmask,
              $sformatf("gate %0d t %0d: drop %0d/%0d class %0d/%0d dmask %03h/%03h", e.gate,
                        e.t, out_rec[LQ_PREC_DROP_LSB+:5], e.drop,
                        out_rec[LQ_PREC_CLASS_LSB+:3], e.cls,
                        out_rec[LQ_PREC_DMASK_LSB+:11], e.dmask));
      end
    end
    if (rst_n && irq_evt[LQ_IRQB_GATE_SWITCH]) n_switch++;
    if (rst_n && irq_evt[LQ_IRQB_GATE_ERROR]) n_error++;
  end

  // frames of the given gates at random ages for a while
  task automatic traffic(int lo, int hi, int unsigned span_ns);
    longint unsigned deadline = now_ns + span_ns;
    while (now_ns < deadline) begin
      send_frame($urandom_range(lo, hi), $urandom_range(0, 900));
    end
  endtask

  task automatic wait_ns(longint unsigned ns);
    longint unsigned deadline = now_ns + ns;
    while (now_ns < deadline) @(posedge clk);
  endtask

  // waits for the change to complete and checks when it did
  task automatic wait_switch(int g);
    bit [31:0] status;
    bit early = (now_ns < switch_m[g]);
    rb_write(LQ_SG_ADDR[11:0], 32'(g));
    do rb_read(LQ_SG_STATUS[11:0], status); while (status[1] && now_ns < switch_m[g] + 3 * US);
    check(!status[1] && status[3], $sformatf("gate %0d change not done, status %08h", g, status));
    if (early) begin
      check(now_ns >= switch_m[g] && now_ns <= switch_m[g] + 1200, $sformatf(
            "gate %0d change done at %0d, switch time %0d", g, now_ns, switch_m[g]));
    end
    pending_m[g] = 1'b0;
  endtask

  // a base that puts the guessed T in the middle of a cycle of the new list
  function automatic longint unsigned mid_base(longint unsigned guess, int unsigned cycle);
    return guess - cycle / 2 - 2 * cycle;
  endfunction

  // ==========================================================================
  // Filter counters
  // ==========================================================================
  int unsigned count_m[8][5];
  int          count_filters[8] = '{3, 17, 64, 99, 128, 200, 201, 255};

  // Without a meter no commit is dropped for METER, so the METER counter
  // stays at zero here.
  task automatic commit(int pick, int kind);
    bit [4:0] drop;
    case (kind)
      0: drop = LQ_DROP_NONE;
      1: drop = LQ_DROP_SDU;
      2: drop = LQ_DROP_SGATE;
      default: drop = LQ_DROP_FCS;
    endcase
    count_m[pick][0]++;
    if (kind < 3) count_m[pick][kind+1]++;
    cm_valid  <= 1'b1;
    cm_filtv  <= 1'b1;
    cm_filter <= 8'(count_filters[pick]);
    cm_drop   <= drop;
    @(posedge clk);
  endtask

  // Ends a run of commits. Commits are driven once per cycle without a
  // deassertion in between, so no signal gets two writes in one time step.
  task automatic commit_idle();
    cm_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic check_counts();
    bit [31:0] value;
    for (int pick = 0; pick < 8; pick++) begin
      for (int c = 0; c < 5; c++) begin
        rb_write(LQ_FLT_CNT_ADDR[11:0], {21'd0, 3'(c), 8'(count_filters[pick])});
        wait_status(LQ_FLT_STATUS[11:0]);
        rb_read(LQ_FLT_CNT_DATA[11:0], value);
        check(value == count_m[pick][c], $sformatf(
              "filter %0d counter %0d: %0d, model %0d", count_filters[pick], c, value,
              count_m[pick][c]));
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  bit [31:0] value;
  longint unsigned base_a;
  longint unsigned cycle_start;
  longint unsigned prior;
  int switches;

  initial begin
    for (int g = 0; g < 128; g++) begin
      ctrl_m[g]    = 7'h02;
      blocked_m[g] = 1'b0;
      latch_m[g]   = 1'b0;
      pending_m[g] = 1'b0;
    end
    for (int i = 0; i < 1024; i++) begin
      pool_st_m[i]  = 5'd0;
      pool_ivl_m[i] = 0;
    end
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    repeat (4) @(posedge clk);

    // --------------------------------------------------------------------
    // registers after reset and read back
    // --------------------------------------------------------------------
    rb_read(LQ_SG_CTRL[11:0], value);
    check(value == 32'h2, "control after reset");
    rb_read(12'h32C, value, 1'b1);
    rb_read(12'h3FC, value, 1'b1);
    rb_write(LQ_SG_ADDR[11:0], 32'd77);
    rb_write(LQ_SG_CMD[11:0], 32'd0);
    wait_status(LQ_SG_STATUS[11:0]);
    rb_read(LQ_SG_CYCLE[11:0], value);
    check(value == 32'd0, "admin rows cleared at reset");
    pool_write(1000, 1'b1, 3'd6, 1'b1, 32'hDEAD_BEEF);
    rb_write(LQ_SGP_DATA0[11:0], 32'd0);
    rb_write(LQ_SGP_DATA1[11:0], 32'd0);
    rb_write(LQ_SGP_CMD[11:0], 32'd0);
    wait_status(LQ_SGP_STATUS[11:0]);
    rb_read(LQ_SGP_DATA0[11:0], value);
    check(value == 32'h1D, $sformatf("pool state read back %08h", value));
    rb_read(LQ_SGP_DATA1[11:0], value);
    check(value == 32'hDEAD_BEEF, "pool interval read back");
    sg_install(77, 7'h45, 64'h1122_3344_5566_7788, 32'd12345, 32'd678, 900, 17,
               64'h0102_0304_0506_0708, 1'b0);
    rb_write(LQ_SG_BASE_LO[11:0], 32'd0);
    rb_write(LQ_SG_CTRL[11:0], 32'd0);
    rb_write(LQ_SG_CMD[11:0], 32'd0);
    wait_status(LQ_SG_STATUS[11:0]);
    rb_read(LQ_SG_BASE_LO[11:0], value);
    check(value == 32'h5566_7788, "admin base read back");
    rb_read(LQ_SG_BASE_HI[11:0], value);
    check(value == 32'h1122_3344, "admin base high read back");
    rb_read(LQ_SG_LIST[11:0], value);
    check(value == {5'd0, 11'd17, 6'd0, 10'd900}, "admin list read back");
    rb_read(LQ_SG_EXT[11:0], value);
    check(value == 32'd678, "admin extension read back");
    rb_read(LQ_SG_CHANGE_HI[11:0], value);
    check(value == 32'h0102_0304, "change time read back");
    rb_read(LQ_SG_CTRL[11:0], value);
    check(value == 32'h45, "control read back");
    sg_control(77, 7'h02);

    for (int g = 0; g < 32; g++) set_filter(g, g, 1'b1, 1'b0, 1'b0);

    // --------------------------------------------------------------------
    // disabled gates: fixed state and IPV of the control word
    // --------------------------------------------------------------------
    sg_control(0, 7'h00);
    repeat (4) send_frame(0, $urandom_range(0, 900));
    sg_control(0, 7'h36);
    repeat (4) send_frame(0, $urandom_range(0, 900));
    sg_control(0, 7'h34);
    repeat (4) send_frame(0, $urandom_range(0, 900));
    // enabled without a list: closed
    sg_control(1, 7'h03);
    repeat (4) send_frame(1, $urandom_range(0, 900));
    // an earlier reason is kept and never latches
    sg_control(1, 7'h43);
    send_frame(1, 100, 5'(LQ_DROP_VLAN));
    rb_read(LQ_SG_STATUS[11:0], value);
    check(value[2] == 1'b0, "latch set by a frame with an earlier reason");
    // a closed gate outranks a blocked filter
    set_filter(2, 2, 1'b1, 1'b1, 1'b1);
    sg_control(2, 7'h00);
    send_frame(2, 50);
    sg_control(2, 7'h02);
    send_frame(2, 50);
    set_filter(2, 2, 1'b1, 1'b0, 1'b0);
    sg_control(1, 7'h03);

    // --------------------------------------------------------------------
    // gate 1: list A, then list B with cycle extension, then list C cut
    // --------------------------------------------------------------------
    pool_write(0, 1'b1, 3'd3, 1'b1, 3000);
    pool_write(1, 1'b0, 3'd7, 1'b1, 2000);
    pool_write(2, 1'b1, 3'd2, 1'b0, 2500);
    pool_write(3, 1'b0, 3'd0, 1'b0, 1500);
    pool_write(4, 1'b1, 3'd6, 1'b1, 2000);
    pool_write(5, 1'b1, 3'd1, 1'b1, 0);
    base_a = now_ns + 100 * US;
    sg_install(1, 7'h03, base_a, 10 * US, 4000, 0, 3, base_a, 1'b1);
    check(switch_m[1] == base_a, "list A starts at its base");
    traffic(1, 1, 20 * US);
    wait_switch(1);
    traffic(1, 1, 45 * US);

    // B: S three microseconds after an old cycle start, extension 4 us
    cycle_start = base_a + ((now_ns + 100 * US - base_a) / (10 * US)) * (10 * US);
    sg_install(1, 7'h03, cycle_start + 3 * US, 7 * US, 0, 3, 2, cycle_start + 3 * US, 1'b1);
    check(ep[1][0].tail && ep[1][0].tail_from == cycle_start, "model expects the extension");
    wait_ns(cycle_start - 12 * US - now_ns);
    traffic(1, 1, 30 * US);
    wait_switch(1);
    traffic(1, 1, 20 * US);

    // C: S 4.5 us into a B cycle, no extension, cut inside B's open entry
    cycle_start = cycle_start + 3 * US + ((now_ns + 100 * US - cycle_start - 3 * US) / (7 * US)) *
        (7 * US);
    sg_install(1, 7'h03, cycle_start + 4500, 4 * US, 0, 5, 1, cycle_start + 4500, 1'b1);
    wait_ns(cycle_start - 10 * US - now_ns);
    traffic(1, 1, 25 * US);
    wait_switch(1);
    traffic(1, 1, 5 * US);

    // --------------------------------------------------------------------
    // a change time in the past waits for the settle time and two cycles
    // --------------------------------------------------------------------
    pool_write(8, 1'b1, 3'd4, 1'b1, 1200);
    pool_write(9, 1'b0, 3'd0, 1'b0, 1300);
    sg_install(3, 7'h03, mid_base(now_ns + 400 + SETTLE, 5 * US), 5 * US, 0, 8, 2, now_ns - 5000,
               1'b1);
    traffic(3, 3, 10 * US);
    wait_switch(3);
    traffic(3, 3, 10 * US);
    // a second list for gate 3 with the change time in the past: T is the
    // request plus the settle time plus two old cycles
    pool_write(10, 1'b1, 3'd5, 1'b1, 1000);
    pool_write(11, 1'b0, 3'd0, 1'b0, 2000);
    prior = now_ns;
    sg_install(3, 7'h03, mid_base(now_ns + 400 + SETTLE + 10 * US, 3 * US), 3 * US, 0, 10, 2,
               64'd0, 1'b1);
    check(switch_m[3] >= prior + SETTLE + 10 * US, "past change time waits two cycles");
    traffic(3, 3, 20 * US);
    wait_switch(3);
    traffic(3, 3, 10 * US);

    // --------------------------------------------------------------------
    // refused changes and a request while one is pending
    // --------------------------------------------------------------------
    switches = n_error;
    sg_install(4, 7'h03, now_ns, 0, 0, 0, 2, now_ns, 1'b1, 1'b1);
    sg_install(4, 7'h03, now_ns, 5000, 0, 0, 0, now_ns, 1'b1, 1'b1);
    sg_install(4, 7'h03, now_ns, 5000, 0, 1000, 25, now_ns, 1'b1, 1'b1);
    sg_install(4, 7'h03, 64'h8000_0000_0000_0000 + now_ns, 5000, 0, 0, 2, now_ns, 1'b1, 1'b1);
    wait_ns(2 * US);
    rb_read(LQ_SG_STATUS[11:0], value);
    check(value[1] == 1'b0 && value[3] == 1'b0, $sformatf("refused change pending %08h", value));
    check(n_error == switches + 4, $sformatf("%0d error interrupts", n_error - switches));
    send_frame(4, 10);
    sg_install(4, 7'h03, now_ns + 80 * US, 5000, 0, 0, 2, now_ns + 80 * US, 1'b1);
    sg_install(4, 7'h03, now_ns + 90 * US, 6000, 0, 8, 2, now_ns + 90 * US, 1'b1);
    rb_write(LQ_SG_CMD[11:0], 32'd0);
    wait_status(LQ_SG_STATUS[11:0]);
    rb_read(LQ_SG_CYCLE[11:0], value);
    check(value == 32'd5000, "admin row kept while a change is pending");

    // --------------------------------------------------------------------
    // many gates at once: random lists on gates 10 to 25
    // --------------------------------------------------------------------
    for (int g = 10; g < 26; g++) begin
      automatic int n = $urandom_range(1, 4);
      automatic int unsigned sum = 0;
      automatic int unsigned last = 0;
      automatic int unsigned cycle;
      automatic longint unsigned start = now_ns + 90 * US + $urandom_range(0, 20 * US);
      for (int k = 0; k < n; k++) begin
        last = $urandom_range(1000, 5000);
        sum += last;
        pool_write(g * 8 + k, 1'($urandom), 3'($urandom), 1'($urandom), last);
      end
      cycle = $urandom_range(sum - last + 1000, sum + 3000);
      sg_install(g, 7'h03, start - $urandom_range(0, 30 * US), cycle, $urandom_range(0, 3000),
                 g * 8, n, start, 1'b1);
    end
    wait_ns(100 * US);
    traffic(10, 25, 40 * US);
    for (int g = 10; g < 26; g++) wait_switch(g);
    wait_switch(4);
    traffic(4, 25, 30 * US);

    // --------------------------------------------------------------------
    // invalid receive latch on gate 4
    // --------------------------------------------------------------------
    sg_control(4, 7'h43);
    traffic(4, 4, 20 * US);
    rb_read(LQ_SG_STATUS[11:0], value);
    check(value[2] == latch_m[4] && latch_m[4], $sformatf("latch %08h", value));
    rb_write(LQ_SG_CMD[11:0], 32'd4);
    wait_status(LQ_SG_STATUS[11:0]);
    latch_m[4] = 1'b0;
    sg_control(4, 7'h03);
    rb_read(LQ_SG_STATUS[11:0], value);
    check(value[2] == 1'b0, "latch cleared");
    traffic(4, 4, 10 * US);

    // --------------------------------------------------------------------
    // time step with a change in flight on gate 5
    // --------------------------------------------------------------------
    pool_write(12, 1'b1, 3'd2, 1'b1, 4000);
    sg_install(5, 7'h03, now_ns + 100 * US, 8 * US, 0, 12, 1, now_ns + 100 * US, 1'b1);
    wait_ns(5 * US);
    @(negedge clk);
    prior = now_ns;
    step_delta = 64'd1_000_000_000;
    step_req = 1'b1;
    @(posedge clk);
    @(negedge clk);
    model_step(prior, now_ns);
    for (int g = 0; g < 128; g++) if (pending_m[g]) switch_m[g] = ep[g][$].start;
    traffic(1, 25, 80 * US);
    wait_switch(5);
    traffic(1, 25, 20 * US);
    // backward step
    @(negedge clk);
    prior = now_ns;
    step_delta = -64'd500_000;
    step_req = 1'b1;
    @(posedge clk);
    @(negedge clk);
    model_step(prior, now_ns);
    traffic(1, 25, 90 * US);

    check(n_switch == 23, $sformatf("%0d switch interrupts", n_switch));
    check(n_open > 500 && n_closed > 500 && n_ipv > 200, $sformatf(
          "states seen: %0d open, %0d closed, %0d with IPV", n_open, n_closed, n_ipv));

    // --------------------------------------------------------------------
    // core reset in mid-traffic, a register access in the first cycle after
    // it, then every gate disabled and open, every row and entry cleared
    // --------------------------------------------------------------------
    fork
      begin : g_traffic
        traffic(1, 25, 20 * US);
      end
    join_none
    wait_ns(3 * US);
    @(negedge clk);
    rst_n = 1'b0;
    disable g_traffic;
    in_valid = 1'b0;
    repeat (3) @(negedge clk);
    exp_q.delete();
    for (int g = 0; g < 128; g++) begin
      ctrl_m[g]    = 7'h02;
      latch_m[g]   = 1'b0;
      pending_m[g] = 1'b0;
      blocked_m[g] = 1'b0;
      ep[g].delete();
    end
    for (int i = 0; i < 1024; i++) begin
      pool_st_m[i]  = 5'd0;
      pool_ivl_m[i] = 0;
    end
    @(posedge clk);
    rst_n   <= 1'b1;
    rb_req  <= 1'b1;
    rb_wr   <= 1'b0;
    rb_addr <= LQ_SG_STATUS[11:0];
    @(posedge clk);
    rb_req <= 1'b0;
    @(posedge clk);
    check(rb_ack && !rb_err && rb_rdata == 32'd0, $sformatf(
          "access after reset: %0b %0b %08h", rb_ack, rb_err, rb_rdata));
    wait (init_done);
    repeat (4) @(posedge clk);
    for (int g = 0; g < 26; g++) set_filter(g, g, 1'b1, 1'b0, 1'b0);
    for (int g = 0; g < 26; g++) begin
      rb_write(LQ_SG_ADDR[11:0], 32'(g));
      rb_write(LQ_SG_CMD[11:0], 32'd0);
      wait_status(LQ_SG_STATUS[11:0]);
      rb_read(LQ_SG_STATUS[11:0], value);
      check(value == 32'd0, $sformatf("gate %0d status after reset %08h", g, value));
      rb_read(LQ_SG_CTRL[11:0], value);
      check(value == 32'h2, $sformatf("gate %0d control after reset %08h", g, value));
      rb_read(LQ_SG_LIST[11:0], value);
      check(value == 32'd0, $sformatf("gate %0d list after reset %08h", g, value));
    end
    rb_write(LQ_SGP_ADDR[11:0], 32'd4);
    rb_write(LQ_SGP_CMD[11:0], 32'd0);
    wait_status(LQ_SGP_STATUS[11:0]);
    rb_read(LQ_SGP_DATA1[11:0], value);
    check(value == 32'd0, "pool entry after reset");
    traffic(0, 25, 5 * US);
    check(n_switch == 23, $sformatf("%0d switch interrupts after reset", n_switch));

    // --------------------------------------------------------------------
    // filter counters: bursts at one commit per cycle, then one per two
    // --------------------------------------------------------------------
    for (int p = 0; p < 8; p++) for (int c = 0; c < 5; c++) count_m[p][c] = 0;
    check_counts();
    @(posedge clk);
    for (int burst = 0; burst < 4; burst++) begin
      for (int n = 0; n < 32; n++) commit($urandom_range(0, 7), $urandom_range(0, 3));
      commit_idle();
      repeat (80) @(posedge clk);
    end
    for (int n = 0; n < 1000; n++) begin
      commit(n % 3 == 0 ? 0 : $urandom_range(0, 7), $urandom_range(0, 3));
      commit_idle();
    end
    repeat (80) @(posedge clk);
    check_counts();

    repeat (10) @(posedge clk);
    check(exp_q.size() == 0, "records missing");
    $display("tb_lq_psfp_sgate: %0d checks, %0d frames (%0d open, %0d closed, %0d IPV), %0d errors",
             checks, frames, n_open, n_closed, n_ipv, errors);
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
