// Random stimulus at the proof size for the bound property checkers
module tb_fv_sva;
  import vg_pkg::*;

  localparam vg_cfg_t CFG = VG_CFG_PROOF;
  localparam int unsigned NQ = CFG.num_qp;

  bind vg_txarb vg_txarb_sva u_txarb_sva (.*);
  bind vg_np vg_np_sva #(.CFG(CFG)) u_np_sva (.*);
  bind vg_twheel vg_twheel_sva #(.CFG(CFG)) u_twheel_sva (.*);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles = 20_000;
  int unsigned seed = 1;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  // Arbiter
  logic [NUM_TC-1:0] pfc;
  logic [NUM_TC-1:0] head_valid;
  vg_head_t [NUM_TC-1:0] head;
  logic arb_cnp_valid;
  vg_cnpreq_t arb_cnp;
  logic arb_cnp_ready;
  logic builder_ready;
  logic gnt_ready;
  logic take;
  logic [TC_W-1:0] take_tc;
  logic cnp_valid;
  vg_cnpreq_t cnp;
  logic gnt_valid;
  vg_grant_t gnt;
  vg_stat_inc_t arb_stat[2];
  vg_class_param_t [NUM_TC-1:0] arb_prm;

  for (genvar c = 0; c < NUM_TC; c++) begin : g_arb_prm
    always_comb begin
      arb_prm[c] = CLASS_PARAM_RESET;
      arb_prm[c].weight = 8'(1 + c % 3);
    end
  end

  vg_txarb #(
      .CFG       (CFG),
      .head_t    (vg_head_t),
      .cnpreq_t  (vg_cnpreq_t),
      .grant_t   (vg_grant_t),
      .stat_inc_t(vg_stat_inc_t)
  ) u_txarb (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .prm_i             (arb_prm),
      .glob_i            (GLOB_PARAM_RESET),
      .pfc_i             (pfc),
      .head_valid_i      (head_valid),
      .head_i            (head),
      .take_o            (take),
      .take_tc_o         (take_tc),
      .cnp_valid_i       (arb_cnp_valid),
      .cnp_ready_o       (arb_cnp_ready),
      .cnp_i             (arb_cnp),
      .cnp_valid_o       (cnp_valid),
      .cnp_ready_i       (builder_ready),
      .cnp_o             (cnp),
      .gnt_valid_o       (gnt_valid),
      .gnt_ready_i       (gnt_ready),
      .gnt_o             (gnt),
      .stat_grants_o     (arb_stat[0]),
      .stat_grant_bytes_o(arb_stat[1])
  );

  // Notification points: one drains with the builder always ready, one keeps an N window
  logic [TS_W-1:0] now_ns;
  logic [1:0] np_qpctl_valid;
  vg_qp_ctl_t [1:0] np_qpctl;
  logic [1:0] np_qpctl_ready;
  logic [1:0] np_cnp_valid;
  vg_cnpreq_t [1:0] np_cnp;
  logic [1:0] np_cnp_ready;
  logic rx_valid;
  vg_rxmeta_t rx;
  vg_class_param_t [1:0][NUM_TC-1:0] np_prm;
  vg_glob_param_t [1:0] np_glob;
  int unsigned np_sent[2] = '{0, 0};

  for (genvar n = 0; n < 2; n++) begin : g_np
    vg_stat_inc_t np_stat[4];
    logic np_drop[2];
    logic np_full;

    for (genvar c = 0; c < NUM_TC; c++) begin : g_prm
      always_comb begin
        np_prm[n][c] = CLASS_PARAM_RESET;
        np_prm[n][c].n_ns = (n == 0) ? '0 : NWIN_W'(40);
      end
    end

    always_comb begin
      np_glob[n] = GLOB_PARAM_RESET;
      np_glob[n].cap_interval = (n == 0) ? 16'd0 : 16'd3;
      np_glob[n].cap_burst = 8'd2;
    end

    vg_np #(
        .CFG       (CFG),
        .rxmeta_t  (vg_rxmeta_t),
        .qp_ctl_t  (vg_qp_ctl_t),
        .cnpreq_t  (vg_cnpreq_t),
        .stat_inc_t(vg_stat_inc_t)
    ) u_np (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .prm_i             (np_prm[n]),
        .glob_i            (np_glob[n]),
        .now_ns_i          (now_ns),
        .rx_valid_i        (rx_valid),
        .rx_i              (rx),
        .qpctl_valid_i     (np_qpctl_valid[n]),
        .qpctl_ready_o     (np_qpctl_ready[n]),
        .qpctl_i           (np_qpctl[n]),
        .cnp_valid_o       (np_cnp_valid[n]),
        .cnp_ready_i       (np_cnp_ready[n]),
        .cnp_o             (np_cnp[n]),
        .stat_ce_marked_o  (np_stat[0]),
        .stat_ce_ignored_o (np_stat[1]),
        .stat_cnp_sent_o   (np_stat[2]),
        .stat_cnp_dropped_o(np_stat[3]),
        .drop_bad_qpn_o    (np_drop[0]),
        .drop_not_created_o(np_drop[1]),
        .err_queue_full_o  (np_full)
    );
  end

  // Timing wheels: one with the event port always ready, one with random ready
  logic [1:0] arm_valid;
  vg_arm_t [1:0] arm;
  logic [1:0] arm_ready;
  logic [1:0] timer_valid;
  vg_timer_ev_t [1:0] timer;
  logic [1:0] timer_ready;
  logic [1:0][US_W-1:0] now_us;
  vg_glob_param_t wheel_glob;
  int unsigned wheel_events[2] = '{0, 0};

  always_comb begin
    wheel_glob = GLOB_PARAM_RESET;
    wheel_glob.tb_inc = TB_INC_W'(250) << TS_FRAC_W;
  end

  for (genvar w = 0; w < 2; w++) begin : g_wheel
    logic [TS_W-1:0] wheel_ns;
    logic [TS_FRAC_W-1:0] wheel_frac;

    vg_twheel #(
        .CFG       (CFG),
        .arm_t     (vg_arm_t),
        .timer_ev_t(vg_timer_ev_t)
    ) u_twheel (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .glob_i       (wheel_glob),
        .tb_load_i    (1'b0),
        .tb_value_i   ('0),
        .now_ns_o     (wheel_ns),
        .now_frac_o   (wheel_frac),
        .now_us_o     (now_us[w]),
        .arm_valid_i  (arm_valid[w]),
        .arm_ready_o  (arm_ready[w]),
        .arm_i        (arm[w]),
        .timer_valid_o(timer_valid[w]),
        .timer_ready_i(timer_ready[w]),
        .timer_o      (timer[w])
    );
  end

  // Stimulus
  logic [1:0][NQ-1:0] wheel_armed;
  logic [1:0][NQ-1:0][DL_W-1:0] wheel_deadline;
  int unsigned arm_wait[2];
  int unsigned created[2];

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(cycles) + 1000) begin
      $display("TEST FAILED: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pfc <= '0;
      head_valid <= '0;
      head <= '0;
      arb_cnp_valid <= 1'b0;
      arb_cnp <= '0;
      builder_ready <= 1'b1;
      gnt_ready <= 1'b1;
      now_ns <= TS_W'($urandom);
      np_qpctl_valid <= '0;
      np_qpctl <= '0;
      np_cnp_ready <= '0;
      rx_valid <= 1'b0;
      rx <= '0;
      arm_valid <= '0;
      arm <= '0;
      timer_ready <= 2'b01;
      wheel_armed <= '0;
      wheel_deadline <= '0;
      arm_wait <= '{0, 0};
      created <= '{0, 0};
    end else begin
      // Arbiter inputs
      for (int c = 0; c < NUM_TC; c++) begin
        if (chance(5)) pfc[c] <= !pfc[c];
        // a head stays until it is taken, as the pacer keeps it
        if ((take && take_tc == TC_W'(c)) || !head_valid[c]) begin
          head_valid[c] <= chance(60);
          head[c] <= '{qpn: QPN_W'($urandom), len: LEN_W'($urandom)};
        end
      end
      if (!arb_cnp_valid || arb_cnp_ready) begin
        arb_cnp_valid <= chance(20);
        arb_cnp <= '{qpn: QPN_W'($urandom), tc: TC_W'($urandom)};
      end
      builder_ready <= chance(80);
      gnt_ready <= chance(75);

      // Notification point inputs
      now_ns <= now_ns + TS_W'(3);
      for (int n = 0; n < 2; n++) begin
        if (np_qpctl_valid[n] && np_qpctl_ready[n]) begin
          np_qpctl_valid[n] <= 1'b0;
          created[n] <= created[n] + 1;
        end else if (!np_qpctl_valid[n] && created[n] < NQ) begin
          np_qpctl_valid[n] <= 1'b1;
          np_qpctl[n] <= '{create: 1'b1, qpn: QPN_W'(created[n]), tc: '0};
        end
      end
      np_cnp_ready[0] <= 1'b1;
      np_cnp_ready[1] <= chance(60);
      rx_valid <= chance(40);
      rx <= '{
          qpn: QPN_W'($urandom % (2 * NQ)),
          tc: TC_W'($urandom),
          ce: chance(90),
          cnp: chance(5)
      };

      // Wheel inputs, under the same arming rules as the formal harness
      timer_ready[0] <= 1'b1;
      timer_ready[1] <= chance(60);
      for (int w = 0; w < 2; w++) begin
        automatic int unsigned q = $urandom % NQ;
        automatic logic [DL_W-1:0] now_dl = now_us[w][DL_W-1:0];
        automatic logic ok;
        if (timer_valid[w] && timer_ready[w]) wheel_armed[w][timer[w].qpn[1:0]] <= 1'b0;
        if (arm_valid[w] && arm_ready[w]) begin
          arm_valid[w] <= 1'b0;
          wheel_armed[w][arm[w].qpn[1:0]] <= !arm[w].disarm;
          wheel_deadline[w][arm[w].qpn[1:0]] <= arm[w].deadline;
          arm_wait[w] <= 3;
        end else if (arm_valid[w]) begin
          // hold until taken; the checker treats an arm that lands close to the old deadline
          // as unsure
        end else if (arm_wait[w] != 0) begin
          arm_wait[w] <= arm_wait[w] - 1;
        end else begin
          ok = !wheel_armed[w][q] || DL_W'(wheel_deadline[w][q] - now_dl) >= DL_W'(4) &&
               DL_W'(wheel_deadline[w][q] - now_dl) < DL_W'(4096);
          if (ok && chance(50)) begin
            arm_valid[w] <= 1'b1;
            arm[w] <= '{
                disarm: chance(10),
                qpn: QPN_W'(q),
                gen: GEN_W'($urandom),
                deadline: now_dl + DL_W'(1 + $urandom % 12)
            };
          end
        end
      end
    end
  end

  // Activity counts, so the run cannot pass on silence
  int unsigned grants = 0;
  int unsigned cnps = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (take) grants <= grants + 1;
      if (cnp_valid && builder_ready) cnps <= cnps + 1;
      for (int n = 0; n < 2; n++) begin
        if (np_cnp_valid[n] && np_cnp_ready[n]) np_sent[n] <= np_sent[n] + 1;
        if (timer_valid[n] && timer_ready[n]) wheel_events[n] <= wheel_events[n] + 1;
      end
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    $display(
        "MEASURED: grants %0d, CNP requests %0d, NP requests %0d and %0d, timer events %0d and %0d",
        grants, cnps, np_sent[0], np_sent[1], wheel_events[0], wheel_events[1]);
    if (grants == 0 || cnps == 0 || np_sent[0] == 0 || np_sent[1] == 0 ||
        wheel_events[0] == 0 || wheel_events[1] == 0) begin
      $display("TEST FAILED: a unit saw no traffic");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
