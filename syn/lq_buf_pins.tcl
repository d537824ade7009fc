# ============================================================================
# lq_buf_pins.tcl : read return and clock pins of the lq_buf layout
# ============================================================================
# The read return bus leaves at the middle of the bottom edge, below the
# spine between the halves of the packet RAM (lq_buf_macros.tcl), and the
# clock enters there too, so the packet macros get the shortest tree.

set block  [ord::get_db_block]
set dbu    [$block getDbUnitsPerMicron]
set center [expr {[[$block getDieArea] xMax] / 2.0 / $dbu}]

set read_pins {}
foreach pattern {rd_valid rd_port[*] rd_data[*] rd_last} {
  foreach port [get_ports $pattern] {
    lappend read_pins [get_full_name $port]
  }
}
set_io_pin_constraint -pin_names $read_pins \
  -region [format "bottom:%.3f-%.3f" [expr {$center - 60.0}] [expr {$center + 60.0}]]

place_pin -pin_name clk -layer M5 -location [list $center 0.0] -force_to_die_boundary
