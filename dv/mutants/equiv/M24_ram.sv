// ============================================================================
// M24_ram.sv : packet RAM write data unused without a write
// ============================================================================

// Two packet RAMs see the same enables and addresses. Their write data are
// free and agree only in write cycles. watch is an address chosen once, so
// checking its word and every read of it covers the whole array. Read data
// is compared only for reads outside reset, because the macro tiling's row
// select is reset and its read data is then undefined.

module lq_m24_ram_pair #(
    parameter integer DEPTH  = 16384,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input wire              clk,
    input wire              rst_n,
    input wire              en,
    input wire              we,
    input wire [ADDR_W-1:0] addr,
    input wire [     255:0] first_wdata,
    input wire [     255:0] second_wdata,
    input wire [ADDR_W-1:0] watch
);

  wire [255:0] first_rdata;
  wire [255:0] second_rdata;

  lq_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(256)
  ) first (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(first_wdata),
      .rdata(first_rdata)
  );

  lq_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(256)
  ) second (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(second_wdata),
      .rdata(second_rdata)
  );

  // Watched word, as each model stores it
`ifdef LQ_ASAP7_MACROS
  localparam integer ROWS = DEPTH / 256;

  wire [255:0] first_word;
  wire [255:0] second_word;
  wire [255:0] first_rows  [0:ROWS-1];
  wire [255:0] second_rows [0:ROWS-1];

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      assign first_rows[row]  = first.g_macros.g_row[row].g_column[0].u_tile.g_256x256.u_macro.storage[watch[7:0]];
      assign second_rows[row] = second.g_macros.g_row[row].g_column[0].u_tile.g_256x256.u_macro.storage[watch[7:0]];
    end
  endgenerate

  assign first_word  = first_rows[watch[ADDR_W-1:8]];
  assign second_word = second_rows[watch[ADDR_W-1:8]];
`else
  wire [255:0] first_word = first.g_flops.storage_q[watch];
  wire [255:0] second_word = second.g_flops.storage_q[watch];
`endif

  // Start in reset with equal contents
  reg started_q = 1'b0;
  reg [ADDR_W-1:0] watch_q;
  reg watched_read_q;

  always @(posedge clk) begin
    started_q <= 1'b1;
    watch_q <= watch;
    watched_read_q <= en && rst_n && (addr == watch);
  end

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
      assume (!watched_read_q);
      assume (first_word == second_word);
    end else begin
      assume (watch == watch_q);
    end
    if (en && we) begin
      assume (first_wdata == second_wdata);
    end
  end

  // Same word and same read data
  always @(*) begin
    if (started_q) begin
      assert (first_word == second_word);
      if (watched_read_q && rst_n) begin
        assert (first_rdata == second_rdata);
      end
    end
  end

endmodule
