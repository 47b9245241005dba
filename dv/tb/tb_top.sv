// Top-level testbench: one build, the test chosen with +test=NAME
`timescale 1ns / 1ps
module tb_top;
  import vg_pkg::*;
  import vg_tb_pkg::*;

`ifdef VG_TB_PROOF
  localparam vg_cfg_t CFG = VG_CFG_PROOF;
`else
  localparam vg_cfg_t CFG = VG_CFG_DEFAULT;
`endif

  // 333 MHz
  logic clk = 1'b0;
  always #1.5 clk = ~clk;

  vg_tb_if vif (.clk(clk));

  vg_top #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (vif.rst_n),
      .s_axil_awvalid_i(vif.awvalid),
      .s_axil_awready_o(vif.awready),
      .s_axil_awaddr_i (vif.awaddr),
      .s_axil_awprot_i (vif.awprot),
      .s_axil_wvalid_i (vif.wvalid),
      .s_axil_wready_o (vif.wready),
      .s_axil_wdata_i  (vif.wdata),
      .s_axil_wstrb_i  (vif.wstrb),
      .s_axil_bvalid_o (vif.bvalid),
      .s_axil_bready_i (vif.bready),
      .s_axil_bresp_o  (vif.bresp),
      .s_axil_arvalid_i(vif.arvalid),
      .s_axil_arready_o(vif.arready),
      .s_axil_araddr_i (vif.araddr),
      .s_axil_arprot_i (vif.arprot),
      .s_axil_rvalid_o (vif.rvalid),
      .s_axil_rready_i (vif.rready),
      .s_axil_rdata_o  (vif.rdata),
      .s_axil_rresp_o  (vif.rresp),
      .bl_valid_i      (vif.bl_valid),
      .bl_ready_o      (vif.bl_ready),
      .bl_i            (vif.bl),
      .gnt_valid_o     (vif.gnt_valid),
      .gnt_ready_i     (vif.gnt_ready),
      .gnt_o           (vif.gnt),
      .cpl_valid_i     (vif.cpl_valid),
      .cpl_ready_o     (vif.cpl_ready),
      .cpl_i           (vif.cpl),
      .rx_valid_i      (vif.rx_valid),
      .rx_i            (vif.rx),
      .cnp_valid_o     (vif.cnp_valid),
      .cnp_ready_i     (vif.cnp_ready),
      .cnp_o           (vif.cnp),
      .pfc_pause_i     (vif.pfc_pause),
      .irq_o           (vif.irq),
      .trace_valid_o   (vif.trace_valid),
      .trace_o         (vif.trace)
  );

  // Expected internal reset: the block leaves reset on the second rising edge after rst_ni rises
  logic [1:0] reset_sync;
  always_ff @(posedge clk or negedge vif.rst_n) begin
    if (!vif.rst_n) reset_sync <= 2'b00;
    else reset_sync <= {reset_sync[0], 1'b1};
  end
  assign vif.blk_rst_n = reset_sync[1];

  initial vif.cycle = 0;
  always @(posedge clk) vif.cycle <= vif.cycle + 1;

  vg_env env;
  vg_top_tests tests;
  vg_tx_contract_tests tx_tests;
  vg_tx_turn_tests turn_tests;
  vg_tx_turn_sweep_tests sweep_tests;
  vg_tx_turn_release_tests release_tests;
  vg_rp_overload_tests rp_tests;
  vg_rp_return_tests return_tests;
  vg_cov_tests cov_tests;
  vg_tx_port_rule_tests port_tests;
  vg_tx_rate_tests rate_tests;
  vg_tx_phase_tests phase_tests;
  vg_tx_prompt_tests prompt_tests;
  vg_tx_bound_tests bound_tests;
  vg_tx_slow_sweep_tests slow_sweep_tests;
  vg_soak_tests soak_tests;
  longint unsigned max_cycles = 4_000_000;
  longint unsigned idle_cycles = 100_000;

  task automatic finish();
    if (env != null) env.finish();
    if (env == null || env.st.errors != 0) begin
      $display("TEST FAILED: %0d errors", env == null ? 1 : env.st.errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
    $finish;
  endtask

  // Watchdog: a cycle limit, and a limit on cycles without any transfer
  always @(posedge clk) begin
    if (env != null) begin
      if (vif.cycle >= max_cycles) begin
        env.st.error($sformatf("watchdog: cycle limit of %0d reached", max_cycles));
        finish();
      end
      if (vif.cycle - env.st.progress_cycle >= idle_cycles) begin
        env.st.error($sformatf("watchdog: no transfer on any port for %0d cycles", idle_cycles));
        finish();
      end
    end
  end

  // Outputs in reset, checked away from the clock edge
  function automatic string high_outputs(bit readies_only);
    string names = "";
    if (vif.awready) names = {names, " awready"};
    if (vif.wready) names = {names, " wready"};
    if (vif.arready) names = {names, " arready"};
    if (vif.bl_ready) names = {names, " bl_ready_o"};
    if (vif.cpl_ready) names = {names, " cpl_ready_o"};
    if (readies_only) return names;
    if (vif.bvalid) names = {names, " bvalid"};
    if (vif.rvalid) names = {names, " rvalid"};
    if (vif.gnt_valid) names = {names, " gnt_valid_o"};
    if (vif.cnp_valid) names = {names, " cnp_valid_o"};
    if (vif.irq) names = {names, " irq_o"};
    if (vif.trace_valid) names = {names, " trace_valid_o"};
    return names;
  endfunction

  // The reset is asynchronous, so outputs must fall shortly after rst_ni, not at the next edge
  always @(negedge vif.rst_n) begin
    #50ps;
    if (env != null && env.st.check_reset_outputs && vif.rst_n === 1'b0) begin
      // A static variable's initializer runs once at time zero, so the outputs are read here
      string names;
      names = high_outputs(1'b0);
      if (names != "") env.st.error_kind("output after reset", {"high after rst_ni fell:", names});
    end
  end

  always @(negedge clk) begin
    if (env != null && env.st.check_reset_outputs) begin
      if (vif.rst_n === 1'b0 && high_outputs(1'b0) != "")
        env.st.error_kind("output in reset", {"high while rst_ni is low:", high_outputs(1'b0)});
      else if (vif.blk_rst_n === 1'b0 && high_outputs(1'b1) != "")
        env.st.error_kind("ready in reset", {"ready before reset ends:", high_outputs(1'b1)});
    end
  end

  initial begin
    string name;
    int unsigned seed = 1;
    bit handled;

    vif.rst_n = 1'b1;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("idle_cycles=%d", idle_cycles));
    if (!$value$plusargs("test=%s", name)) name = "";
    $display("test %s, seed %0d, %0d QPs", name, seed, CFG.num_qp);

    env = new(vif, CFG.num_qp, ".");
    env.st.check_reset_outputs = $test$plusargs("check_reset");
    env.start();

    // rst_ni falls before the first clock edge so that every asynchronous reset, the block's
    // synchronizer included, leaves the random start state before any assertion is sampled
    #100ps vif.rst_n = 1'b0;
    tests = new(env);
    soak_tests = new(env);
    soak_tests.run_soak(name, handled);
    if (!handled) begin
      turn_tests = new(env);
      turn_tests.run_turns(name, handled);
    end
    if (!handled) begin
      sweep_tests = new(env);
      sweep_tests.run_sweep(name, handled);
    end
    if (!handled) begin
      release_tests = new(env);
      release_tests.run_release(name, handled);
    end
    tx_tests = new(env);
    if (!handled) tx_tests.run(name, handled);
    if (!handled) begin
      return_tests = new(env);
      return_tests.run_return(name, handled);
    end
    if (!handled) begin
      rp_tests = new(env);
      rp_tests.run(name, handled);
    end
    if (!handled) begin
      cov_tests = new(env);
      cov_tests.run_cov(name, handled);
    end
    if (!handled) begin
      port_tests = new(env);
      port_tests.run_port(name, handled);
    end
    if (!handled) begin
      rate_tests = new(env);
      rate_tests.run_rate(name, handled);
    end
    if (!handled) begin
      phase_tests = new(env);
      phase_tests.run_phase(name, handled);
    end
    if (!handled) begin
      prompt_tests = new(env);
      prompt_tests.run_prompt(name, handled);
    end
    if (!handled) begin
      bound_tests = new(env);
      bound_tests.run_bound(name, handled);
    end
    if (!handled) begin
      slow_sweep_tests = new(env);
      slow_sweep_tests.run_slow_sweep(name, handled);
    end
    if (!handled) tests.run(name);
    finish();
  end
endmodule
