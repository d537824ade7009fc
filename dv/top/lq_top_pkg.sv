// ============================================================================
// lq_top_pkg.sv : scoreboard, environment and tests of the top-level bench
// ============================================================================
`timescale 1ns / 1fs

package lq_top_pkg;
  import lq_tb_pkg::*;

  `include "lq_scoreboard.svh"
  `include "lq_top_env.svh"
  `include "lq_top_tests.svh"
  `include "lq_top_latency.svh"
endpackage
