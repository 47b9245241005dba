// Top-level testbench classes
`timescale 1ns / 1ps
package vg_tb_pkg;
  import vg_pkg::*;

  `include "vg_tb_state.svh"
  `include "vg_axil_driver.svh"
  `include "vg_reg_model.svh"
  `include "vg_transport.svh"
  `include "vg_port_models.svh"
  `include "vg_env.svh"
  `include "vg_top_tests.svh"
  `include "vg_red_switch.svh"
  `include "vg_tx_tests.svh"
  `include "vg_rp_tests.svh"
  `include "vg_tx_defect_tests.svh"
  `include "vg_tx_pacing_tests.svh"
  `include "vg_tx_corr_tests.svh"
  `include "vg_tx_ramp_tests.svh"
  `include "vg_tx_review_tests.svh"
  `include "vg_tx_contract_tests.svh"
  `include "vg_tx_turn_tests.svh"
  `include "vg_tx_turn_sweep_tests.svh"
  `include "vg_tx_turn_release_tests.svh"
  `include "vg_rp_defect_tests.svh"
  `include "vg_rp_overload_tests.svh"
  `include "vg_rp_return_tests.svh"
  `include "vg_soak_tests.svh"
  `include "vg_cov_tests.svh"
  `include "vg_tx_port_rule_tests.svh"
  `include "vg_tx_rate_tests.svh"
  `include "vg_tx_phase_tests.svh"
  `include "vg_tx_bound_tests.svh"
endpackage
