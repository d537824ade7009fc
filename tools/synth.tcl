# ============================================================================
# synth.tcl : gatesyn script for the whole switch on ASAP7
# ============================================================================
# Arguments: file list, SDC, output folder, then NAME=VALUE top parameters.
# The cell libraries come from LQ_SYNTH_LIBS, the macros' last. LQ_SYNTH_TOP
# names another top for a unit run (lq_top if unset).

set filelist [lindex $argv 0]
set sdc      [lindex $argv 1]
set out_dir  [lindex $argv 2]
set params   [lrange $argv 3 end]

set_thread_count [expr {[info exists ::env(LQ_SYNTH_THREADS)] ? $::env(LQ_SYNTH_THREADS) : 4}]

# ----------------------------------------------------------------------------
# Libraries and sources
# ----------------------------------------------------------------------------
foreach lib $::env(LQ_SYNTH_LIBS) {
  read_liberty $lib
}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  set_dont_use -quiet $pattern
}

# File lists hold sources, +incdir+ folders and // comments
proc read_file_list {path} {
  set sources {}
  set folders {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    } elseif {[string match "+incdir+*" $line]} {
      lappend folders [string range $line 8 end]
    } else {
      lappend sources $line
    }
  }
  close $handle
  return [list $sources $folders]
}

lassign [read_file_list $filelist] sources folders
set top [expr {[info exists ::env(LQ_SYNTH_TOP)] ? $::env(LQ_SYNTH_TOP) : "lq_top"}]
set options [list -top $top -define LQ_ASAP7_MACROS=1]
foreach folder $folders {
  lappend options -include $folder
}
foreach param $params {
  lappend options -parameter $param
}
read_rtl {*}$options $sources

read_sdc $sdc

# ----------------------------------------------------------------------------
# Build and reports
# ----------------------------------------------------------------------------
# The build aims at every clock less LQ_SYNTH_MARGIN ps (250 by default),
# room for what layout adds. The margin is taken off again before the
# reports, which time the netlist at the constraints as given.
set margin [expr {[info exists ::env(LQ_SYNTH_MARGIN)] ? $::env(LQ_SYNTH_MARGIN) : 250}]
set_clock_uncertainty -setup $margin [all_clocks]
synthesize
unset_clock_uncertainty -setup [all_clocks]

report_results                          > $out_dir/results.txt
report_estimate -path_count 4           > $out_dir/estimate.txt
report_checks -path_count 1000 -format end > $out_dir/worst_endpoints.txt
report_checks -slack_max 0 -path_count 200000 -format end > $out_dir/failing_endpoints.txt
report_checks -path_count 10            > $out_dir/worst_paths.txt

set clock_file [open $out_dir/clock_slack.txt w]
foreach clock [get_clocks *] {
  set name [get_property $clock name]
  puts $clock_file "clock $name"
  close $clock_file
  report_checks -from $clock -to $clock -path_count 1 -format end >> $out_dir/clock_slack.txt
  set clock_file [open $out_dir/clock_slack.txt a]
}
close $clock_file

write_netlist $out_dir/lq_top.v
