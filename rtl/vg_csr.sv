module vg_csr
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type cfg_ev_t = vg_cfg_ev_t,
    parameter type cfg_rsp_t = vg_cfg_rsp_t,
    parameter type rate_upd_t = vg_rate_upd_t
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [AXI_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [           2:0] s_axil_awprot_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    input  logic [AXI_DATA_W-1:0] s_axil_wdata_i,
    input  logic [           3:0] s_axil_wstrb_i,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    output logic [           1:0] s_axil_bresp_o,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    input  logic [AXI_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [           2:0] s_axil_arprot_i,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,
    output logic [AXI_DATA_W-1:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,

    // Active parameters
    output vg_class_param_t [NUM_TC-1:0] prm_o,
    output vg_glob_param_t               glob_o,

    // Commit handshake with the event pipeline
    input  logic cnp_room_i,
    output logic drain_req_o,
    input  logic drained_i,

    // Config events and responses
    output logic                 cfg_valid_o,
    input  logic                 cfg_ready_i,
    output cfg_ev_t              cfg_o,
    input  logic                 cfg_rsp_valid_i,
    input  cfg_rsp_t             cfg_rsp_i,
    input  logic                 destroy_done_i,
    input  logic     [QPN_W-1:0] destroy_done_qpn_i,
    input  logic     [  QPN_W:0] sweep_ptr_i,

    // Static class rates to the reciprocal unit
    output logic      static_valid_o,
    input  logic      static_ready_i,
    output rate_upd_t static_o,

    // Timebase
    output logic            tb_load_o,
    output logic [TS_W-1:0] tb_value_o,
    input  logic [TS_W-1:0] now_ns_i,

    // Statistics
    output logic        snap_o,
    output logic        stat_rd_en_o,
    output logic [ 7:0] stat_rd_addr_o,
    input  logic [63:0] stat_rd_data_i,

    // Errors and interrupt
    input  logic [NUM_ERRS-1:0] err_i,
    output logic                irq_o
);

endmodule
