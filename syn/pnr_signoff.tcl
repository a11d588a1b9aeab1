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

# CLOCK ARRIVAL
# Earliest and latest arrival of the rising clock edge at the RAM macros'
# clock pins and at the registers' clock pins, in picoseconds, one line per
# corner and kind.
set macro_clock_pins {}
set register_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[[[sta::sta_to_db_inst [get_property $pin instance]] getMaster] isBlock]} {
    lappend macro_clock_pins $pin
  } else {
    lappend register_clock_pins $pin
  }
}

foreach corner $::env(CORNERS) {
  foreach {kind pins} [list macro $macro_clock_pins register $register_clock_pins] {
    set earliest ""
    set latest ""
    set unparsed 0
    foreach pin $pins {
      sta::redirect_string_begin
      report_arrival -scene $corner -digits 1 [get_full_name $pin]
      set arrivals [sta::redirect_string_end]
      if {![regexp {\(\S+ \^\) r ([-0-9.]+):([-0-9.]+)} $arrivals -> early late]} {
        incr unparsed
        continue
      }
      if {$earliest eq "" || $early < $earliest} {
        set earliest $early
      }
      if {$latest eq "" || $late > $latest} {
        set latest $late
      }
    }
    if {$earliest eq ""} {
      puts $signoff_file [format "clock_arrival %s %s pins %d unparsed %d" \
        $corner $kind [llength $pins] $unparsed]
    } else {
      puts $signoff_file [format "clock_arrival %s %s pins %d unparsed %d min %.1f max %.1f" \
        $corner $kind [llength $pins] $unparsed $earliest $latest]
    }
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
