// Wait buffer of the pacer's return path. A QP that leaves its head with reports still owed
// waits here until they have passed the report check, and every correction that meets it is
// added to the length charged before the departure is worked out. The wait runs WAIT_CYCLES
// from the take, longer while a report for the QP is in the report path's input queue, and
// never past a deadline a little after the QP's departure, so waiting costs it no rate.
module vg_pacer_wait
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    localparam int unsigned DEPTH = (CFG.num_qp < WAIT_DEPTH) ? CFG.num_qp : WAIT_DEPTH,
    localparam int unsigned LIMIT = DEPTH - DEPTH / 16,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_TC-1:0][SLOT_W-1:0] floor_slot_i,
    input logic [SLOT_W-1:0] now_slot_i,
    output logic [WAIT_STAMP_W-1:0] stamp_o,

    // Destroy flush of one QP
    input logic             flush_i,
    input logic [QPN_W-1:0] flush_qpn_i,

    // Report accepted at the pacer's port
    input logic             accept_valid_i,
    input logic [QPN_W-1:0] accept_qpn_i,

    // QPs picked from the release registers
    input  logic                  arrive_valid_i,
    input  logic       [TC_W-1:0] arrive_cls_i,
    input  vg_pc_rel_t            arrive_i,
    output logic                  arrive_room_o,

    // Report at the check stage of the report path
    input  logic                    fold_valid_i,
    input  logic        [QPN_W-1:0] fold_qpn_i,
    input  logic signed [ADJ_W-1:0] fold_adj_i,
    input  logic                    fold_empty_i,
    output logic                    fold_hit_o,

    // Toward the charge stages
    input  logic         leave_room_i,
    output logic         leave_valid_o,
    output vg_pc_leave_t leave_o,
    output logic         reading_o
);

  localparam int unsigned STAMP_W = WAIT_STAMP_W;
  localparam int unsigned SUM_W = ADJ_SUM_W + 1;

  // Deadlines keep the low bits of a slot. A wait lasts far less than half their range, and
  // a deadline further ahead than DEADLINE_FAR is stored as that far.
  localparam int unsigned DEADLINE_W = 12;
  localparam int unsigned DEADLINE_FAR = 1024;

  typedef struct packed {
    vg_pc_rel_t rel;
    logic [STAMP_W-1:0] expiry;
    logic [DEADLINE_W-1:0] deadline;
    logic extended;
  } entry_t;

  // Arrival register
  logic arrival_valid;
  vg_pc_rel_t arrival;
  logic [SLOT_W-1:0] arrival_allowance;
  logic [NUM_TC-1:0][SLOT_W-1:0] class_allowance;
  logic [SLOT_W-1:0] picked_allowance;

  // Every class's allowance is formed beside the release pick, which then only selects one.
  // The select is an AND-OR so that synthesis does not fold the subtractors back behind it.
  always_comb begin
    picked_allowance = '0;
    for (int cls = 0; cls < NUM_TC; cls++) begin
      class_allowance[cls] = now_slot_i - floor_slot_i[cls];
      picked_allowance |= class_allowance[cls] & {SLOT_W{arrive_cls_i == TC_W'(cls)}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_valid <= 1'b0;
    end else begin
      arrival_valid <= arrive_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive_valid_i) begin
      arrival <= arrive_i;
      arrival_allowance <= picked_allowance;
    end
  end

  // Buffer state
  logic [DEPTH-1:0] valid;
  logic [DEPTH-1:0] waiting;
  entry_t [DEPTH-1:0] entry;
  logic [COUNT_W-1:0] count;
  logic [STAMP_W-1:0] stamp;
  logic picked_valid;
  logic [INDEX_W-1:0] picked_index;

  // Deadline of the wait
  // The departure is bounded from below by the top four bits of the mantissa, which is at
  // most 12.5% short of the gap, and only the slot bits are added, so the deadline errs early.
  // A few entries stay free for QPs that pass through while the charge stages are full.
  localparam int unsigned MANT_TOP_W = 4;

  logic [SLOT_W-1:0] gap_floor;
  logic [SLOT_W-1:0] late_slots;
  logic [SLOT_W-1:0] deadline_lead;
  logic [DEADLINE_W-1:0] arrival_deadline;
  logic arrival_late;
  logic paced;
  logic [OWED_W-1:0] arrival_owed;
  logic arrival_waits;
  logic arrival_killed;
  logic arrival_marked;
  logic [STAMP_W-1:0] arrival_age;
  logic arrival_fresh;
  logic [STAMP_W-1:0] arrival_expiry;

  assign gap_floor = SLOT_W'(scale_product(
      32'(arrival.len) * 32'({arrival.ivl.mant[IVL_MANT_W-1-:MANT_TOP_W],
                              (IVL_MANT_W - MANT_TOP_W)'(0)}),
      arrival.ivl.exp
  ) >> SLOT_LSB);

  always_comb begin
    if (arrival_allowance < SLOT_W'(WAIT_SPARE_SLOTS)) begin
      late_slots = '0;
    end else if (arrival_allowance - SLOT_W'(WAIT_SPARE_SLOTS) < SLOT_W'(WAIT_LATE_SLOTS)) begin
      late_slots = arrival_allowance - SLOT_W'(WAIT_SPARE_SLOTS);
    end else begin
      late_slots = SLOT_W'(WAIT_LATE_SLOTS);
    end
  end

  assign deadline_lead = arrival.base[DEP_W-1:SLOT_LSB] + gap_floor + late_slots - now_slot_i;
  assign arrival_late = deadline_lead[SLOT_W-1] || (deadline_lead == '0);
  assign arrival_deadline = now_slot_i[DEADLINE_W-1:0] +
      ((deadline_lead >= SLOT_W'(DEADLINE_FAR)) ? DEADLINE_W'(DEADLINE_FAR) :
                                                   DEADLINE_W'(deadline_lead));
  assign paced = arrival.ivl.mant[IVL_MANT_W-1];
  assign arrival_waits = arrival_valid && (arrival_owed != '0) && paced && !arrival_late &&
                         (arrival_fresh || arrival_marked) && (count < COUNT_W'(LIMIT));
  assign arrive_room_o = (32'(count) + 32'(arrival_valid)) < DEPTH;

  // Wait from the take
  // The wait ends WAIT_CYCLES after the take. A report accepted for the QP before then keeps
  // it waiting until WAIT_QUEUED_CYCLES after the acceptance, which covers the report's time
  // in the input queue. A kept QP that leaves its head long after its take does not wait,
  // unless its report has just been accepted.
  logic [STAMP_W-1:0] take_expiry;
  logic [STAMP_W-1:0] queued_expiry;

  assign take_expiry = arrival.taken + STAMP_W'(WAIT_CYCLES);
  assign queued_expiry = stamp + STAMP_W'(WAIT_QUEUED_CYCLES);
  assign arrival_age = stamp - arrival.taken;
  assign arrival_fresh = (arrival_age < STAMP_W'(WAIT_CYCLES));
  assign arrival_marked = accept_valid_i && (arrival.qpn == accept_qpn_i);
  assign arrival_expiry = (arrival_marked && (!arrival_fresh ||
                           (take_expiry - stamp) < STAMP_W'(WAIT_QUEUED_CYCLES))) ?
                          queued_expiry : take_expiry;

  // Destroy flush
  // The destroyed QP is dropped here, in the arrival register or in the cycle after the flush,
  // when it may have been picked from its release register in the flush cycle. The entry being
  // read has already left and is counted downstream by the destroy.
  logic flush_q;
  logic [DEPTH-1:0] flushed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_i;
    end
  end

  assign arrival_killed = arrival_valid && (flush_i || flush_q) && (arrival.qpn == flush_qpn_i);

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      flushed[index] = flush_i && valid[index] && (entry[index].rel.qpn == flush_qpn_i) &&
                       !(picked_valid && picked_index == INDEX_W'(index));
    end
  end

  // Reports for buffered QPs
  // Every report that meets its QP here is folded, waiting or not, because a correction sent
  // on to the schedule pipeline can lose the race against the QP's return and then arrives
  // after the QP is placed. The one exception is the entry being read this cycle, which has
  // already left. A report that meets the QP in the arrival register forces the QP into the
  // buffer with the report folded.
  logic [DEPTH-1:0] hit;
  logic arrival_met;
  vg_pc_rel_t arrival_stored;

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      hit[index] = fold_valid_i && valid[index] &&
                   !(picked_valid && picked_index == INDEX_W'(index)) &&
                   (entry[index].rel.qpn == fold_qpn_i) &&
                   adj_fits(entry[index].rel.adj, fold_adj_i);
    end
  end

  assign arrival_met = fold_valid_i && arrival_valid && (arrival.qpn == fold_qpn_i) && adj_fits(
      arrival.adj, fold_adj_i
  );
  assign fold_hit_o = (hit != '0) || arrival_met;

  always_comb begin
    arrival_stored = arrival_met ? fold_into(arrival, fold_adj_i, fold_empty_i) : arrival;
  end

  assign arrival_owed = arrival_stored.owed;

  // Reports accepted for waiting QPs
  // Only the first report accepted extends the wait. It folds when it reaches the check, so a
  // second one matters only when the first was dropped there.
  logic [DEPTH-1:0] marked;
  logic [DEPTH-1:0] extend;

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      marked[index] = accept_valid_i && waiting[index] && (entry[index].rel.qpn == accept_qpn_i);
      extend[index] = marked[index] && !entry[index].extended &&
                      ((entry[index].expiry - stamp) < STAMP_W'(WAIT_QUEUED_CYCLES));
    end
  end

  // Waits that end without their reports
  // The deadline ends a wait even when a queued report has extended it.
  logic [DEPTH-1:0] expire;
  logic [DEPTH-1:0] overdue;
  logic [DEPTH-1:0] settled;

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      logic [DEADLINE_W-1:0] remaining;
      remaining = entry[index].deadline - now_slot_i[DEADLINE_W-1:0];
      overdue[index] = remaining[DEADLINE_W-1] || (remaining == '0);
      expire[index] = waiting[index] &&
                      (((entry[index].expiry == stamp) && !extend[index]) || overdue[index]);
      settled[index] = hit[index] && (owed_after(entry[index].rel.owed, fold_empty_i) == '0);
    end
  end

  // Free slot for the arrival
  logic [INDEX_W-1:0] free_index;
  logic free_any;

  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int index = DEPTH - 1; index >= 0; index--) begin
      if (!valid[index]) begin
        free_any   = 1'b1;
        free_index = INDEX_W'(index);
      end
    end
  end

  // Leaving entry, in rotation from the last one out
  // The entry is picked a cycle before it is read, because the pick over 64 slots, the read
  // and the add of adj do not fit in one cycle. The picked slot stays valid until it is read
  // and is kept out of the next pick.
  logic [DEPTH-1:0] ready;
  logic [DEPTH-1:0] ready_ahead;
  logic [INDEX_W-1:0] turn;
  logic [INDEX_W-1:0] out_index;
  logic out_any;

  always_comb begin
    ready = valid & ~waiting & ~flushed;
    if (picked_valid) begin
      ready[picked_index] = 1'b0;
    end
  end

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      ready_ahead[index] = ready[index] && (INDEX_W'(index) >= turn);
    end
    out_any   = 1'b0;
    out_index = '0;
    for (int index = DEPTH - 1; index >= 0; index--) begin
      if (ready[index]) begin
        out_any   = 1'b1;
        out_index = INDEX_W'(index);
      end
    end
    for (int index = DEPTH - 1; index >= 0; index--) begin
      if (ready_ahead[index]) begin
        out_index = INDEX_W'(index);
      end
    end
  end

  logic take_out;
  logic bypass;
  logic store;

  assign take_out = leave_room_i && out_any;
  assign bypass = leave_room_i && !out_any && !picked_valid && arrival_valid && !arrival_waits &&
                  !arrival_met && !arrival_killed;
  assign store = arrival_valid && !bypass && !arrival_killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_valid <= 1'b0;
    end else begin
      picked_valid <= take_out;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_out) begin
      picked_index <= out_index;
    end
  end

  // Charge of the leaving QP, len + adj bytes
  vg_pc_rel_t out;
  logic signed [SUM_W-1:0] out_sum;
  vg_pc_leave_t leave_next;

  assign out = picked_valid ? entry[picked_index].rel : arrival;
  assign out_sum = $signed({{(SUM_W - LEN_W) {1'b0}}, out.len}) + SUM_W'(out.adj);

  always_comb begin
    leave_next.qpn = out.qpn;
    leave_next.base = out.base;
    leave_next.negative = out_sum[SUM_W-1];
    leave_next.len = (LEN_W + 2)'(out_sum) ^ {(LEN_W + 2) {out_sum[SUM_W-1]}};
    leave_next.ivl = out.ivl;
    leave_next.seen = out.seen;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leave_valid_o <= 1'b0;
    end else begin
      leave_valid_o <= picked_valid || bypass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (picked_valid || bypass) begin
      leave_o <= leave_next;
    end
  end

  // Slot updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid   <= '0;
      waiting <= '0;
      count   <= '0;
      stamp   <= '0;
      turn    <= '0;
    end else begin
      stamp   <= stamp + STAMP_W'(1);
      count   <= count + COUNT_W'(store) - COUNT_W'(picked_valid) - COUNT_W'(flushed != '0);
      waiting <= waiting & ~settled & ~expire & ~flushed;
      valid   <= valid & ~flushed;
      if (take_out) begin
        turn <= (out_index == INDEX_W'(DEPTH - 1)) ? '0 : out_index + INDEX_W'(1);
      end
      if (picked_valid) begin
        valid[picked_index] <= 1'b0;
      end
      if (store) begin
        valid[free_index]   <= 1'b1;
        waiting[free_index] <= arrival_waits;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < DEPTH; index++) begin
      if (hit[index]) begin
        entry[index].rel <= fold_into(entry[index].rel, fold_adj_i, fold_empty_i);
      end
      if (marked[index]) begin
        entry[index].extended <= 1'b1;
      end
      if (extend[index]) begin
        entry[index].expiry <= queued_expiry;
      end
    end
    if (store) begin
      entry[free_index].rel <= arrival_stored;
      entry[free_index].expiry <= arrival_expiry;
      entry[free_index].deadline <= arrival_deadline;
      entry[free_index].extended <= arrival_marked;
    end
  end

  assign stamp_o   = stamp;
  assign reading_o = picked_valid;

  logic unused_bits;

  assign unused_bits = ^{out.owed, out.taken};


  // Checks
`ifndef SYNTHESIS
  logic [DEPTH-1:0] same_qpn;

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      same_qpn[index] = valid[index] && (entry[index].rel.qpn == arrival.qpn);
    end
  end

  property p_no_duplicate;
    @(posedge clk_i) disable iff (!rst_ni) store |-> same_qpn == '0;
  endproperty
  assert property (p_no_duplicate)
  else $error("vg_pacer_wait: QP stored twice");

  property p_store_room;
    @(posedge clk_i) disable iff (!rst_ni) store |-> free_any;
  endproperty
  assert property (p_store_room)
  else $error("vg_pacer_wait: buffer overflow");

  property p_count;
    @(posedge clk_i) disable iff (!rst_ni) 32'(count) == $countones(
        valid
    );
  endproperty
  assert property (p_count)
  else $error("vg_pacer_wait: count does not match the occupied slots");

  property p_one_hit;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        hit
    );
  endproperty
  assert property (p_one_hit)
  else $error("vg_pacer_wait: report folded into two entries");

  property p_waiting_valid;
    @(posedge clk_i) disable iff (!rst_ni) (waiting & ~valid) == '0;
  endproperty
  assert property (p_waiting_valid)
  else $error("vg_pacer_wait: free slot marked waiting");

  // Every wait ends within WAIT_CYCLES and the extension for a queued report, and a ready
  // entry leaves within DEPTH cycles in which the charge stages have room, because the
  // rotation passes every slot in that many exits
  logic [DEPTH-1:0][7:0] ready_turns;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_turns <= '0;
    end else begin
      for (int index = 0; index < DEPTH; index++) begin
        if (!ready[index] || (take_out && out_index == INDEX_W'(index))) begin
          ready_turns[index] <= '0;
        end else if (leave_room_i && ready_turns[index] != '1) begin
          ready_turns[index] <= ready_turns[index] + 8'd1;
        end
      end
    end
  end

  for (genvar index = 0; index < DEPTH; index++) begin : g_checks
    property p_wait_ends;
      @(posedge clk_i) disable iff (!rst_ni) $rose(
          waiting[index]
      ) |-> ##[1:WAIT_CYCLES+WAIT_QUEUED_CYCLES] !waiting[index];
    endproperty
    assert property (p_wait_ends)
    else
      $error(
          "vg_pacer_wait: slot %0d waited longer than %0d cycles",
          index,
          WAIT_CYCLES + WAIT_QUEUED_CYCLES
      );

    property p_leaves;
      @(posedge clk_i) disable iff (!rst_ni) 32'(ready_turns[index]) < DEPTH;
    endproperty
    assert property (p_leaves)
    else $error("vg_pacer_wait: slot %0d ready for %0d exits and still waiting", index, DEPTH);
  end
`endif

endmodule
