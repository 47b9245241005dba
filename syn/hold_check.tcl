# Hold timing of a synthesized netlist at the ASAP7 fast corner, before layout
set platform_dir $::env(PLATFORM_DIR)
set lib_dir $platform_dir/lib/NLDM
set out_dir $::env(SYNTH_OUT)
set vt R

foreach lib [list \
  asap7sc7p5t_AO_${vt}VT_FF_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_${vt}VT_FF_nldm_220122.lib.gz \
  asap7sc7p5t_OA_${vt}VT_FF_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_${vt}VT_FF_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_${vt}VT_FF_nldm_211120.lib.gz \
  fakeregfile_128x64.lib] {
  read_liberty $lib_dir/$lib
}

read_verilog $out_dir/netlist.v
link_design $::env(SYNTH_TOP)
read_sdc $::env(SYNTH_SDC)

# Ideal clocks and no wires yet, so this shows the ports and short register paths that the
# router will have to pad
report_checks -path_delay min -group_path_count 20 > $out_dir/hold_paths.txt
report_checks -path_delay min -group_path_count 200 -format end > $out_dir/hold_ends.txt

set summary [open $out_dir/hold_summary.txt w]
puts $summary "hold_slack [format %.1f [worst_slack -min]]"
puts $summary "hold_tns [format %.1f [total_negative_slack -min]]"
close $summary
