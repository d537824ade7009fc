# ============================================================================
# lq_buf_pins.tcl : clock pin of the lq_buf layout
# ============================================================================
# The clock enters at the middle of the bottom edge, below the band of
# standard cells between the halves of the packet RAM (lq_buf_macros.tcl),
# so the tree to the registers and to both halves of the macros is short.

set block  [ord::get_db_block]
set dbu    [$block getDbUnitsPerMicron]
set center [expr {[[$block getDieArea] xMax] / 2.0 / $dbu}]

place_pin -pin_name clk -layer M5 -location [list $center 0.0] -force_to_die_boundary
