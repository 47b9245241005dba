# Worst setup and hold slack at each corner with its path, and the nets left without wires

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
close $channel
