# SLACK BY CORNER
# Runs at the end of the final report, on the extracted parasitics. Slacks are
# written in nanoseconds, one line per corner and check.
set signoff_file [open $::env(REPORTS_DIR)/6_signoff.txt w]

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $signoff_file [format "slack %s %s wns %.4f tns %.4f" $corner $check \
      [expr {$worst * 1e9}] [expr {$total * 1e9}]]
  }
}

# UNROUTED NETS
# A signal net with two or more pins and no wire at all is counted as unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff_file "unrouted_nets $unrouted"

# CELLS
set instances [llength [[ord::get_db_block] getInsts]]
puts $signoff_file "instances $instances"

close $signoff_file
