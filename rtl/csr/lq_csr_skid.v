// ============================================================================
// lq_csr_skid.v : two-entry register slice with registered ready
// ============================================================================

module lq_csr_skid #(
    parameter integer WIDTH = 64
) (
    input wire clk,
    input wire rst_n,

    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,

    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg              out_valid_q;
  reg  [WIDTH-1:0] out_data_q;
  reg              skid_valid_q;
  reg  [WIDTH-1:0] skid_data_q;
  reg              in_ready_q;

  wire             in_fire = in_valid & in_ready_q;
  wire             out_free = ~out_valid_q | out_ready;
  reg              skid_valid_next;

  always @(*) begin
    if (out_free) begin
      skid_valid_next = skid_valid_q & in_fire;
    end else begin
      skid_valid_next = skid_valid_q | in_fire;
    end
  end

  // The ready flop is low in reset and in the first cycle after it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q <= skid_valid_q | in_fire;
      end
      skid_valid_q <= skid_valid_next;
      in_ready_q   <= ~skid_valid_next;
    end
  end

  // Data paths carry no reset
  always @(posedge clk) begin
    if (out_free) begin
      if (skid_valid_q) begin
        out_data_q <= skid_data_q;
      end else if (in_fire) begin
        out_data_q <= in_data;
      end
    end
    if (in_fire & (skid_valid_q | ~out_free)) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
