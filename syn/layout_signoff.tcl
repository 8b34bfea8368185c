# Slack per corner, routing completeness and macros, for the sign-off summary
set summary [open $::env(REPORTS_DIR)/$::env(DESIGN_NICKNAME)_signoff.rpt w]

foreach corner $::env(CORNERS) {
  puts $summary [format "corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# signal nets with two or more pins and no wire
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $summary "nets routed $routed unrouted $unrouted"

# placed macros, by master
set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict incr macros [$master getName]
  }
}
set total 0
foreach {name count} $macros {
  incr total $count
}
puts $summary [string trim "macros $total $macros"]

close $summary
