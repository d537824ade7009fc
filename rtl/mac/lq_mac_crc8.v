// ============================================================================
// lq_mac_crc8.v : CRC-32 update over one byte
// ============================================================================

module lq_mac_crc8 (
    input  wire [31:0] crc_in,
    input  wire [ 7:0] data,
    output reg  [31:0] crc_out
);

  localparam [31:0] POLY_REFLECTED = 32'hEDB88320;

  integer bit_index;
  reg     feedback;

  // Reflected bitwise update, LSB first
  always @(*) begin
    crc_out = crc_in;
    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
      feedback = crc_out[0] ^ data[bit_index];
      crc_out  = {1'b0, crc_out[31:1]} ^ (feedback ? POLY_REFLECTED : 32'h0);
    end
  end

endmodule
