// Formal harness for the notification point at the proof size
module fv_np
  import vg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [2:0] time_step_i,
    input logic [5:0] window_i,
    input logic [1:0] cap_interval_i,
    input logic rx_valid_i,
    input vg_rxmeta_t rx_i,
    input logic qpctl_valid_i,
    input vg_qp_ctl_t qpctl_i,
    input logic cnp_ready_i,
    input logic cnp_allow_i,
    input logic [TC_W-1:0] cnp_tc_i
);

  localparam vg_cfg_t CFG = VG_CFG_PROOF;
  localparam int unsigned NQ = CFG.num_qp;
  localparam int unsigned QW = $clog2(NQ);
`ifdef FV_NP_DRAIN
  localparam bit DRAIN = 1'b1;
`else
  localparam bit DRAIN = 1'b0;
`endif
  localparam int unsigned DRAIN_CYCLES = 10;
  localparam int unsigned CREATE_SETTLE = 4;

  // Parameters: one N window for every class, rate cap off for the drain proof
  vg_class_param_t [NUM_TC-1:0] prm;
  vg_glob_param_t glob;

  for (genvar c = 0; c < NUM_TC; c++) begin : g_param
    always_comb begin
      prm[c] = CLASS_PARAM_RESET;
      prm[c].n_ns = NWIN_W'(window_i);
    end
  end

  always_comb begin
    glob = GLOB_PARAM_RESET;
    glob.cap_interval = 16'(cap_interval_i);
    glob.cap_burst = 8'd2;
    glob.cnp_tc = cnp_tc_i;
  end

  // Timebase from an arbitrary start
  logic [TS_W-1:0] now_ns;

  always_ff @(posedge clk_i) now_ns <= now_ns + TS_W'(time_step_i);

  // Unit
  logic qpctl_ready;
  logic cnp_valid;
  vg_cnpreq_t cnp;
  vg_stat_inc_t stat_ce_marked;
  vg_stat_inc_t stat_ce_ignored;
  vg_stat_inc_t stat_cnp_sent;
  vg_stat_inc_t stat_cnp_dropped;
  logic drop_bad_qpn;
  logic drop_not_created;
  logic err_queue_full;
  logic cnp_ready;
  logic cnp_shown;

  // The arbiter shows the request while it allows it, and passes the builder's ready then
  assign cnp_shown = cnp_valid && (DRAIN || cnp_allow_i);
  assign cnp_ready = DRAIN ? 1'b1 : cnp_allow_i && cnp_ready_i;

  vg_np #(
      .CFG       (CFG),
      .rxmeta_t  (vg_rxmeta_t),
      .qp_ctl_t  (vg_qp_ctl_t),
      .cnpreq_t  (vg_cnpreq_t),
      .stat_inc_t(vg_stat_inc_t)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .prm_i             (prm),
      .glob_i            (glob),
      .now_ns_i          (now_ns),
      .rx_valid_i        (rx_valid_i),
      .rx_i              (rx_i),
      .qpctl_valid_i     (qpctl_valid_i),
      .qpctl_ready_o     (qpctl_ready),
      .qpctl_i           (qpctl_i),
      .cnp_valid_o       (cnp_valid),
      .cnp_shown_i       (cnp_shown),
      .cnp_ready_i       (cnp_ready),
      .cnp_o             (cnp),
      .stat_ce_marked_o  (stat_ce_marked),
      .stat_ce_ignored_o (stat_ce_ignored),
      .stat_cnp_sent_o   (stat_cnp_sent),
      .stat_cnp_dropped_o(stat_cnp_dropped),
      .drop_bad_qpn_o    (drop_bad_qpn),
      .drop_not_created_o(drop_not_created),
      .err_queue_full_o  (err_queue_full)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb assume (rst_ni == started);

  // Stimulus rules: fixed time step and window, creates only
  always_comb begin
    assume (time_step_i != '0 && time_step_i <= 3'd4);
    if (DRAIN) begin
      // the window is 0, so the time of day does not matter here
      assume (time_step_i == 3'd3);
      if (!started) assume (now_ns == '0);
      assume (window_i == '0);
      assume (cap_interval_i == '0);
    end else begin
      // a fixed time line that crosses the 2^30 ns wrap of the stamps after 13 cycles
      assume (time_step_i == 3'd3);
      assume (window_i == 6'd24);
      if (!started) assume (now_ns == TS_W'((1 << NP_TS_W) - 40));
    end
    if (qpctl_valid_i) assume (qpctl_i.create && qpctl_i.qpn < QPN_W'(NQ));
    assume (rx_i.qpn < QPN_W'(2 * NQ));
    // every class has the same parameters, so one packet class covers them all
    assume (rx_i.tc == '0);
    if (!started) assume (now_ns[TS_W-1:NP_TS_W] == '0);
  end

  always_ff @(posedge clk_i) begin
    if (started) begin
      assume (time_step_i == $past(time_step_i));
      assume (window_i == $past(window_i));
      assume (cap_interval_i == $past(cap_interval_i));
      if ($past(rst_ni && qpctl_valid_i && !qpctl_ready)) begin
        assume (qpctl_valid_i && qpctl_i == $past(qpctl_i));
      end
    end
  end

  // Marks and accepts as seen at the ports
  logic [QW-1:0] mark_q;
  logic [QW-1:0] cnp_q;
  logic mark;
  logic accept;
  logic accept_q;

  assign mark_q = rx_i.qpn[QW-1:0];
  assign cnp_q  = cnp.qpn[QW-1:0];
  assign mark   = rst_ni && rx_valid_i && rx_i.ce && !rx_i.cnp && rx_i.qpn < QPN_W'(NQ);
  assign accept = cnp_shown && cnp_ready;

  // Class of the request at its first cycle at the port
  logic shown_before;
  logic [QW-1:0] shown_qpn;
  logic [TC_W-1:0] shown_tc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_before <= 1'b0;
      shown_qpn <= '0;
      shown_tc <= '0;
    end else begin
      if (cnp_shown && !shown_before) begin
        shown_qpn <= cnp_q;
        shown_tc  <= cnp.tc;
      end
      shown_before <= shown_before ? !accept : cnp_shown && !accept;
    end
  end

  logic [NQ-1:0][3:0] created_age;
  logic [NQ-1:0] waiting;
  logic [NQ-1:0][5:0] waiting_age;
  logic [NQ-1:0] mark_since;
  logic [NQ-1:0] sent_before;
  logic [NQ-1:0][TS_W-1:0] sent_at;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      created_age <= '0;
      waiting <= '0;
      waiting_age <= '0;
      mark_since <= '0;
      sent_before <= '0;
      sent_at <= '0;
      accept_q <= 1'b0;
    end else begin
      accept_q <= accept;
      for (int q = 0; q < NQ; q++) begin
        if (created_age[q] != '0 && created_age[q] != 4'hf) created_age[q] <= created_age[q] + 4'd1;
        if (waiting[q]) waiting_age[q] <= waiting_age[q] + 6'd1;
        if (mark && mark_q == QW'(q)) begin
          mark_since[q] <= 1'b1;
          if (!waiting[q] && created_age[q] >= 4'(CREATE_SETTLE)) begin
            waiting[q] <= 1'b1;
            waiting_age[q] <= '0;
          end
        end
        if (accept && cnp_q == QW'(q)) begin
          waiting[q] <= 1'b0;
          mark_since[q] <= 1'b0;
          sent_before[q] <= 1'b1;
          sent_at[q] <= now_ns;
        end
      end
      if (qpctl_valid_i && qpctl_ready && created_age[qpctl_i.qpn[QW-1:0]] == '0) begin
        created_age[qpctl_i.qpn[QW-1:0]] <= 4'd1;
      end
    end
  end

  // A QP is created once, as the event pipeline refuses a second create
  always_comb begin
    if (rst_ni && qpctl_valid_i) assume (created_age[qpctl_i.qpn[QW-1:0]] == '0);
  end

  // Checks
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      request_fields : assert (!cnp_valid || (cnp.qpn < QPN_W'(NQ) && created_age[cnp_q] != '0));
      request_class :
      assert (!cnp_valid || (shown_before ? cnp_q == shown_qpn && cnp.tc == shown_tc :
                                            cnp.tc == glob.cnp_tc));
      request_kept : assert (!shown_before || cnp_valid);
      request_has_mark : assert (!accept || mark_since[cnp_q]);
      one_per_two_cycles : assert (!(accept_q && cnp_valid));
      queue_never_full : assert (!err_queue_full && !stat_cnp_dropped.valid);
      if (!DRAIN) begin
        window_kept :
        assert (!accept || !sent_before[cnp_q] || (now_ns - sent_at[cnp_q]) >= TS_W'(window_i));
      end
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_drain
    always_ff @(posedge clk_i) begin
      if (rst_ni && DRAIN) begin
        drained_in_time : assert (!waiting[q] || waiting_age[q] < 6'(DRAIN_CYCLES));
      end
    end
  end

  // Reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_two_sent : cover (accept && sent_before[cnp_q]);
      cover_three_waiting : cover (waiting == 4'b1110 || waiting == 4'b0111);
    end
  end

endmodule
