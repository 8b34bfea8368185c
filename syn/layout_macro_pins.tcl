# Macro pins between the M5 tracks, and signal wires off the macro supply rails
#
# The register-file macros have their M4 pins 0.024 um from their own supply
# rails, and their M4 obstruction starts only 0.1 um in from the pin edge.
# Where a pin column lies within a few nm of an M5 track, the router drops
# vias onto the pins and breaks the M4 spacing rules to those rails. We move
# each macro by under half a track so its pins lie halfway between two M5
# tracks.
#
# That still leaves one M5 track over the gap between the pins and the
# obstruction. The router can reach a pin from it with an M4 stub and patch
# that run beside a rail into the gap (3 violations on the 1.0 netlist). We
# therefore block M5 over that gap for signal nets, so every pin is reached
# from outside the macro. The blockage spares the power nets, whose grid
# drops vias onto the rails there. Blocking M4 instead was tried and left
# over 14,000 violations, because every pin end then lies within the M4
# end-of-line keep-out of the blockage.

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

# M5 blockage over the gap between the pins and the M4 obstruction, for
# signal nets only
set m5 [[ord::get_db_tech] findLayer M5]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set obstruction_start ""
  foreach box [$master getObstructions] {
    if {[[$box getTechLayer] getName] eq "M4"} {
      set obstruction_start [$box xMin]
    }
  }
  set pin_term ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin_term $iterm
      break
    }
  }
  if {$obstruction_start eq "" || $pin_term eq ""} {
    continue
  }

  # gap in the master, whose pins lie on its left edge
  set master_pin [[$pin_term getMTerm] getBBox]
  if {[$master_pin xMin] != 0} {
    error "[$master getName]: signal pins not on the left edge"
  }
  set gap [expr {$obstruction_start - [$master_pin xMax]}]
  if {$gap <= 0} {
    continue
  }

  # the same gap in the placed macro, on whichever side its pins now lie
  set pin_box [$pin_term getBBox]
  set inst_box [$inst getBBox]
  if {[$pin_box xMin] == [$inst_box xMin]} {
    set low [$pin_box xMax]
    set high [expr {$low + $gap}]
  } else {
    set high [$pin_box xMin]
    set low [expr {$high - $gap}]
  }
  set blockage [odb::dbObstruction_create $block $m5 $low [$inst_box yMin] $high [$inst_box yMax]]
  $blockage setExceptPGNetsObstruction
}
