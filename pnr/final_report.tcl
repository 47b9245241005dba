# Worst slack of each check at each corner with its path, and the nets left without wires

set report_file $::env(REPORTS_DIR)/6_layout.rpt
set paths_file $::env(REPORTS_DIR)/6_corner_paths.rpt
file delete $paths_file

set channel [open $report_file w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    set tns [total_negative_slack -$delay -corner $corner]
    puts $channel "slack $corner $check [format %.1f $slack] [format %.1f $tns]"
    report_checks -corner $corner -path_delay $delay -group_path_count 1 \
      -format full_clock_expanded >> $paths_file
  }

  # Recovery and removal at the asynchronous pins. A unit whose reset reaches no such pin
  # writes none, which the table counts as a miss.
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -path_group asynchronous -corner $corner -path_delay $delay \
      -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $channel "slack $corner $check none"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts $channel "slack $corner $check [format %.1f $slack]"
    report_checks -path_group asynchronous -corner $corner -path_delay $delay \
      -group_path_count 1 -format full_clock_expanded >> $paths_file
  }
}

# Signal nets with two or more pins
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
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
puts $channel "nets routed $routed unrouted $unrouted"

# The pacer presents its heads from registers, so no path may run from one of its input ports
# to an output port, whether it is timed or not. A path found fails the report. Exceptions from
# the inputs are dropped first, because a false path is never reported, even unconstrained.
set port_paths 0
if {$::env(DESIGN_NAME) eq "vg_pacer"} {
  unset_path_exceptions -from [all_inputs -no_clocks]
  set port_paths [llength [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] \
    -unconstrained -group_path_count 1 -endpoint_path_count 1]]
  puts $channel "input to output paths $port_paths"
  if {$port_paths > 0} {
    report_checks -from [all_inputs -no_clocks] -to [all_outputs] -unconstrained \
      -group_path_count 1 -format full_clock_expanded >> $paths_file
  }
}
close $channel

if {$port_paths > 0} {
  error "$::env(DESIGN_NAME) has a timing path from an input port to an output port"
}
