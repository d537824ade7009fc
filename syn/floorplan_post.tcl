# ============================================================================
# floorplan_post.tcl : core reset timed again from placement on
# ============================================================================
if {[llength [get_ports -quiet rst_n]] > 0} {
  unset_path_exceptions -from [get_ports rst_n]
}
