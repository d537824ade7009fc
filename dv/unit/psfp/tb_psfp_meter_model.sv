// ============================================================================
// tb_psfp_meter_model.sv : flow meter unit against the reference arithmetic
// ============================================================================
`timescale 1ns / 1ps

module tb_psfp_meter_model;

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  import "DPI-C" function int lq_ref_meter_update(
    input int unsigned cir,
    input int unsigned cbs,
    input int unsigned eir,
    input int unsigned ebs,
    input int unsigned cfg,
    input int length,
    input int dei,
    input longint t,
    inout longint tat_c,
    inout longint tat_e,
    inout int marked
  );

  localparam int METERS = 256;
  localparam longint FULL = -(64'sd1 <<< 60);
  localparam int NOT_METERED = 3;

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
  // Time: the monotonic count wraps, the model's time does not
  // ==========================================================================
  longint      mono = 64'd4_000_000_000 - 64'd200_000;
  int unsigned step_ns = 3;

  assign time_mono = mono[31:0];

  always @(posedge clk) mono <= mono + step_ns;

  // ==========================================================================
  // Checks
  // ==========================================================================
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  initial begin
    longint limit;
    limit = 60_000_000;
    void'($value$plusargs("lq_watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    $display("watchdog: %0d cycles", limit);
    $display("TEST FAILED");
    $finish;
  end

  // ==========================================================================
  // Model state
  // ==========================================================================
  int unsigned cir_m      [METERS];
  int unsigned cbs_m      [METERS];
  int unsigned eir_m      [METERS];
  int unsigned ebs_m      [METERS];
  int unsigned cfg_m      [METERS];
  longint      tat_c_m    [METERS];
  longint      tat_e_m    [METERS];
  int          marked_m   [METERS];
  int unsigned count_m    [METERS] [3];

  typedef struct {
    bit   metered;
    int   meter;
    int   colour;
    bit   drop;
    bit   de;
    int   length;
  } expect_t;

  expect_t expect_q[$];
  int      answers = 0;
  int      colours_seen[4];

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic rb_write(bit [11:0] address, bit [31:0] data);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_wr    <= 1'b1;
    rb_addr  <= address;
    rb_wdata <= data;
    @(posedge clk);
    rb_req <= 1'b0;
    rb_wr  <= 1'b0;
  endtask

  task automatic rb_read(bit [11:0] address, output bit [31:0] data);
    @(posedge clk);
    rb_addr <= address;
    rb_req  <= 1'b0;
    @(negedge clk);
    check(rb_mapped === 1'b1, $sformatf("register 0x%03h not mapped", address));
    data = rb_rdata;
  endtask

  task automatic wait_idle();
    bit [31:0] status;
    int        reads = 0;
    do begin
      rb_read(LQ_MTR_STATUS[11:0], status);
      reads++;
    end while (status[0] && reads < 400);
    check(!status[0], "meter unit busy for more than 400 reads");
  endtask

  task automatic meter_write(int index, int unsigned cir, int unsigned cbs, int unsigned eir, int unsigned ebs,
                             int unsigned cfg);
    rb_write(LQ_MTR_ADDR[11:0], 32'(index));
    rb_write(LQ_MTR_CIR[11:0], cir);
    rb_write(LQ_MTR_CBS[11:0], cbs);
    rb_write(LQ_MTR_EIR[11:0], eir);
    rb_write(LQ_MTR_EBS[11:0], ebs);
    rb_write(LQ_MTR_CFG[11:0], cfg);
    rb_write(LQ_MTR_CMD[11:0], 32'd1);
    cir_m[index]    = cir & 32'hFF_FFFF;
    cbs_m[index]    = cbs & 32'hFF_FFFF;
    eir_m[index]    = eir & 32'hFF_FFFF;
    ebs_m[index]    = ebs & 32'hFF_FFFF;
    cfg_m[index]    = cfg & 32'h1F;
    tat_c_m[index]  = FULL;
    tat_e_m[index]  = FULL;
    marked_m[index] = 0;
    wait_idle();
  endtask

  task automatic meter_check(int index);
    bit [31:0] value;
    rb_write(LQ_MTR_ADDR[11:0], 32'(index));
    rb_write(LQ_MTR_CMD[11:0], 32'd0);
    wait_idle();
    rb_read(LQ_MTR_CIR[11:0], value);
    check(value == cir_m[index], $sformatf("meter %0d CIR 0x%06h, model 0x%06h", index, value, cir_m[index]));
    rb_read(LQ_MTR_CBS[11:0], value);
    check(value == cbs_m[index], $sformatf("meter %0d CBS 0x%06h, model 0x%06h", index, value, cbs_m[index]));
    rb_read(LQ_MTR_EIR[11:0], value);
    check(value == eir_m[index], $sformatf("meter %0d EIR 0x%06h, model 0x%06h", index, value, eir_m[index]));
    rb_read(LQ_MTR_EBS[11:0], value);
    check(value == ebs_m[index], $sformatf("meter %0d EBS 0x%06h, model 0x%06h", index, value, ebs_m[index]));
    rb_read(LQ_MTR_CFG[11:0], value);
    check(value == (cfg_m[index] | (marked_m[index] ? 32'h20 : 0)), $sformatf(
          "meter %0d CFG 0x%02h, model 0x%02h marked %0d", index, value, cfg_m[index], marked_m[index]));
  endtask

  task automatic counters_check(int index);
    bit [31:0] value;
    for (int colour = 0; colour < 4; colour++) begin
      rb_write(LQ_MTR_CNT_ADDR[11:0], {22'd0, 2'(colour), 8'(index)});
      wait_idle();
      rb_read(LQ_MTR_CNT_DATA[11:0], value);
      check(value == (colour < 3 ? count_m[index][colour] : 0), $sformatf(
            "meter %0d colour %0d count %0d, model %0d", index, colour, value,
            colour < 3 ? count_m[index][colour] : 0));
    end
  endtask

  // ==========================================================================
  // Requests and answers
  // ==========================================================================
  logic [4:0] valid_pipe;

  logic hold_before;
  always @(posedge clk) hold_before <= hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[3:0], req_valid};
      check(!(req_valid === 1'b1 && hold_before === 1'b1), "request in the cycle after hold");
      check(rsp_valid === valid_pipe[LQ_PSFP_CM_LAT-1],
            $sformatf("answer not exactly %0d cycles after its request", LQ_PSFP_CM_LAT));
      if (rsp_valid === 1'b1 && expect_q.size() > 0) begin
        expect_t want;
        want = expect_q.pop_front();
        answers++;
        colours_seen[rsp_colour]++;
        check(rsp_colour == want.colour && rsp_drop == want.drop && rsp_de == want.de, $sformatf(
              "meter %0d, %0d bytes, metered %0d: colour %0d drop %0d de %0d, model %0d %0d %0d", want.meter,
              want.length, want.metered, rsp_colour, rsp_drop, rsp_de, want.colour, want.drop, want.de));
      end
    end
  end

  // One request in this cycle; the model runs on t of the request cycle.
  task automatic request(bit metered, int meter, int length, bit dei);
    expect_t want;
    @(posedge clk);
    while (hold === 1'b1 || (req_valid && req_metered && metered && req_meter == meter)) begin
      req_valid <= 1'b0;
      @(posedge clk);
    end
    req_valid   <= 1'b1;
    req_metered <= metered;
    req_meter   <= 8'(meter);
    req_len     <= 11'(length);
    req_dei     <= dei;
    want.metered = metered;
    want.meter   = meter;
    want.length  = length;
    if (!metered || !cfg_m[meter][0]) begin
      want.colour = NOT_METERED;
      want.drop   = 1'b0;
      want.de     = 1'b0;
    end else begin
      want.colour = lq_ref_meter_update(cir_m[meter], cbs_m[meter], eir_m[meter], ebs_m[meter], cfg_m[meter], length,
                                        int'(dei), (mono + step_ns) * 65536, tat_c_m[meter], tat_e_m[meter],
                                        marked_m[meter]);
      want.drop   = want.colour == 2 || (want.colour == 1 && cfg_m[meter][3]);
      want.de     = want.colour == 1 && !want.drop;
      count_m[meter][want.colour]++;
    end
    expect_q.push_back(want);
  endtask

  task automatic idle_cycles(int count);
    @(posedge clk);
    req_valid <= 1'b0;
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    idle_cycles(8);
    check(expect_q.size() == 0, $sformatf("%0d answers missing", expect_q.size()));
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int unsigned rate_extremes[6] = '{0, 1, 127, 128, 1000000, 24'hFF_FFFF};
  int unsigned burst_extremes[5] = '{0, 1, 64, 1522, 24'hFF_FFFF};

  function automatic int unsigned random_rate();
    case ($urandom_range(5))
      0:       return rate_extremes[$urandom_range(5)];
      1:       return $urandom_range(128, 10000);
      2:       return $urandom_range(10000, 1000000);
      default: return $urandom_range(1000000, 24'hFF_FFFF);
    endcase
  endfunction

  function automatic int unsigned random_burst();
    case ($urandom_range(4))
      0:       return burst_extremes[$urandom_range(4)];
      1:       return $urandom_range(64, 4000);
      2:       return $urandom_range(4000, 100000);
      default: return $urandom_range(0, 24'hFF_FFFF);
    endcase
  endfunction

  // Requests at random on a set of meters, back to back where allowed.
  task automatic traffic(int meters[$], int requests, int busy_percent, int longest = 2047);
    for (int i = 0; i < requests; i++) begin
      if ($urandom_range(99) >= busy_percent) idle_cycles($urandom_range(1, 40));
      request($urandom_range(99) < 92, meters[$urandom_range(meters.size() - 1)], $urandom_range(1, longest),
              $urandom_range(1));
    end
    drain();
  endtask

  initial begin
    int seed;
    int meters[$];
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    for (int m = 0; m < METERS; m++) begin
      tat_c_m[m] = FULL;
      tat_e_m[m] = FULL;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (init_done !== 1'b1) @(posedge clk);

    // reset values
    for (int m = 0; m < METERS; m += 51) meter_check(m);

    // rates and bursts at the register extremes, one meter each
    for (int i = 0; i < 30; i++) begin
      meter_write(i, rate_extremes[i % 6], burst_extremes[i % 5], rate_extremes[(i / 6) % 6],
                  burst_extremes[(i + 2) % 5], 1 | ((i % 4) << 1) | ((i / 8 % 2) << 3) | ((i % 7 == 0) << 4));
      meters.push_back(i);
    end
    traffic(meters, 3000, 60);

    // random configurations at full request rate, with rates of every range
    meters.delete();
    for (int i = 30; i < 60; i++) begin
      meter_write(i, random_rate(), random_burst(), random_rate(), random_burst(), $urandom_range(31));
      meters.push_back(i);
    end
    traffic(meters, 4000, 90);
    traffic('{30, 31}, 600, 100, 128);

    // a write while busy is ignored, the meter keeps its old configuration
    rb_write(LQ_MTR_ADDR[11:0], 32'd40);
    rb_write(LQ_MTR_CMD[11:0], 32'd0);
    rb_write(LQ_MTR_CIR[11:0], 32'd12345);
    wait_idle();
    meter_check(40);

    // idle for more than half the count's range at 255 ns a cycle
    traffic('{40, 41, 42}, 200, 50);
    step_ns = 255;
    repeat (32'h8000_0000 / 255 + 4096) @(posedge clk);
    step_ns = 3;
    traffic('{40, 41, 42}, 300, 80);

    for (int i = 0; i < 60; i += 7) meter_check(i);
    for (int i = 0; i < 60; i++) counters_check(i);

    $display("%0d answers, colours %0d green %0d yellow %0d red %0d not metered", answers, colours_seen[0],
             colours_seen[1], colours_seen[2], colours_seen[3]);
    check(colours_seen[0] > 100 && colours_seen[1] > 100 && colours_seen[2] > 100, "every colour seen");
    $display("summary: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
