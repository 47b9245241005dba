// Formal harness for the timebase and one bank of the timing wheel at the proof size
module fv_twheel
  import vg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic arm_valid_i,
    input vg_arm_t arm_i,
    input logic timer_ready_i
);

  localparam vg_cfg_t CFG = VG_CFG_PROOF;
  localparam int unsigned NQ = CFG.num_qp;
  localparam int unsigned QW = $clog2(NQ);
  localparam int unsigned STEP_NS = 250;
  localparam int unsigned MAX_AHEAD_US = 9;
  localparam int unsigned REARM_MARGIN_US = 3;
  localparam int unsigned LATE_US = 4;
  localparam logic [DL_W-1:0] DL_HALF = DL_W'(1) << (DL_W - 1);
`ifdef FV_TWHEEL_READY
  localparam bit READY = 1'b1;
`else
  localparam bit READY = 1'b0;
`endif

  // Time moves 250 ns per cycle, so a microsecond passes every four cycles
  vg_glob_param_t glob;

  always_comb begin
    glob = GLOB_PARAM_RESET;
    glob.tb_inc = TB_INC_W'(STEP_NS) << TS_FRAC_W;
  end

  logic [TS_W-1:0] now_ns;
  logic [TS_FRAC_W-1:0] now_frac;
  logic [US_W-1:0] now_us;
  logic arm_ready;
  logic timer_valid;
  vg_timer_ev_t timer;
  logic timer_ready;

  assign timer_ready = READY ? 1'b1 : timer_ready_i;

  vg_twheel #(
      .CFG       (CFG),
      .arm_t     (vg_arm_t),
      .timer_ev_t(vg_timer_ev_t)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .glob_i       (glob),
      .tb_load_i    (1'b0),
      .tb_value_i   ('0),
      .now_ns_o     (now_ns),
      .now_frac_o   (now_frac),
      .now_us_o     (now_us),
      .arm_valid_i  (arm_valid_i),
      .arm_ready_o  (arm_ready),
      .arm_i        (arm_i),
      .timer_valid_o(timer_valid),
      .timer_ready_i(timer_ready),
      .timer_o      (timer)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb assume (rst_ni == started);

  // Reference time
  logic [TS_W-1:0] ref_ns;
  logic [US_W-1:0] ref_us;
  logic [9:0] ref_rem;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_ns  <= '0;
      ref_us  <= '0;
      ref_rem <= '0;
    end else begin
      ref_ns <= ref_ns + TS_W'(STEP_NS);
      if (ref_rem + 10'(STEP_NS) >= 10'd1000) begin
        ref_rem <= ref_rem + 10'(STEP_NS) - 10'd1000;
        ref_us  <= ref_us + US_W'(1);
      end else begin
        ref_rem <= ref_rem + 10'(STEP_NS);
      end
    end
  end

  // Node model: armed with a deadline and generation until its event is taken
  logic [NQ-1:0] armed;
  logic [NQ-1:0][DL_W-1:0] deadline;
  logic [NQ-1:0][GEN_W-1:0] gen;

  logic [QW-1:0] arm_q;
  logic [QW-1:0] ev_q;
  logic arm_take;
  logic ev_take;
  logic [DL_W-1:0] now_dl;
  logic [DL_W-1:0] new_ahead;
  logic [DL_W-1:0] old_ahead;

  assign arm_q = arm_i.qpn[QW-1:0];
  assign ev_q = timer.qpn[QW-1:0];
  assign arm_take = rst_ni && arm_valid_i && arm_ready;
  assign ev_take = timer_valid && timer_ready;
  assign now_dl = now_us[DL_W-1:0];
  assign new_ahead = arm_i.deadline - now_dl;
  assign old_ahead = deadline[arm_q] - now_dl;

  function automatic logic passed(input logic [DL_W-1:0] dl, input logic [DL_W-1:0] now);
    return DL_W'(now - dl) < DL_HALF;
  endfunction

  // At most one arm in four cycles, one per microsecond, to keep the proof tractable
  logic [1:0] arm_gap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) arm_gap <= '0;
    else if (arm_take) arm_gap <= 2'd3;
    else if (arm_gap != '0) arm_gap <= arm_gap - 2'd1;
  end

  // Arms: deadlines a little ahead, and a moved or cleared node must be well short of due
  always_comb begin
    assume (arm_i.qpn < QPN_W'(NQ));
    if (arm_gap != '0) assume (!arm_valid_i);
    if (arm_take) begin
      if (!arm_i.disarm) assume (new_ahead >= DL_W'(1) && new_ahead <= DL_W'(MAX_AHEAD_US));
      if (armed[arm_q]) assume (old_ahead >= DL_W'(REARM_MARGIN_US) && old_ahead < DL_HALF);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= '0;
      deadline <= '0;
      gen <= '0;
    end else begin
      if (ev_take) armed[ev_q] <= 1'b0;
      if (arm_take) begin
        armed[arm_q] <= !arm_i.disarm;
        if (!arm_i.disarm) begin
          deadline[arm_q] <= arm_i.deadline;
          gen[arm_q] <= arm_i.gen;
        end
      end
    end
  end

  // Arm stall length
  logic seen_ready;
  logic [4:0] stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_ready <= 1'b0;
      stall <= '0;
    end else begin
      if (arm_ready) seen_ready <= 1'b1;
      if (arm_ready || !seen_ready) stall <= '0;
      else if (stall != 5'h1f) stall <= stall + 5'd1;
    end
  end

  // Checks
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      time_ns : assert (now_ns == ref_ns && now_frac == '0);
      time_us : assert (now_us == ref_us);
      arm_stall : assert (stall <= 5'd8);
      event_expected :
      assert (!timer_valid || (timer.qpn < QPN_W'(NQ) && armed[ev_q] && timer.gen == gen[ev_q]));
      event_not_early : assert (!timer_valid || passed(deadline[ev_q], now_dl));
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_late
    always_ff @(posedge clk_i) begin
      if (rst_ni && READY) begin
        event_in_time :
        assert (!armed[q] || !passed(
            deadline[q], now_dl
        ) || DL_W'(now_dl - deadline[q]) <= DL_W'(LATE_US));
      end
    end
  end

  // Reachability
  logic [US_W-1:0] last_event_us;
  logic [QW-1:0] last_event_q;
  logic any_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_event <= 1'b0;
      last_event_us <= '0;
      last_event_q <= '0;
    end else if (ev_take) begin
      any_event <= 1'b1;
      last_event_us <= now_us;
      last_event_q <= ev_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_event : cover (ev_take);
      cover_moved_earlier :
      cover (arm_take && armed[arm_q] && !arm_i.disarm && new_ahead < old_ahead);
      cover_same_microsecond :
      cover (ev_take && any_event && last_event_us == now_us && last_event_q != ev_q);
    end
  end

endmodule
