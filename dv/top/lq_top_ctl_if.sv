// ============================================================================
// lq_top_ctl_if.sv : clocks and resets of the switch for the tests
// ============================================================================
`timescale 1ns / 1fs

interface lq_top_ctl_if (
    input logic       clk,
    input logic [7:0] gmii_rx_clk,
    input logic [7:0] gmii_tx_clk,
    input logic [1:0] xgmii_rx_clk,
    input logic [1:0] xgmii_tx_clk
);
  logic       rst_n;
  logic [7:0] gmii_rx_rst_n;
  logic [7:0] gmii_tx_rst_n;
  logic [1:0] xgmii_rx_rst_n;
  logic [1:0] xgmii_tx_rst_n;

  // time base pins, and the offset plan of the port clocks (-1 keeps the
  // generators' own drift)
  logic [3:0] evt_in;
  logic       pps_out;
  logic       irq;
  int         clock_plan;

  // Offsets that a test fixes on the core clock and on every transmit
  // clock, taken at each change of offsets_asked
  real        core_ppm;
  real        tx_ppm;
  int         offsets_asked;

  // Core edges since the core reset, and the schedule count the tests
  // expect. The environment changes both by nonblocking assignment, so a
  // process woken by a core edge reads the value from before that edge, as
  // the design does.
  longint     core_cycles;
  longint     schedule_ns;

  // High at time zero and low shortly after, so that the asynchronous
  // resets see a falling edge before the first clock edge, also when the
  // design starts from a random two-state value drawn at time zero.
  initial begin
    rst_n          = 1'b1;
    gmii_rx_rst_n  = '1;
    gmii_tx_rst_n  = '1;
    xgmii_rx_rst_n = '1;
    xgmii_tx_rst_n = '1;
    evt_in         = '0;
    clock_plan     = -1;
    offsets_asked  = 0;
    schedule_ns    = 0;
    #10ps;
    rst_n          = 1'b0;
    gmii_rx_rst_n  = '0;
    gmii_tx_rst_n  = '0;
    xgmii_rx_rst_n = '0;
    xgmii_tx_rst_n = '0;
  end
endinterface
