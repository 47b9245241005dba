# One top at the ASAP7 slow corner: gatesyn tools/synth.tcl TOP OUT_DIR FILELIST SDC

lassign $argv top out_dir file_list sdc_file

set platform_dir $env(PLATFORM_DIR)
set lib_dir $platform_dir/lib/NLDM
set vt R
if {[info exists env(SYNTH_THREADS)]} {
  set threads $env(SYNTH_THREADS)
} else {
  set threads 4
}

file mkdir $out_dir

# Libraries
# The standard cells go first, because the first library sets the time unit (ps) and the
# macro library counts in ns.
read_liberty [list \
  $lib_dir/asap7sc7p5t_AO_${vt}VT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_${vt}VT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_${vt}VT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_${vt}VT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_${vt}VT_SS_nldm_211120.lib.gz \
  $lib_dir/fakeregfile_128x64.lib]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef [list \
  $platform_dir/lef/asap7_tech_1x_201209.lef \
  $platform_dir/lef/asap7sc7p5t_28_${vt}_1x_220121a.lef \
  $platform_dir/lef/fakeregfile_128x64.lef]
flow_source $platform_dir/setRC.tcl

# Build the buffer trees into the netlist instead of leaving them to placement, so the
# netlist's own timing report can be read beside the layout estimate
set_layout_estimate -figures {hand_over 0 pin_trees 4}

set_tie_cells -high [list TIEHIx1_ASAP7_75t_$vt H] -low [list TIELOx1_ASAP7_75t_$vt L]
set_port_buffer BUFx2_ASAP7_75t_$vt
set_thread_count $threads

# Registers keep their polarity so the netlist can be proved against the RTL
set_design_rules -same_polarity
set_reset_inputs rst_ni

# Build flop arrays over the usual 4,096-bit limit too, so the run goes through. The summary
# lists each of them, because the plan puts every table over that size on macros.
set_memory_limit 1048576

# Sources from the build's file list
proc read_file_list {path} {
  set words {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    foreach word $line {
      lappend words $word
    }
  }
  close $channel

  set files {}
  set includes {}
  set defines {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lassign [read_file_list [lindex $words $index]] more_files more_includes more_defines
      lappend files {*}$more_files
      lappend includes {*}$more_includes
      lappend defines {*}$more_defines
    } elseif {[string match +incdir+* $word]} {
      lappend includes {*}[lrange [split $word +] 2 end]
    } elseif {[string match +define+* $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } elseif {$word ne ""} {
      lappend files $word
    }
  }
  return [list $files $includes $defines]
}

lassign [read_file_list $file_list] files includes defines
set rtl_options [list -top $top -ignore_assertions]
foreach include [lsort -unique $includes] {
  lappend rtl_options -include $include
}
foreach define [lsort -unique $defines] {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options {*}$files

read_sdc $sdc_file

# SYNTH_STAGES keeps the inner stages beside the netlist, which guide the equivalence check
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  file delete -force $out_dir/stages
  synthesize -stages $out_dir/stages
} else {
  synthesize
}

# Reports
report_results > $out_dir/results.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 20 > $out_dir/setup_paths.txt
report_checks -path_count 200 -format end > $out_dir/setup_ends.txt
report_check_types > $out_dir/design_rules.txt
write_netlist $out_dir/netlist.v

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# Summary for the results table
set summary [open $out_dir/summary.txt w]
puts $summary "status synthesized"
set results [read_text $out_dir/results.txt]
foreach key {cells registers area} {
  regexp -line "^$key (\\S+)" $results -> value
  puts $summary "$key $value"
}
puts $summary "macros [llength [get_cells * -filter {is_macro == true}]]"

set slack [worst_slack]
if {$slack < 1e29} {
  puts $summary "setup_slack [format %.1f $slack]"
  puts $summary "setup_tns [format %.1f [total_negative_slack]]"
  if {[regexp -line {^Endpoint (\S+), slack \S+, from (\S+)} \
      [read_text $out_dir/setup_ends.txt] -> end_point start_point]} {
    puts $summary "setup_from $start_point"
    puts $summary "setup_to $end_point"
  }
  report_checks -slack_max 0 -path_count 1000000 -format end > $out_dir/setup_failing.txt
  puts $summary "setup_failing [regexp -all -line {^Endpoint } \
    [read_text $out_dir/setup_failing.txt]]"
}

set register_cells [all_registers -cells]
if {[llength $register_cells] > 0} {
  report_checks -from $register_cells -to $register_cells -path_count 1 -format end \
    > $out_dir/register_end.txt
  set paths [read_text $out_dir/register_end.txt]
  if {[regexp -line {^Endpoint \S+, slack (\S+),} $paths -> register_slack]} {
    puts $summary "register_slack [format %.1f $register_slack]"
  }
}

# Worst setup slack at the registers and macros of each instance below the top, by the
# first level of the flattened names
set prefixes {}
foreach cell $register_cells {
  set name [get_full_name $cell]
  if {[regexp {^([^.]+)\.} $name -> prefix]} {
    dict set prefixes $prefix 1
  }
}
foreach prefix [lsort [dict keys $prefixes]] {
  report_checks -to [get_cells $prefix.*] -path_count 1 -format end > $out_dir/instance_end.txt
  set paths [read_text $out_dir/instance_end.txt]
  if {[regexp -line {^Endpoint (\S+), slack (\S+), from (\S+)} $paths -> \
      end_point path_slack start_point]} {
    puts $summary "instance_slack $prefix [format %.1f $path_slack] $start_point $end_point"
  }
}
file delete $out_dir/instance_end.txt

# The estimate counts the wires, clock tree and repair that layout will add
set estimate_slack 1e30
foreach {-> start_point end_point path_slack} [regexp -all -inline -line \
    {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)$} [read_text $out_dir/estimate.txt]] {
  if {$path_slack < $estimate_slack} {
    set estimate_slack $path_slack
    set estimate_from $start_point
    set estimate_to $end_point
  }
}
if {$estimate_slack < 1e29} {
  puts $summary "estimate_slack [format %.1f $estimate_slack]"
  puts $summary "estimate_from $estimate_from"
  puts $summary "estimate_to $estimate_to"
}

foreach {-> array_name bits} [regexp -all -inline -line \
    {^\S+ (\S+): \d+ x \d+ = (\d+) bits} [read_text $out_dir/memories.txt]] {
  if {$bits > 4096} {
    puts $summary "large_array $array_name $bits"
  }
}
close $summary
