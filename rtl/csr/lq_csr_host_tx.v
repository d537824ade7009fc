// ============================================================================
// lq_csr_host_tx.v : transmit stream of port 10 to host AXI4-Stream
// ============================================================================

module lq_csr_host_tx (
    input wire clk,
    input wire rst_n,

    input wire tx_enable,

    // transmit stream from egress
    input  wire        tx_valid,
    output wire        tx_ready,
    input  wire [63:0] tx_data,
    input  wire        tx_sof,
    input  wire        tx_eof,
    input  wire [ 3:0] tx_nbytes,
    input  wire [63:0] tx_tuser,

    // host stream
    output wire [63:0] m_axis_tdata,
    output wire [ 7:0] m_axis_tkeep,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire        m_axis_tlast,
    output wire [63:0] m_axis_tuser
);

  localparam integer BEAT_W = 64 + 8 + 1 + 64;

  // ==========================================================================
  // Frame state
  // ==========================================================================
  // The enable is sampled at the first word. A frame that starts while the
  // port is disabled is taken from egress and dropped, so egress never stalls.
  reg         drop_q;
  reg  [63:0] tuser_q;
  wire        slice_ready;
  wire        drop_now = tx_sof ? ~tx_enable : drop_q;
  wire        accept = tx_valid & tx_ready;

  assign tx_ready = slice_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q  <= 1'b0;
      tuser_q <= 64'd0;
    end else if (accept) begin
      if (tx_sof) begin
        tuser_q <= tx_tuser;
      end
      drop_q <= drop_now & ~tx_eof;
    end
  end

  wire [7:0] beat_keep = 8'hFF >> (4'd8 - tx_nbytes);
  wire [63:0] beat_tuser = tx_sof ? tx_tuser : tuser_q;

  // ==========================================================================
  // Register slice
  // ==========================================================================
  wire [BEAT_W-1:0] slice_out;

  lq_csr_skid #(
      .WIDTH(BEAT_W)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tx_valid & ~drop_now),
      .in_ready (slice_ready),
      .in_data  ({beat_tuser, tx_eof, beat_keep, tx_data}),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data (slice_out)
  );

  assign m_axis_tdata = slice_out[63:0];
  assign m_axis_tkeep = slice_out[71:64];
  assign m_axis_tlast = slice_out[72];
  assign m_axis_tuser = slice_out[136:73];

endmodule
