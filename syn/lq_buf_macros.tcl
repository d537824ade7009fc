# ============================================================================
# lq_buf_macros.tcl : macro places of the lq_buf layout
# ============================================================================
# The 64 packet RAM macros sit in four rows along the bottom of the core, the
# link, free FIFO and done-count macros in one row along the top, and the
# standard cells between them. Macros stand in pairs whose pin edges face a
# channel, and backs of neighbouring pairs touch. A wider channel (the spine)
# splits the packet RAM in halves. The read data pins and the clock pin lie
# below it (lq_buf_pins.tcl), so no packet macro is further than half the
# row width and the array height from them.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

set site_w 0.054
set row_h  0.270

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
# Sizes are rounded up and places down to whole sites and rows, so that
# macros that touch never overlap.
proc lq_snap {value step} {
  return [expr {floor($value / $step + 1e-6) * $step}]
}

proc lq_size {value step} {
  return [expr {ceil($value / $step - 1e-6) * $step}]
}

# Places one macro, its lower left corner at (x, y) in microns, and fixes it
# so that the macro placer leaves it.
proc lq_place {name x y orient} {
  global block site_w row_h
  set inst [$block findInst $name]
  if {$inst == "NULL"} {
    error "lq_buf_macros.tcl: no macro $name"
  }
  place_macro -macro_name $name -orientation $orient \
    -location [list [lq_snap $x $site_w] [lq_snap $y $row_h]]
  $inst setPlacementStatus FIRM
}

proc lq_tile {ram row kind} {
  return "$ram.g_macros.g_row\\\[$row\\\].g_column\\\[0\\\].u_tile.g_$kind.u_macro"
}

# ----------------------------------------------------------------------------
# Packet RAM: 8 pairs of columns, 4 rows
# ----------------------------------------------------------------------------
set pkt_w     [lq_size 33.25 $site_w]
set pkt_h     [lq_size 84.0 $row_h]
set pkt_pairs 8
set pkt_rows  4
set margin_x  [lq_snap 4.0 $site_w]
set spine_w   [lq_snap 24.0 $site_w]
set pkt_y0    [lq_snap [expr {$core_ly + 16.0}] $row_h]

set pkt_room   [expr {$core_ux - $core_lx - 2.0 * $margin_x - $spine_w}]
set pair_pitch [lq_snap [expr {$pkt_room / $pkt_pairs}] $site_w]
set pkt_gap    [expr {$pair_pitch - 2.0 * $pkt_w}]
if {$pkt_gap < 8.0} {
  error "lq_buf_macros.tcl: core too narrow for the packet RAM ($pkt_gap um channels)"
}

for {set index 0} {$index < 64} {incr index} {
  set pair   [expr {$index / (2 * $pkt_rows)}]
  set side   [expr {($index / $pkt_rows) % 2}]
  set row    [expr {$index % $pkt_rows}]
  set x      [expr {$core_lx + $margin_x + $pair * $pair_pitch}]
  if {$pair >= $pkt_pairs / 2} {
    set x [expr {$x + $spine_w}]
  }
  if {$side == 1} {
    set x [expr {$x + $pkt_w + $pkt_gap}]
  }
  set y      [expr {$pkt_y0 + $row * $pkt_h}]
  set orient [expr {$side == 0 ? "MY" : "R0"}]
  lq_place [lq_tile u_slot.u_packet_ram $index 256x256] $x $y $orient
}

# ----------------------------------------------------------------------------
# Link, free FIFO and done-count RAMs: 12 pairs along the top
# ----------------------------------------------------------------------------
set list_w     [lq_size 20.33 $site_w]
set list_h     [lq_size 166.6 $row_h]
set list_pairs 12
set list_y     [expr {$core_uy - $list_h - 4.0}]
set list_room  [expr {$core_ux - $core_lx - 2.0 * $margin_x}]
set list_pitch [lq_snap [expr {$list_room / $list_pairs}] $site_w]
set list_gap   [expr {$list_pitch - 2.0 * $list_w}]

set list_names {}
foreach ram {u_free.u_fifo_ram u_slot.u_link_ram u_free.u_done_ram} {
  for {set row 0} {$row < 8} {incr row} {
    lappend list_names [lq_tile $ram $row 2048x39]
  }
}
set index 0
foreach name $list_names {
  set pair [expr {$index / 2}]
  set side [expr {$index % 2}]
  set x    [expr {$core_lx + $margin_x + $pair * $list_pitch}]
  if {$side == 1} {
    set x [expr {$x + $list_w + $list_gap}]
  }
  lq_place $name $x $list_y [expr {$side == 0 ? "MY" : "R0"}]
  incr index
}

# ----------------------------------------------------------------------------
# Drop counter RAM: right end of the middle band, pins facing in
# ----------------------------------------------------------------------------
set count_w [lq_size 8.36 $site_w]
set count_h [lq_size 42.0 $row_h]
set count_x [expr {$core_ux - $margin_x - $count_w}]
set middle  [expr {($pkt_y0 + $pkt_rows * $pkt_h + $list_y) / 2.0}]
for {set row 0} {$row < 2} {incr row} {
  set y [expr {$middle - $count_h - 2.0 + $row * ($count_h + 4.0)}]
  lq_place [lq_tile u_regs.u_count_ram $row 256x32] $count_x $y R0
}
