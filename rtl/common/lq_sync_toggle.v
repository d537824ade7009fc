// ============================================================================
// lq_sync_toggle.v : pulse crossing through a synchronized toggle
// ============================================================================

// Each accepted src_pulse flips a toggle that the destination turns back
// into one dst_pulse. Two accepted pulses must be at least two destination
// cycles plus one source cycle apart, or the second may be lost.
//
// Pulses are dropped while src_ready is low, and dst_pulse stays low while
// either side is held (see lq_cdc_guard for the release timing). The toggle
// crosses through one flop more than the hold flags, so the destination
// sees a source reset before the toggle that the reset clears.

module lq_sync_toggle #(
    parameter integer HOLD_CYCLES = 16
) (
    input  wire src_clk,
    input  wire src_rst_n,
    input  wire src_pulse,
    output wire src_ready,

    input  wire dst_clk,
    input  wire dst_rst_n,
    output wire dst_pulse
);

  localparam integer FLAG_STAGES = 2;
  localparam integer TOGGLE_STAGES = FLAG_STAGES + 1;

  // Reset handshake
  wire src_hold;
  wire src_ack;
  wire src_clear;
  wire dst_hold;
  wire dst_ack;
  wire dst_clear;

  lq_cdc_guard #(
      .HOLD_CYCLES(HOLD_CYCLES),
      .FLAG_STAGES(FLAG_STAGES)
  ) u_src_guard (
      .clk           (src_clk),
      .rst_n         (src_rst_n),
      .peer_hold_in  (dst_hold),
      .peer_ack_in   (dst_ack),
      .ack_block     (1'b0),
      .hold_out      (src_hold),
      .ack_out       (src_ack),
      .crossing_clear(src_clear)
  );

  lq_cdc_guard #(
      .HOLD_CYCLES(HOLD_CYCLES),
      .FLAG_STAGES(FLAG_STAGES)
  ) u_dst_guard (
      .clk           (dst_clk),
      .rst_n         (dst_rst_n),
      .peer_hold_in  (src_hold),
      .peer_ack_in   (src_ack),
      .ack_block     (1'b0),
      .hold_out      (dst_hold),
      .ack_out       (dst_ack),
      .crossing_clear(dst_clear)
  );

  // Source toggle
  reg src_toggle_q;

  assign src_ready = ~src_clear;

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_toggle_q <= 1'b0;
    end else if (src_clear) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse) begin
      src_toggle_q <= ~src_toggle_q;
    end
  end

  // Destination edge detect
  // The last level is held at the toggle's reset value during a hold. The
  // source's own clear has reached the synchronizer by release, so only a
  // toggle sent after the source's release can differ from it.
  wire dst_toggle_sync;
  reg  dst_toggle_last_q;

  lq_sync_bit #(
      .STAGES     (TOGGLE_STAGES),
      .RESET_VALUE(1'b0)
  ) u_toggle_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_toggle_q),
      .q    (dst_toggle_sync)
  );

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_toggle_last_q <= 1'b0;
    end else if (dst_clear) begin
      dst_toggle_last_q <= 1'b0;
    end else begin
      dst_toggle_last_q <= dst_toggle_sync;
    end
  end

  assign dst_pulse = ~dst_clear & (dst_toggle_sync ^ dst_toggle_last_q);

endmodule
