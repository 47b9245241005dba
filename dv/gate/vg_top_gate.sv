// Stands in for vg_top around a netlist of it, renamed vg_top_netlist, so the RTL testbenches
// can instantiate it with their parameters. The netlist was built at one configuration, so CFG
// must match it.
module vg_top
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type backlog_t = vg_backlog_t,
    parameter type grant_t = vg_grant_t,
    parameter type compl_t = vg_compl_t,
    parameter type rxmeta_t = vg_rxmeta_t,
    parameter type cnpreq_t = vg_cnpreq_t,
    parameter type trace_t = vg_trace_t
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

    // Transport, completions, receive, CNP requests, pause, interrupt and trace
    input  logic                  bl_valid_i,
    output logic                  bl_ready_o,
    input  backlog_t              bl_i,
    output logic                  gnt_valid_o,
    input  logic                  gnt_ready_i,
    output grant_t                gnt_o,
    input  logic                  cpl_valid_i,
    output logic                  cpl_ready_o,
    input  compl_t                cpl_i,
    input  logic                  rx_valid_i,
    input  rxmeta_t               rx_i,
    output logic                  cnp_valid_o,
    input  logic                  cnp_ready_i,
    output cnpreq_t               cnp_o,
    input  logic     [NUM_TC-1:0] pfc_pause_i,
    output logic                  irq_o,
    output logic                  trace_valid_o,
    output trace_t                trace_o
);

  vg_top_netlist u_netlist (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i(s_axil_awaddr_i),
      .s_axil_awprot_i(s_axil_awprot_i),
      .s_axil_wvalid_i(s_axil_wvalid_i),
      .s_axil_wready_o(s_axil_wready_o),
      .s_axil_wdata_i(s_axil_wdata_i),
      .s_axil_wstrb_i(s_axil_wstrb_i),
      .s_axil_bvalid_o(s_axil_bvalid_o),
      .s_axil_bready_i(s_axil_bready_i),
      .s_axil_bresp_o(s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i(s_axil_araddr_i),
      .s_axil_arprot_i(s_axil_arprot_i),
      .s_axil_rvalid_o(s_axil_rvalid_o),
      .s_axil_rready_i(s_axil_rready_i),
      .s_axil_rdata_o(s_axil_rdata_o),
      .s_axil_rresp_o(s_axil_rresp_o),
      .bl_valid_i(bl_valid_i),
      .bl_ready_o(bl_ready_o),
      .bl_i(bl_i),
      .gnt_valid_o(gnt_valid_o),
      .gnt_ready_i(gnt_ready_i),
      .gnt_o(gnt_o),
      .cpl_valid_i(cpl_valid_i),
      .cpl_ready_o(cpl_ready_o),
      .cpl_i(cpl_i),
      .rx_valid_i(rx_valid_i),
      .rx_i(rx_i),
      .cnp_valid_o(cnp_valid_o),
      .cnp_ready_i(cnp_ready_i),
      .cnp_o(cnp_o),
      .pfc_pause_i(pfc_pause_i),
      .irq_o(irq_o),
      .trace_valid_o(trace_valid_o),
      .trace_o(trace_o)
  );

  // Checks
  initial begin
    assert (CFG == VG_CFG_DEFAULT)
    else $fatal(1, "vg_top_gate: the netlist was built at VG_CFG_DEFAULT only");
  end

endmodule
