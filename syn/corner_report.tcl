# ============================================================================
# corner_report.tcl : worst setup and hold paths at each corner
# ============================================================================
# Runs after the flow's final report, on the extracted routed design.

foreach corner $::env(CORNERS) {
  foreach check {max min} {
    report_checks -path_delay $check -corner $corner -group_path_count 1 \
      -format json > $::env(REPORTS_DIR)/6_corner_${corner}_${check}.json
  }
}
