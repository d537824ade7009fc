# ============================================================================
# macro_pins.tcl : macro pin edges set between M5 tracks
# ============================================================================
# The RAM macros have their signal pins on M4 at one edge, 24 nm wide. Where
# an M5 track crosses a pin, the router drops its via onto the pin and the
# via's M4 cover comes too close to the macro's own M4 supply straps, which
# start 24 nm further in. Each macro is therefore moved by less than half a
# track, so that its pins are centred between two M5 tracks and are reached
# on M4 from outside the macro.

set block      [ord::get_db_block]
set pin_layer  [[ord::get_db_tech] findLayer M4]
set track_grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
lassign [$track_grid getGridPatternX 0] track_origin track_count track_step

# ----------------------------------------------------------------------------
# Pin centre of one macro
# ----------------------------------------------------------------------------
proc lq_macro_pin_x {inst layer} {
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] eq $layer} {
          set shape [$iterm getBBox]
          return [expr {([$shape xMin] + [$shape xMax]) / 2}]
        }
      }
    }
  }
  return ""
}

# ----------------------------------------------------------------------------
# Moves
# ----------------------------------------------------------------------------
set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pin_x [lq_macro_pin_x $inst $pin_layer]
  if {$pin_x eq ""} {
    continue
  }
  set target [expr {$track_origin + $track_step / 2}]
  set shift  [expr {($target - $pin_x) % $track_step}]
  if {$shift > $track_step / 2} {
    set shift [expr {$shift - $track_step}]
  }
  if {$shift == 0} {
    continue
  }
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  incr moved
}
puts "macro_pins: $moved macros moved to put their pins between M5 tracks"
