// Netlist of the top from unknown state: every handshake and the interrupt must be known
// from shortly after rst_ni falls, through the reset and the sweep that follows it
`timescale 1ns / 1ps
module tb_gate_reset;
  import vg_pkg::*;

  localparam vg_cfg_t CFG = VG_CFG_DEFAULT;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RUN_CYCLES = 4 * CFG.num_qp + 1000;

  // 333 MHz
  logic clk = 1'b0;
  always #1.5 clk = ~clk;

  // Inputs held idle
  logic rst_n;
  logic [AXI_ADDR_W-1:0] axil_addr = '0;
  logic [2:0] axil_prot = '0;
  logic [AXI_DATA_W-1:0] axil_wdata = '0;
  logic [3:0] axil_wstrb = '0;
  vg_backlog_t backlog = '0;
  vg_compl_t completion = '0;
  vg_rxmeta_t rx_meta = '0;
  logic [NUM_TC-1:0] pause = '0;

  // Outputs
  logic awready;
  logic wready;
  logic bvalid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic bl_ready;
  logic gnt_valid;
  vg_grant_t grant;
  logic cpl_ready;
  logic cnp_valid;
  vg_cnpreq_t cnp_request;
  logic irq;
  logic trace_valid;
  vg_trace_t trace;

  vg_top #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(awready),
      .s_axil_awaddr_i (axil_addr),
      .s_axil_awprot_i (axil_prot),
      .s_axil_wvalid_i (1'b0),
      .s_axil_wready_o (wready),
      .s_axil_wdata_i  (axil_wdata),
      .s_axil_wstrb_i  (axil_wstrb),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (1'b0),
      .s_axil_bresp_o  (bresp),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(arready),
      .s_axil_araddr_i (axil_addr),
      .s_axil_arprot_i (axil_prot),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (1'b0),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .bl_valid_i      (1'b0),
      .bl_ready_o      (bl_ready),
      .bl_i            (backlog),
      .gnt_valid_o     (gnt_valid),
      .gnt_ready_i     (1'b0),
      .gnt_o           (grant),
      .cpl_valid_i     (1'b0),
      .cpl_ready_o     (cpl_ready),
      .cpl_i           (completion),
      .rx_valid_i      (1'b0),
      .rx_i            (rx_meta),
      .cnp_valid_o     (cnp_valid),
      .cnp_ready_i     (1'b0),
      .cnp_o           (cnp_request),
      .pfc_pause_i     (pause),
      .irq_o           (irq),
      .trace_valid_o   (trace_valid),
      .trace_o         (trace)
  );

  // Control outputs by name
  logic [10:0] controls;
  assign controls = {
    awready,
    wready,
    bvalid,
    arready,
    rvalid,
    bl_ready,
    gnt_valid,
    cpl_ready,
    cnp_valid,
    irq,
    trace_valid
  };

  function automatic string unknown_names();
    string names = "";
    string labels[11] = '{
        "awready",
        "wready",
        "bvalid",
        "arready",
        "rvalid",
        "bl_ready",
        "gnt_valid",
        "cpl_ready",
        "cnp_valid",
        "irq",
        "trace_valid"
    };
    for (int index = 0; index < 11; index++) begin
      if ($isunknown(controls[10-index])) names = {names, " ", labels[index]};
    end
    return names;
  endfunction

  int unsigned errors = 0;
  bit checking = 1'b0;
  int unsigned cycle = 0;
  int unsigned ready_cycle = 0;

  // Sampled away from the clock edge
  always @(negedge clk) begin
    if (checking) begin
      cycle++;
      if ($isunknown(controls)) begin
        errors++;
        if (errors <= 10) $display("cycle %0d: unknown control outputs:%s", cycle, unknown_names());
      end
      if (ready_cycle == 0 && rst_n && awready === 1'b1 && bl_ready === 1'b1) ready_cycle = cycle;
    end
  end

  initial begin
    rst_n = 1'bx;
    #100ps rst_n = 1'b0;
    #1ns checking = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    $display("%0d cycles checked, awready and bl_ready first high in cycle %0d", cycle,
             ready_cycle);
    if (errors != 0) begin
      $display("TEST FAILED: %0d cycles with unknown control outputs", errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
