// Head unit of the pacer: one head register per class, and the path that returns QPs
// leaving a head to the schedule pipeline. A leaving QP is parked in its class's release
// register, picked in rotation, may wait in the wait buffer for the reports it is owed, and
// is charged for its last grant with every correction that met it ((len + adj) x interval).
module vg_pacer_head
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type head_t = vg_head_t,
    localparam int unsigned PF_CNT_W = $clog2(CFG.prefetch_depth + 1),
    localparam int unsigned QI = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [NUM_TC-1:0]            prm_i,
    input vg_ivl_t         [NUM_TC-1:0]            class_ivl_i,
    input logic            [NUM_TC-1:0][DEP_W-1:0] floor_i,
    input logic            [SLOT_W-1:0]            now_slot_i,
    input logic            [SLOT_W-1:0]            next_slot_i,

    // Prefetch pushes
    input  logic         [NUM_TC-1:0]               pf_push_i,
    input  vg_pc_entry_t                            pf_entry_i,
    output logic         [NUM_TC-1:0][PF_CNT_W-1:0] pf_free_o,
    input  logic         [NUM_TC-1:0][        QI:0] list_count_i,
    input  logic         [NUM_TC-1:0][        QI:0] count_kept_i,
    input  logic         [NUM_TC-1:0]               list_append_i,
    input  logic         [NUM_TC-1:0]               list_prompt_i,
    input  logic                                    walk_lagging_i,

    // Arbiter
    output logic  [NUM_TC-1:0] head_valid_o,
    output head_t [NUM_TC-1:0] head_o,
    output logic  [NUM_TC-1:0] head_prompt_o,
    input  logic               offer_i,
    input  logic               take_i,
    input  logic  [  TC_W-1:0] take_tc_i,

    // Updates
    input logic                           len_snoop_i,
    input vg_pc_snoop_t                   len_upd_i,
    input logic                           issue_valid_i,
    input vg_pc_issue_t                   issue_i,
    input logic         [            1:0] flight_valid_i,
    input vg_pc_snoop_t [            1:0] flight_i,
    input logic         [LATER_SLOTS-1:0] later_valid_i,
    input vg_pc_later_t [LATER_SLOTS-1:0] later_i,
    input logic         [ LATE_SLOTS-1:0] late_valid_i,
    input vg_pc_snoop_t [ LATE_SLOTS-1:0] late_i,
    input logic                           adj_snoop_i,
    input logic         [      QPN_W-1:0] adj_qpn_i,
    input logic signed  [     PEND_W-1:0] adj_amount_i,
    input logic         [       TC_W-1:0] adj_cls_i,
    input logic                           ivl_snoop_i,
    input logic         [      QPN_W-1:0] ivl_qpn_i,
    input logic         [       TC_W-1:0] ivl_cls_i,
    input vg_ivl_t                        ivl_upd_i,

    // Reports at the check stage, folded into QPs waiting for them
    input  logic                    fold_valid_i,
    input  logic        [QPN_W-1:0] fold_qpn_i,
    input  logic signed [ADJ_W-1:0] fold_adj_i,
    input  logic                    fold_empty_i,
    output logic                    fold_hit_o,

    // Reports accepted at the pacer's port
    input logic             accept_valid_i,
    input logic [QPN_W-1:0] accept_qpn_i,

    // Destroy flush
    input  logic                   flush_i,
    input  logic [      QPN_W-1:0] flush_qpn_i,
    output logic [RET_AHEAD_W-1:0] ret_ahead_o,

    // QPs back to the schedule pipeline
    output logic       ret_valid_o,
    input  logic       ret_ready_i,
    output vg_pc_ret_t ret_o
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned RET_DEPTH = 12;
  localparam int unsigned RET_CNT_W = $clog2(RET_DEPTH + 1);

  logic [NUM_TC-1:0] rel_valid;
  logic [NUM_TC-1:0] rel_full;
  vg_pc_rel_t [NUM_TC-1:0] rel_new;
  vg_pc_rel_t [NUM_TC-1:0] rel_reg;
  logic [NUM_TC-1:0] rel_pick;
  logic [NUM_TC-1:0] back_full;
  vg_pc_rel_t [NUM_TC-1:0] rel_back;
  logic [NUM_TC-1:0] class_leaving;
  logic leaving_shown;

  // Positive corrections ahead, sorted by class
  logic [NUM_TC-1:0][LATER_SLOTS-1:0] later_class;
  logic [NUM_TC-1:0][LATE_SLOTS-1:0] late_class;

  always_comb begin
    for (int cls = 0; cls < NUM_TC; cls++) begin
      for (int slot = 0; slot < LATER_SLOTS; slot++) begin
        later_class[cls][slot] = (later_i[slot].cls == TC_W'(cls));
      end
      for (int slot = 0; slot < LATE_SLOTS; slot++) begin
        late_class[cls][slot] = (late_i[slot].cls == TC_W'(cls));
      end
    end
  end

  // Classes
  for (genvar cls = 0; cls < NUM_TC; cls++) begin : g_class
    vg_pacer_class #(
        .CFG   (CFG),
        .head_t(head_t)
    ) u_class (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .mode_i(prm_i[cls].mode),
        .class_ivl_i(class_ivl_i[cls]),
        .floor_i(floor_i[cls]),
        .now_slot_i(now_slot_i),
        .next_slot_i(next_slot_i),
        .pf_push_i(pf_push_i[cls]),
        .pf_entry_i(pf_entry_i),
        .pf_free_o(pf_free_o[cls]),
        .list_count_i(list_count_i[cls]),
        .list_kept_i(count_kept_i[cls]),
        .list_append_i(list_append_i[cls]),
        .list_prompt_i(list_prompt_i[cls]),
        .walk_lagging_i(walk_lagging_i),
        .head_valid_o(head_valid_o[cls]),
        .head_o(head_o[cls]),
        .prompt_o(head_prompt_o[cls]),
        .offer_i(offer_i && take_tc_i == TC_W'(cls)),
        .take_i(take_i && take_tc_i == TC_W'(cls)),
        .len_snoop_i(len_snoop_i && len_upd_i.cls == TC_W'(cls)),
        .len_upd_i(len_upd_i),
        .issue_valid_i(issue_valid_i && issue_i.cls == TC_W'(cls)),
        .issue_i(issue_i),
        .flight_valid_i(flight_valid_i & {flight_i[1].cls == TC_W'(cls), flight_i[0].cls == TC_W'(cls)}),
        .flight_i(flight_i),
        .later_valid_i(later_valid_i & later_class[cls]),
        .later_i(later_i),
        .late_valid_i(late_valid_i & late_class[cls]),
        .late_i(late_i),
        .adj_snoop_i(adj_snoop_i && adj_cls_i == TC_W'(cls)),
        .adj_qpn_i(adj_qpn_i),
        .adj_amount_i(adj_amount_i),
        .ivl_snoop_i(ivl_snoop_i && ivl_cls_i == TC_W'(cls)),
        .ivl_qpn_i(ivl_qpn_i),
        .ivl_upd_i(ivl_upd_i),
        .flush_i(flush_i),
        .flush_qpn_i(flush_qpn_i),
        .rel_valid_o(rel_valid[cls]),
        .rel_ready_i(!back_full[cls] || rel_pick[cls]),
        .leaving_shown_i(leaving_shown),
        .leaving_o(class_leaving[cls]),
        .rel_qpn_o(rel_new[cls].qpn),
        .rel_base_o(rel_new[cls].base),
        .rel_len_o(rel_new[cls].len),
        .rel_ivl_o(rel_new[cls].ivl),
        .rel_seen_o(rel_new[cls].seen)
    );
    assign rel_new[cls].taken = '0;
    assign rel_new[cls].owed  = '0;
    assign rel_new[cls].adj   = '0;
  end

  // Release registers, drained in rotation
  // Each class has a second entry behind its release register, so a class taken on
  // consecutive cycles can hand over its QP while the rotation serves other classes.
  logic [RET_CNT_W-1:0] ret_count;
  logic wait_room;
  logic [TC_W-1:0] rel_turn;
  logic pick_valid;
  logic [TC_W-1:0] pick;
  logic [NUM_TC-1:0] rel_killed;
  logic [NUM_TC-1:0] back_killed;
  logic [NUM_TC-1:0] front_stays;
  logic [NUM_TC-1:0] back_stays;

  always_comb begin
    pick_valid = 1'b0;
    pick = rel_turn;
    for (int step = NUM_TC - 1; step >= 0; step--) begin
      logic [TC_W-1:0] index;
      index = rel_turn + TC_W'(step);
      if (rel_full[index]) begin
        pick_valid = 1'b1;
        pick = index;
      end
    end
    if (!wait_room) begin
      pick_valid = 1'b0;
    end
    rel_pick = '0;
    rel_pick[pick] = pick_valid;
  end

  assign front_stays = rel_full & ~rel_pick & ~rel_killed;
  assign back_stays  = back_full & ~back_killed;

  // Heads waiting to leave
  // A class whose QP waits in its head for the release register shows it again only when at
  // most one other class showed a head in the previous cycle, or no class was taken then,
  // since hiding it could leave the port idle. A take removes at most one head a cycle, so
  // two other heads in one cycle leave at least one for the next. The second case covers
  // heads that the arbiter cannot grant (a paused class), which the head unit does not see.
  // Judging a cycle late keeps one class's valid off the others' decisions.
  logic [NUM_TC-1:0] class_shown;

  assign class_shown = head_valid_o & ~class_leaving;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaving_shown <= 1'b0;
    end else begin
      leaving_shown <= !take_i || ((class_shown & (class_shown - NUM_TC'(1))) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_full  <= '0;
      back_full <= '0;
      rel_turn  <= '0;
    end else begin
      rel_full  <= front_stays | back_stays | rel_valid;
      back_full <= (front_stays & (back_stays | rel_valid)) | (back_stays & rel_valid);
      if (pick_valid) begin
        rel_turn <= pick + TC_W'(1);
      end
    end
  end

  // Reports owed to the head's QP
  // A QP that the head keeps after a take can be taken again, and can leave later without a
  // take, before the reports of its grants have come. We count the takes of the last QP
  // taken in each class until their reports pass the check, so that the QP waits for all of
  // them when it leaves. A report with len = 0 clears the count, since a grant that the
  // transport drops gets no report.
  logic [NUM_TC-1:0][OWED_W-1:0] owed;
  logic [NUM_TC-1:0][QPN_W-1:0] taken_qpn;
  logic [NUM_TC-1:0][WAIT_STAMP_W-1:0] taken_stamp;
  logic [WAIT_STAMP_W-1:0] wait_stamp;
  logic [NUM_TC-1:0] class_take;
  logic [NUM_TC-1:0][OWED_W-1:0] owed_head;
  logic [NUM_TC-1:0][OWED_W-1:0] owed_left;
  vg_pc_rel_t [NUM_TC-1:0] rel_owed;
  logic [NUM_TC-1:0] rel_hit;
  logic [NUM_TC-1:0] back_hit;
  logic [NUM_TC-1:0] rel_new_hit;
  vg_pc_rel_t [NUM_TC-1:0] rel_now;
  vg_pc_rel_t [NUM_TC-1:0] back_now;
  logic wait_hit;

  function automatic logic [OWED_W-1:0] owed_plus(input logic [OWED_W-1:0] count, input logic take);
    return (take && count != '1) ? count + OWED_W'(1) : count;
  endfunction

  always_comb begin
    for (int cls = 0; cls < NUM_TC; cls++) begin
      logic [OWED_W-1:0] noted;
      logic [OWED_W-1:0] leaving;

      class_take[cls] = take_i && (take_tc_i == TC_W'(cls));

      // Count of the head's QP after this cycle's report and take
      noted = (fold_valid_i && fold_qpn_i == taken_qpn[cls]) ? owed_after(owed[cls], fold_empty_i) :
          owed[cls];
      owed_head[cls] = (class_take[cls] && head_o[cls].qpn != taken_qpn[cls]) ?
          OWED_W'(1) : owed_plus(noted, class_take[cls]);

      // Count of a QP leaving the head, folded with a report that meets it on the way in
      leaving = (taken_qpn[cls] == rel_new[cls].qpn) ? owed[cls] : '0;
      rel_new_hit[cls] = fold_valid_i && rel_valid[cls] && (rel_new[cls].qpn == fold_qpn_i);
      if (rel_new_hit[cls]) begin
        leaving = owed_after(leaving, fold_empty_i);
      end
      owed_left[cls] = owed_plus(leaving, class_take[cls]);

      rel_owed[cls] = rel_new[cls];
      rel_owed[cls].taken = class_take[cls] ? wait_stamp : taken_stamp[cls];
      rel_owed[cls].owed = owed_left[cls];
      if (rel_new_hit[cls]) begin
        rel_owed[cls].adj = ADJ_SUM_W'(fold_adj_i);
      end
    end
  end

  // A report for a QP still in its release register or the entry behind it, or entering
  // them, is folded there. A destroyed QP is dropped there at the flush.
  always_comb begin
    for (int cls = 0; cls < NUM_TC; cls++) begin
      rel_killed[cls] = flush_i && rel_full[cls] && (rel_reg[cls].qpn == flush_qpn_i);
      rel_hit[cls] = fold_valid_i && rel_full[cls] && (rel_reg[cls].qpn == fold_qpn_i) &&
          adj_fits(rel_reg[cls].adj, fold_adj_i);
      rel_now[cls] = rel_hit[cls] ? fold_into(rel_reg[cls], fold_adj_i, fold_empty_i) :
          rel_reg[cls];

      back_killed[cls] = flush_i && back_full[cls] && (rel_back[cls].qpn == flush_qpn_i);
      back_hit[cls] = fold_valid_i && back_full[cls] && (rel_back[cls].qpn == fold_qpn_i) &&
          adj_fits(rel_back[cls].adj, fold_adj_i);
      back_now[cls] = back_hit[cls] ? fold_into(rel_back[cls], fold_adj_i, fold_empty_i) :
          rel_back[cls];
    end
  end

  assign fold_hit_o = wait_hit || (rel_hit != '0) || (back_hit != '0) || (rel_new_hit != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed <= '0;
    end else begin
      for (int cls = 0; cls < NUM_TC; cls++) begin
        if (rel_valid[cls]) begin
          owed[cls] <= '0;
        end else begin
          owed[cls] <= owed_head[cls];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int cls = 0; cls < NUM_TC; cls++) begin
      if (class_take[cls]) begin
        taken_qpn[cls]   <= head_o[cls].qpn;
        taken_stamp[cls] <= wait_stamp;
      end
      if (front_stays[cls]) begin
        rel_reg[cls]  <= rel_now[cls];
        rel_back[cls] <= back_stays[cls] ? back_now[cls] : rel_owed[cls];
      end else if (back_stays[cls]) begin
        rel_reg[cls]  <= back_now[cls];
        rel_back[cls] <= rel_owed[cls];
      end else begin
        rel_reg[cls]  <= rel_owed[cls];
        rel_back[cls] <= rel_owed[cls];
      end
    end
  end

  // Wait for the report
  // The wait buffer sends an entry on only when the return FIFO has room for it and for
  // every entry between the buffer's pick and the FIFO (pick, leave and the charge stages).
  logic pipe_room;
  logic leave_valid;
  vg_pc_leave_t leave;
  logic wait_reading;

  logic [NUM_TC-1:0][SLOT_W-1:0] floor_slot;

  assign pipe_room = (ret_count <= RET_CNT_W'(RET_DEPTH - STAGES - 3));

  always_comb begin
    for (int cls = 0; cls < NUM_TC; cls++) begin
      floor_slot[cls] = floor_i[cls][DEP_W-1:SLOT_LSB];
    end
  end

  vg_pacer_wait #(
      .CFG(CFG)
  ) u_wait (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .floor_slot_i  (floor_slot),
      .now_slot_i    (now_slot_i),
      .stamp_o       (wait_stamp),
      .flush_i       (flush_i),
      .flush_qpn_i   (flush_qpn_i),
      .accept_valid_i(accept_valid_i),
      .accept_qpn_i  (accept_qpn_i),
      .arrive_valid_i(pick_valid),
      .arrive_cls_i  (pick),
      .arrive_i      (rel_now[pick]),
      .arrive_room_o (wait_room),
      .fold_valid_i  (fold_valid_i),
      .fold_qpn_i    (fold_qpn_i),
      .fold_adj_i    (fold_adj_i),
      .fold_empty_i  (fold_empty_i),
      .fold_hit_o    (wait_hit),
      .leave_room_i  (pipe_room),
      .leave_valid_o (leave_valid),
      .leave_o       (leave),
      .reading_o     (wait_reading)
  );

  // Charge the last grant
  // Neither the multiply nor a 64-bit add fits in one cycle with anything else, so the charge
  // takes four stages: two partial products, their sum and the scale, the low half of the
  // add, and the high half with the carry. A negative charge arrives one byte short, which
  // the sum of the partial products adds back, and is subtracted as an inverted operand with
  // a carry in.
  localparam int unsigned MANT_LOW_W = IVL_MANT_W / 2;
  localparam int unsigned MANT_HIGH_W = IVL_MANT_W - MANT_LOW_W;
  localparam int unsigned LOW_W = DEP_W / 2;
  localparam int unsigned CHARGE_LEN_W = LEN_W + 2;

  logic [STAGES:1] stage_valid;
  logic [CHARGE_LEN_W+MANT_HIGH_W-1:0] product_high;
  logic [CHARGE_LEN_W+MANT_LOW_W-1:0] product_low;
  logic [IVL_EXP_W-1:0] product_exp;
  logic [IVL_MANT_W-1:0] product_byte;
  logic [2:1] negative;
  logic [DEP_W-1:0] charge;
  logic [DEP_W-1:0] charge_flipped;
  logic [LOW_W:0] sum_low;
  logic [DEP_W-1:LOW_W] charge_high;
  vg_pc_ret_t [STAGES:1] ret_stage;
  vg_pc_ret_t ret_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], leave_valid};
    end
  end

  assign charge_flipped = charge ^ {DEP_W{negative[2]}};

  always_ff @(posedge clk_i) begin
    product_high <= (CHARGE_LEN_W + MANT_HIGH_W)'(leave.len) *
        (CHARGE_LEN_W + MANT_HIGH_W)'(leave.ivl.mant[IVL_MANT_W-1:MANT_LOW_W]);
    product_low <= (CHARGE_LEN_W + MANT_LOW_W)'(leave.len) *
        (CHARGE_LEN_W + MANT_LOW_W)'(leave.ivl.mant[MANT_LOW_W-1:0]);
    product_exp <= leave.ivl.exp;
    product_byte <= leave.negative ? leave.ivl.mant : '0;
    negative[1] <= leave.negative;
    ret_stage[1] <= '{qpn: leave.qpn, dep: leave.base, seen: leave.seen};

    charge <= scale_product(
        (32'(product_high) << MANT_LOW_W) + 32'(product_low) + 32'(product_byte), product_exp
    );
    negative[2] <= negative[1];
    ret_stage[2] <= ret_stage[1];

    sum_low <= (LOW_W + 1)'(ret_stage[2].dep[LOW_W-1:0]) +
        (LOW_W + 1)'(charge_flipped[LOW_W-1:0]) + (LOW_W + 1)'(negative[2]);
    charge_high <= charge_flipped[DEP_W-1:LOW_W];
    ret_stage[3] <= ret_stage[2];

    ret_stage[4] <= ret_stage[3];
    ret_stage[4].dep <= {
      ret_stage[3].dep[DEP_W-1:LOW_W] + charge_high + (DEP_W - LOW_W)'(sum_low[LOW_W]),
      sum_low[LOW_W-1:0]
    };
  end

  assign ret_new = ret_stage[STAGES];

  logic ret_push_ready;

  vg_fifo #(
      .T    (vg_pc_ret_t),
      .DEPTH(RET_DEPTH)
  ) u_ret_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(stage_valid[STAGES]),
      .push_ready_o(ret_push_ready),
      .push_data_i (ret_new),
      .pop_valid_o (ret_valid_o),
      .pop_ready_i (ret_ready_i),
      .pop_data_o  (ret_o),
      .count_o     (ret_count)
  );

  // Returns already past the wait buffer, for the destroy's settle
  always_comb begin
    ret_ahead_o = RET_AHEAD_W'(wait_reading) + RET_AHEAD_W'(leave_valid) + RET_AHEAD_W'(ret_count);
    for (int stage = 1; stage <= STAGES; stage++) begin
      ret_ahead_o = ret_ahead_o + RET_AHEAD_W'(stage_valid[stage]);
    end
  end

  // Checks
`ifndef SYNTHESIS
  property p_rel_room;
    @(posedge clk_i) disable iff (!rst_ni) (rel_valid & front_stays & back_stays) == '0;
  endproperty
  assert property (p_rel_room)
  else $error("vg_pacer_head: release register overwritten");

  property p_back_behind;
    @(posedge clk_i) disable iff (!rst_ni) (back_full & ~rel_full) == '0;
  endproperty
  assert property (p_back_behind)
  else $error("vg_pacer_head: entry behind an empty release register");

  property p_ret_room;
    @(posedge clk_i) disable iff (!rst_ni) stage_valid[STAGES] |-> ret_push_ready;
  endproperty
  assert property (p_ret_room)
  else $error("vg_pacer_head: return FIFO overflow");

  property p_one_fold;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {rel_hit, back_hit, rel_new_hit, wait_hit}
    );
  endproperty
  assert property (p_one_fold)
  else $error("vg_pacer_head: report folded into two QPs");

  property p_take_onehot;
    @(posedge clk_i) disable iff (!rst_ni) take_i |-> head_valid_o[take_tc_i];
  endproperty
  assert property (p_take_onehot)
  else $error("vg_pacer_head: take of a class with no head");
`endif

endmodule
