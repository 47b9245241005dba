module vg_evpipe
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type rxmeta_t = vg_rxmeta_t,
    parameter type timer_ev_t = vg_timer_ev_t,
    parameter type byte_ev_t = vg_byte_ev_t,
    parameter type cfg_ev_t = vg_cfg_ev_t,
    parameter type cfg_rsp_t = vg_cfg_rsp_t,
    parameter type ctx_t = vg_rp_ctx_t,
    parameter type rpalu_in_t = vg_rpalu_in_t,
    parameter type rpalu_out_t = vg_rpalu_out_t,
    parameter type rate_upd_t = vg_rate_upd_t,
    parameter type arm_t = vg_arm_t,
    parameter type epoch_wr_t = vg_epoch_wr_t,
    parameter type qp_ctl_t = vg_qp_ctl_t,
    parameter type stat_inc_t = vg_stat_inc_t,
    parameter type trace_t = vg_trace_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Receive metadata, CNP path
    input logic    rx_valid_i,
    input rxmeta_t rx_i,

    // Config events
    input  logic     cfg_valid_i,
    output logic     cfg_ready_o,
    input  cfg_ev_t  cfg_i,
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    // Commit drain
    output logic cnp_room_o,
    input  logic drain_req_i,
    output logic drained_o,

    // Parameters and time
    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input logic            [  US_W-1:0] now_us_i,

    // Timer and byte events
    input  logic      timer_valid_i,
    output logic      timer_ready_o,
    input  timer_ev_t timer_i,
    input  logic      byte_valid_i,
    output logic      byte_ready_o,
    input  byte_ev_t  byte_i,

    // Context store
    output logic             ctx_rd_en_o,
    output logic [QPN_W-1:0] ctx_rd_qpn_o,
    input  ctx_t             ctx_rd_data_i,
    output logic             ctx_wr_en_o,
    output logic [QPN_W-1:0] ctx_wr_qpn_o,
    output ctx_t             ctx_wr_data_o,
    input  logic [  QPN_W:0] sweep_ptr_i,

    // Reaction datapath
    output logic       alu_valid_o,
    output rpalu_in_t  alu_o,
    input  logic       alu_valid_i,
    input  rpalu_out_t alu_i,

    // Side effects
    output logic      rate_valid_o,
    input  logic      rate_ready_i,
    output rate_upd_t rate_o,
    output logic      arm_valid_o,
    input  logic      arm_ready_i,
    output arm_t      arm_o,
    output logic      epoch_valid_o,
    input  logic      epoch_ready_i,
    output epoch_wr_t epoch_o,
    output logic      qpctl_valid_o,
    input  logic      qpctl_ready_i,
    output qp_ctl_t   qpctl_o,

    // Statistics and errors
    output stat_inc_t stat_cnp_rx_o,
    output stat_inc_t stat_cnp_ignored_o,
    output stat_inc_t stat_rate_cuts_o,
    output stat_inc_t stat_timer_o,
    output stat_inc_t stat_byte_o,
    output logic      drop_bad_qpn_o,
    output logic      drop_not_created_o,
    output logic      drop_overflow_o,

    // Event trace
    output logic   trace_valid_o,
    output trace_t trace_o
);

endmodule
