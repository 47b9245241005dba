// Prefetch queue and ring of one pacer class, the entries that wait behind the head register.
// Both are small circular queues whose entries take length, interval and correction updates
// in place, so the head loads an entry that is already current. A destroyed entry stays in
// place as a dead slot and is dropped when it reaches the front. A ring entry counts the QPs
// queued ahead of it and reports its turn once they have all been loaded.
module vg_pacer_queue
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter int unsigned RING_DEPTH = 4,
    parameter int unsigned RING_GAP_W = DEP_W,
    parameter int unsigned NEAR_SLOT_W = SLOT_W,
    localparam int unsigned PF_CNT_W = $clog2(CFG.prefetch_depth + 1),
    localparam int unsigned RING_CNT_W = $clog2(RING_DEPTH + 1),
    localparam int unsigned QI = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Class settings as the head holds them
    input vg_mode_e                   mode_i,
    input logic                       static_i,
    input logic                       unlimited_i,
    input vg_ivl_t                    class_ivl_i,
    input logic                       setting_change_i,
    input logic     [     SLOT_W-1:0] now_slot_i,
    input logic     [NEAR_SLOT_W-1:0] next_slot_i,

    // Prefetch pushes from the pop engine
    input  logic                        pf_push_i,
    input  vg_pc_entry_t                pf_entry_i,
    output logic         [PF_CNT_W-1:0] pf_free_o,
    input  logic         [        QI:0] list_count_i,
    input  logic         [        QI:0] returning_i,

    // Queue fronts
    output logic                  pf_valid_o,
    output logic [     DEP_W-1:0] pf_dep_o,
    output logic                  ring_valid_o,
    output logic                  ring_due_o,
    output logic                  ring_passed_o,
    output logic [     DEP_W-1:0] ring_dep_o,
    output logic                  pf_next_due_o,
    output logic                  ring_next_due_o,
    output logic                  ring_fits_o,
    output logic                  ring_room_o,
    output logic [RING_CNT_W-1:0] ring_count_o,
    output logic                  pf_pop_o,
    output logic                  ring_pop_o,
    output logic                  ring_came_due_o,

    // Load into the head
    input  logic                     load_i,
    input  logic                     load_ring_i,
    output vg_pc_entry_t             load_entry_o,
    output vg_pc_entry_t             pf_load_o,
    output vg_pc_entry_t             ring_load_o,
    output logic                     load_gap_valid_o,
    output logic         [DEP_W-1:0] load_gap_o,
    output logic                     load_late_hit_o,

    // Granted QP going to the ring
    input logic                     ring_push_i,
    input vg_pc_entry_t             ring_entry_i,
    input logic                     ring_gap_valid_i,
    input logic         [DEP_W-1:0] ring_gap_i,

    // Updates, already filtered to this class
    input  logic                      len_snoop_i,
    input  vg_pc_snoop_t              len_upd_i,
    input  logic                      adj_snoop_i,
    input  logic         [ QPN_W-1:0] adj_qpn_i,
    input  logic signed  [PEND_W-1:0] adj_amount_i,
    output logic signed  [PEND_W-1:0] adj_late_amount_o,
    input  logic                      ivl_snoop_i,
    input  logic         [ QPN_W-1:0] ivl_qpn_i,
    input  vg_ivl_t                   ivl_upd_i,

    // Destroy flush
    input logic             flush_i,
    input logic [QPN_W-1:0] flush_qpn_i
);

  localparam int unsigned PF_DEPTH = CFG.prefetch_depth;
  localparam int unsigned PF_PTR_W = (PF_DEPTH > 1) ? $clog2(PF_DEPTH) : 1;
  localparam int unsigned RING_PTR_W = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1;
  localparam int unsigned AHEAD_W = QI + 2;
  localparam int unsigned RING_AHEAD_W = AHEAD_W;

  // Queued entry with its gap worked out in advance, so a freshly loaded QP can be
  // granted again in the next cycle
  typedef struct packed {
    vg_pc_entry_t entry;
    logic gap_valid;
    logic [DEP_W-1:0] gap;
    logic [AHEAD_W-1:0] ahead;
  } queued_t;

  // Ring entries store their gap narrow. The class pushes only gaps below 2^RING_GAP_W and
  // marks a larger one as not valid.
  typedef struct packed {
    vg_pc_entry_t entry;
    logic gap_valid;
    logic [RING_GAP_W-1:0] gap;
    logic [RING_AHEAD_W-1:0] ahead;
  } ring_t;

  function automatic queued_t widen_ring(input ring_t item);
    queued_t result;
    result.entry = item.entry;
    result.gap_valid = item.gap_valid;
    result.gap = DEP_W'(item.gap);
    result.ahead = AHEAD_W'(item.ahead);
    return result;
  endfunction

  function automatic ring_t narrow_ring(input queued_t item);
    ring_t result;
    result.entry = item.entry;
    result.gap_valid = item.gap_valid;
    result.gap = item.gap[RING_GAP_W-1:0];
    result.ahead = item.ahead[RING_AHEAD_W-1:0];
    return result;
  endfunction

  function automatic queued_t patch(input queued_t item, input logic len_hit,
                                    input logic [QPN_W-1:0] len_qpn, input logic [LEN_W-1:0] len,
                                    input logic ivl_hit, input logic [QPN_W-1:0] ivl_qpn,
                                    input vg_ivl_t ivl, input logic zero_gap);
    queued_t result;
    result = item;

    // The transport reports after every grant, mostly with an unchanged length, and the
    // precomputed gap must survive those reports. In an unlimited class every valid gap is
    // zero for any length and interval, so it stays valid, which keeps a QP loaded after a
    // length change from deferring its charge.
    if (len_hit && item.entry.qpn == len_qpn) begin
      result.entry.len = len;
      if (item.entry.len != len && !zero_gap) begin
        result.gap_valid = 1'b0;
      end
    end
    if (ivl_hit && item.entry.qpn == ivl_qpn) begin
      result.entry.ivl = ivl;
      if (item.entry.ivl != ivl && !zero_gap) begin
        result.gap_valid = 1'b0;
      end
    end
    return result;
  endfunction

  // A slot lies in the occupied part of its queue
  function automatic logic occupied(input int unsigned index, input int unsigned read,
                                    input int unsigned count, input int unsigned depth);
    int unsigned offset;
    offset = (index >= read) ? index - read : index + depth - read;
    return offset < count;
  endfunction

  // Corrections for queued entries, a cycle late
  // The correction snoop reaches every prefetch and ring entry of every class, and an add
  // behind that fan-out does not fit in one cycle. In the snoop's cycle each class only finds
  // the entry that holds the QP (pf_match, ring_match). In the next cycle one adder per class
  // adds the amount to that entry's departure and seen total. An entry loaded in that cycle
  // takes the late correction into the head's hold register beside a new one. An entry pushed
  // in the snoop's cycle is not matched, because the pop engine has already added the amount.
  logic signed [PEND_W-1:0] adj_late_amount;
  logic [PF_DEPTH-1:0] pf_match;
  logic [RING_DEPTH-1:0] ring_match;
  logic [PF_DEPTH-1:0] pf_late_match;
  logic [RING_DEPTH-1:0] ring_late_match;
  logic [DEP_W-1:0] late_dep;
  logic signed [PEND_W-1:0] late_seen;
  logic [DEP_W-1:0] late_dep_sum;
  logic signed [PEND_W-1:0] late_seen_sum;

  assign adj_late_amount_o = adj_late_amount;

  // Every entry takes this cycle's length and interval updates. The loaded entry is picked
  // from these results, so the read pointers come after the QPN compares.
  queued_t [PF_DEPTH-1:0] pf_patched;
  queued_t [RING_DEPTH-1:0] ring_patched;

  // Prefetch queue
  queued_t [PF_DEPTH-1:0] pf_item;
  logic [PF_DEPTH-1:0] pf_live;
  logic [PF_PTR_W-1:0] pf_rd;
  logic [PF_DEPTH-1:0] pf_front_pick;
  logic [DEP_W-1:0] pf_front_dep;
  logic pf_front_next_due;
  logic [PF_PTR_W-1:0] pf_wr;
  logic [PF_CNT_W-1:0] pf_count;
  logic [PF_CNT_W-1:0] pf_count_next;
  logic pf_any;
  logic pf_front_dead;
  logic pf_pop;
  queued_t pf_new;

  assign pf_valid_o = pf_any && pf_live[pf_rd];
  assign pf_front_dead = pf_any && !pf_live[pf_rd];
  assign pf_free_o = PF_CNT_W'(PF_DEPTH) - pf_count;
  assign pf_dep_o = pf_front_dep;

  // Both gaps of a pushed entry are multiplied side by side and the mode picks one, so the
  // mode select does not sit in front of the multiply.
  logic [DEP_W-1:0] own_gap;
  logic [DEP_W-1:0] static_gap;

  assign own_gap = packet_gap(pf_entry_i.len, pf_entry_i.ivl);
  assign static_gap = packet_gap(pf_entry_i.len, class_ivl_i);

  always_comb begin
    pf_new = '0;
    pf_new.entry = pf_entry_i;
    pf_new.gap_valid = 1'b1;
    pf_new.gap = unlimited_i ? '0 : (static_i ? static_gap : own_gap);
  end

  // Ring of granted QPs waiting for their turn
  ring_t [RING_DEPTH-1:0] ring_item;
  logic [RING_DEPTH-1:0] ring_live;
  logic [RING_PTR_W-1:0] ring_rd;
  logic [RING_PTR_W-1:0] ring_wr;
  logic [RING_CNT_W-1:0] ring_count;
  logic [RING_CNT_W-1:0] ring_count_next;
  logic ring_any;
  logic ring_room;
  logic ring_front_dead;
  logic ring_pop;
  queued_t ring_new;

  // One-hot copy of the read pointer
  // The front entry and its flags are picked by AND-OR from this copy, so the binary pointer's
  // fan-out into every bit of every entry stays off the load path. A second copy picks only the
  // departure and the due flags, which the head compares with the floor and with now, so that
  // path does not wait for the first copy's fan-out into the whole entry. Each copy steps from
  // its own value, which keeps synthesis from merging them. The prefetch queue picks its
  // departure and due flag from a one-hot copy of its read pointer in the same way.
  logic [RING_DEPTH-1:0] ring_front;
  logic [RING_DEPTH-1:0] ring_front_pick;
  logic ring_front_live;
  logic ring_front_passed;
  logic ring_front_ready;
  logic ring_front_late;
  logic [DEP_W-1:0] ring_front_dep;
  queued_t ring_front_patched;

  assign ring_valid_o = ring_any && ring_front_live;
  assign ring_front_dead = ring_any && !ring_front_live;
  assign ring_room_o = ring_room;
  assign ring_count_o = ring_count;
  assign ring_dep_o = ring_front_dep;

  // Ring front due
  // Each entry is compared with now on its own, and the read pointer picks one result, so the
  // pointer's fan-out does not sit in front of the slot compare.
  logic [RING_DEPTH-1:0] ring_passed;
  logic [RING_DEPTH-1:0] ring_ready;

  always_comb begin
    for (int index = 0; index < RING_DEPTH; index++) begin
      logic [SLOT_W-1:0] age;
      age = now_slot_i - ring_item[index].entry.dep[DEP_W-1:SLOT_LSB];
      ring_passed[index] = (mode_i == MODE_UNLIMITED) || (!age[SLOT_W-1] && (age != '0));
      ring_ready[index] = (ring_item[index].ahead == '0) && ring_passed[index];
    end
  end

  assign ring_passed_o = ring_valid_o && ring_front_passed;
  assign ring_due_o = ring_valid_o && ring_front_ready;

  // Fronts against next cycle's now
  // The head registers its slot test for the next cycle, so a loaded front is compared with
  // the next now in the low slot bits the head keeps. Each entry has its own compare and the
  // departure's read pointer picks one, as above.
  function automatic logic passed_next(input logic [NEAR_SLOT_W-1:0] dep_slot,
                                       input logic [NEAR_SLOT_W-1:0] now_slot);
    logic [NEAR_SLOT_W-1:0] age;
    age = now_slot - dep_slot;
    return !age[NEAR_SLOT_W-1] && (age != '0);
  endfunction

  logic [  PF_DEPTH-1:0] pf_passed_next;
  logic [RING_DEPTH-1:0] ring_passed_next;

  always_comb begin
    for (int index = 0; index < PF_DEPTH; index++) begin
      pf_passed_next[index] =
          passed_next(pf_item[index].entry.dep[SLOT_LSB+:NEAR_SLOT_W], next_slot_i);
    end
    for (int index = 0; index < RING_DEPTH; index++) begin
      ring_passed_next[index] =
          passed_next(ring_item[index].entry.dep[SLOT_LSB+:NEAR_SLOT_W], next_slot_i);
    end
  end

  always_comb begin
    pf_front_dep = '0;
    pf_front_next_due = 1'b0;
    for (int index = 0; index < PF_DEPTH; index++) begin
      if (pf_front_pick[index]) begin
        pf_front_dep = pf_front_dep | pf_item[index].entry.dep;
        pf_front_next_due = pf_front_next_due | pf_passed_next[index];
      end
    end
  end

  assign pf_next_due_o = pf_front_next_due;

  // Pops
  // A dead front is dropped in any cycle that does not load from its queue.
  assign pf_pop = (load_i && !load_ring_i) || (pf_front_dead && !(load_i && !load_ring_i));
  assign ring_pop = (load_i && load_ring_i) || (ring_front_dead && !(load_i && load_ring_i));
  assign pf_pop_o = pf_pop;
  assign ring_pop_o = ring_pop;

  // A ring entry waits for every QP queued ahead of it in the class, and for the QPs of the
  // class still on their way back through the schedule pipeline and the calendar. The load is
  // decided late in the cycle, so it picks the decremented sum instead of feeding the adder.
  logic [AHEAD_W-1:0] waiting_all;
  logic [AHEAD_W-1:0] waiting_ahead;

  assign waiting_all   = AHEAD_W'(list_count_i) + AHEAD_W'(pf_count) + AHEAD_W'(returning_i);
  assign waiting_ahead = (load_i && !load_ring_i) ? waiting_all - AHEAD_W'(1) : waiting_all;

  always_comb begin
    ring_new = '0;
    ring_new.entry = ring_entry_i;
    ring_new.gap_valid = ring_gap_valid_i;
    ring_new.gap = ring_gap_i;
    ring_new.ahead = waiting_ahead;
  end

  // A QP that finds its release register busy may go to the ring however many QPs wait, as
  // long as its count of them fits the entry
  localparam int unsigned RING_AHEAD_MAX = (1 << RING_AHEAD_W) - 1;

  assign ring_fits_o = (32'(list_count_i) + 32'(pf_count) + 32'(returning_i)) < RING_AHEAD_MAX;

  // Entry loaded into the head
  queued_t load_patched;

  always_comb begin
    for (int index = 0; index < PF_DEPTH; index++) begin
      pf_patched[index] = patch(
        pf_item[index],
        len_snoop_i,
        len_upd_i.qpn,
        len_upd_i.len,
        ivl_snoop_i,
        ivl_qpn_i,
        ivl_upd_i,
        unlimited_i
      );
    end
    for (int index = 0; index < RING_DEPTH; index++) begin
      ring_patched[index] = patch(
        widen_ring(
          ring_item[index]
        ),
        len_snoop_i,
        len_upd_i.qpn,
        len_upd_i.len,
        ivl_snoop_i,
        ivl_qpn_i,
        ivl_upd_i,
        unlimited_i
      );
    end
  end

  always_comb begin
    ring_front_live = 1'b0;
    ring_front_passed = 1'b0;
    ring_front_ready = 1'b0;
    ring_front_late = 1'b0;
    ring_front_dep = '0;
    ring_next_due_o = 1'b0;
    ring_front_patched = '0;
    for (int index = 0; index < RING_DEPTH; index++) begin
      if (ring_front[index]) begin
        ring_front_live = ring_front_live | ring_live[index];
        ring_front_late = ring_front_late | ring_late_match[index];
        ring_front_patched = queued_t'(ring_front_patched | ring_patched[index]);
      end
      if (ring_front_pick[index]) begin
        ring_front_passed = ring_front_passed | ring_passed[index];
        ring_front_ready = ring_front_ready | ring_ready[index];
        ring_front_dep = ring_front_dep | ring_item[index].entry.dep;
        ring_next_due_o = ring_next_due_o | ring_passed_next[index];
      end
    end
  end

  assign load_patched = load_ring_i ? ring_front_patched : pf_patched[pf_rd];
  assign load_entry_o = load_patched.entry;
  assign pf_load_o = pf_patched[pf_rd].entry;
  assign ring_load_o = ring_front_patched.entry;
  assign load_gap_valid_o = load_patched.gap_valid;
  assign load_gap_o = load_patched.gap;
  assign load_late_hit_o = load_ring_i ? ring_front_late : pf_late_match[pf_rd];

  // Pointers, counts and live bits
  // The fronts' valid and the ring's room come from flags registered beside the counts, which
  // keeps the count compares off the head's load decision.
  assign pf_count_next = pf_count + PF_CNT_W'(pf_push_i) - PF_CNT_W'(pf_pop);
  assign ring_count_next = ring_count + RING_CNT_W'(ring_push_i) - RING_CNT_W'(ring_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_late_match <= '0;
      ring_late_match <= '0;
      pf_live <= '0;
      pf_rd <= '0;
      pf_front_pick <= PF_DEPTH'(1);
      pf_wr <= '0;
      pf_count <= '0;
      pf_any <= 1'b0;
      ring_live <= '0;
      ring_rd <= '0;
      ring_front <= RING_DEPTH'(1);
      ring_front_pick <= RING_DEPTH'(1);
      ring_wr <= '0;
      ring_count <= '0;
      ring_any <= 1'b0;
      ring_room <= 1'b1;
    end else begin
      pf_late_match   <= pf_match;
      ring_late_match <= ring_match;
      if (pf_push_i) begin
        pf_wr <= (32'(pf_wr) == PF_DEPTH - 1) ? '0 : pf_wr + PF_PTR_W'(1);
        pf_live[pf_wr] <= !(flush_i && pf_entry_i.qpn == flush_qpn_i);
      end
      if (pf_pop) begin
        pf_rd <= (32'(pf_rd) == PF_DEPTH - 1) ? '0 : pf_rd + PF_PTR_W'(1);
        pf_front_pick <= (pf_front_pick << 1) | (pf_front_pick >> (PF_DEPTH - 1));
      end
      pf_count <= pf_count_next;
      pf_any   <= (pf_count_next != '0);
      if (ring_push_i) begin
        ring_wr <= (32'(ring_wr) == RING_DEPTH - 1) ? '0 : ring_wr + RING_PTR_W'(1);
        ring_live[ring_wr] <= 1'b1;
      end
      if (ring_pop) begin
        ring_rd <= (32'(ring_rd) == RING_DEPTH - 1) ? '0 : ring_rd + RING_PTR_W'(1);
        ring_front <= (ring_front << 1) | (ring_front >> (RING_DEPTH - 1));
        ring_front_pick <= (ring_front_pick << 1) | (ring_front_pick >> (RING_DEPTH - 1));
      end
      ring_count <= ring_count_next;
      ring_any   <= (ring_count_next != '0);
      ring_room  <= (ring_count_next != RING_CNT_W'(RING_DEPTH));
      if (flush_i) begin
        for (int index = 0; index < PF_DEPTH; index++) begin
          if (pf_item[index].entry.qpn == flush_qpn_i &&
              !(pf_push_i && pf_wr == PF_PTR_W'(index))) begin
            pf_live[index] <= 1'b0;
          end
        end
        for (int index = 0; index < RING_DEPTH; index++) begin
          if (ring_item[index].entry.qpn == flush_qpn_i &&
              !(ring_push_i && ring_wr == RING_PTR_W'(index))) begin
            ring_live[index] <= 1'b0;
          end
        end
      end
    end
  end

  // Correction match
  always_comb begin
    for (int index = 0; index < PF_DEPTH; index++) begin
      pf_match[index] = adj_snoop_i && pf_live[index] && occupied(
          index, 32'(pf_rd), 32'(pf_count), PF_DEPTH) && (pf_item[index].entry.qpn == adj_qpn_i);
    end
    for (int index = 0; index < RING_DEPTH; index++) begin
      ring_match[index] = adj_snoop_i && ring_live[index] &&
          occupied(index, 32'(ring_rd), 32'(ring_count), RING_DEPTH) &&
          (ring_item[index].entry.qpn == adj_qpn_i);
    end
  end

  always_comb begin
    late_dep  = '0;
    late_seen = '0;
    for (int index = 0; index < PF_DEPTH; index++) begin
      if (pf_late_match[index]) begin
        late_dep  = late_dep | pf_item[index].entry.dep;
        late_seen = late_seen | pf_item[index].entry.seen;
      end
    end
    for (int index = 0; index < RING_DEPTH; index++) begin
      if (ring_late_match[index]) begin
        late_dep  = late_dep | ring_item[index].entry.dep;
        late_seen = late_seen | ring_item[index].entry.seen;
      end
    end
  end

  assign late_dep_sum  = fast_sum(late_dep, widen(adj_late_amount));
  assign late_seen_sum = fast_pend(late_seen, adj_late_amount);

  // Entries
  // Loaded only by this class's own snoops, so synthesis keeps a copy per class
  always_ff @(posedge clk_i) begin
    if (adj_snoop_i) begin
      adj_late_amount <= adj_amount_i;
    end

    for (int index = 0; index < PF_DEPTH; index++) begin
      pf_item[index] <= pf_patched[index];
      if (pf_late_match[index]) begin
        pf_item[index].entry.dep  <= late_dep_sum;
        pf_item[index].entry.seen <= late_seen_sum;
      end
    end
    for (int index = 0; index < RING_DEPTH; index++) begin
      ring_item[index] <= narrow_ring(ring_patched[index]);
      if (ring_late_match[index]) begin
        ring_item[index].entry.dep  <= late_dep_sum;
        ring_item[index].entry.seen <= late_seen_sum;
      end
      if (load_i && !load_ring_i && ring_item[index].ahead != '0) begin
        ring_item[index].ahead <= ring_item[index].ahead - RING_AHEAD_W'(1);
      end
    end

    // The pop engine has already added a correction that arrives in the push cycle
    if (pf_push_i) begin
      pf_item[pf_wr] <= patch(
          pf_new,
          len_snoop_i,
          len_upd_i.qpn,
          len_upd_i.len,
          ivl_snoop_i,
          ivl_qpn_i,
          ivl_upd_i,
          unlimited_i
      );
    end
    if (ring_push_i) begin
      ring_item[ring_wr] <= narrow_ring(
          patch(
              ring_new,
              len_snoop_i,
              len_upd_i.qpn,
              len_upd_i.len,
              ivl_snoop_i,
              ivl_qpn_i,
              ivl_upd_i,
              unlimited_i)
      );
    end
    if (setting_change_i) begin
      for (int index = 0; index < PF_DEPTH; index++) begin
        pf_item[index].gap_valid <= 1'b0;
      end
      for (int index = 0; index < RING_DEPTH; index++) begin
        ring_item[index].gap_valid <= 1'b0;
      end
    end
  end

  // Ring entries waiting for their departure
  // An entry whose slot has not passed in its first cycle in the ring waits. The cycle its slot
  // passes is reported a cycle late, if the entry is still queued then. An entry loaded into
  // the head before its slot passed is left to the head, which sees it from the load.
  logic [RING_DEPTH-1:0] ring_fresh;
  logic [RING_DEPTH-1:0] ring_waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_fresh <= '0;
      ring_waiting <= '0;
      ring_came_due_o <= 1'b0;
    end else begin
      ring_came_due_o <= 1'b0;
      for (int index = 0; index < RING_DEPTH; index++) begin
        if (ring_fresh[index]) begin
          ring_waiting[index] <= !ring_passed[index];
        end else if (ring_waiting[index] && ring_passed[index]) begin
          ring_waiting[index] <= 1'b0;
          if (ring_live[index] && occupied(index, 32'(ring_rd), 32'(ring_count), RING_DEPTH)) begin
            ring_came_due_o <= 1'b1;
          end
        end
      end
      ring_fresh <= '0;
      if (ring_push_i) begin
        ring_fresh[ring_wr]   <= 1'b1;
        ring_waiting[ring_wr] <= 1'b0;
      end
    end
  end

  // Updates come filtered by class, and a loaded entry's ahead count is spent
  logic unused_bits;

  assign unused_bits = ^{len_upd_i.cls, load_patched.ahead};

  // Checks
`ifndef SYNTHESIS
  property p_pf_room;
    @(posedge clk_i) disable iff (!rst_ni) pf_push_i |-> pf_count != PF_CNT_W'(PF_DEPTH);
  endproperty
  assert property (p_pf_room)
  else $error("vg_pacer_queue: prefetch overflow");

  property p_ring_room;
    @(posedge clk_i) disable iff (!rst_ni) ring_push_i |-> ring_room_o;
  endproperty
  assert property (p_ring_room)
  else $error("vg_pacer_queue: ring overflow");

  property p_ring_front;
    @(posedge clk_i) disable iff (!rst_ni) ring_front == (RING_DEPTH'(1) << ring_rd);
  endproperty
  assert property (p_ring_front)
  else $error("vg_pacer_queue: one-hot ring front differs from the read pointer");

  property p_front_copies;
    @(posedge clk_i) disable iff (!rst_ni) ring_front_pick == ring_front &&
      pf_front_pick == (PF_DEPTH'(1) << pf_rd);
  endproperty
  assert property (p_front_copies)
  else $error("vg_pacer_queue: a copy of a front pointer differs from the pointer");

  property p_count_flags;
    @(posedge clk_i) disable iff (!rst_ni)
      pf_any == (pf_count != '0) && ring_any == (ring_count != '0) &&
        ring_room == (ring_count != RING_CNT_W'(RING_DEPTH));
  endproperty
  assert property (p_count_flags)
  else $error("vg_pacer_queue: registered count flag differs from its count");

  property p_ring_narrow;
    @(posedge clk_i) disable iff (!rst_ni)
      ring_push_i |-> (32'(waiting_ahead) < RING_AHEAD_MAX) &&
        (ring_gap_i >> RING_GAP_W) == '0;
  endproperty
  assert property (p_ring_narrow)
  else $error("vg_pacer_queue: ring entry does not fit its narrow fields");
`endif

endmodule
