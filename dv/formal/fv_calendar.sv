// Formal harness for the calendar: the pacer and the arbiter at the proof size
module fv_calendar
  import vg_pkg::*;
  import vg_pacer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic bl_valid_i,
    input logic [2:0] bl_qpn_i,
    input logic [TC_W-1:0] bl_tc_i,
    input logic [5:0] bl_len_i,
    input logic ivl_valid_i,
    input logic ivl_destroy_i,
    input logic [1:0] ivl_qpn_i,
    input logic [TC_W-1:0] ivl_tc_i,
    input logic [1:0] ivl_scale_i,
    input logic [NUM_TC-1:0] pfc_i,
    input logic gnt_ready_i,
    input logic [11:0] now_start_i
);

  localparam vg_cfg_t CFG = VG_CFG_PROOF;
  localparam int unsigned NQ = CFG.num_qp;
  localparam int unsigned QW = $clog2(NQ);
  localparam int unsigned WAIT_W = 8;
  localparam int unsigned WAIT_BOUND = 40;
  localparam int unsigned DONE_BOUND = 32;
  // A create of a QPN whose old calendar entry is still linked waits until the walk or the
  // cascade drops it, at most the span of the coarse calendar (512 ns at the proof size)
  localparam int unsigned CREATE_BOUND = 200;
  localparam int unsigned UNLIMITED_TC = 6;
  localparam int unsigned ALLOWANCE_TC = 5;

  // Every class paced at its QPs' own intervals except one unlimited class
  vg_class_param_t [NUM_TC-1:0] prm;

  for (genvar c = 0; c < NUM_TC; c++) begin : g_param
    always_comb begin
      prm[c] = CLASS_PARAM_RESET;
      prm[c].mode = (c == UNLIMITED_TC) ? MODE_UNLIMITED : MODE_DCQCN;
      prm[c].allowance_ns = (c == ALLOWANCE_TC) ? 16'd32 : 16'd0;
    end
  end

  // Reset in the first cycle, then 3 ns per cycle from a start below 3,072 ns (12 laps of the
  // calendar). The start is an input because the proof clears every initial value, and the
  // upper bits are tied to zero so that they fold.
  localparam int unsigned NOW_W = 12;

  logic started = 1'b0;
  logic [NOW_W-1:0] now_low;
  logic [NOW_W-1:0] now_cur;
  logic [TS_W-1:0] now_ns;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb assume (rst_ni == started);

  assign now_cur = started ? now_low : now_start_i;
  assign now_ns  = TS_W'(now_cur);

  always_ff @(posedge clk_i) now_low <= now_cur + NOW_W'(3);

  always_comb begin
    if (!started) assume (now_start_i < NOW_W'(3072));
  end

  // Reports and commands, fixed fields tied off
  vg_backlog_t bl;
  vg_ivl_upd_t ivl;

  assign bl = '{qpn: QPN_W'(bl_qpn_i), tc: bl_tc_i, len: LEN_W'(bl_len_i), adj: '0};
  assign ivl = '{
          op: ivl_destroy_i ? RU_DESTROY : RU_CREATE,
          qpn: QPN_W'(ivl_qpn_i),
          tc: ivl_destroy_i ? '0 : ivl_tc_i,
          gen: '0,
          ivl: '{mant: 16'h8000, exp: 6'd25 + 6'(ivl_scale_i)}
      };

  // Pacer and arbiter
  logic bl_ready;
  logic [NUM_TC-1:0] head_valid;
  logic [NUM_TC-1:0] head_prompt;
  vg_head_t [NUM_TC-1:0] head;
  logic take;
  logic [TC_W-1:0] take_tc;
  logic qp_done;
  logic [QPN_W-1:0] qp_done_qpn;
  logic drop_bad_qpn;
  logic drop_not_created;
  logic drop_bad_class;
  logic cnp_ready;
  logic cnp_valid;
  vg_cnpreq_t cnp;
  logic gnt_valid;
  vg_grant_t gnt;
  vg_stat_inc_t stat_grants;
  vg_stat_inc_t stat_grant_bytes;

  vg_pacer #(
      .CFG      (CFG),
      .backlog_t(vg_backlog_t),
      .ivl_upd_t(vg_ivl_upd_t),
      .head_t   (vg_head_t)
  ) u_pacer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .prm_i             (prm),
      .now_ns_i          (now_ns),
      .now_frac_i        ('0),
      .bl_valid_i        (bl_valid_i),
      .bl_ready_o        (bl_ready),
      .bl_i              (bl),
      .ivl_valid_i       (ivl_valid_i),
      .ivl_i             (ivl),
      .head_valid_o      (head_valid),
      .head_o            (head),
      .head_prompt_o     (head_prompt),
      .offer_i           (gnt_valid),
      .take_i            (take),
      .take_tc_i         (take_tc),
      .qp_done_o         (qp_done),
      .qp_done_qpn_o     (qp_done_qpn),
      .drop_bad_qpn_o    (drop_bad_qpn),
      .drop_not_created_o(drop_not_created),
      .drop_bad_class_o  (drop_bad_class)
  );

  vg_txarb #(
      .CFG       (CFG),
      .head_t    (vg_head_t),
      .cnpreq_t  (vg_cnpreq_t),
      .grant_t   (vg_grant_t),
      .stat_inc_t(vg_stat_inc_t)
  ) u_txarb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .prm_i             (prm),
      .glob_i            (GLOB_PARAM_RESET),
      .pfc_i             (pfc_i),
      .head_valid_i      (head_valid),
      .head_i            (head),
      .head_prompt_i     (head_prompt),
      .take_o            (take),
      .take_tc_o         (take_tc),
      .cnp_valid_i       (1'b0),
      .cnp_ready_o       (cnp_ready),
      .cnp_i             ('0),
      .cnp_valid_o       (cnp_valid),
      .cnp_ready_i       (1'b1),
      .cnp_o             (cnp),
      .gnt_valid_o       (gnt_valid),
      .gnt_ready_i       (gnt_ready_i),
      .gnt_o             (gnt),
      .stat_grants_o     (stat_grants),
      .stat_grant_bytes_o(stat_grant_bytes)
  );

  // Port view
  logic [DEP_W-1:0] now_dep;
  logic [NUM_TC-1:0] paced;
  logic [NUM_TC-1:0] pause_q;
  logic [NUM_TC-1:0] head_new;
  logic [NUM_TC-1:0] head_kept;
  logic [NUM_TC-1:0] head_flushed;
  vg_head_t [NUM_TC-1:0] head_q;
  logic [NQ-1:0] live;
  logic [NQ-1:0] present_ok;
  logic [NQ-1:0][TC_W-1:0] cls;
  logic [NQ-1:0][LEN_W-1:0] len_cur;
  logic [NQ-1:0][LEN_W-1:0] len_prev;
  logic [NQ-1:0] len_settled;
  logic [NQ-1:0][DEP_W-1:0] earliest;
  logic [NQ-1:0] pending;
  logic [NQ-1:0][WAIT_W-1:0] pending_age;
  logic [NQ-1:0] pending_create;
  logic [NQ-1:0][WAIT_W-1:0] wait_count;
  logic [NQ-1:0] due;

  fv_calendar_model #(
      .CFG(CFG)
  ) u_model (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .prm_i           (prm),
      .now_ns_i        (now_ns),
      .now_frac_i      ('0),
      .bl_valid_i      (bl_valid_i),
      .bl_ready_i      (bl_ready),
      .bl_i            (bl),
      .ivl_valid_i     (ivl_valid_i),
      .ivl_i           (ivl),
      .head_valid_i    (head_valid),
      .head_i          (head),
      .take_i          (take),
      .take_tc_i       (take_tc),
      .qp_done_i       (qp_done),
      .qp_done_qpn_i   (qp_done_qpn),
      .pfc_i           (pfc_i),
      .gnt_valid_i     (gnt_valid),
      .gnt_i           (gnt),
      .now_dep_o       (now_dep),
      .paced_o         (paced),
      .pause_q_o       (pause_q),
      .head_new_o      (head_new),
      .head_kept_o     (head_kept),
      .head_flushed_o  (head_flushed),
      .head_q_o        (head_q),
      .live_o          (live),
      .present_ok_o    (present_ok),
      .cls_o           (cls),
      .len_cur_o       (len_cur),
      .len_prev_o      (len_prev),
      .len_settled_o   (len_settled),
      .earliest_o      (earliest),
      .pending_o       (pending),
      .pending_age_o   (pending_age),
      .pending_create_o(pending_create),
      .wait_o          (wait_count),
      .due_o           (due)
  );

  // Stimulus rules
  logic [QW-1:0] bl_q;
  logic [QW-1:0] ivl_q;
  logic bl_own;
  logic [NQ-1:0][2:0] report_gap;

  assign bl_q   = bl_qpn_i[QW-1:0];
  assign ivl_q  = ivl_qpn_i;
  assign bl_own = !bl_qpn_i[QW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_gap <= '1;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (bl_valid_i && bl_ready && bl_own && bl_q == QW'(q)) begin
          report_gap[q] <= '0;
        end else if (report_gap[q] != '1) begin
          report_gap[q] <= report_gap[q] + 3'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (started && $past(rst_ni) && $past(bl_valid_i && !bl_ready)) begin
      assume (bl_valid_i && bl == $past(bl));
    end
  end

  always_comb begin
    if (rst_ni) begin
      // reports of any QPN below twice the table, but none for a QP whose create or destroy
      // is in flight, and at most one unsettled report per QP
      if (bl_valid_i && bl_own) begin
        assume (!pending[bl_q]);
        assume (report_gap[bl_q] >= 3'd5);
        assume (!(ivl_valid_i && ivl_q == bl_q));
      end

      // creates of absent QPs at 1, 2 or 4 ns per byte and destroys of live ones, one at a
      // time as the command register issues them
      if (ivl_valid_i) begin
        assume (pending == '0);
        if (ivl_destroy_i) begin
          assume (live[ivl_q]);
        end else begin
          assume (!present_ok[ivl_q]);
          assume (ivl_scale_i != 2'd3);
        end
      end
    end
  end

`ifdef FV_REACH
  // A reach task needs only one trace, so it keeps to two QPs that are never destroyed and
  // a ready transport. A goal met here is met under the full stimulus rules too.
  localparam int unsigned REACH_TC = (`FV_REACH == 2) ? UNLIMITED_TC : ALLOWANCE_TC;

  always_comb begin
    if (rst_ni) begin
      assume (!ivl_valid_i || (!ivl_destroy_i && ivl_qpn_i < 2'd2));
      assume (!bl_valid_i || (bl_qpn_i < 3'd2 && bl_len_i != '0));
      if (`FV_REACH != 3) assume (!ivl_valid_i || ivl_tc_i == TC_W'(REACH_TC));
      if (`FV_REACH != 4) assume (gnt_ready_i && pfc_i == '0);
    end
  end

`endif
  // Checks
  logic [NUM_TC-1:0] owner_ok;
  logic [NUM_TC-1:0] length_ok;
  logic [NUM_TC-1:0] timing_ok;
  logic [NUM_TC-1:0] held_ok;

  for (genvar c = 0; c < NUM_TC; c++) begin : g_check
    logic [QW-1:0] q;
    logic [LEN_W-1:0] len;

    assign q = head[c].qpn[QW-1:0];
    assign len = head[c].len;
    assign owner_ok[c] = !head_valid[c] ||
        (head[c].qpn < QPN_W'(NQ) && present_ok[q] && cls[q] == TC_W'(c));
    assign length_ok[c] = !head_new[c] || (len != '0 && (len == len_cur[q] ||
                                                         (!len_settled[q] && len == len_prev[q])));
    assign timing_ok[c] = !head_new[c] || !paced[c] ||
        (now_dep[DEP_W-1:SLOT_LSB] > earliest[q][DEP_W-1:SLOT_LSB]);
    assign held_ok[c] = !head_kept[c] || head_flushed[c] || (head_valid[c] && head[c] == head_q[c]);
  end

  logic [QW-1:0] done_q;
  logic [QW-1:0] gnt_q;

  assign done_q = qp_done_qpn[QW-1:0];
  assign gnt_q  = gnt.qpn[QW-1:0];

`ifndef FV_REACH
  always_ff @(posedge clk_i) begin
    if (rst_ni && $past(rst_ni)) begin
      head_owner : assert (owner_ok == '1);
      head_length : assert (length_ok == '1);
      head_not_early : assert (timing_ok == '1);
      head_held : assert (held_ok == '1);
      grant_allowed :
      assert (!gnt_valid || (!pause_q[gnt.tc] && head_valid[gnt.tc] && head[gnt.tc].qpn == gnt.qpn &&
                             gnt.qpn < QPN_W'(NQ) && present_ok[gnt_q] && cls[gnt_q] == gnt.tc));
      done_expected : assert (!qp_done || (qp_done_qpn < QPN_W'(NQ) && pending[done_q]));
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_bound
    always_ff @(posedge clk_i) begin
      if (rst_ni && $past(rst_ni)) begin
        done_in_time :
        assert (pending_age[q] <= WAIT_W'(pending_create[q] ? CREATE_BOUND : DONE_BOUND));
        due_in_time : assert (wait_count[q] <= WAIT_W'(WAIT_BOUND));
      end
    end
  end
`endif

  // Reachability
  logic [NUM_TC-1:0] regrant;

  for (genvar c = 0; c < NUM_TC; c++) begin : g_regrant
    assign regrant[c] = head_new[c] && head_q[c].qpn == head[c].qpn && paced[c] &&
                        earliest[head[c].qpn[QW-1:0]] != '0;
  end

  // Goals that the bounded proof reaches: a paced grant, a re-grant after it, a grant of
  // the unlimited class, a due QP waiting and a presented head held by pause. Destroys are
  // covered separately, deeper than the proof.
  logic [4:0] goal;
  logic [1:0] deep_goal;

  assign goal[0] = take && paced[gnt.tc];
  assign goal[1] = regrant != '0;
  assign goal[2] = take && gnt.tc == TC_W'(UNLIMITED_TC);
  assign goal[3] = wait_count != '0 && !take;
  assign goal[4] = head_valid != '0 && (head_valid & pause_q) == head_valid && !gnt_valid;
  assign deep_goal[0] = head_flushed != '0;
  assign deep_goal[1] = qp_done && pending[done_q] && !live[done_q] && len_cur[done_q] != '0;

`ifdef FV_REACH
  // One goal, chosen by the value of FV_REACH, as an assertion of its negation, so that the
  // bounded engine reports the cycle in which it is first met
  always_ff @(posedge clk_i) begin
    if (rst_ni) reach_goal : assert (!goal[`FV_REACH]);
  end
`else
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_paced_take : cover (goal[0]);
      cover_regrant : cover (goal[1]);
      cover_unlimited_take : cover (goal[2]);
      cover_due_wait : cover (goal[3]);
      cover_paused_wait : cover (goal[4]);
      cover_flush : cover (deep_goal[0]);
      cover_destroy_done : cover (deep_goal[1]);
    end
  end
`endif

endmodule
