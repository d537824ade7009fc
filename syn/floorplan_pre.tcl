# ============================================================================
# floorplan_pre.tcl : core reset untimed until it is buffered
# ============================================================================
# The core reset reaches every register of a unit on one net until placement
# buffers it, so its recovery checks would steer the floorplan's repair.
# floorplan_post.tcl times it again before the constraints are written.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
