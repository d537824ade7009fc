// ============================================================================
// tb_lq_time.sv : time base against an exact arithmetic model
// ============================================================================

module tb_lq_time;

  localparam int PERIOD_PS = 3003;
  localparam longint NS_PER_SEC = 64'd1000000000;
  localparam int STEP_LATENCY = 36;
  // mean MAC latencies from the SFD at the pins to the sampling core edge,
  // in tenths of a nanosecond, and the reset compensation they give
  localparam int LAT_RX_1G_TENTHS = 185;
  localparam int LAT_RX_10G_TENTHS = 169;
  localparam int LAT_TX_TENTHS = 105;
  // stamp error bound: the final rounding plus the 1/16 ns time and addend
  // resolution and the lane rounding
  localparam real STAMP_BOUND_NS = 0.62;

  // register offsets
  localparam bit [11:0] A_ADDEND_NS = 12'h000;
  localparam bit [11:0] A_ADDEND_FRAC = 12'h004;
  localparam bit [11:0] A_CMD = 12'h008;
  localparam bit [11:0] A_STATUS = 12'h00C;
  localparam bit [11:0] A_CAP_SEC_HI = 12'h010;
  localparam bit [11:0] A_CAP_SEC_LO = 12'h014;
  localparam bit [11:0] A_CAP_NS = 12'h018;
  localparam bit [11:0] A_CAP_SCHED_LO = 12'h01C;
  localparam bit [11:0] A_CAP_SCHED_HI = 12'h020;
  localparam bit [11:0] A_CAP_MONO = 12'h024;
  localparam bit [11:0] A_SET_SEC_HI = 12'h030;
  localparam bit [11:0] A_SET_SEC_LO = 12'h034;
  localparam bit [11:0] A_SET_NS = 12'h038;
  localparam bit [11:0] A_SLEW_NS = 12'h040;
  localparam bit [11:0] A_SLEW_RATE = 12'h044;
  localparam bit [11:0] A_PPS_CTRL = 12'h050;
  localparam bit [11:0] A_COMP_RX_1G = 12'h060;
  localparam bit [11:0] A_COMP_TX_1G = 12'h064;
  localparam bit [11:0] A_COMP_RX_10G = 12'h068;
  localparam bit [11:0] A_COMP_TX_10G = 12'h06C;

  typedef logic signed [127:0] wide_t;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================
  bit clk;
  bit rst_n;
  int errors;
  int checks;
  int pps_causes;
  longint cyc;

  initial forever #(PERIOD_PS / 2) clk = ~clk;

  wire  [  47:0] time_sec;
  wire  [  29:0] time_ns;
  wire  [  63:0] time_sched;
  wire  [  31:0] time_mono;
  wire           time_step;
  wire  [  63:0] time_step_delta;
  logic [   9:0] rx_sfd;
  logic [  29:0] rx_sfd_lane;
  wire  [   9:0] rx_stamp_valid;
  wire  [1099:0] rx_stamp;
  logic [   9:0] tx_sfd;
  logic [  29:0] tx_sfd_lane;
  wire  [   9:0] tx_stamp_valid;
  wire  [1099:0] tx_stamp;
  logic [   9:0] tx_up;
  logic          rx_ts_valid;
  logic [   3:0] rx_ts_port;
  logic [   3:0] rx_ts_msg;
  logic [  15:0] rx_ts_seq;
  logic [ 109:0] rx_ts_stamp;
  logic [   9:0] tx_ts_valid;
  logic [   9:0] tx_ts_ptp;
  logic [ 199:0] tx_ts_info;
  wire           pps_out;
  logic [   3:0] evt_in;
  logic          rb_req;
  logic          rb_wr;
  logic [  11:0] rb_addr;
  logic [  31:0] rb_wdata;
  wire           rb_ack;
  wire           rb_err;
  wire  [  31:0] rb_rdata;
  wire  [  15:0] irq_evt;

  lq_time dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_sec       (time_sec),
      .time_ns        (time_ns),
      .time_sched     (time_sched),
      .time_mono      (time_mono),
      .time_step      (time_step),
      .time_step_delta(time_step_delta),
      .rx_sfd         (rx_sfd),
      .rx_sfd_lane    (rx_sfd_lane),
      .rx_stamp_valid (rx_stamp_valid),
      .rx_stamp       (rx_stamp),
      .tx_sfd         (tx_sfd),
      .tx_sfd_lane    (tx_sfd_lane),
      .tx_stamp_valid (tx_stamp_valid),
      .tx_stamp       (tx_stamp),
      .tx_up          (tx_up),
      .rx_ts_valid    (rx_ts_valid),
      .rx_ts_port     (rx_ts_port),
      .rx_ts_msg      (rx_ts_msg),
      .rx_ts_seq      (rx_ts_seq),
      .rx_ts_stamp    (rx_ts_stamp),
      .tx_ts_valid    (tx_ts_valid),
      .tx_ts_ptp      (tx_ts_ptp),
      .tx_ts_info     (tx_ts_info),
      .pps_out        (pps_out),
      .evt_in         (evt_in),
      .rb_req         (rb_req),
      .rb_wr          (rb_wr),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_ack         (rb_ack),
      .rb_err         (rb_err),
      .rb_rdata       (rb_rdata),
      .irq_evt        (irq_evt)
  );

  task automatic fail(input string what);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cyc, what);
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // ==========================================================================
  // Register bus
  // ==========================================================================
  task automatic rb_access(input bit wr, input bit [11:0] addr, input bit [31:0] data,
                           output bit [31:0] rdata, output bit err);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_wr    <= wr;
    rb_addr  <= addr;
    rb_wdata <= data;
    @(posedge clk);
    rb_req <= 1'b0;
    forever begin
      @(negedge clk);
      if (rb_ack) break;
    end
    rdata = rb_rdata;
    err   = rb_err;
  endtask

  task automatic rb_write(input bit [11:0] addr, input bit [31:0] data);
    bit [31:0] unused;
    bit err;
    rb_access(1'b1, addr, data, unused, err);
    check(!err, $sformatf("write 0x%03h answered with an error", addr));
  endtask

  task automatic rb_read(input bit [11:0] addr, output bit [31:0] data);
    bit err;
    rb_access(1'b0, addr, 32'd0, data, err);
    check(!err, $sformatf("read 0x%03h answered with an error", addr));
  endtask

  task automatic expect_read(input bit [11:0] addr, input bit [31:0] value, input string what);
    bit [31:0] data;
    rb_read(addr, data);
    check(data === value, $sformatf("%s: read 0x%08h, expected 0x%08h", what, data, value));
  endtask

  // ==========================================================================
  // Exact model
  // ==========================================================================
  // Time totals are kept in units of 2^-32 ns. A register write takes effect
  // at the edge that ends its request cycle. The addend reaches the counts
  // two edges later.
  wide_t model_ptp;
  wide_t model_mono;
  wide_t model_d1;
  wide_t model_d2;
  wide_t model_addend;
  bit [47:0] model_set_sec;
  bit [29:0] model_set_ns;
  bit model_set_back;
  bit [31:0] model_slew_ns;
  bit model_compare;
  longint step_edge;
  wide_t step_offset;
  wide_t step_delta_ns;
  longint step_seen_edge;
  bit step_expected;
  wide_t slew_total;
  bit slew_pending;
  wide_t cap_ptp;
  wide_t cap_mono;
  wide_t model_prev_ptp;
  wide_t step_mono;
  longint set_request_edge;
  longint capture_request_edge;

  function automatic wide_t ns_units(input wide_t ns);
    return ns <<< 32;
  endfunction

  function automatic wide_t floor_ns(input wide_t amount);
    return amount >>> 32;
  endfunction

  function automatic bit [47:0] exp_sec(input wide_t amount);
    wide_t n = floor_ns(amount);
    return 48'(n / NS_PER_SEC);
  endfunction

  function automatic bit [29:0] exp_ns(input wide_t amount);
    wide_t n = floor_ns(amount);
    return 30'(n % NS_PER_SEC);
  endfunction

  initial begin
    model_ptp     = 0;
    model_mono    = 0;
    model_d1      = 0;
    model_d2      = 0;
    model_addend  = (wide_t'(3) <<< 32) + 128'h00C4CE08;
    model_compare = 1'b1;
    step_edge     = -1;
    step_expected = 1'b0;
    slew_pending  = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      wide_t set_total;
      wide_t magnitude;
      cyc++;

      // requests seen in the cycle that this edge ends
      if (rb_req && rb_wr && rb_addr == A_CMD) begin
        if (rb_wdata[0]) begin
          capture_request_edge = cyc;
          cap_ptp = model_ptp;
          cap_mono = model_mono;
        end
        if ((rb_wdata[1] || rb_wdata[2]) && step_edge < 0 && !step_expected) begin
          magnitude = wide_t'(model_set_sec) * NS_PER_SEC + wide_t'(model_set_ns);
          // A set makes the time equal to the operand, fraction 0, in the
          // cycle before its request cycle. The monotonic count shares the
          // fraction, so it gains the fraction part of the set's offset.
          if (rb_wdata[2]) begin
            set_request_edge = cyc;
            step_offset      = ns_units(magnitude) - model_prev_ptp;
            step_delta_ns    = step_offset >>> 32;
            step_mono        = step_offset & 128'hFFFF_FFFF;
          end else begin
            step_delta_ns = model_set_back ? -magnitude : magnitude;
            step_offset   = ns_units(step_delta_ns);
            step_mono     = 0;
          end
          step_edge = cyc + STEP_LATENCY - 1;
        end
        if (rb_wdata[3]) begin
          slew_total    = ns_units(wide_t'($signed(model_slew_ns)));
          slew_pending  = (model_slew_ns != 0);
          model_compare = (model_slew_ns == 0);
        end
      end

      // counts
      model_prev_ptp = model_ptp;
      model_ptp = model_ptp + model_d2;
      model_mono = model_mono + model_d2;
      if (cyc == step_edge) begin
        model_ptp     = model_ptp + step_offset;
        model_mono    = model_mono + step_mono;
        step_edge     = -1;
        step_expected = 1'b1;
      end
      model_d2 = model_d1;
      model_d1 = model_addend;

      // configuration writes
      if (rb_req && rb_wr) begin
        case (rb_addr)
          A_ADDEND_NS:
          model_addend = (wide_t'(rb_wdata[7:0]) <<< 32) + (model_addend & 128'hFFFFFFFF);
          A_ADDEND_FRAC: model_addend = ((model_addend >>> 32) <<< 32) + wide_t'(rb_wdata);
          A_SET_SEC_HI: model_set_sec[47:32] = rb_wdata[15:0];
          A_SET_SEC_LO: model_set_sec[31:0] = rb_wdata;
          A_SET_NS: begin
            model_set_ns   = rb_wdata[29:0];
            model_set_back = rb_wdata[31];
          end
          A_SLEW_NS: model_slew_ns = rb_wdata;
          default: ;
        endcase
      end
    end
  end

  // time bus against the model, between edges
  always @(negedge clk) begin
    if (rst_n) begin
      if (model_compare) begin
        check(time_sec === exp_sec(model_ptp) && time_ns === exp_ns(model_ptp), $sformatf(
              "PTP time %0d.%09d, model %0d.%09d",
              time_sec,
              time_ns,
              exp_sec(
                  model_ptp
              ),
              exp_ns(
                  model_ptp
              )
              ));
        check(time_sched === 64'(floor_ns(model_ptp)), $sformatf(
              "schedule count %0d, model %0d", time_sched, 64'(floor_ns(model_ptp))));
        check(time_mono === 32'(floor_ns(model_mono)), $sformatf(
              "monotonic count %0d, model %0d", time_mono, 32'(floor_ns(model_mono))));
      end
      if (step_expected) begin
        check(time_step === 1'b1, "no time_step pulse in the step cycle");
        check(time_step_delta === 64'(step_delta_ns), $sformatf(
              "step delta %0d, expected %0d", $signed(time_step_delta), 64'(step_delta_ns)));
        check(irq_evt[5] === 1'b0, "TIME_STEP cause ahead of the step");
        step_expected  = 1'b0;
        step_seen_edge = cyc;
      end else begin
        check(time_step === 1'b0, "time_step outside a step cycle");
      end
    end
  end

  // PPS cause only in the cycle after the seconds count advanced by one
  bit [47:0] pps_sec_hist[2];

  always @(negedge clk) begin
    if (!rst_n) begin
      pps_sec_hist[0] = 48'd0;
      pps_sec_hist[1] = 48'd0;
    end else begin
      if (irq_evt[9] === 1'b1) begin
        check(pps_sec_hist[0] == pps_sec_hist[1] + 48'd1, $sformatf(
              "PPS cause at %0d s without a new second", time_sec));
        pps_causes++;
      end
      pps_sec_hist[1] = pps_sec_hist[0];
      pps_sec_hist[0] = time_sec;
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_step_done();
    bit [31:0] status;
    int guard = 0;
    do begin
      rb_read(A_STATUS, status);
      guard++;
    end while (status[0] && guard < 100);
    check(!status[0], "step busy never cleared");
    wait_cycles(3);
  endtask

  task automatic do_set(input bit [47:0] sec, input bit [29:0] ns);
    rb_write(A_SET_SEC_HI, {16'd0, sec[47:32]});
    rb_write(A_SET_SEC_LO, sec[31:0]);
    rb_write(A_SET_NS, {2'b00, ns});
    rb_write(A_CMD, 32'h4);
    wait_step_done();
  endtask

  task automatic do_step(input bit back, input bit [47:0] sec, input bit [29:0] ns);
    rb_write(A_SET_SEC_HI, {16'd0, sec[47:32]});
    rb_write(A_SET_SEC_LO, sec[31:0]);
    rb_write(A_SET_NS, {back, 1'b0, ns});
    rb_write(A_CMD, 32'h2);
    wait_step_done();
  endtask

  task automatic set_addend(input bit [7:0] ns, input bit [31:0] frac);
    rb_write(A_ADDEND_NS, {24'd0, ns});
    rb_write(A_ADDEND_FRAC, frac);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_reset_values();
    bit [31:0] data;
    bit err;
    bit [11:0] bad_offsets[7] = '{12'h02C, 12'h048, 12'h10C, 12'h140, 12'h40C, 12'h540, 12'hFFC};
    expect_read(A_ADDEND_NS, 32'd3, "ADDEND_NS reset");
    expect_read(A_ADDEND_FRAC, 32'h00C4CE08, "ADDEND_FRAC reset");
    expect_read(A_STATUS, 32'd0, "STATUS reset");
    expect_read(A_PPS_CTRL, 32'd0, "PPS_CTRL reset");
    expect_read(A_SLEW_RATE, 32'd0, "SLEW_RATE reset");
    // compensation reset values of the specification, section 12.2
    expect_read(A_COMP_RX_1G, 32'd27, "COMP_RX_1G reset");
    expect_read(A_COMP_TX_1G, 32'd11, "COMP_TX_1G reset");
    expect_read(A_COMP_RX_10G, 32'd23, "COMP_RX_10G reset");
    expect_read(A_COMP_TX_10G, 32'd11, "COMP_TX_10G reset");
    expect_read(12'h100, 32'd0, "EVT0 CTRL reset");
    expect_read(12'h408, 32'd0, "TSF 0 rx ID empty");
    foreach (bad_offsets[i]) begin
      rb_access(1'b0, bad_offsets[i], 32'd0, data, err);
      check(err, $sformatf("unmapped 0x%03h read without rb_err", bad_offsets[i]));
      rb_access(1'b1, bad_offsets[i], 32'h5A5A5A5A, data, err);
      check(err, $sformatf("unmapped 0x%03h write without rb_err", bad_offsets[i]));
    end
    // register round trips
    rb_write(A_SLEW_RATE, 32'hFFFF_1234);
    expect_read(A_SLEW_RATE, 32'h0000_1234, "SLEW_RATE width");
    rb_write(A_SET_NS, 32'hFFFF_FFFF);
    expect_read(A_SET_NS, 32'hBFFF_FFFF, "SET_NS fields");
    rb_write(A_COMP_TX_10G, 32'h1234_5678);
    expect_read(A_COMP_TX_10G, 32'h0000_5678, "COMP width");
    rb_write(A_COMP_TX_10G, 32'd0);
    rb_write(A_SET_NS, 32'd0);
  endtask

  task automatic test_capture();
    bit [31:0] hi, lo, ns, shi, slo, mono;
    wait_cycles($urandom_range(50, 10));
    rb_write(A_CMD, 32'h1);
    wait_cycles($urandom_range(40, 1));
    rb_read(A_CAP_SEC_HI, hi);
    rb_read(A_CAP_SEC_LO, lo);
    rb_read(A_CAP_NS, ns);
    rb_read(A_CAP_SCHED_LO, slo);
    rb_read(A_CAP_SCHED_HI, shi);
    rb_read(A_CAP_MONO, mono);
    check({hi[15:0], lo} === exp_sec(cap_ptp), "captured seconds");
    check(ns === {2'b00, exp_ns(cap_ptp)}, $sformatf(
          "captured ns %0d, model %0d", ns, exp_ns(cap_ptp)));
    check({shi, slo} === 64'(floor_ns(cap_ptp)), "captured schedule count");
    check(mono === 32'(floor_ns(cap_mono)), "captured monotonic count");
  endtask

  task automatic test_rollover(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      bit [ 7:0] add_ns = 8'($urandom_range(255, 100));
      bit [31:0] add_frac = $urandom;
      set_addend(add_ns, add_frac);
      do_set(48'($urandom_range(100000, 1)), 30'(NS_PER_SEC - $urandom_range(30000, 300)));
      wait_cycles($urandom_range(400, 150));
    end
    // default addend over several rollovers
    set_addend(8'd3, 32'h00C4CE08);
    for (int r = 0; r < 4; r++) begin
      do_set(48'(r + 7), 30'(NS_PER_SEC - $urandom_range(2000, 200)));
      wait_cycles(900);
    end
  endtask

  // Time right after a set, counted from the operand alone: the operand in
  // the cycle before the set's request cycle, plus one addend per cycle.
  function automatic wide_t after_set(input bit [47:0] sec, input bit [29:0] ns,
                                      input wide_t addend, input longint request_edge,
                                      input longint at_edge);
    return ns_units(wide_t'(sec) * NS_PER_SEC + wide_t'(ns)) +
        wide_t'(at_edge - request_edge + 1) * addend;
  endfunction

  task automatic test_set_exact(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      bit [7:0] add_ns = 8'($urandom_range(9, 2));
      bit [31:0] add_frac = (r % 2 == 0) ? 32'hF000_0000 | $urandom : $urandom;
      wide_t addend = ns_units(wide_t'(add_ns)) + wide_t'(add_frac);
      bit [47:0] sec = 48'($urandom_range(1 << 30));
      bit [29:0] ns = (r % 3 == 0) ? 30'(NS_PER_SEC - $urandom_range(
          200, 1
      )) : 30'($urandom_range(
          999999999
      ));
      wide_t expected;
      bit [31:0] hi, lo, cap_ns, slo, shi;
      set_addend(add_ns, add_frac);
      wait_cycles($urandom_range(9, 3));
      do_set(sec, ns);

      // time bus, a few cycles after the set took effect
      @(negedge clk);
      expected = after_set(sec, ns, addend, set_request_edge, cyc + 1);
      check(time_sec === exp_sec(expected) && time_ns === exp_ns(expected), $sformatf(
            "time after set %0d.%09d, expected %0d.%09d",
            time_sec,
            time_ns,
            exp_sec(
                expected
            ),
            exp_ns(
                expected
            )
            ));
      check(time_sched === 64'(floor_ns(expected)), $sformatf(
            "schedule count after set %0d, expected %0d", time_sched, 64'(floor_ns(expected))));

      // captured counts
      wait_cycles($urandom_range(20, 0));
      rb_write(A_CMD, 32'h1);
      rb_read(A_CAP_SEC_HI, hi);
      rb_read(A_CAP_SEC_LO, lo);
      rb_read(A_CAP_NS, cap_ns);
      rb_read(A_CAP_SCHED_LO, slo);
      rb_read(A_CAP_SCHED_HI, shi);
      expected = after_set(sec, ns, addend, set_request_edge, capture_request_edge);
      check({hi[15:0], lo} === exp_sec(expected) && cap_ns === {2'b00, exp_ns(expected)}, $sformatf(
            "captured %0d.%09d after set, expected %0d.%09d",
            {
              hi[15:0], lo
            },
            cap_ns,
            exp_sec(
                expected
            ),
            exp_ns(
                expected
            )
            ));
      check(
          {shi, slo} === 64'(floor_ns(expected)), $sformatf(
          "captured schedule count %0d after set, expected %0d", {shi, slo}, 64'(floor_ns(expected))
          ));
    end
    set_addend(8'd3, 32'h00C4CE08);
  endtask

  task automatic test_steps(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      bit back = $urandom_range(1);
      bit [47:0] sec;
      bit [29:0] ns;
      case ($urandom_range(
          4
      ))
        0: ns = 30'd0;
        1: ns = 30'(NS_PER_SEC + $urandom_range(70000000));
        default: ns = 30'($urandom_range(999999999));
      endcase
      sec = back ? 48'($urandom_range(5)) : 48'($urandom_range(1 << 20));
      do_step(back, sec, ns);
      check(step_seen_edge > 0, "step not seen");
      wait_cycles($urandom_range(60, 5));
    end
    // a step back across the second boundary
    do_set(48'd1000, 30'd20);
    do_step(1'b1, 48'd0, 30'd100);
    wait_cycles(20);
    // a step forward across it
    do_set(48'd1000, 30'(NS_PER_SEC - 30));
    do_step(1'b0, 48'd2, 30'(NS_PER_SEC - 10));
    wait_cycles(20);
  endtask

  task automatic test_slew(input int slew_ns, input int rate);
    bit [31:0] status;
    longint start, finish, expected_cycles;
    wide_t model_now, dut_now, nominal, advance, previous;
    bit [31:0] frac;
    bit busy_seen;
    rb_write(A_SLEW_RATE, rate);
    rb_write(A_SLEW_NS, slew_ns);
    rb_write(A_CMD, 32'h8);
    start = cyc;
    expected_cycles = (longint'(slew_ns < 0 ? -slew_ns : slew_ns) * (64'd1 << 32) + rate - 1) / rate;
    previous = (wide_t'(time_sched) <<< 32) + wide_t'(dut.u_base.frac_q);
    nominal = model_addend;
    busy_seen = 0;
    forever begin
      @(negedge clk);
      advance  = (wide_t'(time_sched) <<< 32) + wide_t'(dut.u_base.frac_q) - previous;
      previous = advance + previous;
      if (irq_evt[10]) break;
      check(advance - nominal <= rate && nominal - advance <= rate, $sformatf(
            "slew changed the advance by %0d, bound %0d", advance - nominal, rate));
      if (cyc - start > expected_cycles + 100) begin
        fail("slew never finished");
        break;
      end
    end
    finish = cyc;
    check(finish - start >= expected_cycles && finish - start <= expected_cycles + 4, $sformatf(
          "slew took %0d cycles, bound needs %0d", finish - start, expected_cycles));
    wait_cycles(4);
    @(negedge clk);
    // absorbed offset, exact
    dut_now   = (wide_t'(time_sched) <<< 32) + wide_t'(dut.u_base.frac_q);
    model_now = model_ptp;
    check(dut_now - model_now == slew_total, $sformatf(
          "slew absorbed %0d fraction units, expected %0d", dut_now - model_now, slew_total));
    rb_read(A_STATUS, status);
    check(status[1] == 1'b0, "slew busy after done");
    model_ptp     = model_ptp + slew_total;
    model_mono    = model_mono + slew_total;
    slew_pending  = 1'b0;
    model_compare = 1'b1;
    wait_cycles(20);
  endtask

  task automatic test_pps(input int width);
    int high_cycles;
    bit [47:0] sec_before;
    bit rose;
    rb_write(A_PPS_CTRL, {width[23:0], 8'h01});
    do_set(48'd50, 30'(NS_PER_SEC - 600));
    // find the seconds increment
    rose = 0;
    for (int i = 0; i < 400 && !rose; i++) begin
      sec_before = time_sec;
      @(negedge clk);
      if (time_sec != sec_before) begin
        rose = 1;
        check(pps_out === 1'b1, "PPS not high in the cycle of the new second");
        check(irq_evt[9] === 1'b0, "PPS cause ahead of the new second");
      end else begin
        check(pps_out === 1'b0, "PPS high before the second");
        check(irq_evt[9] === 1'b0, "PPS cause before the second");
      end
    end
    check(rose, "no second increment seen");
    high_cycles = 1;
    @(negedge clk);
    check(irq_evt[9] === 1'b1, "PPS cause missing in the cycle after the new second");
    if (pps_out) high_cycles++;
    while (pps_out && high_cycles <= width + 5) begin
      @(negedge clk);
      check(irq_evt[9] === 1'b0, "PPS cause longer than a pulse");
      if (pps_out) high_cycles++;
    end
    check(high_cycles == ((width == 0) ? 1 : width), $sformatf(
          "PPS high %0d cycles, width %0d", high_cycles, width));
  endtask

  // The cause comes every second, also with the output disabled.
  task automatic test_pps_off();
    bit [47:0] sec_before;
    bit rose;
    rb_write(A_PPS_CTRL, {24'd5, 8'h00});
    do_set(48'd60, 30'(NS_PER_SEC - 600));
    rose = 0;
    for (int i = 0; i < 400 && !rose; i++) begin
      sec_before = time_sec;
      @(negedge clk);
      check(pps_out === 1'b0, "PPS output while disabled");
      if (time_sec != sec_before) rose = 1;
      else check(irq_evt[9] === 1'b0, "PPS cause before the second");
    end
    check(rose, "no second increment seen");
    @(negedge clk);
    check(irq_evt[9] === 1'b1, "PPS cause missing with the output disabled");
    check(pps_out === 1'b0, "PPS output while disabled");
  endtask

  task automatic test_pps_step();
    int pulses = 0;
    rb_write(A_PPS_CTRL, {24'd3, 8'h01});
    do_set(48'd70, 30'd500);
    fork
      do_step(1'b0, 48'd1, 30'd0);
      repeat (80) begin
        @(negedge clk);
        if (pps_out || irq_evt[9]) pulses++;
      end
    join
    check(pulses == 0, "PPS pulse on a step");
    rb_write(A_PPS_CTRL, 32'd0);
  endtask

  // ==========================================================================
  // SFD stamps
  // ==========================================================================
  int comp[4];
  int stamps_checked;

  task automatic check_stamp(input bit tx, input int port, input int lane, input wide_t ptp_units,
                             input wide_t mono_units, input bit [109:0] stamp);
    wide_t move;
    wide_t expect_units;
    wide_t got_units;
    real diff;
    bit [63:0] mono_diff;
    int c = comp[(port>=8?2 : 0)+(tx?1 : 0)];
    // less the compensation, plus 0.8 ns per lane on the 10G ports, in
    // 2^-32 ns units, rounded
    move = ((port >= 8) ? wide_t'(lane) * 128'd3435973837 : 0) - ns_units(c);
    expect_units = ptp_units + move;
    got_units = ns_units(wide_t'(stamp[109:62]) * NS_PER_SEC + wide_t'(stamp[61:32]));
    diff = real'(got_units - expect_units) / 4294967296.0;
    check(stamp[61:32] < NS_PER_SEC, "stamp ns out of range");
    check(diff <= STAMP_BOUND_NS && diff >= -STAMP_BOUND_NS, $sformatf(
          "%s stamp port %0d lane %0d off by %f ns", tx ? "tx" : "rx", port, lane, diff));
    mono_diff = 64'(ns_units(wide_t'(stamp[31:0])) - (mono_units + move));
    diff = real'($signed(mono_diff)) / 4294967296.0;
    check(diff <= STAMP_BOUND_NS && diff >= -STAMP_BOUND_NS, $sformatf(
          "%s stamp monotonic part port %0d off by %f ns", tx ? "tx" : "rx", port, diff));
    stamps_checked++;
  endtask

  task automatic test_sfd(input int rounds);
    for (int i = 0; i < 4; i++) comp[i] = $urandom_range(300);
    rb_write(A_COMP_RX_1G, comp[0]);
    rb_write(A_COMP_TX_1G, comp[1]);
    rb_write(A_COMP_RX_10G, comp[2]);
    rb_write(A_COMP_TX_10G, comp[3]);
    for (int r = 0; r < rounds; r++) begin
      bit [9:0] rx_pick, tx_pick;
      bit [29:0] rx_lanes, tx_lanes;
      wide_t ptp, mono;
      if (r % 40 == 0) do_set(48'(r + 1), 30'(NS_PER_SEC - $urandom_range(400)));
      if (r % 40 == 20) do_set(48'(r + 1), 30'($urandom_range(300)));
      rx_pick  = 10'($urandom);
      tx_pick  = 10'($urandom);
      rx_lanes = 30'({$urandom, $urandom});
      tx_lanes = 30'({$urandom, $urandom});
      @(posedge clk);
      rx_sfd <= rx_pick;
      rx_sfd_lane <= rx_lanes;
      tx_sfd <= tx_pick;
      tx_sfd_lane <= tx_lanes;
      // model time at the edge that samples the pulses
      @(negedge clk);
      ptp  = model_ptp + model_d2;
      mono = model_mono + model_d2;
      @(posedge clk);
      rx_sfd <= 10'd0;
      tx_sfd <= 10'd0;
      @(negedge clk);
      check(rx_stamp_valid === 10'd0 && tx_stamp_valid === 10'd0, "stamp one cycle after the SFD");
      @(negedge clk);
      check(rx_stamp_valid === rx_pick, "rx stamp valid not two cycles after the SFD");
      check(tx_stamp_valid === tx_pick, "tx stamp valid not two cycles after the SFD");
      for (int p = 0; p < 10; p++) begin
        if (rx_pick[p]) check_stamp(0, p, rx_lanes[p*3+:3], ptp, mono, rx_stamp[p*110+:110]);
        if (tx_pick[p]) check_stamp(1, p, tx_lanes[p*3+:3], ptp, mono, tx_stamp[p*110+:110]);
      end
      wait_cycles($urandom_range(6));
    end
  endtask

  // ==========================================================================
  // Event inputs
  // ==========================================================================
  typedef struct {
    longint sec;
    longint ns;
    real    exact;
  } evt_entry_t;
  evt_entry_t evt_queue[4][$];
  bit evt_level[4];
  int evts_checked;

  // Drives one edge at a random point inside a cycle and records the true
  // instant from the model time at the surrounding edge.
  task automatic drive_event(input int k, input bit falling_mode, input bit enabled);
    int offset_ps = $urandom_range(PERIOD_PS - 2, 1);
    wide_t at_edge;
    wide_t addend;
    evt_entry_t entry;
    @(posedge clk);
    #(offset_ps);
    at_edge = model_ptp;
    addend = model_d2;
    evt_level[k] = ~evt_level[k];
    evt_in[k] = evt_level[k];
    if (enabled && (evt_level[k] != falling_mode)) begin
      wide_t whole = floor_ns(at_edge);
      entry.sec = longint'(whole / NS_PER_SEC);
      entry.ns = longint'(whole % NS_PER_SEC);
      entry.exact = real'(at_edge - ns_units(whole)) / 4294967296.0 +
          real'(offset_ps) / real'(PERIOD_PS) * real'(addend) / 4294967296.0;
      entry.exact = entry.exact + real'(entry.ns);
      if (evt_queue[k].size() < 4) begin
        evt_queue[k].push_back(entry);
        evt_irq_expected++;
      end
    end
    wait_cycles($urandom_range(12, 4));
  endtask

  task automatic drain_events(input int k);
    bit [31:0] sec, ns;
    real diff;
    while (evt_queue[k].size() > 0) begin
      evt_entry_t e = evt_queue[k].pop_front();
      rb_read(12'h104 + 12'(k * 16), sec);
      rb_read(12'h108 + 12'(k * 16), ns);
      check(ns[31], $sformatf("event %0d: entry missing", k));
      diff = real'(longint'(sec) - e.sec) * 1.0e9 + real'(ns[29:0]) - e.exact;
      check(diff <= 2.05 && diff >= -2.05, $sformatf("event %0d stamp off by %f ns", k, diff));
      evts_checked++;
    end
    rb_read(12'h108 + 12'(k * 16), ns);
    check(!ns[31], $sformatf("event %0d: extra entry", k));
  endtask

  task automatic test_events(input int rounds);
    evt_irq_expected = 0;
    evt_irq_seen = 0;
    rb_write(12'h100, 32'h1);
    rb_write(12'h110, 32'h3);
    rb_write(12'h120, 32'h0);
    rb_write(12'h130, 32'h1);
    wait_cycles(5);
    for (int r = 0; r < rounds; r++) begin
      int k = $urandom_range(3);
      // up to six stamped edges, beyond the FIFO depth
      int n = $urandom_range(11, 1);
      if (r % 8 == 0) do_set(48'(r + 3), 30'(NS_PER_SEC - $urandom_range(60)));
      for (int i = 0; i < n; i++) begin
        drive_event(k, k == 1, k != 2);
      end
      wait_cycles(8);
      drain_events(k);
    end
    check(evt_irq_seen == evt_irq_expected, $sformatf(
          "EVENT_TS raised %0d times for %0d stored entries", evt_irq_seen, evt_irq_expected));
  endtask

  // ==========================================================================
  // Timestamp FIFOs
  // ==========================================================================
  typedef struct {
    bit [31:0] sec;
    bit [29:0] ns;
    bit [19:0] id;
  } tsf_entry_t;
  tsf_entry_t tsf_model[20][$];
  bit [20:0] pend_model[10][$];
  bit [61:0] stamp_model[10][$];
  int tsf_checked;
  int ptp_irq_expected;
  int ptp_irq_seen;
  int evt_irq_expected;
  int evt_irq_seen;

  // Frames and transmit stamps of a port pair in order, whichever comes
  // first, and both are forgotten while the port's transmit side is down.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 10; p++) begin
        if (!tx_up[p]) begin
          pend_model[p].delete();
          stamp_model[p].delete();
        end else begin
          if (tx_ts_valid[p] && pend_model[p].size() < 8)
            pend_model[p].push_back({tx_ts_ptp[p], tx_ts_info[p*20+:20]});
          if (tx_stamp_valid[p] && stamp_model[p].size() < 8)
            stamp_model[p].push_back({tx_stamp[p*110+62+:32], tx_stamp[p*110+32+:30]});
          while (pend_model[p].size() > 0 && stamp_model[p].size() > 0) begin
            bit [20:0] head;
            bit [61:0] when;
            head = pend_model[p].pop_front();
            when = stamp_model[p].pop_front();
            if (head[20] && tsf_model[10+p].size() < 8) begin
              tsf_entry_t e;
              e.sec = when[61:30];
              e.ns  = when[29:0];
              e.id  = head[19:0];
              tsf_model[10+p].push_back(e);
              ptp_irq_expected++;
            end
          end
        end
      end
      if (irq_evt[8]) ptp_irq_seen++;
      if (irq_evt[7]) evt_irq_seen++;
    end
  end

  task automatic drain_tsf(input int p, input bit tx);
    bit [31:0] sec, ns, id;
    bit [11:0] base = 12'h400 + 12'(p * 32) + (tx ? 12'h10 : 12'h0);
    int q = tx ? 10 + p : p;
    while (tsf_model[q].size() > 0) begin
      tsf_entry_t e = tsf_model[q].pop_front();
      rb_read(base, sec);
      rb_read(base + 4, ns);
      rb_read(base + 8, id);
      check(id[31] && sec == e.sec && ns[29:0] == e.ns && id[19:0] == e.id, $sformatf(
            "%s TSF port %0d: got %0d.%0d id %05h, expected %0d.%0d id %05h",
            tx ? "tx" : "rx",
            p,
            sec,
            ns,
            id[19:0],
            e.sec,
            e.ns,
            e.id
            ));
      tsf_checked++;
    end
    rb_read(base + 8, id);
    check(!id[31], $sformatf("%s TSF port %0d: extra entry", tx ? "tx" : "rx", p));
  endtask

  task automatic send_frame(input int p, input bit ptp, input bit [19:0] info);
    @(posedge clk);
    tx_ts_valid[p] <= 1'b1;
    tx_ts_ptp[p] <= ptp;
    tx_ts_info[p*20+:20] <= info;
    @(posedge clk);
    tx_ts_valid <= 10'd0;
  endtask

  task automatic send_sfd(input int p);
    @(posedge clk);
    tx_sfd[p]   <= 1'b1;
    tx_sfd_lane <= 30'($urandom);
    @(posedge clk);
    tx_sfd[p] <= 1'b0;
    wait_cycles($urandom_range(4, 1));
  endtask

  task automatic test_tsf(input int rounds);
    int frames[10];
    // forget the stamps left by the SFD test
    @(posedge clk);
    tx_up <= 10'd0;
    wait_cycles(2);
    tx_up <= 10'h3FF;
    ptp_irq_expected = 0;
    ptp_irq_seen = 0;
    for (int r = 0; r < rounds; r++) begin
      // receive records, some beyond the FIFO depth
      int n = $urandom_range(11, 1);
      for (int i = 0; i < n; i++) begin
        tsf_entry_t e;
        int p = $urandom_range(10);
        e.sec = $urandom;
        e.ns  = 30'($urandom_range(999999999));
        e.id  = 20'($urandom);
        @(posedge clk);
        rx_ts_valid <= 1'b1;
        rx_ts_port  <= 4'(p);
        rx_ts_msg   <= e.id[19:16];
        rx_ts_seq   <= e.id[15:0];
        rx_ts_stamp <= {16'($urandom), e.sec, e.ns, 32'($urandom)};
        if (p < 10 && tsf_model[p].size() < 8) begin
          tsf_model[p].push_back(e);
          ptp_irq_expected++;
        end
        @(posedge clk);
        rx_ts_valid <= 1'b0;
      end
      // transmit frames and their SFDs in order, the SFD before the hand-off
      // in odd rounds
      foreach (frames[p]) frames[p] = 0;
      for (int i = 0; i < n; i++) begin
        int p = $urandom_range(9);
        if (frames[p] < 8) begin
          frames[p]++;
          if (r % 2 == 1) send_sfd(p);
          send_frame(p, $urandom_range(1), 20'($urandom));
        end
      end
      if (r % 2 == 0) begin
        for (int p = 0; p < 10; p++) begin
          repeat (frames[p]) send_sfd(p);
        end
      end
      wait_cycles(4);
      for (int p = 0; p < 10; p++) begin
        check(pend_model[p].size() == 0 && stamp_model[p].size() == 0, $sformatf(
              "tx port %0d: unpaired frames left in the model", p));
        drain_tsf(p, 0);
        drain_tsf(p, 1);
      end
    end
    check(ptp_irq_seen == ptp_irq_expected, $sformatf(
          "PTP_TS raised %0d times for %0d stored entries", ptp_irq_seen, ptp_irq_expected));
  endtask

  // A long frame sends its SFD before it is handed over, and a short PTP
  // frame follows. Then transmit resets lose a stamp whose frame was never
  // handed over and a frame whose SFD was never sent, and the pairing after
  // each must still be in order.
  task automatic test_tsf_order();
    ptp_irq_expected = 0;
    ptp_irq_seen = 0;
    send_sfd(0);
    wait_cycles(20);
    send_frame(0, 1'b0, 20'h1_1111);
    send_sfd(0);
    send_frame(0, 1'b1, 20'h0_BEEF);
    send_frame(0, 1'b1, 20'h0_CAFE);
    send_sfd(0);
    wait_cycles(4);
    check(tsf_model[10].size() == 2, "model pairing of the ordered case");
    drain_tsf(0, 1);
    // stamp of a frame cut by a transmit reset
    send_sfd(3);
    wait_cycles(2);
    @(posedge clk);
    tx_up[3] <= 1'b0;
    wait_cycles(10);
    tx_up[3] <= 1'b1;
    wait_cycles(2);
    send_frame(3, 1'b1, 20'h2_0001);
    send_sfd(3);
    send_sfd(3);
    send_frame(3, 1'b1, 20'h2_0002);
    wait_cycles(4);
    check(tsf_model[13].size() == 2, "model pairing after a transmit reset");
    drain_tsf(3, 1);
    // frame handed over whose SFD was lost in a transmit reset
    send_frame(3, 1'b1, 20'h2_0003);
    wait_cycles(2);
    @(posedge clk);
    tx_up[3] <= 1'b0;
    wait_cycles(10);
    tx_up[3] <= 1'b1;
    wait_cycles(2);
    send_sfd(3);
    send_frame(3, 1'b1, 20'h2_0004);
    wait_cycles(4);
    check(tsf_model[13].size() == 1, "model pairing after a lost SFD");
    drain_tsf(3, 1);
    check(ptp_irq_seen == ptp_irq_expected, $sformatf(
          "PTP_TS raised %0d times for %0d stored entries", ptp_irq_seen, ptp_irq_expected));
  endtask

  // The ninth record of a full FIFO is dropped and raises no cause.
  task automatic test_tsf_full();
    bit [31:0] id;
    ptp_irq_expected = 0;
    ptp_irq_seen = 0;
    for (int i = 0; i < 9; i++) begin
      tsf_entry_t e;
      e.sec = 32'(i + 100);
      e.ns  = 30'(i * 1000);
      e.id  = 20'(i);
      @(posedge clk);
      rx_ts_valid <= 1'b1;
      rx_ts_port  <= 4'd5;
      rx_ts_msg   <= e.id[19:16];
      rx_ts_seq   <= e.id[15:0];
      rx_ts_stamp <= {16'd0, e.sec, e.ns, 32'd0};
      if (tsf_model[5].size() < 8) begin
        tsf_model[5].push_back(e);
        ptp_irq_expected++;
      end
      @(posedge clk);
      rx_ts_valid <= 1'b0;
      wait_cycles(3);
    end
    wait_cycles(4);
    check(ptp_irq_seen == ptp_irq_expected, $sformatf(
          "PTP_TS raised %0d times for %0d stored entries of a full FIFO",
          ptp_irq_seen,
          ptp_irq_expected
          ));
    drain_tsf(5, 0);
  endtask

  // ==========================================================================
  // Reset in mid-operation
  // ==========================================================================
  // A core reset during a slew and with events pending, then a register
  // read in the first cycle after the reset ends.
  task automatic test_reset_mid_run();
    bit [31:0] data;
    rb_write(A_SLEW_RATE, 32'd100);
    rb_write(A_SLEW_NS, 32'd50);
    rb_write(A_PPS_CTRL, 32'h0000_0301);
    rb_write(A_CMD, 32'h8);
    drive_event(0, 1'b0, 1'b1);
    wait_cycles(7);
    @(negedge clk);
    rst_n = 1'b0;
    model_ptp = 0;
    model_mono = 0;
    model_d1 = 0;
    model_d2 = 0;
    model_addend = (wide_t'(3) <<< 32) + 128'h00C4CE08;
    model_set_sec = 0;
    model_set_ns = 0;
    model_set_back = 0;
    model_slew_ns = 0;
    model_compare = 1'b1;
    step_edge = -1;
    step_expected = 1'b0;
    slew_pending = 1'b0;
    evt_queue[0].delete();
    for (int p = 0; p < 20; p++) tsf_model[p].delete();
    for (int p = 0; p < 10; p++) begin
      pend_model[p].delete();
      stamp_model[p].delete();
    end
    repeat (3) @(negedge clk);
    check(time_sec === 48'd0 && time_ns === 30'd0 && time_mono === 32'd0,
          "counts not cleared in reset");
    check(pps_out === 1'b0 && irq_evt === 16'd0 && rb_ack === 1'b0, "outputs active in reset");
    @(posedge clk);
    #1;
    rst_n   = 1'b1;
    rb_req  = 1'b1;
    rb_wr   = 1'b0;
    rb_addr = A_SLEW_NS;
    @(posedge clk);
    rb_req <= 1'b0;
    @(negedge clk);
    check(rb_ack === 1'b1 && rb_err === 1'b0 && rb_rdata === 32'd0,
          "read in the first cycle after reset");
    expect_read(A_STATUS, 32'd0, "STATUS after reset");
    expect_read(A_PPS_CTRL, 32'd0, "PPS_CTRL after reset");
    expect_read(12'h108, 32'd0, "event FIFO after reset");
    wait_cycles(300);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rb_req = 0;
    rb_wr = 0;
    rb_addr = 0;
    rb_wdata = 0;
    rx_sfd = 0;
    rx_sfd_lane = 0;
    tx_sfd = 0;
    tx_sfd_lane = 0;
    rx_ts_valid = 0;
    rx_ts_port = 0;
    rx_ts_msg = 0;
    rx_ts_seq = 0;
    rx_ts_stamp = 0;
    tx_ts_valid = 0;
    tx_ts_ptp = 0;
    tx_up = 10'h3FF;
    tx_ts_info = 0;
    evt_in = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    test_reset_values();
    $display("%0t ps cycle %0d: test_reset_values() done", $time, cyc);
    test_set_exact(12);
    $display("%0t ps cycle %0d: test_set_exact(12) done", $time, cyc);
    test_capture();
    $display("%0t ps cycle %0d: test_capture() done", $time, cyc);
    test_rollover(30);
    $display("%0t ps cycle %0d: test_rollover(30) done", $time, cyc);
    test_capture();
    $display("%0t ps cycle %0d: test_capture() done", $time, cyc);
    test_steps(40);
    $display("%0t ps cycle %0d: test_steps(40) done", $time, cyc);
    do_set(48'h0000_1234_5678, 30'd999_999_000);
    $display("%0t ps cycle %0d: do_set(48'h0000_1234_5678, 30'd999_999_000) done", $time, cyc);
    test_capture();
    $display("%0t ps cycle %0d: test_capture() done", $time, cyc);
    test_slew(1, 65535);
    $display("%0t ps cycle %0d: test_slew(1, 65535) done", $time, cyc);
    test_slew(-1, 61000);
    $display("%0t ps cycle %0d: test_slew(-1, 61000) done", $time, cyc);
    test_pps(7);
    $display("%0t ps cycle %0d: test_pps(7) done", $time, cyc);
    test_pps(0);
    $display("%0t ps cycle %0d: test_pps(0) done", $time, cyc);
    test_pps(1);
    $display("%0t ps cycle %0d: test_pps(1) done", $time, cyc);
    test_pps_off();
    $display("%0t ps cycle %0d: test_pps_off() done", $time, cyc);
    test_pps_step();
    $display("%0t ps cycle %0d: test_pps_step() done", $time, cyc);
    test_sfd(200);
    $display("%0t ps cycle %0d: test_sfd(200) done", $time, cyc);
    test_events(40);
    $display("%0t ps cycle %0d: test_events(40) done", $time, cyc);
    test_tsf(6);
    $display("%0t ps cycle %0d: test_tsf(6) done", $time, cyc);
    test_tsf_order();
    $display("%0t ps cycle %0d: test_tsf_order() done", $time, cyc);
    test_tsf_full();
    $display("%0t ps cycle %0d: test_tsf_full() done", $time, cyc);
    test_reset_mid_run();
    $display("%0t ps cycle %0d: test_reset_mid_run() done", $time, cyc);
    test_capture();
    $display("%0t ps cycle %0d: test_capture() done", $time, cyc);

    $display("checks %0d, stamps %0d, events %0d, TSF entries %0d, PPS causes %0d", checks,
             stamps_checked, evts_checked, tsf_checked, pps_causes);
    if (errors == 0 && stamps_checked > 100 && evts_checked > 20 && tsf_checked > 20 &&
        pps_causes > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(64'd60_000_000_000);
    $display("TEST FAILED (timeout)");
    $finish;
  end

endmodule
