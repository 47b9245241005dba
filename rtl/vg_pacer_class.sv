// Head register of one class with its prefetch queue and its ring of recently granted QPs.
// A granted QP stays in the head, with its next departure worked out in the take cycle,
// only while no other QP of the class is waiting. Otherwise it goes to the ring when it will
// be due again within a few slots, or back to the schedule pipeline. A ring entry remembers
// how many QPs were waiting ahead of it and is loaded once they have all been loaded, so the
// ring gives a fast QP a short way back without letting it jump the queue.
module vg_pacer_class
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type head_t = vg_head_t,
    parameter int unsigned RING_DEPTH = 4,
    localparam int unsigned PF_CNT_W = $clog2(CFG.prefetch_depth + 1),
    localparam int unsigned QI = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_mode_e              mode_i,
    input vg_ivl_t               class_ivl_i,
    input logic     [ DEP_W-1:0] floor_i,
    input logic     [SLOT_W-1:0] now_slot_i,

    // Prefetch pushes from the pop engine
    input  logic                        pf_push_i,
    input  vg_pc_entry_t                pf_entry_i,
    output logic         [PF_CNT_W-1:0] pf_free_o,
    input  logic         [        QI:0] list_count_i,
    input  logic                        walk_lagging_i,

    // Arbiter
    output logic  head_valid_o,
    output head_t head_o,
    input  logic  take_i,

    // Updates, already filtered to this class
    input logic                      len_snoop_i,
    input vg_pc_snoop_t              len_upd_i,
    input logic         [       1:0] flight_valid_i,
    input vg_pc_snoop_t [       1:0] flight_i,
    input logic                      adj_snoop_i,
    input logic         [ QPN_W-1:0] adj_qpn_i,
    input logic signed  [PEND_W-1:0] adj_amount_i,
    input logic                      ivl_snoop_i,
    input logic         [ QPN_W-1:0] ivl_qpn_i,
    input vg_ivl_t                   ivl_upd_i,

    // Destroy flush
    input logic             flush_i,
    input logic [QPN_W-1:0] flush_qpn_i,

    // QPs leaving the class, with the bytes still to be charged
    output logic                     rel_valid_o,
    input  logic                     rel_ready_i,
    output logic        [ QPN_W-1:0] rel_qpn_o,
    output logic        [ DEP_W-1:0] rel_base_o,
    output logic        [ LEN_W-1:0] rel_len_o,
    output vg_ivl_t                  rel_ivl_o,
    output logic signed [PEND_W-1:0] rel_seen_o
);

  localparam int unsigned PF_DEPTH = CFG.prefetch_depth;
  localparam int unsigned PF_PTR_W = (PF_DEPTH > 1) ? $clog2(PF_DEPTH) : 1;
  localparam int unsigned RING_PTR_W = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1;
  localparam int unsigned RING_CNT_W = $clog2(RING_DEPTH + 1);
  localparam int unsigned AHEAD_W = QI + 2;

  // A granted QP goes to the ring only if its gap is below two slots (32 ns)
  localparam logic [DEP_W-1:0] RING_GAP = DEP_W'(32) << DEP_FRAC_W;

  // A slot has passed once now is past its end; times compare modulo their width
  function automatic logic slot_passed(input logic [SLOT_W-1:0] slot,
                                       input logic [SLOT_W-1:0] now_slot);
    logic [SLOT_W-1:0] age;
    age = now_slot - slot;
    return !age[SLOT_W-1] && (age != '0);
  endfunction

  // Queued entry with its gap worked out in advance, so a freshly loaded QP can be
  // granted again in the next cycle
  typedef struct packed {
    vg_pc_entry_t entry;
    logic gap_valid;
    logic [DEP_W-1:0] gap;
    logic [AHEAD_W-1:0] ahead;
  } queued_t;

  function automatic queued_t patch(input queued_t item, input logic len_hit,
                                    input logic [QPN_W-1:0] len_qpn, input logic [LEN_W-1:0] len,
                                    input logic adj_hit, input logic [QPN_W-1:0] adj_qpn,
                                    input logic signed [PEND_W-1:0] adj_amount, input logic ivl_hit,
                                    input logic [QPN_W-1:0] ivl_qpn, input vg_ivl_t ivl);
    queued_t result;
    result = item;

    // The transport reports after every grant, mostly with an unchanged length, and the
    // precomputed gap must survive those reports
    if (len_hit && item.entry.qpn == len_qpn) begin
      result.entry.len = len;
      if (item.entry.len != len) begin
        result.gap_valid = 1'b0;
      end
    end
    if (adj_hit && item.entry.qpn == adj_qpn) begin
      result.entry.dep  = item.entry.dep + widen(adj_amount);
      result.entry.seen = pend_add(item.entry.seen, adj_amount);
    end
    if (ivl_hit && item.entry.qpn == ivl_qpn) begin
      result.entry.ivl = ivl;
      if (item.entry.ivl != ivl) begin
        result.gap_valid = 1'b0;
      end
    end
    return result;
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

  // Prefetch queue; destroyed entries stay in place as dead slots and are dropped at the front
  queued_t [PF_DEPTH-1:0] pf_item;
  logic [PF_DEPTH-1:0] pf_live;
  logic [PF_PTR_W-1:0] pf_rd;
  logic [PF_PTR_W-1:0] pf_wr;
  logic [PF_CNT_W-1:0] pf_count;
  logic pf_front_valid;
  logic pf_front_dead;
  logic pf_pop;
  queued_t pf_front;
  queued_t pf_new;

  assign pf_front = pf_item[pf_rd];
  assign pf_front_valid = (pf_count != '0) && pf_live[pf_rd];
  assign pf_front_dead = (pf_count != '0) && !pf_live[pf_rd];
  assign pf_free_o = PF_CNT_W'(PF_DEPTH) - pf_count;

  always_comb begin
    pf_new = '0;
    pf_new.entry = pf_entry_i;
    pf_new.gap_valid = 1'b1;
    pf_new.gap = packet_gap(pf_entry_i.len, mode_ivl(mode_q, pf_entry_i.ivl, class_ivl_q));
  end

  // Ring of granted QPs waiting for their turn
  queued_t [RING_DEPTH-1:0] ring_item;
  logic [RING_DEPTH-1:0] ring_live;
  logic [RING_PTR_W-1:0] ring_rd;
  logic [RING_PTR_W-1:0] ring_wr;
  logic [RING_CNT_W-1:0] ring_count;
  logic ring_front_valid;
  logic ring_front_dead;
  logic ring_front_due;
  logic ring_front_turn;
  logic ring_pop;
  logic ring_push;
  logic ring_room;
  queued_t ring_front;
  queued_t ring_new;

  assign ring_front = ring_item[ring_rd];
  assign ring_front_valid = (ring_count != '0) && ring_live[ring_rd];
  assign ring_front_dead = (ring_count != '0) && !ring_live[ring_rd];
  assign ring_front_turn = ring_front_valid && (ring_front.ahead == '0);
  assign ring_front_due = ring_front_turn && ((mode_q == MODE_UNLIMITED) || slot_passed(
      ring_front.entry.dep[DEP_W-1:SLOT_LSB], now_slot_i
  ));
  assign ring_room = (ring_count != RING_CNT_W'(RING_DEPTH));

  // Head register
  logic head_full;
  vg_pc_entry_t head;
  logic presented;
  logic add_pending;
  logic adj_held;
  logic signed [PEND_W-1:0] adj_held_amount;
  logic len_pending;
  logic [LEN_W-1:0] len_next;
  logic [DEP_W-1:0] gap;
  logic [LEN_W-1:0] gap_len;
  vg_ivl_t gap_ivl;
  vg_ivl_t head_ivl;
  logic gap_ok;
  logic gap_small;
  logic due;

  assign head_ivl = mode_ivl(mode_q, head.ivl, class_ivl_q);
  assign gap_ok = (gap_len == head.len) && (gap_ivl == head_ivl);
  assign gap_small = (gap < RING_GAP);

  // A report that changes the head's length holds back a new presentation until the length
  // is applied, so the loop does not grant several packets at a stale length. A presented
  // head is not withdrawn.
  logic len_change;

  always_comb begin
    len_change = len_pending && (len_next != head.len);
    if (len_snoop_i && len_upd_i.qpn == head.qpn && len_upd_i.len != head.len) begin
      len_change = 1'b1;
    end
    for (int stage = 0; stage < 2; stage++) begin
      if (flight_valid_i[stage] && flight_i[stage].qpn == head.qpn &&
          flight_i[stage].len != head.len) begin
        len_change = 1'b1;
      end
    end
  end

  assign due = head_full && !add_pending && !adj_held && (head.len != '0) && !len_change &&
               ((mode_q == MODE_UNLIMITED) || slot_passed(
      head.dep[DEP_W-1:SLOT_LSB], now_slot_i
  ));
  assign head_valid_o = presented || due;
  assign head_o = '{qpn: head.qpn, len: head.len};

  // While the walk lags, only a QP within RING_SLACK of its schedule may use the ring,
  // because QPs ahead of it may still sit in passed slots that no count covers. QPs far
  // behind then take turns through the lists. The threshold lags now by a cycle, which only
  // errs toward the lists.
  localparam logic [DEP_W-1:0] RING_SLACK = DEP_W'(64) << DEP_FRAC_W;

  logic [DEP_W-1:0] ring_threshold;
  logic near_schedule;

  always_ff @(posedge clk_i) begin
    ring_threshold <= tree_add(tree_add({now_slot_i, SLOT_LSB'(0)}, ~gap, 1'b1), ~RING_SLACK, 1'b1);
  end

  // Next departure on a take
  // Both candidates, from the head's own departure and from the floor, are summed beside the
  // compare that picks between them. The ring check is likewise done for both.
  logic [DEP_W-1:0] base;
  logic [DEP_W-1:0] dep_next;
  logic below_floor;
  logic [DEP_W-1:0] own_sum;
  logic [DEP_W-1:0] floor_sum;
  logic own_near;
  logic floor_near;

  assign below_floor = tree_below(head.dep, floor_i);
  assign own_sum = tree_add(head.dep, gap, 1'b0);
  assign floor_sum = tree_add(floor_i, gap, 1'b0);
  assign own_near = !tree_below(head.dep, ring_threshold);
  assign floor_near = !tree_below(floor_i, ring_threshold);

  assign base = below_floor ? floor_i : head.dep;
  assign dep_next = below_floor ? floor_sum : own_sum;
  assign near_schedule = below_floor ? floor_near : own_near;

  // Decide what the head does this cycle
  logic list_nonempty;
  logic other;
  logic candidate;
  logic load_ring;
  logic load;
  logic release_head;
  logic keep;
  logic to_ring;
  logic must_leave;
  logic empty_now;
  logic head_killed;

  assign list_nonempty = (list_count_i != '0);
  assign head_killed = flush_i && head_full && (head.qpn == flush_qpn_i);
  assign candidate = pf_front_valid || ring_front_valid;
  assign other = pf_front_valid || ring_front_due || list_nonempty;
  assign load_ring = ring_front_valid && (!pf_front_valid || ring_front_due);
  // An empty QP leaves at once
  assign empty_now = (head.len == '0) || (len_pending && len_next == '0);
  assign must_leave = empty_now;

  // Corrections for the head
  // A correction for the QP in the head is held for a cycle and added from the hold register,
  // because the loop has no room for a third operand and the snooped amount arrives late. The
  // head presents nothing new while a correction is held. A QP that leaves with a correction
  // unapplied takes it along unseen, and the schedule pipeline folds it in. Such a QP does not
  // go to the ring, where it would stay unseen until it next returns.
  logic adj_hit;
  logic load_adj_hit;

  assign adj_hit = adj_snoop_i && head_full && (head.qpn == adj_qpn_i);

  // A taken QP stays when nothing could be loaded in its place this cycle, because leaving
  // would only cost an empty cycle. A slow QP makes way for a waiting ring entry, which is
  // loaded at once instead of after the head falls idle.
  logic stay_ok;

  assign stay_ok = !must_leave && (gap_ok || !len_pending);

  always_comb begin
    keep = 1'b0;
    to_ring = 1'b0;
    release_head = 1'b0;
    load = 1'b0;
    if (head_killed) begin
      load = 1'b0;
    end else if (take_i) begin
      if (stay_ok && (!candidate || (!other && gap_small))) begin
        keep = 1'b1;
      end else if (gap_ok && gap_small && ring_room && !must_leave && !adj_hit && !adj_held &&
                   (near_schedule || !walk_lagging_i)) begin
        to_ring = 1'b1;
        load = candidate;
      end else if (rel_ready_i) begin
        release_head = 1'b1;
        load = candidate;
      end else begin
        keep = 1'b1;
      end
    end else if (!head_valid_o) begin
      if (!head_full) begin
        load = candidate;
      end else if (!add_pending && (empty_now || (!due && candidate)) && rel_ready_i) begin
        release_head = 1'b1;
        load = candidate;
      end
    end
  end

  assign pf_pop = (load && !load_ring) || (pf_front_dead && !(load && !load_ring));
  assign ring_pop = (load && load_ring) || (ring_front_dead && !(load && load_ring));
  assign ring_push = to_ring;

  // A ring entry waits for every QP queued ahead of it in the class
  logic [AHEAD_W-1:0] waiting_ahead;

  assign waiting_ahead = AHEAD_W'(list_count_i) + AHEAD_W'(pf_count) +
                         AHEAD_W'(pf_push_i) - AHEAD_W'(load && !load_ring);

  always_comb begin
    ring_new = '0;
    ring_new.entry = head;
    ring_new.entry.dep = dep_next;
    if (len_pending) begin
      ring_new.entry.len = len_next;
    end
    ring_new.gap_valid = !len_pending || (len_next == head.len);
    ring_new.gap = gap;
    ring_new.ahead = waiting_ahead;
  end

  // Release toward the schedule pipeline
  assign rel_valid_o = release_head;
  assign rel_qpn_o   = head.qpn;
  assign rel_base_o  = take_i ? base : head.dep;
  assign rel_len_o   = take_i ? head.len : '0;
  assign rel_ivl_o   = head_ivl;
  assign rel_seen_o  = head.seen;

  // Head state
  queued_t load_item;
  queued_t load_patched;

  assign load_item = load_ring ? ring_front : pf_front;
  assign load_patched = patch(
      load_item,
      len_snoop_i,
      len_upd_i.qpn,
      len_upd_i.len,
      1'b0,
      adj_qpn_i,
      adj_amount_i,
      ivl_snoop_i,
      ivl_qpn_i,
      ivl_upd_i
  );

  // Updates of a head register that stays, in priority order
  logic keep_take;
  logic apply_adj;
  logic apply_gap;
  logic apply_len;
  logic stays;

  assign load_adj_hit = adj_snoop_i && (load_item.entry.qpn == adj_qpn_i);
  assign stays = !head_killed && !load && !to_ring && !release_head;
  assign keep_take = stays && keep && take_i;
  assign apply_adj = stays && !keep_take && adj_held;
  assign apply_gap = stays && !keep_take && !apply_adj && add_pending && gap_ok;
  assign apply_len = stays && !keep_take && !apply_adj && len_pending && !head_valid_o &&
                     !add_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adj_held <= 1'b0;
      adj_held_amount <= '0;
    end else begin
      if (load) begin
        adj_held <= load_adj_hit;
        adj_held_amount <= adj_amount_i;
      end else if (!stays) begin
        adj_held <= 1'b0;
      end else if (adj_hit) begin
        adj_held <= 1'b1;
        adj_held_amount <= (adj_held && !apply_adj) ? pend_add(
            adj_held_amount, adj_amount_i
        ) : adj_amount_i;
      end else if (apply_adj) begin
        adj_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_full   <= 1'b0;
      presented   <= 1'b0;
      add_pending <= 1'b0;
      len_pending <= 1'b0;
    end else begin
      presented <= head_valid_o && !take_i && !head_killed;
      if (head_killed) begin
        head_full   <= 1'b0;
        add_pending <= 1'b0;
        len_pending <= 1'b0;
      end else if (load) begin
        head_full   <= !(flush_i && load_item.entry.qpn == flush_qpn_i);
        add_pending <= 1'b0;
        len_pending <= 1'b0;
      end else if (to_ring || release_head) begin
        head_full   <= 1'b0;
        add_pending <= 1'b0;
        len_pending <= 1'b0;
      end else if (keep_take) begin
        add_pending <= !gap_ok;
        len_pending <= len_pending && !gap_ok;
      end else if (apply_gap) begin
        add_pending <= 1'b0;
      end else if (apply_len) begin
        len_pending <= 1'b0;
      end
      if (len_snoop_i && head_full && head.qpn == len_upd_i.qpn && stays) begin
        len_pending <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (len_snoop_i && head.qpn == len_upd_i.qpn) begin
      len_next <= len_upd_i.len;
    end
    if (load) begin
      head <= load_patched.entry;
    end else begin
      if (keep_take) begin
        head.dep <= gap_ok ? dep_next : base;
        if (len_pending && gap_ok) begin
          head.len <= len_next;
        end
      end else if (apply_adj) begin
        head.dep  <= tree_add(head.dep, widen(adj_held_amount), 1'b0);
        head.seen <= pend_add(head.seen, adj_held_amount);
      end else if (apply_gap) begin
        head.dep <= own_sum;
      end else if (apply_len) begin
        head.len <= len_next;
      end
      if (ivl_snoop_i && head.qpn == ivl_qpn_i) begin
        head.ivl <= ivl_upd_i;
      end
    end
  end

  // Gap of the head
  // The gap follows the head two cycles behind, because the multiply does not fit in one
  // cycle with the scale. The first stage forms two partial products, the second adds them
  // and scales. A load brings its own gap when it has one, and that gap is kept until the
  // pipeline has caught up with the new head.
  localparam int unsigned MANT_LOW_W = IVL_MANT_W / 2;
  localparam int unsigned MANT_HIGH_W = IVL_MANT_W - MANT_LOW_W;

  logic [LEN_W+MANT_HIGH_W-1:0] product_high;
  logic [LEN_W+MANT_LOW_W-1:0] product_low;
  logic [LEN_W-1:0] product_len;
  vg_ivl_t product_ivl;
  logic [31:0] product;

  always_ff @(posedge clk_i) begin
    product_high <= (LEN_W + MANT_HIGH_W)'(head.len) *
        (LEN_W + MANT_HIGH_W)'(head_ivl.mant[IVL_MANT_W-1:MANT_LOW_W]);
    product_low <= (LEN_W + MANT_LOW_W)'(head.len) *
        (LEN_W + MANT_LOW_W)'(head_ivl.mant[MANT_LOW_W-1:0]);
    product_len <= head.len;
    product_ivl <= head_ivl;
  end

  assign product = (32'(product_high) << MANT_LOW_W) + 32'(product_low);

  always_ff @(posedge clk_i) begin
    if (load && load_patched.gap_valid) begin
      gap <= load_patched.gap;
      gap_len <= load_patched.entry.len;
      gap_ivl <= mode_ivl(mode_q, load_patched.entry.ivl, class_ivl_q);
    end else if (!gap_ok || (product_len == head.len && product_ivl == head_ivl)) begin
      gap <= scale_product(product, product_ivl.exp);
      gap_len <= product_len;
      gap_ivl <= product_ivl;
    end
  end

  // Prefetch and ring storage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_live <= '0;
      pf_rd <= '0;
      pf_wr <= '0;
      pf_count <= '0;
      ring_live <= '0;
      ring_rd <= '0;
      ring_wr <= '0;
      ring_count <= '0;
    end else begin
      if (pf_push_i) begin
        pf_wr <= (32'(pf_wr) == PF_DEPTH - 1) ? '0 : pf_wr + PF_PTR_W'(1);
        pf_live[pf_wr] <= !(flush_i && pf_entry_i.qpn == flush_qpn_i);
      end
      if (pf_pop) begin
        pf_rd <= (32'(pf_rd) == PF_DEPTH - 1) ? '0 : pf_rd + PF_PTR_W'(1);
      end
      pf_count <= pf_count + PF_CNT_W'(pf_push_i) - PF_CNT_W'(pf_pop);
      if (ring_push) begin
        ring_wr <= (32'(ring_wr) == RING_DEPTH - 1) ? '0 : ring_wr + RING_PTR_W'(1);
        ring_live[ring_wr] <= 1'b1;
      end
      if (ring_pop) begin
        ring_rd <= (32'(ring_rd) == RING_DEPTH - 1) ? '0 : ring_rd + RING_PTR_W'(1);
      end
      ring_count <= ring_count + RING_CNT_W'(ring_push) - RING_CNT_W'(ring_pop);
      if (flush_i) begin
        for (int index = 0; index < PF_DEPTH; index++) begin
          if (pf_item[index].entry.qpn == flush_qpn_i &&
              !(pf_push_i && pf_wr == PF_PTR_W'(index))) begin
            pf_live[index] <= 1'b0;
          end
        end
        for (int index = 0; index < RING_DEPTH; index++) begin
          if (ring_item[index].entry.qpn == flush_qpn_i &&
              !(ring_push && ring_wr == RING_PTR_W'(index))) begin
            ring_live[index] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < PF_DEPTH; index++) begin
      pf_item[index] <= patch(
          pf_item[index],
          len_snoop_i,
          len_upd_i.qpn,
          len_upd_i.len,
          adj_snoop_i,
          adj_qpn_i,
          adj_amount_i,
          ivl_snoop_i,
          ivl_qpn_i,
          ivl_upd_i
      );
    end
    for (int index = 0; index < RING_DEPTH; index++) begin
      ring_item[index] <= patch(
          ring_item[index],
          len_snoop_i,
          len_upd_i.qpn,
          len_upd_i.len,
          adj_snoop_i,
          adj_qpn_i,
          adj_amount_i,
          ivl_snoop_i,
          ivl_qpn_i,
          ivl_upd_i
      );
      if (load && !load_ring && ring_item[index].ahead != '0) begin
        ring_item[index].ahead <= ring_item[index].ahead - AHEAD_W'(1);
      end
    end

    // The pop engine has already added a correction that arrives in the push cycle
    if (pf_push_i) begin
      pf_item[pf_wr] <= patch(
          pf_new,
          len_snoop_i,
          len_upd_i.qpn,
          len_upd_i.len,
          1'b0,
          adj_qpn_i,
          adj_amount_i,
          ivl_snoop_i,
          ivl_qpn_i,
          ivl_upd_i
      );
    end
    if (ring_push) begin
      ring_item[ring_wr] <= patch(
          ring_new,
          len_snoop_i,
          len_upd_i.qpn,
          len_upd_i.len,
          1'b0,
          adj_qpn_i,
          adj_amount_i,
          ivl_snoop_i,
          ivl_qpn_i,
          ivl_upd_i
      );
    end
    if (setting_change) begin
      for (int index = 0; index < PF_DEPTH; index++) begin
        pf_item[index].gap_valid <= 1'b0;
      end
      for (int index = 0; index < RING_DEPTH; index++) begin
        ring_item[index].gap_valid <= 1'b0;
      end
    end
  end

  // The head unit has already filtered updates by class
  logic unused_bits;

  assign unused_bits = ^{len_upd_i.cls, flight_i[0].cls, flight_i[1].cls, load_patched.ahead};

  // Checks
`ifndef SYNTHESIS
  property p_take_presented;
    @(posedge clk_i) disable iff (!rst_ni) take_i |-> head_valid_o;
  endproperty
  assert property (p_take_presented)
  else $error("vg_pacer_class: take of a class with no head");

  property p_head_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      head_valid_o && !take_i && !flush_i |=> head_valid_o && $stable(
        head_o
    );
  endproperty
  assert property (p_head_stable)
  else $error("vg_pacer_class: head changed while presented");

  property p_never_early;
    @(posedge clk_i) disable iff (!rst_ni)
      head_valid_o && !presented && mode_q != MODE_UNLIMITED |->
        slot_passed(
        head.dep[DEP_W-1:SLOT_LSB], now_slot_i
    );
  endproperty
  assert property (p_never_early)
  else $error("vg_pacer_class: head presented before its departure slot has passed");

  property p_pf_room;
    @(posedge clk_i) disable iff (!rst_ni) pf_push_i |-> pf_count != PF_CNT_W'(PF_DEPTH);
  endproperty
  assert property (p_pf_room)
  else $error("vg_pacer_class: prefetch overflow");
`endif

endmodule
