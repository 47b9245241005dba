module vg_np
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type rxmeta_t = vg_rxmeta_t,
    parameter type qp_ctl_t = vg_qp_ctl_t,
    parameter type cnpreq_t = vg_cnpreq_t,
    parameter type stat_inc_t = vg_stat_inc_t
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input vg_glob_param_t               glob_i,
    input logic            [  TS_W-1:0] now_ns_i,

    // Receive metadata, CE path
    input logic    rx_valid_i,
    input rxmeta_t rx_i,

    // Create and destroy from the event pipeline
    input  logic    qpctl_valid_i,
    output logic    qpctl_ready_o,
    input  qp_ctl_t qpctl_i,

    // CNP requests toward the arbiter
    output logic    cnp_valid_o,
    input  logic    cnp_ready_i,
    output cnpreq_t cnp_o,

    // Statistics and errors
    output stat_inc_t stat_ce_marked_o,
    output stat_inc_t stat_ce_ignored_o,
    output stat_inc_t stat_cnp_sent_o,
    output stat_inc_t stat_cnp_dropped_o,
    output logic      drop_bad_qpn_o,
    output logic      drop_not_created_o,
    output logic      err_queue_full_o
);

endmodule
