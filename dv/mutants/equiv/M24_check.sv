// ============================================================================
// M24_check.sv : packet RAM writes take port data only
// ============================================================================

// The mutant is checked alone, because it differs from the design only in
// the write data register. Every RAM of the buffer is replaced by a model
// whose read data is free in every cycle, so the check holds for any RAM
// contents. Only clk and rst_n are connected, and every other input of the
// buffer is free.

module lq_ram_1p #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer MUX_GROUP = 0
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);
endmodule

module lq_m24_check (
    input wire clk,
    input wire rst_n
);

  lq_buf_mutant mutant (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Write data register loaded from the default branch
  reg default_q;

  always @(posedge clk) begin
    default_q <= (mutant.u_slot.b_port_hot == 0);
  end

  // Start in reset
  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // No packet RAM write takes the default
  always @(*) begin
    if (started_q) begin
      assert (!(mutant.u_slot.u_packet_ram.en && mutant.u_slot.u_packet_ram.we && default_q));
    end
  end

endmodule
