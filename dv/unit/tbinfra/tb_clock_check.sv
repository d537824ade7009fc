// ============================================================================
// tb_clock_check.sv : measures a clock against its tolerance
// ============================================================================
`timescale 1ns / 1fs

module tb_clock_check #(
    parameter real PERIOD_NS = 8.0,
    parameter real LIMIT_PPM = 100.0
) (
    input logic clk
);
  realtime last_edge = -1;
  realtime shortest = 1.0e9;
  realtime longest = 0.0;
  realtime first_edge = -1;
  longint  edges;

  always @(posedge clk) begin
    if (last_edge >= 0) begin
      if ($realtime - last_edge < shortest) shortest = $realtime - last_edge;
      if ($realtime - last_edge > longest) longest = $realtime - last_edge;
    end else begin
      first_edge = $realtime;
    end
    last_edge = $realtime;
    edges++;
  end

  // Rounding each edge to 1 fs adds at most 2 fs to a period.
  function automatic void report(string name);
    real slack = 2.0e-6;
    void'(lq_tb_pkg::lq_tb_log::check(edges > 1000, name, $sformatf("only %0d edges", edges)));
    void'(lq_tb_pkg::lq_tb_log::check(
        shortest >= PERIOD_NS * (1.0 - LIMIT_PPM * 1.0e-6) - slack,
        name,
        $sformatf(
            "period %0.7f ns below the limit", shortest)
    ));
    void'(lq_tb_pkg::lq_tb_log::check(
        longest <= PERIOD_NS * (1.0 + LIMIT_PPM * 1.0e-6) + slack,
        name,
        $sformatf(
            "period %0.7f ns above the limit", longest)
    ));
    void'(lq_tb_pkg::lq_tb_log::check(
        longest - shortest > slack, name, $sformatf("period stayed at %0.7f ns, no drift", longest)
    ));
    lq_tb_pkg::lq_tb_log::note(
        name, $sformatf(
        "first edge %0.6f ns, period %0.7f to %0.7f ns", first_edge, shortest, longest));
  endfunction
endmodule
