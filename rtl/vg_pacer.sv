module vg_pacer
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type backlog_t = vg_backlog_t,
    parameter type ivl_upd_t = vg_ivl_upd_t,
    parameter type head_t = vg_head_t
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [   NUM_TC-1:0] prm_i,
    input logic            [     TS_W-1:0] now_ns_i,
    input logic            [TS_FRAC_W-1:0] now_frac_i,

    // Backlog reports
    input  logic     bl_valid_i,
    output logic     bl_ready_o,
    input  backlog_t bl_i,

    // Intervals, creates and destroys from the reciprocal unit, always accepted
    input logic     ivl_valid_i,
    input ivl_upd_t ivl_i,

    // Class heads toward the arbiter
    output logic  [NUM_TC-1:0] head_valid_o,
    output head_t [NUM_TC-1:0] head_o,
    input  logic               take_i,
    input  logic  [  TC_W-1:0] take_tc_i,

    // Destroy completion
    output logic             destroy_done_o,
    output logic [QPN_W-1:0] destroy_done_qpn_o,

    // Drops
    output logic drop_bad_qpn_o,
    output logic drop_not_created_o,
    output logic drop_bad_class_o
);

endmodule
