// Random stimulus at the proof size for the bound property checkers
module tb_fv_sva;
  import vg_pkg::*;

  localparam vg_cfg_t CFG = VG_CFG_PROOF;
  localparam int unsigned NQ = CFG.num_qp;
  localparam int unsigned QW = $clog2(NQ);
  localparam logic [DL_W-1:0] DL_HALF = DL_W'(1) << (DL_W - 1);

  bind vg_txarb vg_txarb_sva u_txarb_sva (.*);
  bind vg_np vg_np_sva #(.CFG(CFG)) u_np_sva (.*);
  bind vg_twheel vg_twheel_sva #(.CFG(CFG)) u_twheel_sva (.*);
  bind vg_evpipe vg_evpipe_sva #(
      .CFG(CFG)
  ) u_evpipe_sva (
      .*,
      .issue_take_i  (u_issue.head_take),
      .issue_open_i  (u_issue.open_i),
      .timer_urgent_i(u_issue.timer_urgent),
      .byte_urgent_i (u_issue.byte_urgent)
  );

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
  logic [NUM_TC-1:0] head_prompt;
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
      .head_prompt_i     (head_prompt),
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
  logic [1:0] np_allow;
  logic [1:0][TC_W-1:0] np_tc;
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
      np_glob[n].cnp_tc = np_tc[n];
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
        .cnp_shown_i       (np_cnp_valid[n] && np_allow[n]),
        .cnp_ready_i       (np_cnp_ready[n] && np_allow[n]),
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
      head_prompt <= '0;
      arb_cnp_valid <= 1'b0;
      arb_cnp <= '0;
      builder_ready <= 1'b1;
      gnt_ready <= 1'b1;
      now_ns <= TS_W'($urandom);
      np_qpctl_valid <= '0;
      np_qpctl <= '0;
      np_cnp_ready <= '0;
      np_allow <= '0;
      np_tc <= '0;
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
        if (chance(10)) head_prompt[c] <= !head_prompt[c];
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
      // the second one also sees the arbiter hold its request back and CNP_CLASS commits
      np_allow[0] <= 1'b1;
      np_allow[1] <= chance(70);
      if (chance(2)) np_tc[1] <= TC_W'($urandom);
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
               DL_W'(wheel_deadline[w][q] - now_dl) < DL_HALF;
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


  // Event pipeline with its context store and datapath, under the stimulus rules of its proof
  vg_class_param_t [NUM_TC-1:0] ev_prm;
  logic ev_rx_valid;
  vg_rxmeta_t ev_rx;
  logic ev_cfg_valid;
  logic ev_cfg_ready;
  vg_cfg_ev_t ev_cfg;
  logic ev_rsp_valid;
  vg_cfg_rsp_t ev_rsp;
  logic ev_timer_valid;
  logic ev_timer_ready;
  vg_timer_ev_t ev_timer;
  logic ev_byte_valid;
  logic ev_byte_ready;
  vg_byte_ev_t ev_byte;
  logic ev_rd_en;
  logic [QPN_W-1:0] ev_rd_qpn;
  vg_rp_ctx_t ev_rd_data;
  logic ev_wr_en;
  logic [QPN_W-1:0] ev_wr_qpn;
  vg_rp_ctx_t ev_wr_data;
  logic ev_init_done;
  logic [QPN_W:0] ev_sweep_ptr;
  logic ev_alu_in_valid;
  vg_rpalu_in_t ev_alu_in;
  logic ev_alu_out_valid;
  vg_rpalu_out_t ev_alu_out;
  logic ev_trace_valid;
  vg_trace_t ev_trace;
  logic [4:0] ev_side_valid;
  vg_rate_upd_t ev_rate;
  vg_arm_t ev_arm;
  vg_epoch_wr_t ev_epoch;
  vg_qp_ctl_t ev_qpctl;
  vg_stat_inc_t ev_stat[5];
  logic [2:0] ev_drop;
  logic ev_cnp_room;
  logic ev_drained;
  logic [NQ-1:0] ev_create_sent;
  logic [NQ-1:0] ev_live;
  int ev_cnp_open[NQ];
  int ev_byte_open[NQ];
  logic [NQ-1:0][EPOCH_W-1:0] ev_epoch_seen;
  longint unsigned ev_last[NQ];
  longint unsigned ev_last_cnp[NQ];
  int unsigned ev_records = 0;
  logic ev_accepted;

  // one event in any two cycles, which the proof size's pipeline can issue
  assign ev_accepted = ev_rx_valid || ev_cfg_valid && ev_cfg_ready ||
                       ev_timer_valid && ev_timer_ready || ev_byte_valid && ev_byte_ready;

  for (genvar c = 0; c < NUM_TC; c++) begin : g_ev_prm
    assign ev_prm[c] = CLASS_PARAM_RESET;
  end

  vg_ctx #(
      .CFG  (CFG),
      .ctx_t(vg_rp_ctx_t)
  ) u_ev_ctx (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_en_i    (ev_rd_en),
      .rd_qpn_i   (ev_rd_qpn),
      .rd_data_o  (ev_rd_data),
      .wr_en_i    (ev_wr_en),
      .wr_qpn_i   (ev_wr_qpn),
      .wr_data_i  (ev_wr_data),
      .init_done_o(ev_init_done),
      .sweep_ptr_o(ev_sweep_ptr)
  );

  vg_evpipe #(
      .CFG        (CFG),
      .rxmeta_t   (vg_rxmeta_t),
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
      .trace_t    (vg_trace_t)
  ) u_evpipe (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .rx_valid_i        (ev_rx_valid),
      .rx_i              (ev_rx),
      .cfg_valid_i       (ev_cfg_valid),
      .cfg_ready_o       (ev_cfg_ready),
      .cfg_i             (ev_cfg),
      .cfg_rsp_valid_o   (ev_rsp_valid),
      .cfg_rsp_o         (ev_rsp),
      .cnp_room_o        (ev_cnp_room),
      .drain_req_i       (1'b0),
      .drained_o         (ev_drained),
      .prm_i             (ev_prm),
      .now_us_i          (US_W'(1000)),
      .timer_valid_i     (ev_timer_valid),
      .timer_ready_o     (ev_timer_ready),
      .timer_i           (ev_timer),
      .byte_valid_i      (ev_byte_valid),
      .byte_ready_o      (ev_byte_ready),
      .byte_i            (ev_byte),
      .ctx_rd_en_o       (ev_rd_en),
      .ctx_rd_qpn_o      (ev_rd_qpn),
      .ctx_rd_data_i     (ev_rd_data),
      .ctx_wr_en_o       (ev_wr_en),
      .ctx_wr_qpn_o      (ev_wr_qpn),
      .ctx_wr_data_o     (ev_wr_data),
      .sweep_ptr_i       (ev_sweep_ptr),
      .alu_valid_o       (ev_alu_in_valid),
      .alu_o             (ev_alu_in),
      .alu_valid_i       (ev_alu_out_valid),
      .alu_i             (ev_alu_out),
      .rate_valid_o      (ev_side_valid[0]),
      .rate_ready_i      (1'b1),
      .rate_o            (ev_rate),
      .arm_valid_o       (ev_side_valid[1]),
      .arm_ready_i       (1'b1),
      .arm_o             (ev_arm),
      .epoch_valid_o     (ev_side_valid[2]),
      .epoch_ready_i     (1'b1),
      .epoch_o           (ev_epoch),
      .qpctl_valid_o     (ev_side_valid[3]),
      .qpctl_ready_i     (1'b1),
      .qpctl_o           (ev_qpctl),
      .stat_cnp_rx_o     (ev_stat[0]),
      .stat_cnp_ignored_o(ev_stat[1]),
      .stat_rate_cuts_o  (ev_stat[2]),
      .stat_timer_o      (ev_stat[3]),
      .stat_byte_o       (ev_stat[4]),
      .drop_bad_qpn_o    (ev_drop[0]),
      .drop_not_created_o(ev_drop[1]),
      .drop_overflow_o   (ev_drop[2]),
      .trace_valid_o     (ev_trace_valid),
      .trace_o           (ev_trace)
  );

  vg_rpalu #(
      .CFG        (CFG),
      .rpalu_in_t (vg_rpalu_in_t),
      .rpalu_out_t(vg_rpalu_out_t)
  ) u_ev_rpalu (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (ev_alu_in_valid),
      .in_i       (ev_alu_in),
      .out_valid_o(ev_alu_out_valid),
      .out_o      (ev_alu_out)
  );

  // One event offered at a time and held until taken, so at most one is accepted per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_rx_valid <= 1'b0;
      ev_rx <= '0;
      ev_cfg_valid <= 1'b0;
      ev_cfg <= '0;
      ev_timer_valid <= 1'b0;
      ev_timer <= '0;
      ev_byte_valid <= 1'b0;
      ev_byte <= '0;
      ev_create_sent <= '0;
      ev_live <= '0;
      ev_epoch_seen <= '0;
      for (int q = 0; q < NQ; q++) begin
        ev_cnp_open[q] <= 0;
        ev_byte_open[q] <= 0;
        ev_last[q] <= 0;
        ev_last_cnp[q] <= 0;
      end
    end else begin
      automatic int unsigned q = $urandom % NQ;
      automatic int unsigned kind = $urandom % 4;
      automatic
      logic
      busy = ev_cfg_valid || ev_timer_valid || ev_byte_valid || ev_rx_valid || ev_accepted;
      automatic logic fresh = ev_live[q] || !ev_create_sent[q];

      // Records and responses
      if (ev_trace_valid && ev_trace.qpn < QPN_W'(NQ)) begin
        ev_records <= ev_records + 1;
        ev_epoch_seen[ev_trace.qpn[QW-1:0]] <= ev_trace.ctx.epoch;
        if (!ev_trace.cfg && ev_trace.op.cnp) begin
          ev_cnp_open[ev_trace.qpn[QW-1:0]] <= ev_cnp_open[ev_trace.qpn[QW-1:0]] - 1;
        end else if (!ev_trace.cfg && ev_trace.op.inc_byte) begin
          ev_byte_open[ev_trace.qpn[QW-1:0]] <= ev_byte_open[ev_trace.qpn[QW-1:0]] - 1;
        end
      end
      if (ev_rsp_valid && ev_rsp.op == CFG_CREATE && ev_rsp.status == ST_OK) begin
        ev_live[ev_rsp.qpn[QW-1:0]] <= 1'b1;
      end

      ev_rx_valid <= 1'b0;
      if (ev_cfg_valid && ev_cfg_ready) ev_cfg_valid <= 1'b0;
      if (ev_timer_valid && ev_timer_ready) ev_timer_valid <= 1'b0;
      if (ev_byte_valid && ev_byte_ready) ev_byte_valid <= 1'b0;

      if (!busy && cycle - ev_last[q] >= RPALU_LAT && chance(50)) begin
        if (kind == 0 && chance(10)) begin
          // a CNP for a QPN beyond the table
          ev_rx_valid <= 1'b1;
          ev_rx <= '{qpn: QPN_W'(NQ + q), tc: '0, ce: 1'b0, cnp: 1'b1};
        end else if (kind == 0 && fresh && ev_byte_open[q] == 0 &&
                     cycle - ev_last_cnp[q] >= 16) begin
          ev_rx_valid <= 1'b1;
          ev_rx <= '{qpn: QPN_W'(q), tc: TC_W'($urandom), ce: 1'b0, cnp: 1'b1};
          ev_last_cnp[q] <= cycle;
          ev_last[q] <= cycle;
          if (ev_live[q]) ev_cnp_open[q] <= ev_cnp_open[q] + 1;
        end else if (kind == 1 && chance(20)) begin
          automatic vg_cfg_op_e op = chance(50) ? CFG_CREATE : CFG_CTX_READ;
          ev_cfg_valid <= 1'b1;
          ev_cfg <= '{op: op, qpn: QPN_W'(q), tc: TC_W'($urandom), ctx: '0};
          ev_last[q] <= cycle;
          if (op == CFG_CREATE) ev_create_sent[q] <= 1'b1;
        end else if (kind == 2 && fresh) begin
          automatic logic [GEN_W-1:0] gen = chance(80) ? '0 : GEN_W'(1);
          ev_timer_valid <= 1'b1;
          ev_timer <= '{qpn: QPN_W'(q), gen: gen};
          ev_last[q] <= cycle;
        end else if (kind == 3 && fresh && (!ev_live[q] || ev_cnp_open[q] == 0)) begin
          automatic logic [EPOCH_W-1:0] epoch = ev_epoch_seen[q];
          if (ev_live[q] && epoch != '0 && chance(20)) epoch = epoch - EPOCH_W'(1);
          ev_byte_valid <= 1'b1;
          ev_byte <= '{qpn: QPN_W'(q), epoch: epoch};
          ev_last[q] <= cycle;
          if (ev_live[q] && epoch == ev_epoch_seen[q]) ev_byte_open[q] <= ev_byte_open[q] + 1;
        end
      end
    end
  end

  // Calendar: a pacer and its own arbiter, checked at their ports
  localparam int unsigned CAL_UNLIMITED_TC = 6;

  typedef enum logic [1:0] {
    QP_ABSENT,
    QP_CREATING,
    QP_LIVE,
    QP_DESTROYING
  } qp_state_e;

  vg_class_param_t [NUM_TC-1:0] cal_prm;
  logic [TS_W+TS_FRAC_W-1:0] cal_now;
  logic cal_bl_valid;
  logic cal_bl_ready;
  vg_backlog_t cal_bl;
  logic cal_ivl_valid;
  vg_ivl_upd_t cal_ivl;
  logic [NUM_TC-1:0] cal_head_valid;
  vg_head_t [NUM_TC-1:0] cal_head;
  logic [NUM_TC-1:0] cal_head_prompt;
  logic cal_take;
  logic [TC_W-1:0] cal_take_tc;
  logic cal_done;
  logic [QPN_W-1:0] cal_done_qpn;
  logic [2:0] cal_drop;
  logic [NUM_TC-1:0] cal_pfc;
  logic cal_gnt_ready;
  logic cal_gnt_valid;
  vg_grant_t cal_gnt;
  logic cal_cnp_ready;
  logic cal_cnp_valid;
  vg_cnpreq_t cal_cnp;
  vg_stat_inc_t cal_stat[2];
  qp_state_e cal_state[NQ];
  logic [NQ-1:0][TC_W-1:0] cal_cls;
  int unsigned cal_gap[NQ];
  logic cal_cmd_busy;
  int unsigned cal_grants = 0;
  int unsigned cal_destroys = 0;

  for (genvar c = 0; c < NUM_TC; c++) begin : g_cal_prm
    always_comb begin
      cal_prm[c] = CLASS_PARAM_RESET;
      cal_prm[c].mode = (c == CAL_UNLIMITED_TC) ? MODE_UNLIMITED : MODE_DCQCN;
      cal_prm[c].allowance_ns = 16'(16 * c);
    end
  end

  vg_pacer #(
      .CFG      (CFG),
      .backlog_t(vg_backlog_t),
      .ivl_upd_t(vg_ivl_upd_t),
      .head_t   (vg_head_t)
  ) u_cal_pacer (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .prm_i             (cal_prm),
      .now_ns_i          (cal_now[TS_W+TS_FRAC_W-1:TS_FRAC_W]),
      .now_frac_i        (cal_now[TS_FRAC_W-1:0]),
      .bl_valid_i        (cal_bl_valid),
      .bl_ready_o        (cal_bl_ready),
      .bl_i              (cal_bl),
      .ivl_valid_i       (cal_ivl_valid),
      .ivl_i             (cal_ivl),
      .head_valid_o      (cal_head_valid),
      .head_o            (cal_head),
      .head_prompt_o     (cal_head_prompt),
      .offer_i           (cal_gnt_valid),
      .take_i            (cal_take),
      .take_tc_i         (cal_take_tc),
      .qp_done_o         (cal_done),
      .qp_done_qpn_o     (cal_done_qpn),
      .drop_bad_qpn_o    (cal_drop[0]),
      .drop_not_created_o(cal_drop[1]),
      .drop_bad_class_o  (cal_drop[2])
  );

  vg_txarb #(
      .CFG       (CFG),
      .head_t    (vg_head_t),
      .cnpreq_t  (vg_cnpreq_t),
      .grant_t   (vg_grant_t),
      .stat_inc_t(vg_stat_inc_t)
  ) u_cal_txarb (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .prm_i             (cal_prm),
      .glob_i            (GLOB_PARAM_RESET),
      .pfc_i             (cal_pfc),
      .head_valid_i      (cal_head_valid),
      .head_i            (cal_head),
      .head_prompt_i     (cal_head_prompt),
      .take_o            (cal_take),
      .take_tc_o         (cal_take_tc),
      .cnp_valid_i       (1'b0),
      .cnp_ready_o       (cal_cnp_ready),
      .cnp_i             ('0),
      .cnp_valid_o       (cal_cnp_valid),
      .cnp_ready_i       (1'b1),
      .cnp_o             (cal_cnp),
      .gnt_valid_o       (cal_gnt_valid),
      .gnt_ready_i       (cal_gnt_ready),
      .gnt_o             (cal_gnt),
      .stat_grants_o     (cal_stat[0]),
      .stat_grant_bytes_o(cal_stat[1])
  );

  vg_calendar_sva #(
      .CFG(CFG)
  ) u_calendar_sva (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .prm_i        (cal_prm),
      .now_ns_i     (cal_now[TS_W+TS_FRAC_W-1:TS_FRAC_W]),
      .now_frac_i   (cal_now[TS_FRAC_W-1:0]),
      .bl_valid_i   (cal_bl_valid),
      .bl_ready_i   (cal_bl_ready),
      .bl_i         (cal_bl),
      .ivl_valid_i  (cal_ivl_valid),
      .ivl_i        (cal_ivl),
      .head_valid_i (cal_head_valid),
      .head_i       (cal_head),
      .take_i       (cal_take),
      .take_tc_i    (cal_take_tc),
      .qp_done_i    (cal_done),
      .qp_done_qpn_i(cal_done_qpn),
      .pfc_i        (cal_pfc),
      .gnt_valid_i  (cal_gnt_valid),
      .gnt_i        (cal_gnt)
  );

  always_comb begin
    cal_cmd_busy = cal_ivl_valid;
    for (int q = 0; q < NQ; q++) begin
      if (cal_state[q] == QP_CREATING || cal_state[q] == QP_DESTROYING) cal_cmd_busy = 1'b1;
    end
  end

  // Calendar stimulus, under the stimulus rules of the calendar proof
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cal_now <= {TS_W'($urandom % (1 << 20)), TS_FRAC_W'(0)};
      cal_bl_valid <= 1'b0;
      cal_bl <= '0;
      cal_ivl_valid <= 1'b0;
      cal_ivl <= '0;
      cal_pfc <= '0;
      cal_gnt_ready <= 1'b1;
      for (int q = 0; q < NQ; q++) begin
        cal_state[q] <= QP_ABSENT;
        cal_gap[q]   <= 100;
      end
      cal_cls <= '0;
    end else begin
      automatic int unsigned q = $urandom % NQ;
      automatic logic [QW-1:0] bl_q = cal_bl.qpn[QW-1:0];
      automatic logic ivl_busy = 1'b0;

      cal_now <= cal_now + (TS_W + TS_FRAC_W)'(TB_INC_333MHZ);
      for (int c = 0; c < NUM_TC; c++) begin
        if (chance(2)) cal_pfc[c] <= !cal_pfc[c];
      end
      cal_gnt_ready <= chance(85);

      for (int p = 0; p < NQ; p++) begin
        if (cal_gap[p] < 100) cal_gap[p] <= cal_gap[p] + 1;
      end
      if (cal_done && cal_done_qpn < QPN_W'(NQ)) begin
        if (cal_state[cal_done_qpn[QW-1:0]] == QP_CREATING) begin
          cal_state[cal_done_qpn[QW-1:0]] <= QP_LIVE;
        end else begin
          cal_state[cal_done_qpn[QW-1:0]] <= QP_ABSENT;
        end
      end

      // creates and destroys
      cal_ivl_valid <= 1'b0;
      // one command at a time, as the command register issues them
      if (chance(3) && !(cal_bl_valid && bl_q == QW'(q)) && !cal_cmd_busy) begin
        if (cal_state[q] == QP_ABSENT && !(cal_done && cal_done_qpn == QPN_W'(q))) begin
          cal_ivl_valid <= 1'b1;
          cal_ivl <= '{
              op: RU_CREATE,
              qpn: QPN_W'(q),
              tc: TC_W'($urandom),
              gen: '0,
              ivl: '{mant: 16'h8000 | 16'($urandom), exp: 6'(22 + $urandom % 6)}
          };
          cal_state[q] <= QP_CREATING;
          ivl_busy = 1'b1;
        end else if (cal_state[q] == QP_LIVE && chance(20)) begin
          cal_ivl_valid <= 1'b1;
          cal_ivl <= '{op: RU_DESTROY, qpn: QPN_W'(q), tc: '0, gen: '0, ivl: '0};
          cal_state[q] <= QP_DESTROYING;
          cal_destroys <= cal_destroys + 1;
          ivl_busy = 1'b1;
        end
      end
      if (cal_ivl_valid && cal_ivl.op == RU_CREATE) cal_cls[cal_ivl.qpn[QW-1:0]] <= cal_ivl.tc;

      // reports, held until taken
      if (cal_bl_valid && cal_bl_ready && cal_bl.qpn < QPN_W'(NQ)) cal_gap[bl_q] <= 0;
      if (!cal_bl_valid || cal_bl_ready) begin
        automatic int unsigned r = $urandom % (2 * NQ);
        automatic logic [QW-1:0] r_q = QW'(r);
        automatic logic ok = 1'b1;
        if (r < NQ) begin
          ok = cal_state[r_q] != QP_CREATING && cal_state[r_q] != QP_DESTROYING &&
               !(ivl_busy && QW'(q) == r_q) && cal_gap[r_q] >= 4 &&
               !(cal_bl_valid && cal_bl_ready && bl_q == r_q);
        end
        cal_bl_valid <= ok && chance(40);
        cal_bl <= '{
            qpn: QPN_W'(r),
            tc: chance(90) ? cal_cls[r_q] : TC_W'($urandom),
            len: chance(20) ? '0 : LEN_W'(1 + $urandom % 200),
            adj: '0
        };
      end
    end
  end

  // Longest wait of a due QP and longest create or destroy, read from the checker's model
  int unsigned cal_wait_max = 0;
  int unsigned cal_done_max = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (cal_take) cal_grants <= cal_grants + 1;
      for (int q = 0; q < NQ; q++) begin
        if (u_calendar_sva.wait_count[q] > cal_wait_max) begin
          cal_wait_max <= u_calendar_sva.wait_count[q];
        end
        if (u_calendar_sva.pending[q] && u_calendar_sva.pending_age[q] > cal_done_max) begin
          cal_done_max <= u_calendar_sva.pending_age[q];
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
    $display("MEASURED: event pipeline records %0d", ev_records);
    $display(
        "MEASURED: calendar grants %0d, destroys %0d, longest due wait %0d cycles, longest create or destroy %0d cycles",
        cal_grants, cal_destroys, cal_wait_max, cal_done_max);
    if (grants == 0 || cnps == 0 || np_sent[0] == 0 || np_sent[1] == 0 ||
        wheel_events[0] == 0 || wheel_events[1] == 0 || cal_grants == 0 || cal_destroys == 0 ||
        ev_records == 0) begin
      $display("TEST FAILED: a unit saw no traffic");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
