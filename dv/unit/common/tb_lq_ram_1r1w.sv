// ============================================================================
// tb_lq_ram_1r1w.sv : random reads and writes against a model, several shapes
// ============================================================================

module tb_lq_ram_1r1w;

  localparam int CYCLES   = 20000;
  localparam int WATCHDOG = CYCLES + 1000;

  bit clk;
  bit rst_n;
  initial forever #1500 clk = ~clk;
  initial #10000 rst_n = 1'b1;

  int errors;
  int checked;
  int collisions;

  // Shapes: flops at a partial depth, one macro of each kind, depth tiling,
  // width tiling and the flow meter state
  tb_lq_ram_1r1w_port #(.DEPTH(40),  .WIDTH(16))  u_small (.clk(clk), .rst_n(rst_n));
  tb_lq_ram_1r1w_port #(.DEPTH(128), .WIDTH(64))  u_tile  (.clk(clk), .rst_n(rst_n));
  tb_lq_ram_1r1w_port #(.DEPTH(40),  .WIDTH(120)) u_mid   (.clk(clk), .rst_n(rst_n));
  tb_lq_ram_1r1w_port #(.DEPTH(32),  .WIDTH(140)) u_thin  (.clk(clk), .rst_n(rst_n));
  tb_lq_ram_1r1w_port #(.DEPTH(300), .WIDTH(40))  u_deep  (.clk(clk), .rst_n(rst_n));
  tb_lq_ram_1r1w_port #(.DEPTH(256), .WIDTH(192)) u_meter (.clk(clk), .rst_n(rst_n));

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
    errors = u_small.errors + u_tile.errors + u_mid.errors + u_thin.errors + u_deep.errors +
        u_meter.errors;
    checked = u_small.checked + u_tile.checked + u_mid.checked + u_thin.checked +
        u_deep.checked + u_meter.checked;
    collisions = u_small.collisions + u_tile.collisions + u_mid.collisions + u_thin.collisions +
        u_deep.collisions + u_meter.collisions;
    $display("checked %0d reads, %0d reads of a word written in the same cycle", checked,
             collisions);
    if (checked < CYCLES) begin
      errors++;
      $display("ERROR: only %0d reads checked", checked);
    end
    if (collisions < 100) begin
      errors++;
      $display("ERROR: only %0d same-cycle reads of a written word", collisions);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

module tb_lq_ram_1r1w_port #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 16,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n
);

  int errors;
  int checked;
  int collisions;

  logic              ren;
  logic [ADDR_W-1:0] raddr;
  wire  [ WIDTH-1:0] rdata;
  logic              wen;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  lq_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata)
  );

  // Report the tiling, which fails to build if the macro branch is missing
`ifdef LQ_ASAP7_MACROS
  if (DEPTH * WIDTH > 4096) begin : g_tiling
    initial
      $display("%0dx%0d: %0d x %0d register files of kind %0d", DEPTH, WIDTH,
               u_dut.g_macros.ROWS, u_dut.g_macros.COLUMNS, u_dut.g_macros.KIND);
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

  // Favour a small address window so reads often meet written words
  function automatic logic [ADDR_W-1:0] random_address();
    if ($urandom_range(3) == 0) return ADDR_W'($urandom_range(DEPTH - 1));
    return ADDR_W'($urandom_range(DEPTH - 1) % 8);
  endfunction

  // Drive on the falling edge, check on the rising edge
  always @(negedge clk) begin
    ren   <= ($urandom_range(9) < 8);
    wen   <= ($urandom_range(2) != 0);
    raddr <= random_address();
    waddr <= random_address();
    wdata <= random_word();
  end

  initial begin
    ren   = 0;
    wen   = 0;
    raddr = '0;
    waddr = '0;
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
    // A read shows the word as written before this cycle. The word written
    // in the same cycle is undefined and not checked.
    expect_valid = 0;
    if (ren && wen && raddr == waddr) begin
      collisions++;
    end else if (ren && model.exists(int'(raddr))) begin
      expect_valid = 1;
      expect_data  = model[int'(raddr)];
    end
    if (wen) model[int'(waddr)] = wdata;
  end

endmodule
