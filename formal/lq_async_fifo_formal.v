// ============================================================================
// lq_async_fifo_formal.v : proof harness of the dual-clock FIFO
// ============================================================================

module lq_async_fifo_formal #(
    parameter integer HOLD_CYCLES = 16,
    parameter integer RATIO       = 3
) (
    input wire wr_clk,
    input wire wr_rst_n,
    input wire wr_en,
    input wire rd_clk,
    input wire rd_rst_n,
    input wire rd_ready
);

  localparam integer DEPTH = 4;
  localparam integer WIDTH = 4;
  localparam integer WAIT_LIMIT = 4;

  // Every word carries its own sequence number
  reg  [WIDTH-1:0] sent_q;
  wire             wr_full;
  wire             rd_valid;
  wire [WIDTH-1:0] rd_data;

  lq_async_fifo #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .HOLD_CYCLES(HOLD_CYCLES)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_en   (wr_en),
      .wr_data (sent_q),
      .wr_full (wr_full),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_keep (1'b0),
      .rd_data (rd_data)
  );

  wire wr_rise;
  wire rd_rise;

  lq_formal_clocks #(
      .RATIO(RATIO)
  ) clocks (
      .a_clk (wr_clk),
      .b_clk (rd_clk),
      .a_rise(wr_rise),
      .b_rise(rd_rise)
  );

  // Driven by the proof script from the flattened guards
  wire wr_clear;
  wire rd_clear;

  // Both sides start in reset
  reg  started_q;
  initial started_q = 1'b0;
  always @($global_clock) started_q <= 1'b1;
  always @(*) begin
    if (!started_q) begin
      assume (!wr_rst_n);
      assume (!rd_rst_n);
    end
  end

  // Edge events
  // A flop that sees a rising edge in this step takes the value its input
  // had in the step before, so the events use the previous step's inputs.
  reg             push_prev_q;
  reg             pop_prev_q;
  reg [WIDTH-1:0] data_prev_q;
  initial begin
    push_prev_q = 1'b0;
    pop_prev_q  = 1'b0;
  end
  always @($global_clock) begin
    push_prev_q <= wr_en && !wr_full;
    pop_prev_q  <= rd_valid && rd_ready;
    data_prev_q <= rd_data;
  end

  wire             push = wr_rise && push_prev_q;
  wire             pop = rd_rise && pop_prev_q && rd_rst_n;
  wire             quiet = wr_rst_n && rd_rst_n && !wr_clear && !rd_clear;

  // Expected order
  // A write-side clear starts a new stream at base_next. Words written
  // before it may still be read in order until the read side is cleared,
  // and the first word read after that must be the first of the new stream.
  reg  [WIDTH-1:0] base_q;
  reg  [WIDTH-1:0] expect_q;
  reg  [      2:0] read_wait_q;
  reg  [      2:0] write_wait_q;
  initial begin
    sent_q       = {WIDTH{1'b0}};
    base_q       = {WIDTH{1'b0}};
    expect_q     = {WIDTH{1'b0}};
    read_wait_q  = 3'd0;
    write_wait_q = 3'd0;
  end

  wire [WIDTH-1:0] sent_next = sent_q + push;
  wire [WIDTH-1:0] base_next = (!wr_rst_n || wr_clear) ? sent_next : base_q;
  wire [WIDTH-1:0] level = sent_q - expect_q;

  always @($global_clock) begin
    sent_q <= sent_next;
    base_q <= base_next;
    if (!rd_rst_n || rd_clear) begin
      expect_q <= base_next;
    end else if (pop) begin
      expect_q <= expect_q + 1'b1;
    end
    if (!quiet || level == 0 || rd_valid) begin
      read_wait_q <= 3'd0;
    end else if (rd_rise) begin
      read_wait_q <= read_wait_q + 3'd1;
    end
    if (!quiet || level >= DEPTH || !wr_full) begin
      write_wait_q <= 3'd0;
    end else if (wr_rise) begin
      write_wait_q <= write_wait_q + 3'd1;
    end
  end

  // Properties
  always @(*) begin
    if (pop) begin
      assert (data_prev_q == expect_q);
      assert (level != 0);
    end
    if (quiet) begin
      assert (level <= DEPTH);
    end
    assert (read_wait_q <= WAIT_LIMIT);
    assert (write_wait_q <= WAIT_LIMIT);
  end

  // Reachability
  always @(*) begin
    cover (pop && quiet && level == DEPTH);
    cover (pop && expect_q == 4'd9);
    cover (read_wait_q == WAIT_LIMIT);
    cover (write_wait_q == WAIT_LIMIT);
  end

endmodule
