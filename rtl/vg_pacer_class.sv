// Head register of one class, fed by its prefetch queue and its ring of recently granted QPs.
// A granted QP stays in the head, with its next departure worked out in the take cycle,
// only while no other QP of the class is waiting. Otherwise it goes to the ring when it will
// be due again within a few slots, or back to the schedule pipeline. A ring entry remembers
// how many QPs were waiting ahead of it and is loaded once they have all been loaded, so the
// ring gives a fast QP a short way back without letting it jump the queue. The head keeps
// only the low bits of the departure, raised to the floor every cycle, so the re-grant loop
// adds and compares narrow words. The full departure is formed from the floor when the QP
// leaves.
module vg_pacer_class
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type head_t = vg_head_t,
    parameter int unsigned RING_DEPTH = 19,
    localparam int unsigned PF_CNT_W = $clog2(CFG.prefetch_depth + 1),
    localparam int unsigned QI = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_mode_e              mode_i,
    input vg_ivl_t               class_ivl_i,
    input logic     [ DEP_W-1:0] floor_i,
    input logic     [SLOT_W-1:0] now_slot_i,
    input logic     [SLOT_W-1:0] next_slot_i,

    // Prefetch pushes from the pop engine
    input  logic                        pf_push_i,
    input  vg_pc_entry_t                pf_entry_i,
    output logic         [PF_CNT_W-1:0] pf_free_o,
    input  logic         [        QI:0] list_count_i,
    input  logic         [        QI:0] list_kept_i,
    input  logic                        list_append_i,
    input  logic                        list_prompt_i,
    input  logic                        walk_lagging_i,

    // Arbiter
    output logic  head_valid_o,
    output head_t head_o,
    output logic  prompt_o,
    input  logic  offer_i,
    input  logic  take_i,

    // Updates, already filtered to this class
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
    input logic                           ivl_snoop_i,
    input logic         [      QPN_W-1:0] ivl_qpn_i,
    input vg_ivl_t                        ivl_upd_i,

    // Destroy flush
    input logic             flush_i,
    input logic [QPN_W-1:0] flush_qpn_i,

    // QPs leaving the class, with the bytes still to be charged
    output logic                     rel_valid_o,
    input  logic                     rel_ready_i,
    input  logic                     leaving_shown_i,
    output logic                     leaving_o,
    output logic        [ QPN_W-1:0] rel_qpn_o,
    output logic        [ DEP_W-1:0] rel_base_o,
    output logic        [ LEN_W-1:0] rel_len_o,
    output vg_ivl_t                  rel_ivl_o,
    output logic signed [PEND_W-1:0] rel_seen_o
);

  // A granted QP goes to the ring only if its gap is below two slots (32 ns)
  localparam logic [DEP_W-1:0] RING_GAP = DEP_W'(32) << DEP_FRAC_W;

  // Narrow departure of the head
  // The head holds the low NEAR_W bits of d and keeps them within 2^18 ns of the floor. A QP
  // stays only while its gap is below 2^16 ns, which covers 4 KB packets at 1 Gb/s, and a
  // correction or a load that would put d 2^16 ns or more past the floor sends the QP back
  // through the schedule pipeline. With the largest allowance (2^16 ns) and a change of the
  // allowance in one step, d then stays less than 2^18 ns from the floor.
  localparam int unsigned NEAR_NS_W = 19;
  localparam int unsigned NEAR_W = NEAR_NS_W + DEP_FRAC_W;
  localparam int unsigned NEAR_SLOT_W = NEAR_W - SLOT_LSB;
  localparam int unsigned KEEP_GAP_LSB = 16 + DEP_FRAC_W;
  localparam int unsigned REACH_LSB = 16 + DEP_FRAC_W;

  // A slot has passed once now is past its end; times compare modulo their width
  function automatic logic slot_passed(input logic [SLOT_W-1:0] slot,
                                       input logic [SLOT_W-1:0] now_slot);
    logic [SLOT_W-1:0] age;
    age = now_slot - slot;
    return !age[SLOT_W-1] && (age != '0);
  endfunction

  // Class mode and static interval, registered
  // The mode comes from the register block across the chip and only changes at a commit, so
  // the head takes both a cycle late rather than put that wire in front of the gap multiply.
  // Gaps queued under the old values are marked stale at the change.
  vg_mode_e mode_q;
  vg_ivl_t class_ivl_q;
  logic setting_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= CLASS_PARAM_RESET.mode;
      class_ivl_q <= '0;
    end else begin
      mode_q <= mode_i;
      class_ivl_q <= class_ivl_i;
    end
  end

  assign setting_change = (mode_i != mode_q) || (class_ivl_i != class_ivl_q);

  // The gap multiply at a prefetch push takes its mode from flags of its own, registered
  // beside mode_q, so the decode and the fan-out of mode_q stay off that path.
  logic push_static;
  logic push_unlimited;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_static <= (CLASS_PARAM_RESET.mode == MODE_STATIC);
      push_unlimited <= (CLASS_PARAM_RESET.mode == MODE_UNLIMITED);
    end else begin
      push_static <= (mode_i == MODE_STATIC);
      push_unlimited <= (mode_i == MODE_UNLIMITED);
    end
  end

  // Prefetch queue and ring
  logic pf_front_valid;
  logic [DEP_W-1:0] pf_front_dep;
  logic ring_front_valid;
  logic ring_front_due;
  logic ring_front_passed;
  logic [DEP_W-1:0] ring_front_dep;
  logic pf_front_next_passed;
  logic ring_front_next_passed;
  logic ring_room;
  logic ring_fits;
  logic ring_push;
  logic ring_came_due;
  vg_pc_entry_t ring_entry;
  logic ring_gap_valid;
  logic [DEP_W-1:0] ring_gap;
  vg_pc_entry_t load_entry;
  logic load_gap_valid;
  logic [DEP_W-1:0] load_gap;
  logic signed [PEND_W-1:0] adj_late_amount;


  // Head register
  // head.dep is the departure the QP was loaded with. It is read only while the QP is far,
  // beyond the narrow range, and otherwise head_near holds the departure.
  logic head_full;
  vg_pc_entry_t head;
  logic [NEAR_W-1:0] head_near;
  logic head_far;
  logic presented;
  logic add_pending;
  logic adj_held;
  logic adj_big;
  logic adj_early;
  logic pend_live;
  logic neg_live;
  logic signed [PEND_W-1:0] adj_pend;
  logic signed [PEND_W-1:0] adj_neg;
  // Amount an add into the departure takes, the negative corrections first
  logic signed [PEND_W-1:0] adj_held_amount;
  logic len_pending;
  logic [LEN_W-1:0] len_next;
  logic [DEP_W-1:0] gap;
  vg_ivl_t head_ivl;
  logic gap_ok;
  logic charge_ok;
  logic gap_small;
  logic len_switch;
  logic snoop_switch;
  logic [DEP_W-1:0] charge;
  logic signed [PEND_W-1:0] charge_used;
  logic charge_fits;
  logic due;
  logic leaving;
  logic leaving_seen;

  assign head_ivl = mode_ivl(mode_q, head.ivl, class_ivl_q);

  // Size of corrections and length changes
  // A correction or length change that may reach 128 ns (2^LATE_LOG) at the head's interval
  // is large. With the mantissa taken at its top, n bytes at the interval stay below
  // 2^(msb + exp - 23) ns, so n may be large when it has a bit at or above LATE_BIT - exp.
  localparam int unsigned LATE_LOG = 7;
  localparam int unsigned LATE_BIT = LATE_LOG + 24;
  localparam int unsigned LATE_LSB = LATE_LOG + DEP_FRAC_W;

  function automatic logic [LEN_W-1:0] large_mask_of(input logic [IVL_EXP_W-1:0] exp);
    logic [LEN_W-1:0] mask;
    for (int bit_index = 0; bit_index < LEN_W; bit_index++) begin
      mask[bit_index] = (32'(bit_index) + 32'(exp) >= LATE_BIT);
    end
    return mask;
  endfunction

  // The mask holds every bit from some position up, so the magnitude test needs no negate. A
  // difference is small when its masked bits are all zero, or when it is negative with its
  // masked bits all one and some bit below them set.
  function automatic logic len_large(input logic [LEN_W-1:0] new_len,
                                     input logic [LEN_W-1:0] old_len, input logic [LEN_W-1:0] mask);
    logic [LEN_W:0] difference;
    logic [LEN_W-1:0] low;
    logic small_up;
    logic small_down;
    difference = {1'b0, new_len} - {1'b0, old_len};
    low = difference[LEN_W-1:0];
    small_up = !difference[LEN_W] && ((low & mask) == '0);
    small_down = difference[LEN_W] && ((low | ~mask) == '1) && ((low & ~mask) != '0);
    return !(small_up || small_down);
  endfunction

  // A new length reaches the head in the cycle of its update (snoop). A head that the arbiter
  // does not show then takes it at once (snoop_switch), so that a late report does not make a
  // waiting head drop out of its class's turn. Otherwise the length is pending and applied at
  // the next take, or in any cycle that the arbiter does not show the head. A small change
  // holds nothing back at first: the head may still present the old length in the first cycle
  // after the snoop, and holds a new presentation only once the length has waited longer
  // (len_late) or its report was late (late_stay). The grants it overtakes are corrected
  // through adj. A large change holds a new presentation while it is in the report path,
  // because its correction would come too late for a QP that is not kept in its head.
  logic len_late;
  logic len_differs;
  logic len_big;
  logic len_change;
  logic report_hold;

  assign len_change = len_pending && len_differs && (len_late || len_big);

  // The raise to the floor must not delay a QP whose own slot has passed: with an allowance
  // below one slot, the floor can lie in the slot of now. Such a QP stays due (head_passed)
  // until its departure is next rewritten.
  logic head_slot_passed;
  logic head_passed;
  logic slot_due;

  assign due = head_full && (!leaving || leaving_shown_i || leaving_seen) && !add_pending && !adj_big && (head.len != '0) &&
               !len_change && !report_hold && ((mode_q == MODE_UNLIMITED) || (!head_far && slot_due));
  // Only a grant the arbiter has put on the port is held. A head that was due but not shown
  // (another class granted, or its class paused) is judged afresh every cycle, so a later
  // presentation carries the current length and departure.
  assign head_valid_o = presented || due;
  assign head_o = '{qpn: head.qpn, len: head.len};

  // Narrow arithmetic of the loop
  // While the walk lags, only a QP within 64 ns of its schedule may use the ring
  // (near_schedule), because QPs ahead of it may still sit in passed slots that no count
  // covers. QPs far behind then take turns through the lists. The threshold lags now by a
  // cycle, which only errs toward the lists.
  logic below_floor;
  logic near_ahead;
  logic near_schedule;
  logic far_below;
  logic [NEAR_W-1:0] floor_near;
  logic [NEAR_W-1:0] base_near;
  logic [NEAR_W-1:0] next_near;
  logic [NEAR_W-1:0] own_sum;
  logic [DEP_W-1:0] head_dep;
  logic [DEP_W-1:0] next_dep;
  logic [NEAR_W-1:0] load_near;
  logic load_far;
  logic load_behind;
  logic [NEAR_W-1:0] adj_near;
  logic [DEP_W-1:0] base;
  logic load_ring;
  logic head_next_passed;
  logic floor_next_passed;
  logic base_next_passed;
  logic next_next_passed;
  logic own_next_passed;
  logic adj_next_passed;

  vg_pacer_near #(
      .NEAR_W   (NEAR_W),
      .REACH_LSB(REACH_LSB)
  ) u_near (
      .clk_i        (clk_i),
      .floor_i      (floor_i),
      .now_slot_i   (now_slot_i[NEAR_SLOT_W-1:0]),
      .next_slot_i  (next_slot_i[NEAR_SLOT_W-1:0]),
      .gap_i        (charge[NEAR_W-1:0]),
      .head_near_i  (head_near),
      .head_dep_i   (head.dep),
      .slot_passed_o(head_slot_passed),
      .below_floor_o(below_floor),
      .ahead_o      (near_ahead),
      .schedule_o   (near_schedule),
      .far_below_o  (far_below),
      .floor_near_o (floor_near),
      .base_near_o  (base_near),
      .next_near_o  (next_near),
      .own_sum_o    (own_sum),
      .adj_i        (adj_held_amount[NEAR_W-1:0]),
      .adj_sum_o    (adj_near),
      .head_full_o  (head_dep),
      .next_full_o  (next_dep),
      .head_due_o   (head_next_passed),
      .floor_due_o  (floor_next_passed),
      .base_due_o   (base_next_passed),
      .next_due_o   (next_next_passed),
      .own_due_o    (own_next_passed),
      .adj_due_o    (adj_next_passed),
      .pf_dep_i     (pf_front_dep),
      .ring_dep_i   (ring_front_dep),
      .load_ring_i  (load_ring),
      .load_near_o  (load_near),
      .load_far_o   (load_far),
      .load_behind_o(load_behind)
  );

  always_comb begin
    if (head_far) begin
      base = far_below ? floor_i : head.dep;
    end else begin
      base = below_floor ? floor_i : head_dep;
    end
  end

  // Decide what the head does this cycle
  logic list_nonempty;
  logic other;
  logic candidate;
  logic load;
  logic release_head;
  logic keep;
  logic to_ring;
  logic crowded;
  logic must_leave;
  logic empty_now;
  logic head_killed;

  assign list_nonempty = (list_count_i != '0);
  assign head_killed = flush_i && head_full && (head.qpn == flush_qpn_i);
  assign candidate = pf_front_valid || ring_front_valid;
  assign other = pf_front_valid || ring_front_passed || list_nonempty;
  assign load_ring = ring_front_valid && (!pf_front_valid || ring_front_due);
  // An empty QP leaves at once
  assign empty_now = (head.len == '0) || (len_pending && len_next == '0);
  assign must_leave = empty_now;

  // Corrections for the head
  // A snooped correction for the QP in the head is added to the pending amount. A positive
  // amount below 128 ns is charged at the next take, which adds the charge register (the gap
  // plus that amount) after the max with the floor, and the head keeps presenting meanwhile.
  // A larger positive amount is added to the departure from the pending register, and the head
  // presents nothing new until then. A negative amount is added in the next cycle without a
  // take, clamped at the floor, and holds nothing back, since it only makes the QP due
  // earlier. A QP that leaves with a pending amount takes it along unseen, and the schedule
  // pipeline folds it in. Such a QP does not go to the ring, where it would stay unseen until
  // it next returns. A pending amount of 2^16 ns or more either way, or one for a head already
  // that far past the floor, makes the QP leave.
  logic adj_hit;
  logic load_adj_hit;
  logic load_late_hit;
  logic adj_small;
  logic adj_stuck;

  assign adj_hit = adj_snoop_i && head_full && (head.qpn == adj_qpn_i);
  assign adj_held = pend_live || neg_live;
  assign adj_big = (adj_pend[PEND_W-1:LATE_LSB] != '0);
  assign adj_early = neg_live;
  assign adj_small = (adj_pend[PEND_W-1:REACH_LSB] == '0) &&
                     (adj_neg[PEND_W-1:REACH_LSB] == '1 || !neg_live);
  assign adj_stuck = adj_held && (head_far || near_ahead || !adj_small);

  // A QP that cannot stay leaves as soon as the release register takes it: a far QP outside
  // an unlimited class, which the calendar should hold, a correction that does not fit, and a
  // deferred charge whose gap turned out too large for the head. The last leaves with its
  // length, and the return path charges it.
  logic stuck;

  assign stuck = adj_stuck || (head_far && (mode_q != MODE_UNLIMITED)) ||
                 (add_pending && (head_far || (charge_ok && !charge_fits)));

  // A taken QP stays when nothing could be loaded in its place this cycle, because leaving
  // would only cost an empty cycle. A slow QP makes way for a waiting ring entry, which is
  // loaded at once instead of after the head falls idle. Only a near QP whose gap is below
  // 2^16 ns stays for good.
  //
  // A QP sent back while the release register is busy is marked leaving. It is not due, and
  // it leaves at the first cycle the register has room while the next QP is loaded, because
  // presenting it again would grant it ahead of the QPs waiting in its class. The head unit
  // lets it be presented as before (leaving_shown_i) only when the port may otherwise fall
  // idle, which happens while the return path is backed up. Once shown it stays valid until
  // its next take (leaving_seen), since an arbiter that picked it would otherwise lose the
  // cycle.
  logic stay_ok;
  logic keep_fits;
  logic keep_charge;
  logic send_back;
  logic ring_spare;
  logic owes_turn;

  assign stay_ok = !must_leave && (gap_ok || !len_pending);
  assign keep_fits = !head_far && (!charge_ok || charge_fits) && !adj_stuck;
  assign keep_charge = charge_ok && charge_fits && !head_far;
  assign ring_spare = keep_charge && gap_ok && ring_room && ring_fits && !must_leave && !adj_hit &&
                      !adj_held && (near_schedule || !walk_lagging_i);

  always_comb begin
    keep = 1'b0;
    to_ring = 1'b0;
    send_back = 1'b0;
    release_head = 1'b0;
    load = 1'b0;
    if (head_killed) begin
      load = 1'b0;
    end else if (take_i) begin
      if (stay_ok && keep_fits && (!candidate || (!other && gap_small))) begin
        keep = 1'b1;
      end else if (charge_ok && gap_ok && gap_small && ring_room && !crowded && !must_leave &&
                   !adj_hit &&
                   !adj_held &&
                   !head_far && (near_schedule || !walk_lagging_i)) begin
        to_ring = 1'b1;
        load = candidate;
      end else begin
        send_back = 1'b1;
      end
    end else if (!head_valid_o) begin
      if (!head_full) begin
        load = candidate;
      end else if (leaving || stuck || (!add_pending && (empty_now || (!due && candidate)))) begin
        send_back = 1'b1;
      end
    end else if (owes_turn && candidate && !presented && !offer_i && !add_pending && rel_ready_i) begin
      send_back = 1'b1;
    end

    // Busy release register
    // A taken QP goes to the ring instead, even in a crowded class or with a gap too large to
    // store, and waits there for every QP counted ahead of it. Otherwise it is kept for now so
    // that its grant is charged as usual.
    if (send_back && rel_ready_i) begin
      release_head = 1'b1;
      load = candidate;
    end else if (send_back && take_i && ring_spare) begin
      send_back = 1'b0;
      to_ring = 1'b1;
      load = candidate;
    end else if (send_back && take_i) begin
      keep = 1'b1;
    end
  end

  assign leaving_o = leaving;

  // Head ahead of its turn
  // A QP kept at a take while another QP of its class was still on its way from the eligible
  // list still shows while it waits for the arbiter. Once that QP is ready to load and the
  // arbiter has not shown the head, the kept one leaves while the release register has room,
  // so it is not granted again ahead of it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owes_turn <= 1'b0;
    end else if (head_killed || load || release_head || to_ring) begin
      owes_turn <= 1'b0;
    end else if (take_i) begin
      owes_turn <= keep && !candidate && other;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaving <= 1'b0;
      leaving_seen <= 1'b0;
    end else if (head_killed || release_head) begin
      leaving <= 1'b0;
      leaving_seen <= 1'b0;
    end else if (take_i) begin
      leaving <= send_back;
      leaving_seen <= 1'b0;
    end else begin
      if (send_back) begin
        leaving <= 1'b1;
      end
      leaving_seen <= leaving && head_valid_o;
    end
  end


  // Holds from the report path
  // Large length changes and large positive corrections on their way are compared with the
  // QP, length and interval that the head will hold in the next cycle, and the result is
  // registered, so head_valid_o depends on no compare with the report path. The report being
  // issued now is taken as well, because it is in stage 1 in the next cycle, which keeps the
  // hold from stage 1 on as before.
  localparam int unsigned AHEAD_STAGES = 3;
  localparam int unsigned AHEAD_LATER = LATER_SLOTS + 1;

  logic [AHEAD_STAGES-1:0] ahead_valid;
  vg_pc_snoop_t [AHEAD_STAGES-1:0] ahead;
  logic [AHEAD_LATER-1:0] ahead_later_valid;
  vg_pc_later_t [AHEAD_LATER-1:0] ahead_later;

  always_comb begin
    ahead_valid[0] = issue_valid_i;
    ahead[0].qpn = issue_i.qpn;
    ahead[0].cls = issue_i.cls;
    ahead[0].len = issue_i.len;
    ahead_later_valid[0] = issue_valid_i && (issue_i.rise != '0);
    ahead_later[0].qpn = issue_i.qpn;
    ahead_later[0].cls = issue_i.cls;
    ahead_later[0].adj = issue_i.rise;
    for (int stage = 0; stage < 2; stage++) begin
      ahead_valid[stage+1] = flight_valid_i[stage];
      ahead[stage+1] = flight_i[stage];
    end
    for (int slot = 0; slot < LATER_SLOTS; slot++) begin
      ahead_later_valid[slot+1] = later_valid_i[slot];
      ahead_later[slot+1] = later_i[slot];
    end
  end

  function automatic logic report_ahead(
      input logic [QPN_W-1:0] qpn, input logic [LEN_W-1:0] len, input logic [LEN_W-1:0] mask,
      input logic [AHEAD_STAGES-1:0] stage_valid, input vg_pc_snoop_t [AHEAD_STAGES-1:0] stages,
      input logic [AHEAD_LATER-1:0] later_valid, input vg_pc_later_t [AHEAD_LATER-1:0] later);
    logic hold;
    hold = 1'b0;
    for (int stage = 0; stage < AHEAD_STAGES; stage++) begin
      if (stage_valid[stage] && stages[stage].qpn == qpn && len_large(
              stages[stage].len, len, mask
          )) begin
        hold = 1'b1;
      end
    end
    for (int slot = 0; slot < AHEAD_LATER; slot++) begin
      if (later_valid[slot] && later[slot].qpn == qpn && ((later[slot].adj & mask) != '0)) begin
        hold = 1'b1;
      end
    end
    return hold;
  endfunction

  vg_ivl_t stay_ivl;
  logic [LEN_W-1:0] stay_mask;
  logic [LEN_W-1:0] pending_len;
  logic snoop_hold;

  always_comb begin
    stay_ivl = head.ivl;
    if (ivl_snoop_i && head.qpn == ivl_qpn_i) begin
      stay_ivl = ivl_upd_i;
    end
  end

  // A length switch comes late in the cycle, so each length the head may hold next (its own,
  // the pending one and the one being snooped) is compared and the switch picks a result.
  logic keep_hold;
  logic switch_hold;

  assign stay_mask = large_mask_of(mode_ivl(mode_i, stay_ivl, class_ivl_i).exp);
  assign pending_len = (len_snoop_i && head.qpn == len_upd_i.qpn) ? len_upd_i.len : len_next;
  assign keep_hold = report_ahead(
      head.qpn, head.len, stay_mask, ahead_valid, ahead, ahead_later_valid, ahead_later
  );
  assign switch_hold = report_ahead(
      head.qpn, len_next, stay_mask, ahead_valid, ahead, ahead_later_valid, ahead_later
  );
  assign snoop_hold = report_ahead(
      head.qpn, len_upd_i.len, stay_mask, ahead_valid, ahead, ahead_later_valid, ahead_later
  );

  // The entry to load is picked after the ring front's slot compare, so the fronts of the
  // prefetch queue and the ring are compared apart and load_ring picks a result. Their
  // departures and seen totals take no part.
  vg_pc_entry_t pf_load_entry;
  vg_pc_entry_t ring_load_entry;
  logic pf_load_hold;
  logic ring_load_hold;
  logic unused_front_bits;

  assign unused_front_bits = ^{
    pf_load_entry.dep, pf_load_entry.seen, ring_load_entry.dep, ring_load_entry.seen
  };

  assign pf_load_hold = report_ahead(
      pf_load_entry.qpn,
      pf_load_entry.len,
      large_mask_of(
          mode_ivl(mode_i, pf_load_entry.ivl, class_ivl_i).exp
      ),
      ahead_valid,
      ahead,
      ahead_later_valid,
      ahead_later
  );
  assign ring_load_hold = report_ahead(
      ring_load_entry.qpn,
      ring_load_entry.len,
      large_mask_of(
          mode_ivl(mode_i, ring_load_entry.ivl, class_ivl_i).exp
      ),
      ahead_valid,
      ahead,
      ahead_later_valid,
      ahead_later
  );

  // Late reports of any size
  function automatic logic late_differs(input logic [QPN_W-1:0] qpn, input logic [LEN_W-1:0] len,
                                        input logic [LATE_SLOTS-1:0] slot_valid,
                                        input vg_pc_snoop_t [LATE_SLOTS-1:0] slots);
    logic hold;
    hold = 1'b0;
    for (int slot = 0; slot < LATE_SLOTS; slot++) begin
      if (slot_valid[slot] && slots[slot].qpn == qpn && slots[slot].len != len) begin
        hold = 1'b1;
      end
    end
    return hold;
  endfunction

  // Each length and entry the head may hold next has its own compare here too, and the take
  // decision only picks a result, so no compare sits behind the decision.
  logic late_keep;
  logic late_switch;
  logic late_snoop;
  logic late_pf_load;
  logic late_ring_load;
  logic keep_report_hold;
  logic switch_report_hold;
  logic snoop_report_hold;
  logic load_report_hold;

  assign late_keep = late_differs(head.qpn, head.len, late_valid_i, late_i);
  assign late_switch = late_differs(head.qpn, len_next, late_valid_i, late_i);
  assign late_snoop = late_differs(head.qpn, len_upd_i.len, late_valid_i, late_i);
  assign late_pf_load = late_differs(pf_load_entry.qpn, pf_load_entry.len, late_valid_i, late_i);
  assign late_ring_load = late_differs(
      ring_load_entry.qpn, ring_load_entry.len, late_valid_i, late_i
  );

  assign keep_report_hold = keep_hold || late_keep;
  assign switch_report_hold = switch_hold || late_switch;
  assign snoop_report_hold = snoop_hold || late_snoop;
  assign load_report_hold = load_ring ? (ring_load_hold || late_ring_load) :
                                        (pf_load_hold || late_pf_load);

  // Which length a staying head holds next is known early for a kept take and for a cycle
  // without one, so both picks are made ahead and the decision only chooses between them. The
  // terms repeat those of snoop_switch, len_switch and apply_adj below, and p_report_pick
  // checks the result against them.
  logic head_stays;
  logic head_kept;
  logic snoop_open;
  logic adj_ready;
  logic kept_report_hold;
  logic idle_report_hold;
  logic stay_report_hold;

  assign head_stays = !head_killed && !load && !to_ring && !release_head;
  assign head_kept = head_stays && keep && take_i;
  assign snoop_open = len_snoop_i && head_full && (head.qpn == len_upd_i.qpn) && !offer_i &&
                      !len_pending && !add_pending;
  assign adj_ready = (adj_big || adj_early) && !adj_stuck;
  assign kept_report_hold = snoop_open ? snoop_report_hold :
                            ((len_pending && keep_charge) ? switch_report_hold : keep_report_hold);
  assign idle_report_hold = (snoop_open && !adj_ready) ? snoop_report_hold :
      ((!adj_ready && len_pending && !offer_i && !add_pending) ? switch_report_hold :
                                                                 keep_report_hold);
  assign stay_report_hold = !head_stays ? keep_report_hold :
                            (head_kept ? kept_report_hold : idle_report_hold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_hold <= 1'b0;
    end else begin
      report_hold <= load ? load_report_hold : stay_report_hold;
    end
  end

  // The pending length is compared with the head's length a cycle ahead as well. Only a head
  // that stays can have a length pending in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_differs <= 1'b0;
      len_big <= 1'b0;
    end else begin
      if (len_switch) begin
        len_differs <= (pending_len != len_next);
        len_big <= len_large(pending_len, len_next, stay_mask);
      end else begin
        len_differs <= (pending_len != head.len);
        len_big <= len_large(pending_len, head.len, stay_mask);
      end
    end
  end

  // QPs on their way back
  // A QP that leaves with backlog is counted until a QP of the class is appended to its
  // eligible lists. Activations take the count down as well, and QPs that never come back
  // (emptied or destroyed on the way) leave it high. Neither can hold a QP back for long,
  // because a ring entry whose slot has passed counts as waiting for the keep decision
  // whatever it counts ahead.
  logic [QI:0] returning;
  logic leaves_backlogged;
  logic returning_up;
  logic returning_down;

  assign leaves_backlogged = release_head && !empty_now;
  assign returning_up = leaves_backlogged && !list_append_i && (returning != '1);
  assign returning_down = list_append_i && !leaves_backlogged && (returning != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returning <= '0;
    end else if (returning_up) begin
      returning <= returning + (QI + 1)'(1);
    end else if (returning_down) begin
      returning <= returning - (QI + 1)'(1);
    end
  end

  // Long way back for a crowded class
  // The way back through the schedule pipeline takes 20 cycles from take to take. A QP goes
  // that way only once as many QPs of its class wait as the ring has entries, ring entries
  // included, so its turn comes no sooner, and a QP that is not crowded finds room in the ring.
  // The test is registered from the counts of the next cycle. The sum of the terms known early
  // is compared with every threshold it may need, and the late terms (the pops, the ring push
  // and a QP leaving, which the take decides, and the append) pick one result. Those move the
  // count by at most three either way.
  localparam int unsigned CROWDED_AHEAD = RING_DEPTH;
  localparam int unsigned WAITING_W = QI + 3;

  logic [$clog2(RING_DEPTH + 1)-1:0] ring_count;
  logic pf_pop;
  logic ring_pop;
  logic [WAITING_W-1:0] waiting_early;
  logic [2:0] waiting_up;
  logic [2:0] waiting_down;
  logic [6:0] crowded_at;

  assign waiting_early = WAITING_W'(list_kept_i) + WAITING_W'(returning) +
                         WAITING_W'(CFG.prefetch_depth) - WAITING_W'(pf_free_o) +
                         WAITING_W'(pf_push_i) + WAITING_W'(ring_count);
  assign waiting_up = 3'(list_append_i) + 3'(ring_push) + 3'(returning_up);
  assign waiting_down = 3'(pf_pop) + 3'(ring_pop) + 3'(returning_down);

  always_comb begin
    for (int shift = 0; shift < 7; shift++) begin
      crowded_at[shift] = (32'(waiting_early) + 32'd3 >= CROWDED_AHEAD + 32'(shift));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crowded <= 1'b0;
    end else begin
      crowded <= crowded_at[3'd3+waiting_down-waiting_up];
    end
  end

  // Granted QP going to the ring
  assign ring_push = to_ring;
  assign ring_gap_valid = gap_small &&
                          (!len_pending || (len_next == head.len) || (mode_q == MODE_UNLIMITED));
  assign ring_gap = gap_small ? gap : '0;

  always_comb begin
    ring_entry = head;
    ring_entry.dep = next_dep;
    if (len_pending) begin
      ring_entry.len = len_next;
    end
  end

  vg_pacer_queue #(
      .CFG        (CFG),
      .RING_DEPTH (RING_DEPTH),
      .RING_GAP_W ($clog2(RING_GAP)),
      .NEAR_SLOT_W(NEAR_SLOT_W)
  ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mode_i           (mode_q),
      .static_i         (push_static),
      .unlimited_i      (push_unlimited),
      .class_ivl_i      (class_ivl_q),
      .setting_change_i (setting_change),
      .now_slot_i       (now_slot_i),
      .next_slot_i      (next_slot_i[NEAR_SLOT_W-1:0]),
      .pf_push_i        (pf_push_i),
      .pf_entry_i       (pf_entry_i),
      .pf_free_o        (pf_free_o),
      .list_count_i     (list_count_i),
      .returning_i      (returning),
      .pf_valid_o       (pf_front_valid),
      .pf_dep_o         (pf_front_dep),
      .ring_valid_o     (ring_front_valid),
      .ring_due_o       (ring_front_due),
      .ring_passed_o    (ring_front_passed),
      .ring_dep_o       (ring_front_dep),
      .pf_next_due_o    (pf_front_next_passed),
      .ring_next_due_o  (ring_front_next_passed),
      .ring_fits_o      (ring_fits),
      .ring_room_o      (ring_room),
      .ring_count_o     (ring_count),
      .pf_pop_o         (pf_pop),
      .ring_pop_o       (ring_pop),
      .ring_came_due_o  (ring_came_due),
      .load_i           (load),
      .load_ring_i      (load_ring),
      .load_entry_o     (load_entry),
      .pf_load_o        (pf_load_entry),
      .ring_load_o      (ring_load_entry),
      .load_gap_valid_o (load_gap_valid),
      .load_gap_o       (load_gap),
      .load_late_hit_o  (load_late_hit),
      .ring_push_i      (ring_push),
      .ring_entry_i     (ring_entry),
      .ring_gap_valid_i (ring_gap_valid),
      .ring_gap_i       (ring_gap),
      .len_snoop_i      (len_snoop_i),
      .len_upd_i        (len_upd_i),
      .adj_snoop_i      (adj_snoop_i),
      .adj_qpn_i        (adj_qpn_i),
      .adj_amount_i     (adj_amount_i),
      .adj_late_amount_o(adj_late_amount),
      .ivl_snoop_i      (ivl_snoop_i),
      .ivl_qpn_i        (ivl_qpn_i),
      .ivl_upd_i        (ivl_upd_i),
      .flush_i          (flush_i),
      .flush_qpn_i      (flush_qpn_i)
  );

  // Release toward the schedule pipeline
  // A QP with a deferred charge leaves with the length it was granted, from the base it
  // stored at the take.
  assign rel_valid_o = release_head;
  assign rel_qpn_o   = head.qpn;
  assign rel_base_o  = take_i ? base : (head_far ? head.dep : head_dep);
  assign rel_len_o   = (take_i || add_pending) ? head.len : '0;
  assign rel_ivl_o   = head_ivl;
  assign rel_seen_o  = head.seen;

  // Updates of a head register that stays, in priority order
  logic keep_take;
  logic apply_adj;
  logic apply_gap;
  logic apply_len;
  logic stays;
  logic far_lands;

  assign load_adj_hit = adj_snoop_i && (load_entry.qpn == adj_qpn_i);
  assign stays = !head_killed && !load && !to_ring && !release_head;
  assign keep_take = stays && keep && take_i;
  assign apply_adj = stays && !keep_take && (adj_big || adj_early) && !adj_stuck;
  assign apply_gap = stays && !keep_take && !apply_adj && add_pending && charge_ok && charge_fits &&
                     !head_far;
  assign apply_len = stays && !keep_take && !apply_adj && len_pending && !offer_i && !add_pending;
  // A far QP whose departure the floor has passed becomes near at the floor
  assign far_lands = head_far && far_below && (keep_take || !add_pending);

  // Charge and pending correction
  logic consume;
  logic signed [PEND_W-1:0] load_pend;

  assign consume = (keep_take && keep_charge) || apply_gap;

  always_comb begin
    if (load_adj_hit && load_late_hit) begin
      load_pend = fast_pend(adj_amount_i, adj_late_amount);
    end else if (load_late_hit) begin
      load_pend = adj_late_amount;
    end else if (load_adj_hit) begin
      load_pend = adj_amount_i;
    end else begin
      load_pend = '0;
    end
  end

  vg_pacer_charge #(
      .FIT_LSB  (KEEP_GAP_LSB),
      .SMALL_GAP(RING_GAP)
  ) u_charge (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_len_i      (head.len),
      .head_ivl_i      (head_ivl),
      .issue_i         (issue_valid_i && issue_i.qpn == head.qpn),
      .issue_len_i     (issue_i.len),
      .load_i          (load),
      .load_gap_valid_i(load_gap_valid),
      .load_gap_i      (load_gap),
      .load_len_i      (load_entry.len),
      .load_ivl_i      (mode_ivl(mode_q, load_entry.ivl, class_ivl_q)),
      .load_pend_i     (load_pend),
      .stays_i         (stays),
      .consume_i       (consume),
      .apply_pend_i    (apply_adj && !adj_early),
      .apply_neg_i     (apply_adj && adj_early),
      .len_switch_i    (len_switch && len_differs),
      .snoop_switch_i  (snoop_switch && (len_upd_i.len != head.len)),
      .adj_hit_i       (adj_hit),
      .adj_amount_i    (adj_amount_i),
      .gap_o           (gap),
      .gap_small_o     (gap_small),
      .gap_ok_o        (gap_ok),
      .charge_ok_o     (charge_ok),
      .charge_o        (charge),
      .charge_fits_o   (charge_fits),
      .charge_used_o   (charge_used),
      .pend_o          (adj_pend),
      .pend_live_o     (pend_live),
      .neg_o           (adj_neg),
      .neg_live_o      (neg_live),
      .held_o          (adj_held_amount)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_full   <= 1'b0;
      head_far    <= 1'b0;
      head_passed <= 1'b0;
      presented   <= 1'b0;
      add_pending <= 1'b0;
      len_pending <= 1'b0;
    end else begin
      presented <= offer_i && !take_i && !head_killed;
      if (head_killed) begin
        head_full   <= 1'b0;
        head_far    <= 1'b0;
        head_passed <= 1'b0;
        add_pending <= 1'b0;
        len_pending <= 1'b0;
      end else if (load) begin
        head_full   <= !(flush_i && load_entry.qpn == flush_qpn_i);
        head_far    <= load_far;
        head_passed <= load_behind;
        add_pending <= 1'b0;
        len_pending <= 1'b0;
      end else if (to_ring || release_head) begin
        head_full   <= 1'b0;
        head_far    <= 1'b0;
        head_passed <= 1'b0;
        add_pending <= 1'b0;
        len_pending <= 1'b0;
      end else begin
        if (far_lands) begin
          head_far <= 1'b0;
        end
        if (far_lands || keep_take || (apply_adj && !adj_early) || apply_gap) begin
          head_passed <= 1'b0;
        end else if (head_slot_passed) begin
          head_passed <= 1'b1;
        end
        if (keep_take) begin
          add_pending <= !keep_charge;
          len_pending <= len_pending && !keep_charge;
        end else if (apply_gap) begin
          add_pending <= 1'b0;
        end else if (apply_len) begin
          len_pending <= 1'b0;
        end
      end
      if (len_snoop_i && head_full && head.qpn == len_upd_i.qpn && stays && !snoop_switch) begin
        len_pending <= 1'b1;
      end
    end
  end

  // Registered slot test
  // slot_due is head_passed or the head's slot test against now, taken a cycle ahead from the
  // value head_near will hold and from the timebase the pacer registers as now. It follows the
  // writes of head_near and head_passed above branch for branch.
  logic load_next_passed;
  logic slot_due_next;

  assign load_next_passed = load_behind ||
                            (load_ring ? ring_front_next_passed : pf_front_next_passed);

  always_comb begin
    if (head_killed || (!load && (to_ring || release_head))) begin
      slot_due_next = 1'b0;
    end else if (load) begin
      slot_due_next = load_next_passed;
    end else if (far_lands) begin
      slot_due_next = floor_next_passed;
    end else if (keep_take) begin
      slot_due_next = keep_charge ? next_next_passed : base_next_passed;
    end else if (apply_adj) begin
      slot_due_next = (adj_early && slot_due) || adj_next_passed;
    end else if (apply_gap) begin
      slot_due_next = own_next_passed;
    end else if (!add_pending && !head_far) begin
      slot_due_next = slot_due || base_next_passed;
    end else begin
      slot_due_next = slot_due || head_next_passed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_due <= 1'b0;
    end else begin
      slot_due <= slot_due_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_late <= 1'b0;
    end else begin
      len_late <= len_pending && stays && !len_switch;
    end
  end

  // The narrow departure is raised to the floor in every cycle that nothing else writes it,
  // except while a charge is deferred, whose base must stay as the take left it. The floor
  // then never gets far enough ahead to wrap it, however long the class is paused.
  always_ff @(posedge clk_i) begin
    if (len_snoop_i && head.qpn == len_upd_i.qpn) begin
      len_next <= len_upd_i.len;
    end
    if (load) begin
      head <= load_entry;
      head_near <= load_near;
    end else begin
      if (far_lands) begin
        head_near <= floor_near;
      end else if (keep_take) begin
        head_near <= keep_charge ? next_near : base_near;
      end else if (apply_adj) begin
        head_near <= adj_near;
      end else if (apply_gap) begin
        head_near <= own_sum[NEAR_W-1:0];
      end else if (!add_pending && !head_far) begin
        head_near <= base_near;
      end
      if (keep_take && len_pending && keep_charge) begin
        head.len <= len_next;
      end else if (apply_len) begin
        head.len <= len_next;
      end else if (snoop_switch) begin
        head.len <= len_upd_i.len;
      end
      if (apply_adj) begin
        head.seen <= fast_pend(head.seen, adj_held_amount);
      end else if (consume) begin
        head.seen <= fast_pend(head.seen, charge_used);
      end
      if (ivl_snoop_i && head.qpn == ivl_qpn_i) begin
        head.ivl <= ivl_upd_i;
      end
    end
  end

  // A new length switches the gap with it
  assign len_switch = (keep_take && len_pending && keep_charge) || apply_len;
  assign snoop_switch = len_snoop_i && head_full && (head.qpn == len_upd_i.qpn) && stays &&
                        !offer_i && !len_pending && !add_pending && !apply_adj;

  // Prompt count
  // A waiting QP appended to the eligible list arms the count only once it reaches the
  // prefetch queue. Until then the ring and a kept head can be taken ahead of it, and a count
  // set at the append ran out on those takes, or, counting only the takes that move a QP
  // out, never ran out while a fast QP was granted again and again. Two trackers follow the
  // last two waiting QPs down the list as the pushes go by, because slow QPs of one class
  // often fall due together. The arrival is registered once more before it sets the count,
  // which keeps the wide list compares off the count, and the takes after the push come off.
  localparam int unsigned POS_W = QI + 2;
  localparam int unsigned PROMPT_W = $clog2(CFG.prefetch_depth + RING_DEPTH + 3);

  logic paced;
  logic [PROMPT_W-1:0] queue_sum;
  logic [POS_W-1:0] list_seen;
  logic pushed;
  logic appended_waited;
  logic took;
  logic took_left;
  logic head_moved;
  logic head_waiting;
  logic head_waited;
  logic head_came_due;
  logic [1:0][POS_W-1:0] pos_pushed;
  logic [1:0][POS_W-1:0] pos_next;
  logic [1:0][POS_W-1:0] prompt_pos;
  logic arrived;
  logic [PROMPT_W-1:0] target_kept;
  logic [PROMPT_W-1:0] target_taken;
  logic prompt_event;
  logic prompt_set;
  logic [PROMPT_W-1:0] prompt_target;
  logic [PROMPT_W-1:0] prompt_base;
  logic [PROMPT_W-1:0] prompt_count;

  assign paced = (mode_q != MODE_UNLIMITED);

  // A head that was held in the cycle before and whose passed flag is still clear, with no
  // take or departure change in between, had not reached its slot then. A ring entry loaded
  // before its slot passed counts as held. A far QP that lands clears the flag too, and it
  // was far, so it had not reached its slot either.
  assign head_waiting = head_full && paced && !head_moved && (head_far || !head_passed);
  assign head_came_due = head_waited &&
                         (took || (head_full && !head_far && head_passed && !head_moved));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_sum <= '0;
      list_seen <= '0;
      pushed <= 1'b0;
      appended_waited <= 1'b0;
      took <= 1'b0;
      took_left <= 1'b0;
      head_moved <= 1'b0;
      head_waited <= 1'b0;
    end else begin
      queue_sum <= PROMPT_W'(CFG.prefetch_depth) - PROMPT_W'(pf_free_o) + PROMPT_W'(ring_count) +
                   PROMPT_W'(head_full);
      list_seen <= POS_W'(list_count_i);
      pushed <= pf_push_i;
      appended_waited <= list_append_i && list_prompt_i;
      took <= take_i;
      took_left <= take_i && !keep_take;
      head_moved <= (load && !(load_ring && !ring_front_passed)) || keep_take ||
                    (apply_adj && !adj_early) || apply_gap;
      head_waited <= head_waiting;
    end
  end

  // A tracked position can be no further back than the list is long, which also ends a wait
  // whose QP was unlinked by a destroy. A new waiting QP takes a free tracker, or else the
  // one behind, whose QP is then covered by the count of the new one.
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      pos_pushed[t] = prompt_pos[t] - POS_W'(pushed && prompt_pos[t] != '0);
      pos_next[t]   = (pos_pushed[t] > list_seen) ? list_seen : pos_pushed[t];
    end
    if (paced && appended_waited) begin
      if (prompt_pos[0] == '0) begin
        pos_next[0] = list_seen + POS_W'(1);
      end else begin
        pos_next[1] = list_seen + POS_W'(1);
      end
    end
  end

  assign arrived = (prompt_pos[0] != '0 && pos_next[0] == '0) ||
                   (prompt_pos[1] != '0 && pos_next[1] == '0);

  // Arrival stage
  // The target is what the class held in the cycle of the push, with the arriving QP, less a
  // take in that cycle that moved its QP out. A kept head granted again stays ahead of the QP,
  // and taking it off too let the count run out before the QP reached the head. The late take
  // only picks between two finished values.
  logic [PROMPT_W:0] target_sum;

  assign target_sum = (PROMPT_W + 1)'(queue_sum) + (PROMPT_W + 1)'(arrived) -
                      (PROMPT_W + 1)'(took_left);
  assign target_kept = target_sum[PROMPT_W] ? '0 : target_sum[PROMPT_W-1:0];
  assign target_taken = (target_kept == '0) ? '0 : target_kept - PROMPT_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prompt_pos <= '0;
      prompt_event <= 1'b0;
      prompt_target <= '0;
    end else begin
      prompt_pos <= paced ? pos_next : '0;
      prompt_event <= paced && (arrived || ring_came_due || head_came_due);
      prompt_target <= take_i ? target_taken : target_kept;
    end
  end

  assign prompt_set  = prompt_event;
  assign prompt_base = (prompt_set && prompt_target > prompt_count) ? prompt_target : prompt_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prompt_count <= '0;
      prompt_o <= 1'b0;
    end else if (take_i && prompt_base != '0) begin
      prompt_count <= prompt_base - PROMPT_W'(1);
      prompt_o <= (prompt_base > PROMPT_W'(1));
    end else begin
      prompt_count <= prompt_base;
      prompt_o <= (prompt_base != '0);
    end
  end

  // Bits the head does not read. The head unit has already filtered updates by class.
  logic unused_bits;
  logic unused_later;

  assign unused_bits = ^{
    len_upd_i.cls,
    flight_i[0].cls,
    flight_i[1].cls,
    issue_i.cls,
    next_slot_i[SLOT_W-1:NEAR_SLOT_W],
    adj_pend[LATE_LSB-1:0],
    adj_neg[REACH_LSB-1:0]
  };

  always_comb begin
    unused_later = 1'b0;
    for (int slot = 0; slot < LATER_SLOTS; slot++) begin
      unused_later ^= ^later_i[slot].cls;
    end
  end

  // Checks
`ifndef SYNTHESIS
  property p_take_presented;
    @(posedge clk_i) disable iff (!rst_ni) take_i |-> offer_i && head_valid_o;
  endproperty
  assert property (p_take_presented)
  else $error("vg_pacer_class: take of a class with no head");

  property p_offer_valid;
    @(posedge clk_i) disable iff (!rst_ni) offer_i |-> head_valid_o;
  endproperty
  assert property (p_offer_valid)
  else $error("vg_pacer_class: grant shown for a class with no head");

  property p_head_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      offer_i && !take_i && !flush_i |=> head_valid_o && $stable(
        head_o
    );
  endproperty
  assert property (p_head_stable)
  else $error("vg_pacer_class: head changed or dropped while shown at the port");

  // Held grants of a paced class
  // A grant first shown while the class was unlimited, or whose departure a large positive
  // correction moved while it was held, may be behind its departure, and is left out.
  logic shown_paced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_paced <= 1'b0;
    end else if (presented) begin
      shown_paced <= offer_i && !take_i && !head_killed && shown_paced &&
                     !(apply_adj && !adj_early);
    end else begin
      shown_paced <= offer_i && !take_i && !head_killed && (mode_q != MODE_UNLIMITED);
    end
  end

  // A switch to the length already held keeps the gap in use
  property p_switch_keeps_gap;
    @(posedge clk_i) disable iff (!rst_ni)
      len_switch && !len_differs && gap_ok && !setting_change &&
        !(ivl_snoop_i && head.qpn == ivl_qpn_i) |=> gap_ok;
  endproperty
  assert property (p_switch_keeps_gap)
  else $error("vg_pacer_class: length switch without a change lost the gap");

  // The registered slot test matches the one it replaces
  property p_slot_due;
    @(posedge clk_i) disable iff (!rst_ni)
      head_full && !head_far |-> slot_due == (head_passed || head_slot_passed);
  endproperty
  assert property (p_slot_due)
  else $error("vg_pacer_class: registered slot test differs from the head's slot against now");

  // A QP whose slot had passed before its departure was raised to the floor stays due
  property p_never_early;
    @(posedge clk_i) disable iff (!rst_ni)
      head_valid_o && (!presented || shown_paced) && mode_q != MODE_UNLIMITED |->
        !head_far && (head_passed || slot_passed(
        head_dep[DEP_W-1:SLOT_LSB], now_slot_i
    ));
  endproperty
  assert property (p_never_early)
  else $error("vg_pacer_class: head presented before its departure slot has passed");

  // Turns after a busy release register
  // A take that finds another QP of the class waiting, with one ready to load, must hand the
  // head over. If the QP is still in the head after it, it is not shown again until it leaves,
  // unless the head unit lets it be shown to keep the port busy.
  logic turn_owed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_owed <= 1'b0;
    end else if (head_killed || load || to_ring || release_head) begin
      turn_owed <= 1'b0;
    end else if (take_i && candidate && other) begin
      turn_owed <= 1'b1;
    end
  end

  property p_turn_owed;
    @(posedge clk_i) disable iff (!rst_ni) turn_owed && !leaving_shown_i && !leaving_seen && !presented |-> !head_valid_o;
  endproperty
  assert property (p_turn_owed)
  else
    $error("vg_pacer_class: QP kept at a take shown again ahead of the QPs waiting in its class");

  property p_leave_at_room;
    @(posedge clk_i) disable iff (!rst_ni) leaving && !head_valid_o && rel_ready_i && !head_killed |-> release_head;
  endproperty
  assert property (p_leave_at_room)
  else $error("vg_pacer_class: leaving QP not released although its release register had room");

  // Report hold picked ahead of the take
  property p_report_pick;
    @(posedge clk_i) disable iff (!rst_ni)
      stay_report_hold == (snoop_switch ? snoop_report_hold :
                           (len_switch ? switch_report_hold : keep_report_hold));
  endproperty
  assert property (p_report_pick)
  else $error("vg_pacer_class: report hold picked ahead differs from the length the head takes");

  // Registered crowded test
  property p_crowded;
    @(posedge clk_i) disable iff (!rst_ni)
      crowded == ((32'(list_count_i) + 32'(returning) + CFG.prefetch_depth - 32'(pf_free_o) +
                   32'(ring_count)) >= CROWDED_AHEAD);
  endproperty
  assert property (p_crowded)
  else $error("vg_pacer_class: registered crowded flag differs from the count of waiting QPs");

  // Prompt count
  property p_prompt_flag;
    @(posedge clk_i) disable iff (!rst_ni) prompt_o == (prompt_count != '0);
  endproperty
  assert property (p_prompt_flag)
  else $error("vg_pacer_class: prompt flag differs from its count above zero");

  property p_prompt_no_underflow;
    @(posedge clk_i) disable iff (!rst_ni) prompt_count == '0 && !prompt_set |=> prompt_count == '0;
  endproperty
  assert property (p_prompt_no_underflow)
  else $error("vg_pacer_class: prompt count wrapped below zero");

  property p_prompt_step;
    @(posedge clk_i) disable iff (!rst_ni) !prompt_set |=> prompt_count == $past(
        prompt_count
    ) - PROMPT_W'($past(
        take_i && prompt_count != '0
    ));
  endproperty
  assert property (p_prompt_step)
  else $error("vg_pacer_class: prompt count moved other than by a take without an event");

  property p_prompt_pos;
    @(posedge clk_i) disable iff (!rst_ni) prompt_pos[0] <= $past(
        list_seen
    ) + POS_W'(1) && prompt_pos[1] <= $past(
        list_seen
    ) + POS_W'(1);
  endproperty
  assert property (p_prompt_pos)
  else $error("vg_pacer_class: waiting QP placed further back than its list is long");

`ifndef FORMAL
  // Full-width model of the head's departure
  // The model takes the same updates as head_near in plain 64-bit sums, so the narrow loop
  // and the upper bits rebuilt from the floor are checked against it wherever a near QP
  // is held or leaves. It is a simulation check and stays out of the proofs.
  logic [DEP_W-1:0] model_dep;
  logic [DEP_W-1:0] model_base;
  logic [DEP_W-1:0] model_load;
  logic [DEP_W-1:0] model_offset;
  logic [DEP_W-1:0] model_load_offset;
  logic [DEP_W-1:0] model_adj_sum;
  logic [DEP_W-1:0] model_adj_offset;
  logic [DEP_W-1:0] model_adj;

  assign model_offset = model_dep - floor_i;
  assign model_load_offset = load_entry.dep - floor_i;
  assign model_base = model_offset[DEP_W-1] ? floor_i : model_dep;
  assign model_adj_sum = model_dep + widen(adj_held_amount);
  assign model_adj_offset = model_adj_sum - floor_i;
  assign model_adj = model_adj_offset[DEP_W-1] ? floor_i : model_adj_sum;
  assign model_load = (model_load_offset[DEP_W-1] &&
                       model_load_offset[DEP_W-2:REACH_LSB] != '1) ? floor_i : load_entry.dep;

  always_ff @(posedge clk_i) begin
    if (load) begin
      model_dep <= model_load;
    end else if (far_lands) begin
      model_dep <= floor_i;
    end else if (head_far) begin
      model_dep <= head.dep;
    end else if (keep_take) begin
      model_dep <= keep_charge ? model_base + charge : model_base;
    end else if (apply_adj) begin
      model_dep <= model_adj;
    end else if (apply_gap) begin
      model_dep <= model_dep + charge;
    end else if (!add_pending) begin
      model_dep <= model_base;
    end
  end

  property p_near_model;
    @(posedge clk_i) disable iff (!rst_ni) head_full && !head_far |-> head_dep == model_dep;
  endproperty
  assert property (p_near_model)
  else $error("vg_pacer_class: narrow departure differs from its full-width model");

  property p_ring_model;
    @(posedge clk_i) disable iff (!rst_ni) ring_push |-> ring_entry.dep == model_base + gap;
  endproperty
  assert property (p_ring_model)
  else $error("vg_pacer_class: ring departure differs from its full-width model");

  property p_release_model;
    @(posedge clk_i) disable iff (!rst_ni)
      release_head && !head_far |-> rel_base_o == (take_i ? model_base : model_dep);
  endproperty
  assert property (p_release_model)
  else $error("vg_pacer_class: released base differs from its full-width model");
`endif
`endif

endmodule
