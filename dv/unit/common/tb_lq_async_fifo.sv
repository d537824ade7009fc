// ============================================================================
// tb_lq_async_fifo.sv : random traffic and resets through the FIFO
// ============================================================================

module tb_lq_async_fifo;

  localparam int DEPTH       = 8;
  localparam int WIDTH       = 32;
  localparam int HOLD_CYCLES = 16;
  localparam int RESETS      = 12;
  localparam int WATCHDOG    = 200000;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  int wr_period_ps;
  int rd_period_ps;
  bit wr_clk;
  bit rd_clk;
  bit wr_rst_in_n;
  bit rd_rst_in_n;
  wire wr_rst_n;
  wire rd_rst_n;

  initial begin
    if (!$value$plusargs("wr_period_ps=%d", wr_period_ps)) wr_period_ps = 8000;
    if (!$value$plusargs("rd_period_ps=%d", rd_period_ps)) rd_period_ps = 3003;
    #($urandom_range(wr_period_ps));
    forever #(wr_period_ps / 2) wr_clk = ~wr_clk;
  end

  initial begin
    #($urandom_range(rd_period_ps));
    forever #(rd_period_ps / 2) rd_clk = ~rd_clk;
  end

  lq_rst_sync u_wr_rst_sync (
      .clk      (wr_clk),
      .rst_in_n (wr_rst_in_n),
      .rst_out_n(wr_rst_n)
  );

  lq_rst_sync u_rd_rst_sync (
      .clk      (rd_clk),
      .rst_in_n (rd_rst_in_n),
      .rst_out_n(rd_rst_n)
  );

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic             wr_en;
  logic [WIDTH-1:0] wr_data;
  wire              wr_full;
  wire              rd_valid;
  logic             rd_ready;
  wire  [WIDTH-1:0] rd_data;

  lq_async_fifo #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .HOLD_CYCLES(HOLD_CYCLES)
  ) u_dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_en   (wr_en),
      .wr_data (wr_data),
      .wr_full (wr_full),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_keep (1'b0),
      .rd_data (rd_data)
  );

  // ==========================================================================
  // Failure reporting
  // ==========================================================================
  int errors;

  task automatic fail(string text);
    errors++;
    $display("ERROR %0t: %s", $time, text);
  endtask

  // ==========================================================================
  // Writer
  // ==========================================================================
  // Words are {epoch, sequence}. The epoch counts the write side's clears,
  // so every clear starts a new numbered stream.
  int  wr_epoch;
  int  wr_seq;
  int  wr_rate;
  bit  wr_enable_traffic;
  bit  wr_clear_last;
  int  written;

  always @(posedge wr_clk) begin
    wr_clear_last <= u_dut.wr_clear;
    if (u_dut.wr_clear && !wr_clear_last) begin
      wr_epoch <= wr_epoch + 1;
      wr_seq   <= 0;
    end else if (wr_en && !wr_full) begin
      wr_seq <= wr_seq + 1;
      written++;
    end
  end

  // First cycle after a release always writes
  always @(negedge wr_clk) begin
    wr_en   <= 1'b0;
    wr_data <= {wr_epoch[7:0], wr_seq[23:0]};
    if (wr_enable_traffic && !wr_full) begin
      if (wr_clear_last && !u_dut.wr_clear) wr_en <= 1'b1;
      else wr_en <= ($urandom_range(99) < wr_rate);
    end
  end

  // ==========================================================================
  // Reader and scoreboard
  // ==========================================================================
  int rd_epoch;
  int rd_next_seq;
  int rd_oldest_allowed;
  int rd_rate;
  int received;
  bit rd_clear_last;

  always @(negedge rd_clk) begin
    if (rd_clear_last && !u_dut.rd_clear) rd_ready <= 1'b1;
    else rd_ready <= ($urandom_range(99) < rd_rate);
  end

  always @(posedge rd_clk) begin
    int epoch;
    int seq;
    rd_clear_last <= u_dut.rd_clear;
    // Older streams are stale once the read side has been released
    if (rd_clear_last && !u_dut.rd_clear) rd_oldest_allowed = wr_epoch;
    if (rd_valid && rd_ready) begin
      epoch = rd_data[31:24];
      seq   = rd_data[23:0];
      received++;
      if (epoch < rd_oldest_allowed) begin
        fail($sformatf("stale word epoch %0d seq %0d after release (oldest %0d)", epoch, seq,
                       rd_oldest_allowed));
      end else if (epoch == rd_epoch) begin
        if (seq != rd_next_seq) fail($sformatf("epoch %0d: seq %0d, expected %0d", epoch, seq,
                                               rd_next_seq));
        rd_next_seq = seq + 1;
      end else if (epoch > rd_epoch) begin
        if (seq != 0) fail($sformatf("epoch %0d starts at seq %0d", epoch, seq));
        rd_epoch    = epoch;
        rd_next_seq = seq + 1;
      end else begin
        fail($sformatf("epoch %0d after epoch %0d", epoch, rd_epoch));
      end
    end
  end

  // ==========================================================================
  // Release timing
  // ==========================================================================
  // A side reset alone must clear on edge HOLD_CYCLES + 1 after its reset
  // deasserts, and the other side 2 or 3 of its own edges after the hold falls.
  int  wr_since_release;
  int  rd_since_release;
  bit  wr_rst_last;
  bit  rd_rst_last;
  bit  check_wr_release;
  bit  check_rd_release;
  bit  check_wr_follow;
  bit  check_rd_follow;
  time wr_hold_fall;
  time rd_hold_fall;

  always @(negedge u_dut.wr_hold) wr_hold_fall = $time;
  always @(negedge u_dut.rd_hold) rd_hold_fall = $time;

  always @(posedge wr_clk) begin
    wr_rst_last  <= wr_rst_n;
    if (wr_rst_n && !wr_rst_last) wr_since_release = 0;
    else wr_since_release++;
    if (check_wr_release && wr_clear_last && !u_dut.wr_clear) begin
      if (wr_since_release != HOLD_CYCLES + 1)
        fail($sformatf("write side released %0d edges after reset, expected %0d",
                       wr_since_release, HOLD_CYCLES + 1));
      check_wr_release = 0;
    end
    if (check_wr_follow && wr_clear_last && !u_dut.wr_clear) begin
      if ($time - rd_hold_fall < wr_period_ps || $time - rd_hold_fall > 3 * wr_period_ps)
        fail($sformatf("write side released %0t after the read hold fell", $time - rd_hold_fall));
      check_wr_follow = 0;
    end
  end

  always @(posedge rd_clk) begin
    rd_rst_last  <= rd_rst_n;
    if (rd_rst_n && !rd_rst_last) rd_since_release = 0;
    else rd_since_release++;
    if (check_rd_release && rd_clear_last && !u_dut.rd_clear) begin
      if (rd_since_release != HOLD_CYCLES + 1)
        fail($sformatf("read side released %0d edges after reset, expected %0d",
                       rd_since_release, HOLD_CYCLES + 1));
      check_rd_release = 0;
    end
    if (check_rd_follow && rd_clear_last && !u_dut.rd_clear) begin
      if ($time - wr_hold_fall < rd_period_ps || $time - wr_hold_fall > 3 * rd_period_ps)
        fail($sformatf("read side released %0t after the write hold fell", $time - wr_hold_fall));
      check_rd_follow = 0;
    end
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  int watchdog_cycles;
  always @(posedge rd_clk) begin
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
  task automatic run_traffic(int cycles);
    repeat (cycles) @(posedge rd_clk);
  endtask

  task automatic drain_and_check();
    wr_enable_traffic = 0;
    rd_rate = 100;
    repeat (4 * DEPTH + 20) @(posedge wr_clk);
    repeat (4 * DEPTH + 20) @(posedge rd_clk);
    if (wr_seq != 0 && (rd_epoch != wr_epoch || rd_next_seq != wr_seq))
      fail($sformatf("after drain: read epoch %0d seq %0d, written epoch %0d seq %0d", rd_epoch,
                     rd_next_seq, wr_epoch, wr_seq));
  endtask

  initial begin
    int seed;
    int which;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    wr_en = 0;
    rd_ready = 0;
    wr_rate = 70;
    rd_rate = 60;
    #(3 * (wr_period_ps + rd_period_ps));
    wr_rst_in_n = 1;
    rd_rst_in_n = 1;
    wr_enable_traffic = 1;

    // Steady traffic at several balances
    run_traffic(3000);
    wr_rate = 100;
    rd_rate = 30;
    run_traffic(2000);
    wr_rate = 20;
    rd_rate = 100;
    run_traffic(2000);
    drain_and_check();

    // Resets of each side in mid-traffic
    for (int i = 0; i < RESETS; i++) begin
      which = i % 3;
      wr_rate = $urandom_range(30, 100);
      rd_rate = $urandom_range(30, 100);
      wr_enable_traffic = 1;
      run_traffic($urandom_range(200, 600));
      if (which == 0) begin
        @(posedge wr_clk);
        #($urandom_range(wr_period_ps - 1));
        check_wr_release = 1;
        check_rd_follow = 1;
        wr_rst_in_n = 0;
        #($urandom_range(1, 40) * wr_period_ps);
        wr_rst_in_n = 1;
      end else if (which == 1) begin
        @(posedge rd_clk);
        #($urandom_range(rd_period_ps - 1));
        check_rd_release = 1;
        check_wr_follow = 1;
        rd_rst_in_n = 0;
        #($urandom_range(1, 40) * rd_period_ps);
        rd_rst_in_n = 1;
      end else begin
        wr_rst_in_n = 0;
        #($urandom_range(1, 20) * rd_period_ps);
        rd_rst_in_n = 0;
        #($urandom_range(1, 20) * wr_period_ps);
        wr_rst_in_n = 1;
        #($urandom_range(0, 20) * rd_period_ps);
        rd_rst_in_n = 1;
      end
      run_traffic(400);
      drain_and_check();
    end

    $display("written %0d received %0d epochs %0d", written, received, wr_epoch);
    if (received < 2000) fail("too little traffic crossed");
    if (check_wr_release || check_rd_release || check_wr_follow || check_rd_follow)
      fail("a release was never seen");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
