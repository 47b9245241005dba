module vg_txacct
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type compl_t = vg_compl_t,
    parameter type epoch_wr_t = vg_epoch_wr_t,
    parameter type byte_ev_t = vg_byte_ev_t,
    parameter type stat_inc_t = vg_stat_inc_t
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [NUM_TC-1:0] prm_i,

    // Completions
    input  logic   cpl_valid_i,
    output logic   cpl_ready_o,
    input  compl_t cpl_i,

    // Epoch writes from the event pipeline, ahead of completions
    input  logic      epoch_valid_i,
    output logic      epoch_ready_o,
    input  epoch_wr_t epoch_i,

    // Byte events
    output logic     byte_valid_o,
    input  logic     byte_ready_i,
    output byte_ev_t byte_o,

    // Statistics
    output stat_inc_t stat_compl_o,
    output stat_inc_t stat_compl_bytes_o,
    output logic      drop_bad_qpn_o,
    output logic      drop_not_created_o
);

endmodule
