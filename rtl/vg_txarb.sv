module vg_txarb
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type head_t = vg_head_t,
    parameter type cnpreq_t = vg_cnpreq_t,
    parameter type grant_t = vg_grant_t,
    parameter type stat_inc_t = vg_stat_inc_t
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input vg_glob_param_t               glob_i,
    input logic            [NUM_TC-1:0] pfc_i,

    // Class heads from the pacer
    input  logic  [NUM_TC-1:0] head_valid_i,
    input  head_t [NUM_TC-1:0] head_i,
    output logic               take_o,
    output logic  [  TC_W-1:0] take_tc_o,

    // CNP requests from the notification point and to the packet builder
    input  logic    cnp_valid_i,
    output logic    cnp_ready_o,
    input  cnpreq_t cnp_i,
    output logic    cnp_valid_o,
    input  logic    cnp_ready_i,
    output cnpreq_t cnp_o,

    // Grants to the transport
    output logic   gnt_valid_o,
    input  logic   gnt_ready_i,
    output grant_t gnt_o,

    // Statistics
    output stat_inc_t stat_grants_o,
    output stat_inc_t stat_grant_bytes_o
);

endmodule
