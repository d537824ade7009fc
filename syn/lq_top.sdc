# ============================================================================
# lq_top.sdc : clocks, port delays and crossings of the switch
# ============================================================================
# Times in picoseconds, the ASAP7 library unit.

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set core_period   3000.0
set gmii_period   8000.0
set xgmii_period  6400.0

create_clock -name clk -period $core_period [get_ports clk]

for {set port 0} {$port < 8} {incr port} {
  create_clock -name gmii_rx_clk_$port -period $gmii_period [get_ports "gmii_rx_clk\[$port\]"]
  create_clock -name gmii_tx_clk_$port -period $gmii_period [get_ports "gmii_tx_clk\[$port\]"]
}
for {set port 0} {$port < 2} {incr port} {
  create_clock -name xgmii_rx_clk_$port -period $xgmii_period [get_ports "xgmii_rx_clk\[$port\]"]
  create_clock -name xgmii_tx_clk_$port -period $xgmii_period [get_ports "xgmii_tx_clk\[$port\]"]
}

# ----------------------------------------------------------------------------
# Crossings
# ----------------------------------------------------------------------------
# Every crossing between these clocks is an asynchronous FIFO with gray
# pointers or a toggle synchronizer, each behind its guard, so no path
# between two clocks is timed.
set port_groups {}
for {set port 0} {$port < 8} {incr port} {
  lappend port_groups -group [get_clocks gmii_rx_clk_$port]
  lappend port_groups -group [get_clocks gmii_tx_clk_$port]
}
for {set port 0} {$port < 2} {incr port} {
  lappend port_groups -group [get_clocks xgmii_rx_clk_$port]
  lappend port_groups -group [get_clocks xgmii_tx_clk_$port]
}
set_clock_groups -asynchronous -group [get_clocks clk] {*}$port_groups

# ----------------------------------------------------------------------------
# Resets and event inputs
# ----------------------------------------------------------------------------
# Resets assert asynchronously and are released through a reset
# synchronizer. Event inputs pass a two-flop synchronizer.
set_false_path -from [get_ports {rst_n gmii_rx_rst_n[*] gmii_tx_rst_n[*] xgmii_rx_rst_n[*] xgmii_tx_rst_n[*]}]
set_false_path -from [get_ports {evt_in[*]}]

# ----------------------------------------------------------------------------
# Core ports
# ----------------------------------------------------------------------------
# Bus and stream ports meet flops at the block edge on both sides, so 40 %
# of the cycle is left to the outside.
set core_in_max   1200.0
set core_in_min     60.0
set core_out_max  1200.0
set core_out_min    60.0

set core_inputs [get_ports {s_axis_tdata[*] s_axis_tkeep[*] s_axis_tvalid s_axis_tlast s_axis_tuser[*] m_axis_tready s_axil_awaddr[*] s_axil_awprot[*] s_axil_awvalid s_axil_wdata[*] s_axil_wstrb[*] s_axil_wvalid s_axil_bready s_axil_araddr[*] s_axil_arprot[*] s_axil_arvalid s_axil_rready}]
set core_outputs [get_ports {s_axis_tready m_axis_tdata[*] m_axis_tkeep[*] m_axis_tvalid m_axis_tlast m_axis_tuser[*] s_axil_awready s_axil_wready s_axil_bresp[*] s_axil_bvalid s_axil_arready s_axil_rdata[*] s_axil_rresp[*] s_axil_rvalid pps_out irq}]

set_input_delay  -clock clk -max $core_in_max  $core_inputs
set_input_delay  -clock clk -min $core_in_min  $core_inputs
set_output_delay -clock clk -max $core_out_max $core_outputs
set_output_delay -clock clk -min $core_out_min $core_outputs

# ----------------------------------------------------------------------------
# PHY ports
# ----------------------------------------------------------------------------
# Half of a port cycle is left to the pads and the PHY.
set gmii_max   [expr {$gmii_period / 2.0}]
set gmii_min   200.0
set xgmii_max  [expr {$xgmii_period / 2.0}]
set xgmii_min  200.0

for {set port 0} {$port < 8} {incr port} {
  set low  [expr {$port * 8}]
  set rx_ports {}
  set tx_ports {}
  for {set bit 0} {$bit < 8} {incr bit} {
    lappend rx_ports "gmii_rxd\[[expr {$low + $bit}]\]"
    lappend tx_ports "gmii_txd\[[expr {$low + $bit}]\]"
  }
  lappend rx_ports "gmii_rx_dv\[$port\]" "gmii_rx_er\[$port\]"
  lappend tx_ports "gmii_tx_en\[$port\]" "gmii_tx_er\[$port\]"
  set_input_delay  -clock gmii_rx_clk_$port -max $gmii_max [get_ports $rx_ports]
  set_input_delay  -clock gmii_rx_clk_$port -min $gmii_min [get_ports $rx_ports]
  set_output_delay -clock gmii_tx_clk_$port -max $gmii_max [get_ports $tx_ports]
  set_output_delay -clock gmii_tx_clk_$port -min $gmii_min [get_ports $tx_ports]
}

for {set port 0} {$port < 2} {incr port} {
  set rx_ports {}
  set tx_ports {}
  for {set bit 0} {$bit < 64} {incr bit} {
    lappend rx_ports "xgmii_rxd\[[expr {$port * 64 + $bit}]\]"
    lappend tx_ports "xgmii_txd\[[expr {$port * 64 + $bit}]\]"
  }
  for {set bit 0} {$bit < 8} {incr bit} {
    lappend rx_ports "xgmii_rxc\[[expr {$port * 8 + $bit}]\]"
    lappend tx_ports "xgmii_txc\[[expr {$port * 8 + $bit}]\]"
  }
  set_input_delay  -clock xgmii_rx_clk_$port -max $xgmii_max [get_ports $rx_ports]
  set_input_delay  -clock xgmii_rx_clk_$port -min $xgmii_min [get_ports $rx_ports]
  set_output_delay -clock xgmii_tx_clk_$port -max $xgmii_max [get_ports $tx_ports]
  set_output_delay -clock xgmii_tx_clk_$port -min $xgmii_min [get_ports $tx_ports]
}

# ----------------------------------------------------------------------------
# Loads and drives
# ----------------------------------------------------------------------------
set_load 2.0 [all_outputs]
