# Macro pins between the M5 tracks
#
# The register-file macros have their M4 pins 0.024 um from their own supply
# rails. Where a pin column lies within a few nm of an M5 track, the router
# drops vias onto the pins and breaks the M4 spacing rules to those rails.
# We move each macro by under half a track so its pins lie halfway between
# two M5 tracks.

set block [ord::get_db_block]
set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
lassign [$grid getGridPatternX 0] track_origin track_count track_pitch

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }

  set pin_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set offset [expr {($pin_x - $track_origin) % $track_pitch}]
  set shift [expr {$track_pitch / 2 - $offset}]

  # the macro placer locks its macros
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
}
