// ============================================================================
// tb_lq_ram_1p.sv : random accesses against a model, several shapes
// ============================================================================

module tb_lq_ram_1p;

  localparam int CYCLES   = 20000;
  localparam int WATCHDOG = CYCLES + 1000;

  bit clk;
  bit rst_n;
  initial forever #1500 clk = ~clk;
  initial #10000 rst_n = 1'b1;

  int errors;
  int checked;

  // Shapes: flops, one macro row, depth tiling, width tiling and both
  tb_lq_ram_1p_port #(.DEPTH(64),   .WIDTH(16))  u_small  (.clk(clk), .rst_n(rst_n));
  tb_lq_ram_1p_port #(.DEPTH(256),  .WIDTH(32))  u_tile   (.clk(clk), .rst_n(rst_n));
  tb_lq_ram_1p_port #(.DEPTH(600),  .WIDTH(30))  u_deep   (.clk(clk), .rst_n(rst_n));
  tb_lq_ram_1p_port #(.DEPTH(256),  .WIDTH(300)) u_wide   (.clk(clk), .rst_n(rst_n));
  tb_lq_ram_1p_port #(.DEPTH(4096), .WIDTH(14))  u_link   (.clk(clk), .rst_n(rst_n));

  int watchdog_cycles;
  always @(posedge clk) begin
    watchdog_cycles++;
    if (watchdog_cycles > WATCHDOG) begin
      $display("ERROR: watchdog expired after %0d cycles", WATCHDOG);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (CYCLES) @(posedge clk);
    errors = u_small.errors + u_tile.errors + u_deep.errors + u_wide.errors + u_link.errors;
    checked = u_small.checked + u_tile.checked + u_deep.checked + u_wide.checked + u_link.checked;
    $display("checked %0d reads", checked);
    if (checked < CYCLES) begin
      errors++;
      $display("ERROR: only %0d reads checked", checked);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

module tb_lq_ram_1p_port #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 16,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n
);

  int errors;
  int checked;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  wire  [ WIDTH-1:0] rdata;

  lq_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Report the tiling, which fails to build if the macro branch is missing
`ifdef LQ_ASAP7_MACROS
  if (DEPTH * WIDTH > 4096) begin : g_tiling
    initial
      $display("%0dx%0d: %0d x %0d macros of kind %0d", DEPTH, WIDTH, u_dut.g_macros.ROWS,
               u_dut.g_macros.COLUMNS, u_dut.g_macros.KIND);
  end
`endif

  // Model: written words and which addresses hold one
  logic [WIDTH-1:0] model[int];
  bit               expect_valid;
  logic [WIDTH-1:0] expect_data;

  localparam int CHUNKS = (WIDTH + 31) / 32;

  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] word;
    for (int i = 0; i < CHUNKS; i++) word[i*32+:32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  // Drive on the falling edge, check on the rising edge
  always @(negedge clk) begin
    en    <= ($urandom_range(9) < 8);
    we    <= ($urandom_range(2) == 0);
    // Favour a small address window so reads often hit written words
    addr  <= ($urandom_range(3) == 0) ? ADDR_W'($urandom_range(DEPTH - 1))
                                      : ADDR_W'($urandom_range(DEPTH - 1) % 16);
    wdata <= random_word();
  end

  initial begin
    en = 0;
    we = 0;
    addr = '0;
    wdata = '0;
  end

  always @(posedge clk) begin
    if (expect_valid) begin
      checked++;
      if (rdata !== expect_data) begin
        errors++;
        $display("ERROR %0t: %0dx%0d read %h, expected %h", $time, DEPTH, WIDTH, rdata,
                 expect_data);
      end
    end
    // Read-first: an access shows the old word in the next cycle
    expect_valid = 0;
    if (en && model.exists(int'(addr))) begin
      expect_valid = 1;
      expect_data  = model[int'(addr)];
    end
    if (en && we) model[int'(addr)] = wdata;
  end

endmodule
