# ============================================================================
# lq_unit.sdc : clocks and port delays of one unit
# ============================================================================
# Times in picoseconds, the ASAP7 library unit. LQ_PHY_PERIOD gives the PHY
# clock of an lq_mac_port run (8000 for GMII, 6400 for XGMII).

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set core_period 3000.0
set phy_period  8000.0
if {[info exists ::env(LQ_PHY_PERIOD)] && $::env(LQ_PHY_PERIOD) ne ""} {
  set phy_period $::env(LQ_PHY_PERIOD)
}

create_clock -name clk -period $core_period [get_ports clk]

set phy_rx_inputs  {}
set phy_tx_outputs {}
if {[llength [get_ports -quiet phy_rx_clk]] > 0} {
  create_clock -name phy_rx_clk -period $phy_period [get_ports phy_rx_clk]
  create_clock -name phy_tx_clk -period $phy_period [get_ports phy_tx_clk]
  set phy_rx_inputs  [get_ports {phy_rxd[*] phy_rxc[*]}]
  set phy_tx_outputs [get_ports {phy_txd[*] phy_txc[*]}]

  # Every crossing is a gray-pointer FIFO or a toggle synchronizer
  set_clock_groups -asynchronous -group [get_clocks clk] \
    -group [get_clocks phy_rx_clk] -group [get_clocks phy_tx_clk]
}

# ----------------------------------------------------------------------------
# Untimed inputs
# ----------------------------------------------------------------------------
# PHY resets and event inputs enter through synchronizers in the unit. The
# core reset is timed, because it comes from the top's synchronizer.
set untimed_inputs [get_ports -quiet {phy_rx_rst_n phy_tx_rst_n evt_in[*]}]
if {[llength $untimed_inputs] > 0} {
  set_false_path -from $untimed_inputs
}

# ----------------------------------------------------------------------------
# Core ports
# ----------------------------------------------------------------------------
# A unit port faces another unit's logic and the wire between them, so 40 %
# of the cycle is left to the outside, as at the switch's own ports.
set core_in_max   1200.0
set core_in_min     60.0
set core_out_max  1200.0
set core_out_min    60.0

set_input_delay  -clock clk -max $core_in_max  [all_inputs -no_clocks]
set_input_delay  -clock clk -min $core_in_min  [all_inputs -no_clocks]
set_output_delay -clock clk -max $core_out_max [all_outputs]
set_output_delay -clock clk -min $core_out_min [all_outputs]

# ----------------------------------------------------------------------------
# PHY ports
# ----------------------------------------------------------------------------
# Half of a port cycle is left to the pads and the PHY. These delays replace
# the core delays set above on the same ports.
if {[llength $phy_rx_inputs] > 0} {
  set phy_max [expr {$phy_period / 2.0}]
  set phy_min 200.0
  set_input_delay  -clock phy_rx_clk -max $phy_max $phy_rx_inputs
  set_input_delay  -clock phy_rx_clk -min $phy_min $phy_rx_inputs
  set_output_delay -clock phy_tx_clk -max $phy_max $phy_tx_outputs
  set_output_delay -clock phy_tx_clk -min $phy_min $phy_tx_outputs
}

# ----------------------------------------------------------------------------
# Loads and drives
# ----------------------------------------------------------------------------
set_load 2.0 [all_outputs]
