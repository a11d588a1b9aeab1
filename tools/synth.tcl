# ARGUMENTS
# top, build file list, constraints, output folder; libraries come in the environment
lassign $argv top build_list sdc out_dir

# Reads a file list as the other tools do: one file or -F list a line, with
# paths relative to the list. Anything else stops the run.
proc list_sources {path} {
  set sources {}
  set folder [file dirname $path]
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    } elseif {[regexp {^-F\s+(\S+)$} $line -> nested]} {
      lappend sources {*}[list_sources [file join $folder $nested]]
    } elseif {[string index $line 0] ne "-" && [string index $line 0] ne "+"} {
      lappend sources [file normalize [file join $folder $line]]
    } else {
      close $channel
      error "$path: unsupported line '$line'"
    }
  }
  close $channel
  return $sources
}

# LIBRARIES
read_liberty $env(SYNTH_LIBS)
read_lef $env(SYNTH_LEFS)
set_dont_use $env(SYNTH_DONT_USE)

# DESIGN
set_thread_count $env(SYNTH_THREADS)
set_memory_limit $env(SYNTH_MEMORY_BITS)
set_design_rules -same_polarity
read_rtl -top $top -define LAM_ASAP7_MACROS [list_sources $build_list]
read_sdc $sdc

# SYNTHESIS
synthesize
write_netlist $out_dir/$top.v

# REPORTS
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 20 > $out_dir/timing.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_check_types -violators > $out_dir/design_rules.txt

set macros [llength [get_cells -quiet -hierarchical -filter "is_macro == true"]]
set period [get_property [get_clocks clk] period]
set slack [worst_slack -max]
# The register-to-register slack here is taken before any repair, with wires
# by fan-out alone, so an unbuffered high-fanout net can show a large miss.
# The pass criterion is the layout estimate (FLOW-040), which the make
# include checks; this figure is printed for reference.
puts "synth: $macros macros, worst setup slack before repair $slack ps at a period of $period ps"

