# ============================================================================
# lq_buf_macros.tcl : macro places of the lq_buf layout
# ============================================================================
# The RAM macros stand in columns, each with a channel along its pin edge,
# and the standard cells fill a band down the middle of the core. The packet
# RAM has eight columns of eight macros, four on each side of the band, with
# their pins towards it. Each column holds one group of its read mux (eight
# consecutive rows, lq_ram_1p MUX_GROUP), so the first mux level sits in
# the column's own channel. The link, free FIFO and done-count macros form
# three columns at each outer edge, and the drop counter RAM lies in the
# band.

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
# Sizes
# ----------------------------------------------------------------------------
set pkt_w      [lq_size 33.25 $site_w]
set pkt_h      [lq_size 84.0 $row_h]
set pkt_ch     [lq_snap 22.0 $site_w]
set list_w     [lq_size 20.33 $site_w]
set list_h     [lq_size 166.6 $row_h]
set list_ch    [lq_snap 10.0 $site_w]
set count_w    [lq_size 8.36 $site_w]
set count_h    [lq_size 42.0 $row_h]
set margin_x   [lq_snap 2.0 $site_w]

set pkt_rows   8
set pkt_half   4
set list_half  3
set list_rows  4

set side_w [expr {$list_half * ($list_w + $list_ch) + $pkt_half * ($pkt_w + $pkt_ch)}]
set band_w [expr {$core_ux - $core_lx - 2.0 * ($margin_x + $side_w)}]
if {$band_w < 40.0} {
  error "lq_buf_macros.tcl: core too narrow for the macro columns ($band_w um band)"
}
set pkt_y0  [lq_snap [expr {($core_ly + $core_uy - $pkt_rows * $pkt_h) / 2.0}] $row_h]
set list_y0 [lq_snap [expr {($core_ly + $core_uy - $list_rows * $list_h) / 2.0}] $row_h]
if {$pkt_y0 < $core_ly + 4.0 || $list_y0 < $core_ly + 4.0} {
  error "lq_buf_macros.tcl: core too low for the macro columns"
}

# ----------------------------------------------------------------------------
# Left half: pins face right (MY), channel to the right of each column
# ----------------------------------------------------------------------------
# Column 0 is the outer one. The outer list columns come first.
set list_names {}
foreach ram {u_free.u_fifo_ram u_slot.u_link_ram u_free.u_done_ram} {
  for {set row 0} {$row < 8} {incr row} {
    lappend list_names [lq_tile $ram $row 2048x39]
  }
}

set x [expr {$core_lx + $margin_x}]
for {set column 0} {$column < $list_half} {incr column} {
  for {set row 0} {$row < $list_rows} {incr row} {
    set index [expr {$column * $list_rows + $row}]
    lq_place [lindex $list_names $index] $x [expr {$list_y0 + $row * $list_h}] MY
  }
  set x [expr {$x + $list_w + $list_ch}]
}

for {set column 0} {$column < $pkt_half} {incr column} {
  for {set row 0} {$row < $pkt_rows} {incr row} {
    set index [expr {$column * $pkt_rows + $row}]
    lq_place [lq_tile u_slot.u_packet_ram $index 256x256] \
      $x [expr {$pkt_y0 + $row * $pkt_h}] MY
  }
  set x [expr {$x + $pkt_w + $pkt_ch}]
}

# ----------------------------------------------------------------------------
# Right half: pins face left (R0), channel to the left of each column
# ----------------------------------------------------------------------------
set x [expr {$core_ux - $margin_x - $side_w}]
for {set column $pkt_half} {$column < 2 * $pkt_half} {incr column} {
  set x [expr {$x + $pkt_ch}]
  for {set row 0} {$row < $pkt_rows} {incr row} {
    set index [expr {$column * $pkt_rows + $row}]
    lq_place [lq_tile u_slot.u_packet_ram $index 256x256] \
      $x [expr {$pkt_y0 + $row * $pkt_h}] R0
  }
  set x [expr {$x + $pkt_w}]
}

for {set column $list_half} {$column < 2 * $list_half} {incr column} {
  set x [expr {$x + $list_ch}]
  for {set row 0} {$row < $list_rows} {incr row} {
    set index [expr {$column * $list_rows + $row}]
    lq_place [lindex $list_names $index] $x [expr {$list_y0 + $row * $list_h}] R0
  }
  set x [expr {$x + $list_w}]
}

# ----------------------------------------------------------------------------
# Drop counter RAM: top of the band, pins facing left
# ----------------------------------------------------------------------------
set count_x [expr {($core_lx + $core_ux) / 2.0 + 4.0}]
for {set row 0} {$row < 2} {incr row} {
  set y [expr {$core_uy - 6.0 - ($row + 1) * ($count_h + 4.0)}]
  lq_place [lq_tile u_regs.u_count_ram $row 256x32] $count_x $y R0
}
