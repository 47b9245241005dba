# verdigris-cc timing constraints, ASAP7 units (ps, fF)
set clock_period 3000
set io_max [expr {0.30 * $clock_period}]
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 100 [get_clocks clk]

# Every data port gets a separate maximum and minimum delay against the one clock
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset input is asynchronous and synchronized inside, so only its deassertion edge
# through the synchronizer is timed
set_false_path -from [get_ports rst_ni]
