// ============================================================================
// tb_lq_sync_toggle.sv : spaced pulses and resets through the toggle
// ============================================================================

module tb_lq_sync_toggle;

  localparam int HOLD_CYCLES = 16;
  localparam int PHASES      = 13;
  localparam int WATCHDOG    = 200000;

  // Clocks and resets
  int src_period_ps;
  int dst_period_ps;
  int min_gap;
  bit src_clk;
  bit dst_clk;
  bit src_rst_in_n;
  bit dst_rst_in_n;
  wire src_rst_n;
  wire dst_rst_n;

  initial begin
    if (!$value$plusargs("src_period_ps=%d", src_period_ps)) src_period_ps = 3003;
    if (!$value$plusargs("dst_period_ps=%d", dst_period_ps)) dst_period_ps = 8000;
    // Two destination cycles plus one source cycle, rounded up
    if (!$value$plusargs("lq_toggle_min_gap=%d", min_gap))
      min_gap = (2 * dst_period_ps + src_period_ps - 1) / src_period_ps + 1;
    #($urandom_range(src_period_ps));
    forever #(src_period_ps / 2) src_clk = ~src_clk;
  end

  initial begin
    #($urandom_range(dst_period_ps));
    forever #(dst_period_ps / 2) dst_clk = ~dst_clk;
  end

  lq_rst_sync u_src_rst_sync (
      .clk      (src_clk),
      .rst_in_n (src_rst_in_n),
      .rst_out_n(src_rst_n)
  );

  lq_rst_sync u_dst_rst_sync (
      .clk      (dst_clk),
      .rst_in_n (dst_rst_in_n),
      .rst_out_n(dst_rst_n)
  );

  // Design under test
  logic src_pulse;
  wire  src_ready;
  wire  dst_pulse;

  lq_sync_toggle #(
      .HOLD_CYCLES(HOLD_CYCLES)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_pulse(src_pulse),
      .src_ready(src_ready),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_pulse(dst_pulse)
  );

  int errors;

  task automatic fail(string text);
    errors++;
    $display("ERROR %0t: %s", $time, text);
  endtask

  // ==========================================================================
  // Source driver
  // ==========================================================================
  // Pulses are sent at the minimum spacing or a random wider one. Each count
  // is zero while its own side is held, because pulses in flight at a reset
  // may be lost, but none sent after the source's release.
  bit src_enable;
  int src_gap;
  int sent;
  int sent_total;

  always @(negedge src_clk) begin
    src_pulse <= 1'b0;
    if (src_enable && src_ready && src_gap >= min_gap && $urandom_range(3) == 0)
      src_pulse <= 1'b1;
  end

  always @(posedge src_clk) begin
    if (u_dut.src_clear) sent = 0;
    if (src_pulse && src_ready) begin
      src_gap <= 1;
      sent++;
      sent_total++;
    end else begin
      src_gap <= src_gap + 1;
    end
  end

  int received;
  int received_total;

  always @(posedge dst_clk) begin
    if (u_dut.dst_clear) received = 0;
    if (dst_pulse) begin
      received++;
      received_total++;
    end
  end

  // Watchdog
  int watchdog_cycles;
  always @(posedge dst_clk) begin
    watchdog_cycles++;
    if (watchdog_cycles > WATCHDOG) begin
      $display("ERROR: watchdog expired after %0d cycles", WATCHDOG);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic settle_and_check(string label);
    src_enable = 0;
    repeat (10) @(posedge dst_clk);
    repeat (10) @(posedge src_clk);
    if (received != sent) fail($sformatf("%s: %0d sent, %0d received", label, sent, received));
  endtask

  task automatic wait_release();
    wait (!u_dut.src_clear && !u_dut.dst_clear);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    src_pulse = 0;
    src_gap   = 1 << 20;
    #(3 * (src_period_ps + dst_period_ps));
    src_rst_in_n = 1;
    dst_rst_in_n = 1;
    wait_release();
    src_enable = 1;
    repeat (3000) @(posedge dst_clk);
    settle_and_check("steady");

    for (int i = 0; i < PHASES; i++) begin
      wait_release();
      src_enable = 1;
      repeat ($urandom_range(100, 400)) @(posedge src_clk);
      case (i % 3)
        0: begin
          src_rst_in_n = 0;
          #($urandom_range(1, 30) * src_period_ps);
          src_rst_in_n = 1;
        end
        1: begin
          dst_rst_in_n = 0;
          #($urandom_range(1, 30) * dst_period_ps);
          dst_rst_in_n = 1;
        end
        default: begin
          dst_rst_in_n = 0;
          src_rst_in_n = 0;
          #($urandom_range(1, 30) * dst_period_ps);
          src_rst_in_n = 1;
          #($urandom_range(0, 30) * src_period_ps);
          dst_rst_in_n = 1;
        end
      endcase
      // Traffic straight after the release, then a count check
      repeat ($urandom_range(200, 600)) @(posedge src_clk);
      settle_and_check($sformatf("after reset %0d", i));
    end

    $display("sent %0d received %0d minimum gap %0d", sent_total, received_total, min_gap);
    if (received_total < 300) fail("too few pulses crossed");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
