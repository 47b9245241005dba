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

# The units and the top share this file. The timer of the router names the design, and
# synthesis gives an object whose name we read.
set unit_names {vg_csr vg_ctx vg_evpipe vg_np vg_pacer vg_recip vg_rpalu vg_stats vg_twheel
  vg_txacct vg_txarb}
set design [current_design]
if {$design ne "vg_top" && [lsearch -exact $unit_names $design] < 0} {
  set design [get_name $design]
}

# Budgets between units
# A net between two units must reach the receiving port at its arrival time below, and the
# sending unit must drive it 100 ps earlier, which leaves that much for the top's wires. The
# receiver takes the arrival as its input delay and the sender the rest of the period as its
# output delay, so the two shares add up to the period less the wire. Registered outputs arrive
# at 800 ps, and the event FIFOs of vg_twheel and vg_txacct, which are read through a select,
# at 1,000 ps. A combinational path through a unit (head to take in vg_txarb, alu_i to alu_o in
# vg_evpipe, glob_i to cnp_o in vg_np) gets an arrival at each end, and the unit in the middle
# keeps the difference.
set top_wire 100
set unit_budgets {
  vg_csr {
    in {cnp_room_i cfg_ready_i cfg_rsp_valid_i cfg_rsp_i qp_done_i qp_done_qpn_i
      sweep_ptr_i now_ns_i stat_rd_data_i err_i} 800
    in static_ready_i 1300
    in drained_i 1200
    out {prm_o glob_o drain_req_o cfg_valid_o cfg_o static_valid_o static_o tb_load_o
      tb_value_o snap_o stat_rd_en_o stat_rd_addr_o} 800
  }
  vg_ctx {
    in {rd_en_i rd_qpn_i wr_en_i wr_qpn_i wr_data_i} 800
    out {rd_data_o init_done_o sweep_ptr_o} 800
  }
  vg_evpipe {
    in {cfg_valid_i cfg_i drain_req_i prm_i now_us_i ctx_rd_data_i sweep_ptr_i rate_ready_i
      arm_ready_i epoch_ready_i qpctl_ready_i} 800
    in {timer_valid_i timer_i byte_valid_i byte_i} 1000
    in {alu_valid_i alu_i} 480
    out {cfg_ready_o cfg_rsp_valid_o cfg_rsp_o cnp_room_o timer_ready_o byte_ready_o
      ctx_rd_en_o ctx_rd_qpn_o ctx_wr_en_o ctx_wr_qpn_o ctx_wr_data_o rate_valid_o rate_o
      arm_valid_o arm_o epoch_valid_o epoch_o qpctl_valid_o qpctl_o stat_cnp_rx_o
      stat_cnp_ignored_o stat_rate_cuts_o stat_timer_o stat_byte_o drop_bad_qpn_o
      drop_not_created_o drop_overflow_o} 800
    out drained_o 1200
    out {alu_valid_o alu_o} 1420
  }
  vg_np {
    in {prm_i glob_i now_ns_i qpctl_valid_i qpctl_i} 800
    in {cnp_ready_i cnp_shown_i} 1750
    out {qpctl_ready_o stat_ce_marked_o stat_ce_ignored_o stat_cnp_sent_o
      stat_cnp_dropped_o drop_bad_qpn_o drop_not_created_o err_queue_full_o} 800
    out {cnp_valid_o cnp_o} 1250
  }
  vg_pacer {
    in {prm_i now_ns_i now_frac_i ivl_valid_i ivl_i} 800
    in {take_i take_tc_i} 1720
    out {qp_done_o qp_done_qpn_o drop_bad_qpn_o drop_not_created_o drop_bad_class_o} 800
    out {head_valid_o head_o} 920
  }
  vg_recip {
    in {in_valid_i in_i static_valid_i static_i} 800
    out {in_ready_o out_valid_o out_o} 800
    out static_ready_o 1300
  }
  vg_rpalu {
    in {in_valid_i in_i} 1420
    out {out_valid_o out_o} 480
  }
  vg_stats {
    in {class_inc_i port_drop_i snap_i rd_en_i rd_addr_i} 800
    out rd_data_o 800
  }
  vg_twheel {
    in {glob_i tb_load_i tb_value_i arm_valid_i arm_i timer_ready_i} 800
    out {now_ns_o now_frac_o now_us_o arm_ready_o} 800
    out {timer_valid_o timer_o} 1000
  }
  vg_txacct {
    in {prm_i epoch_valid_i epoch_i byte_ready_i} 800
    out {epoch_ready_o stat_compl_o stat_compl_bytes_o drop_bad_qpn_o drop_not_created_o} 800
    out {byte_valid_o byte_o} 1000
  }
  vg_txarb {
    in {prm_i glob_i} 800
    in {head_valid_i head_i} 920
    in {cnp_valid_i cnp_i} 1250
    out {stat_grants_o stat_grant_bytes_o} 800
    out {take_o take_tc_o} 1720
    out {cnp_ready_o cnp_valid_o} 1750
  }
}

# Every data port of the top, and every port of a unit that the budgets do not list, gets a
# separate maximum and minimum delay against the port clock
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $io_max -clock clk_io $data_inputs
set_input_delay -min $io_min -clock clk_io $data_inputs
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]

# Later entries of a unit override earlier ones
if {[dict exists $unit_budgets $design]} {
  foreach {direction ports arrival} [dict get $unit_budgets $design] {
    set objects {}
    foreach port $ports {
      lappend objects {*}[get_ports $port]
    }
    if {$direction eq "in"} {
      set_input_delay -max $arrival -clock clk_io $objects
    } else {
      set_output_delay -max [expr {$clock_period - $arrival + $top_wire}] -clock clk_io \
        $objects
    }
  }
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Reset
# The top's rst_ni is asynchronous and is synchronized inside, so only its deassertion edge
# through the synchronizer is timed. In a unit rst_ni is that synchronizer's output, which
# reaches the asynchronous pin of every register, so it is timed like a registered output for
# recovery and removal.
if {$design eq "vg_top"} {
  set_false_path -from [get_ports rst_ni]
} else {
  set_input_delay -max 800 -clock clk_io [get_ports rst_ni]
  set_input_delay -min $io_min -clock clk_io [get_ports rst_ni]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_ni]
}
