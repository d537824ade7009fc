// ============================================================================
// lq_cdc_guard.v : one side of a crossing's reset handshake
// ============================================================================

// Each crossing has one guard per clock domain, cross-coupled through
// hold_out/ack_out. A guard is reset only by its own domain's reset, so the
// other domain's reset reaches this side as the synchronous clear
// crossing_clear, never as an asynchronous one.
//
// Release timing, with R the edge on which rst_n is first seen high:
// hold_out falls on edge R + HOLD_CYCLES + 1 once the peer has answered, and
// crossing_clear falls then if the peer's hold has already been seen low.
// The peer's hold is seen low 2 or 3 edges after it falls. HOLD_CYCLES must
// cover four peer cycles plus three own cycles, so 16 holds for clocks up to
// three times apart in frequency.
//
// While ack_block is high the answer to a peer's hold is withheld, which
// keeps the peer in its hold. A side uses it to finish with the words it
// still holds before the peer may send again.

module lq_cdc_guard #(
    parameter integer HOLD_CYCLES = 16,
    parameter integer FLAG_STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    input  wire peer_hold_in,
    input  wire peer_ack_in,
    input  wire ack_block,
    output wire hold_out,
    output wire ack_out,
    output wire crossing_clear
);

  localparam integer COUNT_W = $clog2(HOLD_CYCLES + 1);
  localparam [COUNT_W-1:0] COUNT_END = HOLD_CYCLES[COUNT_W-1:0];

  wire               peer_hold_sync;
  wire               echo_sync;
  reg                hold_q;
  reg                ack_q;
  reg                echo_q;
  reg  [COUNT_W-1:0] count_q;

  // Peer hold and answer
  // The peer is taken to be in reset until shown otherwise, and its answer
  // to be absent.
  lq_sync_bit #(
      .STAGES     (FLAG_STAGES),
      .RESET_VALUE(1'b1)
  ) u_peer_hold_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (peer_hold_in),
      .q    (peer_hold_sync)
  );

  lq_sync_bit #(
      .STAGES     (FLAG_STAGES),
      .RESET_VALUE(1'b0)
  ) u_echo_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (peer_ack_in),
      .q    (echo_sync)
  );

  // Minimum hold
  // The count rejects an answer left over from an earlier reset of this side.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
    end else if (count_q != COUNT_END) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Own hold and answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b1;
      ack_q  <= 1'b0;
      echo_q <= 1'b0;
    end else begin
      echo_q <= echo_sync;
      ack_q  <= peer_hold_sync & ~ack_block;
      if (count_q == COUNT_END && echo_q) begin
        hold_q <= 1'b0;
      end
    end
  end

  assign hold_out       = hold_q;
  assign ack_out        = ack_q;
  assign crossing_clear = hold_q | peer_hold_sync;

endmodule
