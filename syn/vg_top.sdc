# verdigris-cc timing constraints, ASAP7 units (ps, fF)
set clock_period 3000
set io_max [expr {0.30 * $clock_period}]
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 100 [get_clocks clk]

# The flops beyond the ports sit on the same clock tree as ours. We count their insertion
# delay as the smallest unit's tree gives it after layout, 50 ps at the fast corner and 100 ps
# at the slow one, through a port clock with that source latency. Until the clock tree is
# built our own clock takes the middle value, so ports are timed as before against it.
set io_latency_min 50
set io_latency_max 100
create_clock -name clk_io -period $clock_period
set_clock_latency -source -min $io_latency_min [get_clocks clk_io]
set_clock_latency -source -max $io_latency_max [get_clocks clk_io]
set_clock_uncertainty 100 [get_clocks clk_io]
set_clock_latency [expr {($io_latency_min + $io_latency_max) / 2}] [get_clocks clk]

# Every data port gets a separate maximum and minimum delay against the port clock
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $io_max -clock clk_io $data_inputs
set_input_delay -min $io_min -clock clk_io $data_inputs
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset input is asynchronous and synchronized inside, so only its deassertion edge
# through the synchronizer is timed
set_false_path -from [get_ports rst_ni]
