// Transmit pacer. Every backlogged QP has a departure time in the schedule table and is
// placed in a two-level calendar of 16 ns slots; a walk moves QPs whose slot has fully
// passed onto per-class eligible lists, and a pop engine feeds each class's prefetch queue
// and head register, which the arbiter grants from. Reports, interval updates, creates and
// destroys all enter here and are passed to the submodule that owns the affected table.
module vg_pacer
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type backlog_t = vg_backlog_t,
    parameter type ivl_upd_t = vg_ivl_upd_t,
    parameter type head_t = vg_head_t
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [   NUM_TC-1:0] prm_i,
    input logic            [     TS_W-1:0] now_ns_i,
    input logic            [TS_FRAC_W-1:0] now_frac_i,

    // Backlog reports
    input  logic     bl_valid_i,
    output logic     bl_ready_o,
    input  backlog_t bl_i,

    // Intervals, creates and destroys from the reciprocal unit, always accepted
    input logic     ivl_valid_i,
    input ivl_upd_t ivl_i,

    // Class heads toward the arbiter
    output logic  [NUM_TC-1:0] head_valid_o,
    output head_t [NUM_TC-1:0] head_o,
    output logic  [NUM_TC-1:0] head_prompt_o,
    input  logic               offer_i,
    input  logic               take_i,
    input  logic  [  TC_W-1:0] take_tc_i,

    // Destroy completion
    output logic             qp_done_o,
    output logic [QPN_W-1:0] qp_done_qpn_o,

    // Drops
    output logic drop_bad_qpn_o,
    output logic drop_not_created_o,
    output logic drop_bad_class_o
);

  localparam int unsigned QI = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1;
  localparam int unsigned HLEN_W = 1 + TC_W + LEN_W;
  localparam int unsigned PF_CNT_W = $clog2(CFG.prefetch_depth + 1);

  // 256,000 / 12,800,000 ns per byte, the reset static rate of 400 Gb/s
  localparam vg_ivl_t IVL_400G = '{mant: 16'd41943, exp: 6'd19};

  // Reset sweep of the created flags in the report path and the schedule pipeline. It steps
  // aside for a create or destroy writing them, so it ends within num_qp cycles plus two for
  // each create or destroy applied meanwhile, whatever the reports and grants.
  logic sweep;
  logic [QI-1:0] sweep_qpn;
  logic report_table_wr;
  logic sched_table_wr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep <= 1'b1;
      sweep_qpn <= '0;
    end else if (sweep && !report_table_wr && !sched_table_wr) begin
      sweep_qpn <= sweep_qpn + QI'(1);
      if (32'(sweep_qpn) == CFG.num_qp - 1) begin
        sweep <= 1'b0;
      end
    end
  end

  // Timebase and the per-class floor now - allowance
  // The timebase is registered where it enters, so no input port reaches a class head in its
  // own cycle. The whole pacer sees now one cycle late, and the floor is registered beside it
  // from the same port value, so both stay in step.
  logic [DEP_W-1:0] now_in;
  logic [DEP_W-1:0] now_dep;
  logic [SLOT_W-1:0] now_slot;
  logic [NUM_TC-1:0][DEP_W-1:0] floor_dep;

  assign now_in = {now_ns_i, now_frac_i[TS_FRAC_W-1-:DEP_FRAC_W]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_dep   <= '0;
      floor_dep <= '0;
    end else begin
      now_dep <= now_in;
      for (int cls = 0; cls < NUM_TC; cls++) begin
        floor_dep[cls] <= now_in - DEP_W'({prm_i[cls].allowance_ns, DEP_FRAC_W'(0)});
      end
    end
  end

  assign now_slot = now_dep[DEP_W-1:SLOT_LSB];

  // The heads register their slot tests from the value now_dep takes next
  logic [SLOT_W-1:0] now_next_slot;

  assign now_next_slot = now_in[DEP_W-1:SLOT_LSB];

  // Interval updates, creates and destroys
  logic ivl_valid_q;
  ivl_upd_t ivl_q;
  vg_ivl_t [NUM_TC-1:0] class_ivl;
  logic ivl_write;
  logic ctl_arrive;
  logic ctl_valid;
  logic ctl_create;
  logic destroy_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ivl_valid_q <= 1'b0;
    end else begin
      ivl_valid_q <= ivl_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ivl_valid_i) begin
      ivl_q <= ivl_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_ivl <= {NUM_TC{IVL_400G}};
    end else if (ivl_valid_q && ivl_q.op == RU_STATIC) begin
      class_ivl[ivl_q.tc] <= ivl_q.ivl;
    end
  end

  assign ivl_write = ivl_valid_q && (ivl_q.op == RU_RATE || ivl_q.op == RU_CREATE) &&
                     (32'(ivl_q.qpn) < CFG.num_qp);
  assign ctl_arrive = ivl_valid_q && (ivl_q.op == RU_CREATE || ivl_q.op == RU_DESTROY) &&
                      (32'(ivl_q.qpn) < CFG.num_qp);

  // Creates and destroys for QPs the reset sweep has not reached wait here, and later ones
  // queue behind them. So does a create whose QPN still has a stale calendar entry from its
  // destroy. The interval of a waiting create is written at once.
  localparam int unsigned HOLD_DEPTH = 4;

  vg_qp_ctl_t ctl_in;
  vg_qp_ctl_t ctl_held;
  vg_qp_ctl_t ctl;
  logic held;
  logic create_wait;
  logic ctl_free;
  logic hold_push;
  logic hold_ready;
  logic [$clog2(HOLD_DEPTH+1)-1:0] unused_hold_count;

  assign ctl_in = '{create: (ivl_q.op == RU_CREATE), qpn: ivl_q.qpn, tc: ivl_q.tc};
  assign ctl = held ? ctl_held : ctl_in;
  assign ctl_free = (!sweep || (ctl.qpn[QI-1:0] < sweep_qpn)) && !(ctl.create && create_wait);
  assign ctl_valid = (held || ctl_arrive) && ctl_free;
  assign hold_push = ctl_arrive && (held || !ctl_free);

  vg_fifo #(
      .T    (vg_qp_ctl_t),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(hold_push),
      .push_ready_o(hold_ready),
      .push_data_i (ctl_in),
      .pop_valid_o (held),
      .pop_ready_i (ctl_free),
      .pop_data_o  (ctl_held),
      .count_o     (unused_hold_count)
  );

  assign ctl_create  = ctl.create;
  assign destroy_req = ctl_valid && !ctl_create;

  // The stale marks of the destroy sequencer stand in for generations here
  logic unused_bits;

  assign unused_bits = ^{ivl_q.gen, now_frac_i[TS_FRAC_W-DEP_FRAC_W-1:0]};

  // Report path
  logic hlen_wr_en;
  logic [QI-1:0] hlen_wr_qpn;
  logic [HLEN_W-1:0] hlen_wr_data;
  logic fold_valid;
  logic [QPN_W-1:0] fold_qpn;
  logic signed [ADJ_W-1:0] fold_adj;
  logic fold_empty;
  logic fold_hit;
  logic rep_valid;
  logic rep_ready;
  vg_pc_rep_t rep;
  logic len_snoop;
  vg_pc_snoop_t len_upd;
  logic issue_valid;
  vg_pc_issue_t issue;
  logic [1:0] len_flight_valid;
  vg_pc_snoop_t [1:0] len_flight;
  logic [LATE_SLOTS-1:0] late_valid;
  vg_pc_snoop_t [LATE_SLOTS-1:0] late;
  logic [LATER_SLOTS-1:0] later_valid;
  vg_pc_later_t [LATER_SLOTS-1:0] later;
  logic later_done;
  logic create_issued;
  logic [QPN_W-1:0] create_issued_qpn;

  vg_pacer_report #(
      .CFG      (CFG),
      .backlog_t(backlog_t)
  ) u_report (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sweep_i           (sweep),
      .sweep_qpn_i       (sweep_qpn),
      .bl_valid_i        (bl_valid_i),
      .bl_ready_o        (bl_ready_o),
      .bl_i              (bl_i),
      .ctl_valid_i       (ctl_valid),
      .ctl_create_i      (ctl_create),
      .ctl_qpn_i         (ctl.qpn),
      .ctl_cls_i         (ctl.tc),
      .create_issued_o   (create_issued),
      .create_qpn_o      (create_issued_qpn),
      .table_wr_o        (report_table_wr),
      .ivl_wr_en_i       (ivl_write),
      .ivl_wr_qpn_i      (ivl_q.qpn[QI-1:0]),
      .ivl_wr_data_i     (ivl_q.ivl),
      .hlen_wr_en_o      (hlen_wr_en),
      .hlen_wr_qpn_o     (hlen_wr_qpn),
      .hlen_wr_data_o    (hlen_wr_data),
      .fold_valid_o      (fold_valid),
      .fold_qpn_o        (fold_qpn),
      .fold_adj_o        (fold_adj),
      .fold_empty_o      (fold_empty),
      .fold_hit_i        (fold_hit),
      .rep_valid_o       (rep_valid),
      .rep_ready_i       (rep_ready),
      .rep_o             (rep),
      .snoop_valid_o     (len_snoop),
      .snoop_o           (len_upd),
      .issue_valid_o     (issue_valid),
      .issue_o           (issue),
      .flight_valid_o    (len_flight_valid),
      .flight_o          (len_flight),
      .late_valid_o      (late_valid),
      .late_o            (late),
      .later_valid_o     (later_valid),
      .later_o           (later),
      .later_done_i      (later_done),
      .drop_bad_qpn_o    (drop_bad_qpn_o),
      .drop_not_created_o(drop_not_created_o),
      .drop_bad_class_o  (drop_bad_class_o)
  );

  // Schedule pipeline
  logic ret_valid;
  logic ret_ready;
  vg_pc_ret_t ret;
  logic sched_freeze;
  logic sched_idle;
  logic ins_valid;
  logic ins_ready;
  vg_pc_ins_t ins;
  logic pay_wr_en;
  logic [QI-1:0] pay_wr_qpn;
  logic [DEP_W+PEND_W-1:0] pay_wr_data;
  logic signed [PEND_W-1:0] adj_snoop_amount;
  logic adj_snoop;
  logic [QPN_W-1:0] adj_snoop_qpn;
  logic [TC_W-1:0] adj_snoop_cls;

  vg_pacer_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .prm_i             (prm_i),
      .floor_i           (floor_dep),
      .now_dep_i         (now_dep),
      .class_ivl_i       (class_ivl),
      .sweep_i           (sweep),
      .sweep_qpn_i       (sweep_qpn),
      .table_wr_o        (sched_table_wr),
      .hlen_wr_en_i      (hlen_wr_en),
      .hlen_wr_qpn_i     (hlen_wr_qpn),
      .hlen_wr_data_i    (hlen_wr_data),
      .ctl_valid_i       (ctl_valid),
      .ctl_create_i      (ctl_create),
      .ctl_qpn_i         (ctl.qpn),
      .ctl_cls_i         (ctl.tc),
      .ret_valid_i       (ret_valid),
      .ret_ready_o       (ret_ready),
      .ret_i             (ret),
      .rep_valid_i       (rep_valid),
      .rep_ready_o       (rep_ready),
      .rep_i             (rep),
      .freeze_i          (sched_freeze),
      .idle_o            (sched_idle),
      .ins_valid_o       (ins_valid),
      .ins_ready_i       (ins_ready),
      .ins_o             (ins),
      .pay_wr_en_o       (pay_wr_en),
      .pay_wr_qpn_o      (pay_wr_qpn),
      .pay_wr_data_o     (pay_wr_data),
      .adj_snoop_valid_o (adj_snoop),
      .adj_snoop_qpn_o   (adj_snoop_qpn),
      .adj_snoop_cls_o   (adj_snoop_cls),
      .adj_snoop_amount_o(adj_snoop_amount),
      .later_done_o      (later_done)
  );

  // Calendar
  logic casc_valid;
  logic casc_ready;
  logic casc_drop;
  vg_pc_ins_t casc;
  logic coarse_app;
  vg_pc_ins_t coarse_item;
  logic coarse_empty;
  logic [SLOT_W-$clog2(CFG.cal_fine_slots):0] claim_coarse;
  logic walk_lagging;
  logic due_valid;
  logic due_ready;
  logic [QPN_W-1:0] due_qpn;
  logic [TC_W-1:0] due_cls;
  logic due_prompt;
  logic unlink_elig;
  logic [QPN_W-1:0] unlink_qpn;
  logic elig_unlinked;

  vg_pacer_fine #(
      .CFG(CFG)
  ) u_fine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .prm_i         (prm_i),
      .now_slot_i    (now_slot),
      .ins_valid_i   (ins_valid),
      .ins_ready_o   (ins_ready),
      .ins_i         (ins),
      .casc_valid_i  (casc_valid),
      .casc_ready_o  (casc_ready),
      .casc_i        (casc),
      .casc_drop_i   (casc_drop),
      .coarse_valid_o(coarse_app),
      .coarse_o      (coarse_item),
      .coarse_empty_i(coarse_empty),
      .claim_coarse_o(claim_coarse),
      .lagging_o     (walk_lagging),
      .elig_valid_o  (due_valid),
      .elig_ready_i  (due_ready),
      .elig_qpn_o    (due_qpn),
      .elig_cls_o    (due_cls),
      .elig_prompt_o (due_prompt)
  );

  vg_pacer_coarse #(
      .CFG(CFG)
  ) u_coarse (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .claim_coarse_i(claim_coarse),
      .app_valid_i   (coarse_app),
      .app_i         (coarse_item),
      .casc_valid_o  (casc_valid),
      .casc_ready_i  (casc_ready),
      .casc_o        (casc),
      .empty_o       (coarse_empty)
  );

  // Eligible lists
  logic [NUM_TC-1:0][PF_CNT_W-1:0] pf_free;
  logic [NUM_TC-1:0] pf_push;
  vg_pc_entry_t pf_entry;
  logic [NUM_TC-1:0][QI:0] list_count;
  logic [NUM_TC-1:0][QI:0] list_kept;
  logic due_take;
  logic due_drop;
  logic pop;
  logic [QI-1:0] pop_qpn;
  logic destroy_busy;

  vg_pacer_elig #(
      .CFG(CFG)
  ) u_elig (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .app_valid_i       (due_valid),
      .app_ready_o       (due_ready),
      .app_qpn_i         (due_qpn),
      .app_cls_i         (due_cls),
      .pay_wr_en_i       (pay_wr_en),
      .pay_wr_qpn_i      (pay_wr_qpn),
      .pay_wr_data_i     (pay_wr_data),
      .ivl_wr_en_i       (ivl_write),
      .ivl_wr_qpn_i      (ivl_q.qpn[QI-1:0]),
      .ivl_wr_data_i     (ivl_q.ivl),
      .hlen_wr_en_i      (hlen_wr_en),
      .hlen_wr_qpn_i     (hlen_wr_qpn),
      .hlen_wr_data_i    (hlen_wr_data),
      .snoop_valid_i     (len_snoop),
      .snoop_i           (len_upd),
      .adj_snoop_valid_i (adj_snoop),
      .adj_snoop_qpn_i   (adj_snoop_qpn),
      .adj_snoop_amount_i(adj_snoop_amount),
      .ivl_snoop_valid_i (ivl_write),
      .ivl_snoop_qpn_i   (ivl_q.qpn),
      .ivl_snoop_i       (ivl_q.ivl),
      .pf_free_i         (pf_free),
      .pf_push_o         (pf_push),
      .pf_entry_o        (pf_entry),
      .count_o           (list_count),
      .count_kept_o      (list_kept),
      .app_take_o        (due_take),
      .pop_en_o          (pop),
      .pop_qpn_o         (pop_qpn),
      .app_drop_i        (due_drop),
      .kill_valid_i      (destroy_busy),
      .kill_qpn_i        (unlink_qpn),
      .unlink_valid_i    (unlink_elig),
      .unlink_qpn_i      (unlink_qpn),
      .unlink_done_o     (elig_unlinked)
  );

  // Appends to each class's eligible lists
  logic [NUM_TC-1:0] list_append;
  logic [NUM_TC-1:0] list_prompt;

  always_comb begin
    for (int cls = 0; cls < NUM_TC; cls++) begin
      list_append[cls] = due_take && !due_drop && (due_cls == TC_W'(cls));
      list_prompt[cls] = list_append[cls] && due_prompt;
    end
  end

  // Head registers
  logic flush;
  logic [RET_AHEAD_W-1:0] ret_ahead;

  vg_pacer_head #(
      .CFG   (CFG),
      .head_t(head_t)
  ) u_head (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .prm_i         (prm_i),
      .class_ivl_i   (class_ivl),
      .floor_i       (floor_dep),
      .now_slot_i    (now_slot),
      .next_slot_i   (now_next_slot),
      .pf_push_i     (pf_push),
      .pf_entry_i    (pf_entry),
      .pf_free_o     (pf_free),
      .list_count_i  (list_count),
      .count_kept_i  (list_kept),
      .list_append_i (list_append),
      .list_prompt_i (list_prompt),
      .walk_lagging_i(walk_lagging),
      .head_valid_o  (head_valid_o),
      .head_o        (head_o),
      .head_prompt_o (head_prompt_o),
      .offer_i       (offer_i),
      .take_i        (take_i),
      .take_tc_i     (take_tc_i),
      .len_snoop_i   (len_snoop),
      .len_upd_i     (len_upd),
      .issue_valid_i (issue_valid),
      .issue_i       (issue),
      .flight_valid_i(len_flight_valid),
      .flight_i      (len_flight),
      .late_valid_i  (late_valid),
      .late_i        (late),
      .later_valid_i (later_valid),
      .later_i       (later),
      .adj_snoop_i   (adj_snoop),
      .adj_qpn_i     (adj_snoop_qpn),
      .adj_amount_i  (adj_snoop_amount),
      .adj_cls_i     (adj_snoop_cls),
      .ivl_snoop_i   (ivl_write),
      .ivl_qpn_i     (ivl_q.qpn),
      .ivl_cls_i     (ivl_q.tc),
      .ivl_upd_i     (ivl_q.ivl),
      .fold_valid_i  (fold_valid),
      .fold_qpn_i    (fold_qpn),
      .fold_adj_i    (fold_adj),
      .fold_empty_i  (fold_empty),
      .fold_hit_o    (fold_hit),
      .accept_valid_i(bl_valid_i && bl_ready_o),
      .accept_qpn_i  (bl_i.qpn),
      .flush_i       (flush),
      .flush_qpn_i   (unlink_qpn),
      .ret_ahead_o   (ret_ahead),
      .ret_valid_o   (ret_valid),
      .ret_ready_i   (ret_ready),
      .ret_o         (ret)
  );

  // Destroy
  logic destroy_done;
  logic [QPN_W-1:0] destroy_done_qpn;

  vg_pacer_destroy #(
      .CFG(CFG)
  ) u_destroy (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (destroy_req),
      .req_qpn_i     (ctl.qpn),
      .ins_take_i    (ins_valid && ins_ready),
      .ins_take_qpn_i(ins.qpn[QI-1:0]),
      .casc_valid_i  (casc_valid),
      .casc_qpn_i    (casc.qpn[QI-1:0]),
      .casc_drop_o   (casc_drop),
      .app_take_i    (due_take),
      .app_qpn_i     (due_qpn[QI-1:0]),
      .app_drop_o    (due_drop),
      .pop_i         (pop),
      .pop_qpn_i     (pop_qpn),
      .create_qpn_i  (ctl.qpn),
      .create_wait_o (create_wait),
      .sched_freeze_o(sched_freeze),
      .sched_idle_i  (sched_idle),
      .ret_ahead_i   (ret_ahead),
      .ret_issue_i   (ret_valid && ret_ready),
      .busy_o        (destroy_busy),
      .unlink_elig_o (unlink_elig),
      .unlink_qpn_o  (unlink_qpn),
      .unlink_done_i (elig_unlinked),
      .flush_o       (flush),
      .done_o        (destroy_done),
      .done_qpn_o    (destroy_done_qpn)
  );

  // Create and destroy completion. A create is done one cycle after it leaves the report
  // path's input queue, by which time the schedule queue holds it too, so every report
  // accepted later finds the QP.
  logic create_done_q;
  logic [QPN_W-1:0] create_done_qpn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      create_done_q <= 1'b0;
    end else begin
      create_done_q <= create_issued;
    end
  end

  always_ff @(posedge clk_i) begin
    if (create_issued) begin
      create_done_qpn_q <= create_issued_qpn;
    end
  end

  assign qp_done_o = destroy_done || create_done_q;
  assign qp_done_qpn_o = destroy_done ? destroy_done_qpn : create_done_qpn_q;

  // Checks
`ifndef SYNTHESIS
  int unsigned sweep_cycles;
  int unsigned sweep_ctl_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_cycles <= 0;
      sweep_ctl_count <= 0;
    end else if (sweep) begin
      sweep_cycles <= sweep_cycles + 1;
      sweep_ctl_count <= sweep_ctl_count + 32'(ctl_valid);
    end
  end

  property p_sweep_bound;
    @(posedge clk_i) disable iff (!rst_ni) sweep |-> sweep_cycles <= 32'(sweep_qpn) + 2 * sweep_ctl_count;
  endproperty
  assert property (p_sweep_bound)
  else $error("vg_pacer: reset sweep held up by more than its creates and destroys");

  property p_hold_room;
    @(posedge clk_i) disable iff (!rst_ni) hold_push |-> hold_ready;
  endproperty
  assert property (p_hold_room)
  else $error("vg_pacer: create and destroy hold queue overflow");

  property p_done_single;
    @(posedge clk_i) disable iff (!rst_ni) !(destroy_done && create_done_q);
  endproperty
  assert property (p_done_single)
  else $error("vg_pacer: create and destroy completed in one cycle");

  property p_ivl_known;
    @(posedge clk_i) disable iff (!rst_ni) ivl_valid_i |-> !$isunknown(
        ivl_i
    );
  endproperty
  assert property (p_ivl_known)
  else $error("vg_pacer: interval update with unknown bits");

  property p_take_known;
    @(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        take_i
    );
  endproperty
  assert property (p_take_known)
  else $error("vg_pacer: take unknown");
`endif

endmodule
