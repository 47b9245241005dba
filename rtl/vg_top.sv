// DCQCN congestion control and transmit pacing for 8,192 queue pairs.
// Receive metadata feeds the notification point (CE marks) and the event pipeline (CNPs);
// the event pipeline updates each QP's reaction-point context and passes new rates through
// the reciprocal unit to the pacer, which offers one head per class to the arbiter.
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

    // Backlog reports from the transport
    input  logic     bl_valid_i,
    output logic     bl_ready_o,
    input  backlog_t bl_i,

    // Grants to the transport
    output logic   gnt_valid_o,
    input  logic   gnt_ready_i,
    output grant_t gnt_o,

    // Transmit completions
    input  logic   cpl_valid_i,
    output logic   cpl_ready_o,
    input  compl_t cpl_i,

    // Receive metadata, no back-pressure
    input logic    rx_valid_i,
    input rxmeta_t rx_i,

    // CNP requests to the packet builder
    output logic    cnp_valid_o,
    input  logic    cnp_ready_i,
    output cnpreq_t cnp_o,

    // PFC pause vector from the MAC
    input logic [NUM_TC-1:0] pfc_pause_i,

    // Interrupt
    output logic irq_o,

    // Event trace
    output logic   trace_valid_o,
    output trace_t trace_o
);

  // Reset
  logic rst_n;

  vg_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Port handshakes before the reset gate
  logic s_axil_awready_int;
  logic s_axil_wready_int;
  logic s_axil_bvalid_int;
  logic s_axil_arready_int;
  logic s_axil_rvalid_int;
  logic irq_int;
  logic trace_valid_int;
  logic cpl_ready_int;
  logic bl_ready_int;
  logic cnp_valid_int;
  logic gnt_valid_int;

  // Parameters and time
  vg_class_param_t [NUM_TC-1:0] prm;
  vg_glob_param_t glob;
  logic [TS_W-1:0] now_ns;
  logic [TS_FRAC_W-1:0] now_frac;
  logic [US_W-1:0] now_us;
  logic tb_load;
  logic [TS_W-1:0] tb_value;

  // Commit and config events
  logic cnp_room;
  logic drain_req;
  logic drained;
  logic cfg_valid;
  logic cfg_ready;
  vg_cfg_ev_t cfg_ev;
  logic cfg_rsp_valid;
  vg_cfg_rsp_t cfg_rsp;
  logic qp_done;
  logic [QPN_W-1:0] qp_done_qpn;
  logic static_valid;
  logic static_ready;
  vg_rate_upd_t static_upd;

  // Context store
  logic ctx_rd_en;
  logic [QPN_W-1:0] ctx_rd_qpn;
  vg_rp_ctx_t ctx_rd_data;
  logic ctx_wr_en;
  logic [QPN_W-1:0] ctx_wr_qpn;
  vg_rp_ctx_t ctx_wr_data;
  logic ctx_init_done;
  logic [QPN_W:0] sweep_ptr;

  // Reaction datapath
  logic alu_in_valid;
  vg_rpalu_in_t alu_in;
  logic alu_out_valid;
  vg_rpalu_out_t alu_out;

  // Event pipeline inputs and side effects
  logic timer_valid;
  logic timer_ready;
  vg_timer_ev_t timer_ev;
  logic byte_valid;
  logic byte_ready;
  vg_byte_ev_t byte_ev;
  logic rate_valid;
  logic rate_ready;
  vg_rate_upd_t rate_upd;
  logic arm_valid;
  logic arm_ready;
  vg_arm_t arm;
  logic epoch_valid;
  logic epoch_ready;
  vg_epoch_wr_t epoch_wr;
  logic qpctl_valid;
  logic qpctl_ready;
  vg_qp_ctl_t qpctl;

  // Intervals
  logic ivl_valid;
  vg_ivl_upd_t ivl_upd;

  // Pacer heads and CNP requests
  logic [NUM_TC-1:0] head_valid;
  logic [NUM_TC-1:0] head_prompt;
  vg_head_t [NUM_TC-1:0] head;
  logic take;
  logic [TC_W-1:0] take_tc;
  logic np_cnp_valid;
  logic np_cnp_ready;
  cnpreq_t np_cnp;

  // Statistics
  vg_stat_inc_t [NUM_CLASS_STATS-1:0] class_inc;
  logic [NUM_PORT_DROPS-1:0] port_drop;
  logic [NUM_ERRS-1:0] err;
  logic snap;
  logic stat_rd_en;
  logic [7:0] stat_rd_addr;
  logic [63:0] stat_rd_data;
  logic np_err_queue_full;

  // Registers
  vg_csr #(
      .CFG       (CFG),
      .cfg_ev_t  (vg_cfg_ev_t),
      .cfg_rsp_t (vg_cfg_rsp_t),
      .rate_upd_t(vg_rate_upd_t)
  ) u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_int),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_int),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_int),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_int),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_rvalid_o (s_axil_rvalid_int),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .prm_o           (prm),
      .glob_o          (glob),
      .cnp_room_i      (cnp_room),
      .drain_req_o     (drain_req),
      .drained_i       (drained),
      .cfg_valid_o     (cfg_valid),
      .cfg_ready_i     (cfg_ready),
      .cfg_o           (cfg_ev),
      .cfg_rsp_valid_i (cfg_rsp_valid),
      .cfg_rsp_i       (cfg_rsp),
      .qp_done_i       (qp_done),
      .qp_done_qpn_i   (qp_done_qpn),
      .sweep_ptr_i     (sweep_ptr),
      .static_valid_o  (static_valid),
      .static_ready_i  (static_ready),
      .static_o        (static_upd),
      .tb_load_o       (tb_load),
      .tb_value_o      (tb_value),
      .now_ns_i        (now_ns),
      .snap_o          (snap),
      .stat_rd_en_o    (stat_rd_en),
      .stat_rd_addr_o  (stat_rd_addr),
      .stat_rd_data_i  (stat_rd_data),
      .err_i           (err),
      .irq_o           (irq_int)
  );

  // Context store
  vg_ctx #(
      .CFG  (CFG),
      .ctx_t(vg_rp_ctx_t)
  ) u_ctx (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .rd_en_i    (ctx_rd_en),
      .rd_qpn_i   (ctx_rd_qpn),
      .rd_data_o  (ctx_rd_data),
      .wr_en_i    (ctx_wr_en),
      .wr_qpn_i   (ctx_wr_qpn),
      .wr_data_i  (ctx_wr_data),
      .init_done_o(ctx_init_done),
      .sweep_ptr_o(sweep_ptr)
  );

  // Event pipeline
  vg_evpipe #(
      .CFG        (CFG),
      .rxmeta_t   (rxmeta_t),
      .timer_ev_t (vg_timer_ev_t),
      .byte_ev_t  (vg_byte_ev_t),
      .cfg_ev_t   (vg_cfg_ev_t),
      .cfg_rsp_t  (vg_cfg_rsp_t),
      .ctx_t      (vg_rp_ctx_t),
      .rpalu_in_t (vg_rpalu_in_t),
      .rpalu_out_t(vg_rpalu_out_t),
      .rate_upd_t (vg_rate_upd_t),
      .arm_t      (vg_arm_t),
      .epoch_wr_t (vg_epoch_wr_t),
      .qp_ctl_t   (vg_qp_ctl_t),
      .stat_inc_t (vg_stat_inc_t),
      .trace_t    (trace_t)
  ) u_evpipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .rx_valid_i        (rx_valid_i),
      .rx_i              (rx_i),
      .cfg_valid_i       (cfg_valid),
      .cfg_ready_o       (cfg_ready),
      .cfg_i             (cfg_ev),
      .cfg_rsp_valid_o   (cfg_rsp_valid),
      .cfg_rsp_o         (cfg_rsp),
      .cnp_room_o        (cnp_room),
      .drain_req_i       (drain_req),
      .drained_o         (drained),
      .prm_i             (prm),
      .now_us_i          (now_us),
      .timer_valid_i     (timer_valid),
      .timer_ready_o     (timer_ready),
      .timer_i           (timer_ev),
      .byte_valid_i      (byte_valid),
      .byte_ready_o      (byte_ready),
      .byte_i            (byte_ev),
      .ctx_rd_en_o       (ctx_rd_en),
      .ctx_rd_qpn_o      (ctx_rd_qpn),
      .ctx_rd_data_i     (ctx_rd_data),
      .ctx_wr_en_o       (ctx_wr_en),
      .ctx_wr_qpn_o      (ctx_wr_qpn),
      .ctx_wr_data_o     (ctx_wr_data),
      .sweep_ptr_i       (sweep_ptr),
      .alu_valid_o       (alu_in_valid),
      .alu_o             (alu_in),
      .alu_valid_i       (alu_out_valid),
      .alu_i             (alu_out),
      .rate_valid_o      (rate_valid),
      .rate_ready_i      (rate_ready),
      .rate_o            (rate_upd),
      .arm_valid_o       (arm_valid),
      .arm_ready_i       (arm_ready),
      .arm_o             (arm),
      .epoch_valid_o     (epoch_valid),
      .epoch_ready_i     (epoch_ready),
      .epoch_o           (epoch_wr),
      .qpctl_valid_o     (qpctl_valid),
      .qpctl_ready_i     (qpctl_ready),
      .qpctl_o           (qpctl),
      .stat_cnp_rx_o     (class_inc[SC_CNP_RX]),
      .stat_cnp_ignored_o(class_inc[SC_CNP_IGNORED]),
      .stat_rate_cuts_o  (class_inc[SC_RATE_CUTS]),
      .stat_timer_o      (class_inc[SC_TIMER_EVENTS]),
      .stat_byte_o       (class_inc[SC_BYTE_EVENTS]),
      .drop_bad_qpn_o    (port_drop[PD_RX_CNP_BAD_QPN]),
      .drop_not_created_o(port_drop[PD_RX_CNP_NOT_CREATED]),
      .drop_overflow_o   (port_drop[PD_RX_CNP_OVERFLOW]),
      .trace_valid_o     (trace_valid_int),
      .trace_o           (trace_o)
  );

  // Reaction datapath
  vg_rpalu #(
      .CFG        (CFG),
      .rpalu_in_t (vg_rpalu_in_t),
      .rpalu_out_t(vg_rpalu_out_t)
  ) u_rpalu (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (alu_in_valid),
      .in_i       (alu_in),
      .out_valid_o(alu_out_valid),
      .out_o      (alu_out)
  );

  // Reciprocal
  vg_recip #(
      .CFG       (CFG),
      .rate_upd_t(vg_rate_upd_t),
      .ivl_upd_t (vg_ivl_upd_t)
  ) u_recip (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .in_valid_i    (rate_valid),
      .in_ready_o    (rate_ready),
      .in_i          (rate_upd),
      .static_valid_i(static_valid),
      .static_ready_o(static_ready),
      .static_i      (static_upd),
      .out_valid_o   (ivl_valid),
      .out_o         (ivl_upd)
  );

  // Timing wheel and timebase
  vg_twheel #(
      .CFG       (CFG),
      .arm_t     (vg_arm_t),
      .timer_ev_t(vg_timer_ev_t)
  ) u_twheel (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .glob_i       (glob),
      .tb_load_i    (tb_load),
      .tb_value_i   (tb_value),
      .now_ns_o     (now_ns),
      .now_frac_o   (now_frac),
      .now_us_o     (now_us),
      .arm_valid_i  (arm_valid),
      .arm_ready_o  (arm_ready),
      .arm_i        (arm),
      .timer_valid_o(timer_valid),
      .timer_ready_i(timer_ready),
      .timer_o      (timer_ev)
  );

  // Byte accounting
  vg_txacct #(
      .CFG       (CFG),
      .compl_t   (compl_t),
      .epoch_wr_t(vg_epoch_wr_t),
      .byte_ev_t (vg_byte_ev_t),
      .stat_inc_t(vg_stat_inc_t)
  ) u_txacct (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .prm_i             (prm),
      .cpl_valid_i       (cpl_valid_i),
      .cpl_ready_o       (cpl_ready_int),
      .cpl_i             (cpl_i),
      .epoch_valid_i     (epoch_valid),
      .epoch_ready_o     (epoch_ready),
      .epoch_i           (epoch_wr),
      .byte_valid_o      (byte_valid),
      .byte_ready_i      (byte_ready),
      .byte_o            (byte_ev),
      .stat_compl_o      (class_inc[SC_COMPLETIONS]),
      .stat_compl_bytes_o(class_inc[SC_COMPL_BYTES]),
      .drop_bad_qpn_o    (port_drop[PD_CPL_BAD_QPN]),
      .drop_not_created_o(port_drop[PD_CPL_NOT_CREATED])
  );

  // Notification point
  vg_np #(
      .CFG       (CFG),
      .rxmeta_t  (rxmeta_t),
      .qp_ctl_t  (vg_qp_ctl_t),
      .cnpreq_t  (cnpreq_t),
      .stat_inc_t(vg_stat_inc_t)
  ) u_np (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .prm_i             (prm),
      .glob_i            (glob),
      .now_ns_i          (now_ns),
      .rx_valid_i        (rx_valid_i),
      .rx_i              (rx_i),
      .qpctl_valid_i     (qpctl_valid),
      .qpctl_ready_o     (qpctl_ready),
      .qpctl_i           (qpctl),
      .cnp_valid_o       (np_cnp_valid),
      .cnp_shown_i       (cnp_valid_int),
      .cnp_ready_i       (np_cnp_ready),
      .cnp_o             (np_cnp),
      .stat_ce_marked_o  (class_inc[SC_CE_MARKED]),
      .stat_ce_ignored_o (class_inc[SC_CE_IGNORED]),
      .stat_cnp_sent_o   (class_inc[SC_CNP_SENT]),
      .stat_cnp_dropped_o(class_inc[SC_CNP_DROPPED]),
      .drop_bad_qpn_o    (port_drop[PD_RX_CE_BAD_QPN]),
      .drop_not_created_o(port_drop[PD_RX_CE_NOT_CREATED]),
      .err_queue_full_o  (np_err_queue_full)
  );

  // Pacer
  vg_pacer #(
      .CFG      (CFG),
      .backlog_t(backlog_t),
      .ivl_upd_t(vg_ivl_upd_t),
      .head_t   (vg_head_t)
  ) u_pacer (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .prm_i             (prm),
      .now_ns_i          (now_ns),
      .now_frac_i        (now_frac),
      .bl_valid_i        (bl_valid_i),
      .bl_ready_o        (bl_ready_int),
      .bl_i              (bl_i),
      .ivl_valid_i       (ivl_valid),
      .ivl_i             (ivl_upd),
      .head_valid_o      (head_valid),
      .head_o            (head),
      .head_prompt_o     (head_prompt),
      .offer_i           (gnt_valid_int),
      .take_i            (take),
      .take_tc_i         (take_tc),
      .qp_done_o         (qp_done),
      .qp_done_qpn_o     (qp_done_qpn),
      .drop_bad_qpn_o    (port_drop[PD_BL_BAD_QPN]),
      .drop_not_created_o(port_drop[PD_BL_NOT_CREATED]),
      .drop_bad_class_o  (port_drop[PD_BL_BAD_CLASS])
  );

  // Transmit arbiter
  vg_txarb #(
      .CFG       (CFG),
      .head_t    (vg_head_t),
      .cnpreq_t  (cnpreq_t),
      .grant_t   (grant_t),
      .stat_inc_t(vg_stat_inc_t)
  ) u_txarb (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .prm_i             (prm),
      .glob_i            (glob),
      .pfc_i             (pfc_pause_i),
      .head_valid_i      (head_valid),
      .head_i            (head),
      .head_prompt_i     (head_prompt),
      .take_o            (take),
      .take_tc_o         (take_tc),
      .cnp_valid_i       (np_cnp_valid),
      .cnp_ready_o       (np_cnp_ready),
      .cnp_i             (np_cnp),
      .cnp_valid_o       (cnp_valid_int),
      .cnp_ready_i       (cnp_ready_i),
      .cnp_o             (cnp_o),
      .gnt_valid_o       (gnt_valid_int),
      .gnt_ready_i       (gnt_ready_i),
      .gnt_o             (gnt_o),
      .stat_grants_o     (class_inc[SC_GRANTS]),
      .stat_grant_bytes_o(class_inc[SC_GRANT_BYTES])
  );

  // Statistics
  assign class_inc[SC_PAUSED_CYCLES] = STAT_INC_NONE;

  vg_stats #(
      .CFG       (CFG),
      .stat_inc_t(vg_stat_inc_t)
  ) u_stats (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .class_inc_i(class_inc),
      .paused_i   (pfc_pause_i),
      .port_drop_i(port_drop),
      .snap_i     (snap),
      .rd_en_i    (stat_rd_en),
      .rd_addr_i  (stat_rd_addr),
      .rd_data_o  (stat_rd_data)
  );

  // Sticky error sources
  assign err[ERR_CNP_OVERFLOW] = port_drop[PD_RX_CNP_OVERFLOW];
  assign err[ERR_CNP_QUEUE_FULL] = np_err_queue_full;
  assign err[ERR_BAD_QPN] = port_drop[PD_RX_CNP_BAD_QPN] || port_drop[PD_RX_CE_BAD_QPN] ||
                            port_drop[PD_BL_BAD_QPN] || port_drop[PD_CPL_BAD_QPN];
  assign err[ERR_NOT_CREATED] = port_drop[PD_RX_CNP_NOT_CREATED] ||
                                port_drop[PD_RX_CE_NOT_CREATED] ||
                                port_drop[PD_BL_NOT_CREATED] || port_drop[PD_CPL_NOT_CREATED];


  // Every valid and ready output is low while the block is in reset. The synchronized reset
  // asserts asynchronously, so the outputs fall with rst_ni and not at the next clock edge.
  assign s_axil_awready_o = s_axil_awready_int && rst_n;
  assign s_axil_wready_o = s_axil_wready_int && rst_n;
  assign s_axil_bvalid_o = s_axil_bvalid_int && rst_n;
  assign s_axil_arready_o = s_axil_arready_int && rst_n;
  assign s_axil_rvalid_o = s_axil_rvalid_int && rst_n;
  assign irq_o = irq_int && rst_n;
  assign trace_valid_o = trace_valid_int && rst_n;
  assign cpl_ready_o = cpl_ready_int && rst_n;
  assign bl_ready_o = bl_ready_int && rst_n;
  assign cnp_valid_o = cnp_valid_int && rst_n;
  assign gnt_valid_o = gnt_valid_int && rst_n;

endmodule
