// ============================================================================
// lq_common_sync_toggle_chk.sv : assertions on the pulse crossing
// ============================================================================

// The source spacing is checked against +lq_toggle_min_gap=N source cycles
// (2 if not given), because it depends on the two clock periods.

module lq_common_sync_toggle_chk (
    input logic src_clk,
    input logic src_rst_n,
    input logic src_pulse,
    input logic src_ready,
    input logic src_toggle_q,

    input logic dst_clk,
    input logic dst_rst_n,
    input logic dst_pulse,
    input logic dst_clear,
    input logic src_clear
);

  localparam int AGE_LIMIT = 5;

  int min_gap;
  int gap_count;

  initial begin
    if (!$value$plusargs("lq_toggle_min_gap=%d", min_gap)) min_gap = 2;
  end

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) gap_count <= 1 << 20;
    else if (src_pulse && src_ready) gap_count <= 1;
    else if (gap_count < (1 << 20)) gap_count <= gap_count + 1;
  end

  // Source spacing
  a_pulse_spacing :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
      src_pulse && src_ready |-> gap_count >= min_gap)
  else $error("sync toggle: pulses %0d source cycles apart, minimum %0d", gap_count, min_gap);

  // Every toggle level is seen by the destination. A source reset may clear
  // a toggle that has just flipped, which the destination then never sees.
  a_toggle_seen :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || dst_clear || !src_rst_n)
      $changed(src_toggle_q) |=> $stable(src_toggle_q))
  else $error("sync toggle: toggle changed twice within one destination cycle");

  // Pulse credits
  // A pulse sent before a reset or a clear may still arrive until the
  // destination has been cleared, and is lost after that.
  int pending;
  int maybe;
  int age;

  initial begin
    pending = 0;
    maybe   = 0;
    age     = 0;
  end

  always @(posedge src_clk) begin
    if (src_rst_n && src_pulse && src_ready) pending++;
  end

  always @(negedge src_rst_n or negedge dst_rst_n or posedge src_clear) begin
    maybe += pending;
    pending = 0;
  end

  always @(posedge dst_clk) begin
    if (dst_pulse) begin
      if (maybe > 0) maybe--;
      else if (pending > 0) pending--;
    end
    if (dst_clear || !dst_rst_n) maybe = 0;
    if (!src_rst_n || !dst_rst_n || src_clear || dst_clear || dst_pulse || pending == 0) age = 0;
    else age++;
  end

  a_pulse_has_credit :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_pulse |-> pending + maybe > 0)
  else $error("sync toggle: destination pulse with no source pulse behind it");

  a_pulse_delivered :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) age <= AGE_LIMIT)
  else $error("sync toggle: pulse not delivered within %0d destination cycles", AGE_LIMIT);

  a_single_cycle_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_pulse |=> !dst_pulse)
  else $error("sync toggle: destination pulse longer than one cycle");

endmodule

bind lq_sync_toggle lq_common_sync_toggle_chk u_lq_common_sync_toggle_chk (.*);
