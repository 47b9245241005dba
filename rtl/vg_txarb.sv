// Transmit arbiter. Each cycle either the CNP request passes to the packet builder or one
// class head is offered as a grant. A class whose QP waited for its departure is served first
// as a prompt grant, charged to its deficit, which may go into debt. The other classes are
// served by deficit round robin in bytes, with the selected class kept in a register, and when
// it has nothing to offer the next class among those that showed an unpaused head in the
// previous cycle fills the cycle and starts its turn.
module vg_txarb
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type head_t = vg_head_t,
    parameter type cnpreq_t = vg_cnpreq_t,
    parameter type grant_t = vg_grant_t,
    parameter type stat_inc_t = vg_stat_inc_t
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input vg_glob_param_t               glob_i,
    input logic            [NUM_TC-1:0] pfc_i,

    // Class heads from the pacer
    input  logic  [NUM_TC-1:0] head_valid_i,
    input  head_t [NUM_TC-1:0] head_i,
    input  logic  [NUM_TC-1:0] head_prompt_i,
    output logic               take_o,
    output logic  [  TC_W-1:0] take_tc_o,

    // CNP requests from the notification point and to the packet builder
    input  logic    cnp_valid_i,
    output logic    cnp_ready_o,
    input  cnpreq_t cnp_i,
    output logic    cnp_valid_o,
    input  logic    cnp_ready_i,
    output cnpreq_t cnp_o,

    // Grants to the transport
    output logic   gnt_valid_o,
    input  logic   gnt_ready_i,
    output grant_t gnt_o,

    // Statistics
    output stat_inc_t stat_grants_o,
    output stat_inc_t stat_grant_bytes_o
);

  // Deficits stay within -(2 x 255 x 4,096 + 16,382) and 255 x 4,096, so 23 signed bits hold
  // them. A visit only credits a class that is not positive, which keeps the upper end at one
  // credit. A prompt grant needs a deficit above two quanta of debt, and six visits pay back
  // the deepest debt of any weight.
  localparam int unsigned DEFICIT_W = 23;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned QUANTUM_SHIFT = 12;
  localparam int unsigned LIMIT_SHIFT = QUANTUM_SHIFT + 1;
  localparam int unsigned MAX_ROUNDS = 6;
  localparam int signed DEFICIT_FLOOR = -((2 * 255) << QUANTUM_SHIFT) - (1 << LEN_W) + 2;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic [MAX_ROUNDS-1:1] round_flags_t;

  // Registered inputs
  logic [NUM_TC-1:0] pause_q;
  logic builder_ready_q;
  logic grant_wait_q;
  logic [NUM_TC-1:0] prompt_q;
  logic [NUM_TC-1:0] fill_ready_q;

  // Selection and deficits
  logic sel_valid_q;
  logic [TC_W-1:0] sel_q;
  logic [NUM_TC-1:0] sel_onehot_q;
  deficit_t [NUM_TC-1:0] deficit_q;
  logic [NUM_TC-1:0] above_zero;
  logic [NUM_TC-1:0] above_limit_q;

  // CNP pass-through
  // The class allowance is ready per class from registers, so the late request class only
  // drives a multiplexer in front of take_o.
  (* keep *) logic [NUM_TC-1:0] cnp_class_allow;
  logic cnp_allow;
  logic cnp_go;

  assign cnp_class_allow = builder_ready_q && !grant_wait_q ? ~pause_q : '0;
  assign cnp_allow = cnp_class_allow[cnp_i.tc];
  assign cnp_go = cnp_valid_i && cnp_allow;
  assign cnp_valid_o = cnp_go;
  assign cnp_o = cnp_i;
  assign cnp_ready_o = cnp_allow && cnp_ready_i;

  // Grant
  logic               grant_valid;
  logic               take;
  logic               sel_ready;
  logic               sel_offer;
  logic               fill_offer;
  logic               prompt_offer;
  head_t              sel_head;
  head_t              fill_head;
  head_t              prompt_head;
  head_t              grant_head;
  logic  [  TC_W-1:0] grant_tc;

  // Prompt choice, from registers only
  logic               prompt_wait_q;
  logic  [  TC_W-1:0] prompt_last_q;
  logic  [NUM_TC-1:0] prompt_candidates;
  logic  [NUM_TC-1:0] prompt_first;
  logic  [NUM_TC-1:0] prompt_onehot;
  logic  [  TC_W-1:0] prompt_tc;

  // Fill-in choice, set up below from registers only
  logic  [  TC_W-1:0] fill_tc;
  logic  [NUM_TC-1:0] fill_onehot;
  logic               fill_found;

  // The selection is also held one-hot, because it steers well over a hundred bits of
  // multiplexers at the start of the decision.
  always_comb begin
    sel_head = '0;
    fill_head = '0;
    prompt_head = '0;
    for (int c = 0; c < NUM_TC; c++) begin
      sel_head |= sel_onehot_q[c] ? head_i[c] : '0;
      fill_head |= fill_onehot[c] ? head_i[c] : '0;
      prompt_head |= prompt_onehot[c] ? head_i[c] : '0;
    end
  end

  // The prompt class is the first one after the last prompt grant that was prompt and showed
  // an unpaused head in the previous cycle with its deficit above the limit. A prompt grant
  // that waits keeps its class, and a waiting grant of any other kind blocks the search.
  logic [NUM_TC-1:0][TC_W-1:0] prompt_position;
  logic prompt_ahead;

  always_comb begin
    prompt_candidates = prompt_q & fill_ready_q & above_limit_q;
    for (int c = 0; c < NUM_TC; c++) begin
      prompt_position[c] = TC_W'(c) - prompt_last_q - TC_W'(1);
    end
    for (int c = 0; c < NUM_TC; c++) begin
      prompt_ahead = 1'b0;
      for (int j = 0; j < NUM_TC; j++) begin
        prompt_ahead = prompt_ahead ||
            (prompt_candidates[j] && prompt_position[j] < prompt_position[c]);
      end
      prompt_first[c] = prompt_candidates[c] && !prompt_ahead;
    end

    if (prompt_wait_q) begin
      prompt_onehot = NUM_TC'(1) << prompt_last_q;
    end else if (grant_wait_q) begin
      prompt_onehot = '0;
    end else begin
      prompt_onehot = prompt_first;
    end
    prompt_tc = '0;
    for (int c = 0; c < NUM_TC; c++) begin
      if (prompt_onehot[c]) begin
        prompt_tc = TC_W'(c);
      end
    end
  end

  // A selected class whose deficit is not positive has had its turn as a fill-in, or was held
  // through a prompt take
  assign sel_ready = sel_valid_q && (sel_onehot_q & above_zero) != '0;

  // A grant that waited is held by its class. When that class cannot show it again (paused,
  // or its QP flushed), the cycle stays empty, since another grant here would replace the
  // withdrawn one under a transport that already took its payload.
  // The classes allowed to present are kept as register-only vectors, so each late head only
  // passes an AND-OR on its way to the port.
  (* keep *) logic [NUM_TC-1:0] prompt_allow;
  (* keep *) logic [NUM_TC-1:0] sel_allow;
  (* keep *) logic [NUM_TC-1:0] fill_allow;
  (* keep *) logic [NUM_TC-1:0] offer_allow;
  logic any_offer;

  assign prompt_allow = prompt_onehot & ~pause_q;
  assign sel_allow = sel_ready && !prompt_wait_q ? sel_onehot_q & ~pause_q : '0;
  assign fill_allow = fill_found && !grant_wait_q ? fill_onehot & ~pause_q : '0;
  assign offer_allow = prompt_allow | sel_allow | fill_allow;

  assign prompt_offer = (prompt_allow & head_valid_i) != '0;
  assign sel_offer = (sel_allow & head_valid_i) != '0;
  assign fill_offer = (fill_allow & head_valid_i) != '0;
  assign any_offer = (offer_allow & head_valid_i) != '0;

  assign grant_valid = any_offer && !cnp_go;
  assign take = any_offer && gnt_ready_i && !cnp_go;
  assign grant_head = prompt_offer ? prompt_head : sel_offer ? sel_head : fill_head;
  assign grant_tc = prompt_offer ? prompt_tc : sel_offer ? sel_q : fill_tc;

  assign gnt_valid_o = grant_valid;
  assign gnt_o.qpn = grant_head.qpn;
  assign gnt_o.tc = grant_tc;
  assign gnt_o.len = grant_head.len;
  assign take_o = take;
  assign take_tc_o = grant_tc;

  // Weights, registered
  // The active weights come a long way from the register block and only change at a commit,
  // so we take them one cycle late and keep the triple ready. A new weight applies from the
  // second cycle after the switch.
  logic [NUM_TC-1:0][WEIGHT_W-1:0] weight_q;
  logic [NUM_TC-1:0][WEIGHT_W+1:0] triple_weight_q;
  logic [NUM_TC-1:0][WEIGHT_W+2:0] five_weight_q;
  logic [NUM_TC-1:0][DEFICIT_W-QUANTUM_SHIFT-1:0] minus_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_TC; c++) begin
        weight_q[c] <= CLASS_PARAM_RESET.weight;
        triple_weight_q[c] <= (WEIGHT_W + 2)'(3 * CLASS_PARAM_RESET.weight);
        five_weight_q[c] <= (WEIGHT_W + 3)'(5 * CLASS_PARAM_RESET.weight);
        minus_weight_q[c] <= -(DEFICIT_W - QUANTUM_SHIFT)'(CLASS_PARAM_RESET.weight);
      end
    end else begin
      for (int c = 0; c < NUM_TC; c++) begin
        weight_q[c] <= prm_i[c].weight;
        triple_weight_q[c] <= (WEIGHT_W + 2)'(prm_i[c].weight) * (WEIGHT_W + 2)'(3);
        five_weight_q[c] <= (WEIGHT_W + 3)'(prm_i[c].weight) * (WEIGHT_W + 3)'(5);
        minus_weight_q[c] <= -(DEFICIT_W - QUANTUM_SHIFT)'(prm_i[c].weight);
      end
    end
  end

  // Deficit plus k visits
  // The sums are kept whole, or synthesis shares them by moving the adders behind the
  // selection multiplexers, which puts a carry chain at the end of the decision.
  logic [NUM_TC-1:0] eligible;
  (* keep *) deficit_t [NUM_TC-1:0][MAX_ROUNDS:0] credit;
  deficit_t [NUM_TC-1:0][MAX_ROUNDS:0] visit_credit;
  round_flags_t [NUM_TC-1:0] positive;
  logic [NUM_TC-1:0][MAX_ROUNDS:0] cleared;

  assign eligible = head_valid_i & ~pause_q;

  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      above_zero[c] = deficit_q[c] > 0;
      credit[c][0]  = deficit_q[c];
      credit[c][1]  = deficit_q[c] + deficit_t'({weight_q[c], QUANTUM_SHIFT'(0)});
      credit[c][2]  = deficit_q[c] + deficit_t'({weight_q[c], (QUANTUM_SHIFT + 1)'(0)});
      credit[c][3]  = deficit_q[c] + deficit_t'({triple_weight_q[c], QUANTUM_SHIFT'(0)});
      credit[c][4]  = deficit_q[c] + deficit_t'({weight_q[c], (QUANTUM_SHIFT + 2)'(0)});
      credit[c][5]  = deficit_q[c] + deficit_t'({five_weight_q[c], QUANTUM_SHIFT'(0)});
      credit[c][6]  = deficit_q[c] + deficit_t'({triple_weight_q[c], (QUANTUM_SHIFT + 1)'(0)});
      for (int k = 1; k < MAX_ROUNDS; k++) begin
        positive[c][k] = credit[c][k] > 0;
      end
    end
  end

  // Credit of a class without a head
  // A debt is paid back by the visits a decision makes, but the class never goes above zero,
  // so its credited value is cleared from the first round that turns it positive. Sums of
  // five or more visits can wrap for large weights, which is why the flag is carried over
  // from the earlier rounds. Four visits never wrap from zero or below, and six always clear
  // the deepest debt while the weight stays the same. After a weight is lowered the sixth
  // round clears a deeper debt, which we accept as it only follows a commit.
  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      cleared[c][0] = above_zero[c];
      for (int k = 1; k < MAX_ROUNDS; k++) begin
        cleared[c][k] = cleared[c][k-1] || positive[c][k];
      end
      cleared[c][MAX_ROUNDS] = 1'b1;
    end
  end

  // Credit of a visit
  // A class still positive at its visit was paused while selected. It is served from what
  // it has left, because a fresh credit on top would let repeated pauses overflow it. It
  // reaches a positive deficit in the first round either way, so only the value changes.
  always_comb begin
    visit_credit = credit;
    for (int c = 0; c < NUM_TC; c++) begin
      if (above_zero[c]) begin
        visit_credit[c][1] = deficit_q[c];
      end
    end
  end

  // Selected class after a take
  // The packet length arrives late, so it is only compared against the finished sums, and
  // the subtraction runs beside the decision. The compare gives the sign of the wrapped
  // difference, so a credit just above -2^22 that wraps counts as positive.
  (* keep *) deficit_t [MAX_ROUNDS:0] taken_credit;
  deficit_t [MAX_ROUNDS:0] sel_credit;
  logic [MAX_ROUNDS-1:0] taken_positive;
  logic high_bits;
  logic low_above;
  logic low_below;

  always_comb begin
    sel_credit = '0;
    for (int c = 0; c < NUM_TC; c++) begin
      sel_credit |= sel_onehot_q[c] ? credit[c] : '0;
    end
    for (int k = 0; k <= MAX_ROUNDS; k++) begin
      taken_credit[k] = sel_credit[k] - deficit_t'(sel_head.len);
    end
    for (int k = 0; k < MAX_ROUNDS; k++) begin
      high_bits = |sel_credit[k][DEFICIT_W-2:LEN_W];
      low_above = sel_credit[k][LEN_W-1:0] > sel_head.len;
      low_below = sel_credit[k][LEN_W-1:0] < sel_head.len;
      if (sel_credit[k][DEFICIT_W-1]) begin
        taken_positive[k] = !high_bits && low_below;
      end else begin
        taken_positive[k] = high_bits || low_above;
      end
    end
  end

  typedef struct packed {
    logic sel_valid;
    logic [TC_W-1:0] sel;
    logic [NUM_TC-1:0] sel_onehot;
    deficit_t [NUM_TC-1:0] deficit;
  } arb_state_t;

  // Fewest rounds over the ready classes, one-hot, with the top bit also set when none is ready
  function automatic logic [MAX_ROUNDS:1] fewest_rounds(input logic [NUM_TC-1:0] ready,
                                                        input round_flags_t [NUM_TC-1:0] reach);
    logic [MAX_ROUNDS:1] fewest;
    logic reached;
    logic found;

    found = 1'b0;
    for (int k = 1; k < MAX_ROUNDS; k++) begin
      reached = 1'b0;
      for (int c = 0; c < NUM_TC; c++) begin
        reached = reached || (ready[c] && reach[c][k]);
      end
      fewest[k] = reached && !found;
      found = found || reached;
    end
    fewest[MAX_ROUNDS] = !found;
    return fewest;
  endfunction

  // One decision. A class that has run out is visited again after every other class, and a
  // class whose deficit needs several visits to turn positive gets them all in this cycle,
  // so a round of negative deficits never leaves a cycle without a grant. Classes without a
  // head are credited where they lie in the order, from their kept values.
  function automatic arb_state_t decide(
      input logic keep, input logic [TC_W-1:0] sel, input logic [NUM_TC-1:0] sel_onehot,
      input logic [NUM_TC-1:0] has_head, input logic [NUM_TC-1:0] ready,
      input round_flags_t [NUM_TC-1:0] reach, input deficit_t [NUM_TC-1:0][MAX_ROUNDS:0] value,
      input logic [NUM_TC-1:0][MAX_ROUNDS:0] clear, input logic [MAX_ROUNDS:1] fewest);
    arb_state_t next;
    logic [NUM_TC-1:0] candidate;
    logic [NUM_TC-1:0][TC_W-1:0] position;
    logic [NUM_TC-1:0] earlier;
    logic [NUM_TC-1:0] visited;
    logic [NUM_TC-1:0] pick;
    deficit_t full;
    deficit_t short;
    logic clear_full;
    logic clear_short;

    next.sel_valid = keep;
    next.sel = sel;
    next.sel_onehot = sel_onehot;
    for (int c = 0; c < NUM_TC; c++) begin
      next.deficit[c] = has_head[c] || !clear[c][0] ? value[c][0] : '0;
    end

    // First candidate after the selected class
    // Visiting order is fixed by the registered selection alone, so each class gets its own
    // mask of the classes visited before it. A class is reached when no candidate lies
    // before it, which keeps the candidates two gates from the deficit multiplexers.
    for (int c = 0; c < NUM_TC; c++) begin
      candidate[c] = ready[c] && ((fewest[MAX_ROUNDS-1:1] & reach[c]) != '0 || fewest[MAX_ROUNDS]);
      position[c]  = TC_W'(c) - sel - TC_W'(1);
    end
    for (int c = 0; c < NUM_TC; c++) begin
      for (int j = 0; j < NUM_TC; j++) begin
        earlier[j] = position[j] < position[c];
      end
      visited[c] = (candidate & earlier) == '0;
      pick[c] = candidate[c] && visited[c];
    end

    if (!keep) begin
      next.sel_valid = ready != '0;
      if (ready != '0) begin
        next.sel_onehot = pick;
      end
      for (int c = 0; c < NUM_TC; c++) begin
        if (pick[c]) begin
          next.sel = TC_W'(c);
        end
      end
      for (int c = 0; c < NUM_TC; c++) begin
        full = '0;
        short = '0;
        clear_full = 1'b0;
        clear_short = 1'b0;
        for (int k = 1; k <= MAX_ROUNDS; k++) begin
          full |= fewest[k] ? value[c][k] : '0;
          short |= fewest[k] ? value[c][k-1] : '0;
          clear_full |= fewest[k] && clear[c][k];
          clear_short |= fewest[k] && clear[c][k-1];
        end
        if (!has_head[c]) begin
          if (ready != '0) begin
            if (visited[c]) begin
              next.deficit[c] = clear_full ? '0 : full;
            end else begin
              next.deficit[c] = clear_short ? '0 : short;
            end
          end
        end else if (ready[c]) begin
          next.deficit[c] = visited[c] ? full : short;
        end
      end
    end
    return next;
  endfunction

  // Decision without a take
  logic keep_idle;
  logic [MAX_ROUNDS:1] idle_fewest;
  arb_state_t idle_state;

  assign keep_idle = sel_valid_q && (sel_onehot_q & eligible & above_zero) != '0;
  assign idle_fewest = fewest_rounds(eligible, positive);
  assign idle_state = decide(
      keep_idle,
      sel_q,
      sel_onehot_q,
      head_valid_i,
      eligible,
      positive,
      visit_credit,
      cleared,
      idle_fewest
  );

  // Parked selection
  // With no class eligible, the selected class stays selected with one fresh credit if it has
  // no head, so a head that comes back in the next cycle is granted at once. Dropping the
  // selection instead cost a second empty cycle, because the decision that follows a new
  // head is registered. Its deficit is zero at that point, so the credit is exactly one visit.
  logic park;
  arb_state_t park_state;

  assign park = (eligible == '0) && (sel_onehot_q & head_valid_i) == '0;

  always_comb begin
    park_state = idle_state;
    if (park) begin
      park_state.sel_valid = 1'b1;
      for (int c = 0; c < NUM_TC; c++) begin
        if (sel_onehot_q[c]) begin
          park_state.deficit[c] = deficit_t'({weight_q[c], QUANTUM_SHIFT'(0)});
        end
      end
    end
  end

  // Fill-in decision
  // The fill-in class is searched among the classes that showed an unpaused head in the
  // previous cycle, so the search runs from registers and the late head_valid_i only gates
  // the grant. The selected class takes part only once its deficit is spent. A fill-in
  // starts the turn of its class like a one-round search, and its length is charged to that
  // class even when this leaves the deficit at zero or below.
  localparam logic [MAX_ROUNDS:1] ONE_ROUND = MAX_ROUNDS'(1);

  logic [NUM_TC-1:0] fill_set;
  logic [NUM_TC-1:0] fill_candidates;
  logic [NUM_TC-1:0] one_visit;
  round_flags_t [NUM_TC-1:0] fill_reach;
  arb_state_t fill_state;
  arb_state_t fill_hold_state;
  arb_state_t fill_taken_state;
  (* keep *) deficit_t [NUM_TC-1:0] fill_charged;

  // The one-visit test compares the upper deficit bits with the negated weight instead of
  // waiting for the credit adders, because the choice steers gnt_o and the pacer's charge
  // path behind it. When every class of the set needs more rounds, the cycle stays empty and
  // the full search runs at its edge.
  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      one_visit[c] = $signed(deficit_q[c][DEFICIT_W-1:QUANTUM_SHIFT]) > $signed(
          minus_weight_q[c]) || (deficit_q[c][DEFICIT_W-1:QUANTUM_SHIFT] == minus_weight_q[c] &&
                                 deficit_q[c][QUANTUM_SHIFT-1:0] != '0);
      fill_reach[c] = '0;
      fill_reach[c][1] = one_visit[c];
    end
  end

  assign fill_set = fill_ready_q & ~(sel_ready ? sel_onehot_q : '0);
  assign fill_candidates = fill_set & one_visit;
  assign fill_state = decide(
      1'b0,
      sel_q,
      sel_onehot_q,
      head_valid_i,
      fill_set,
      fill_reach,
      visit_credit,
      cleared,
      ONE_ROUND
  );
  assign fill_found = fill_candidates != '0;
  assign fill_tc = fill_state.sel;
  assign fill_onehot = fill_state.sel_onehot;

  // Every class is charged its own head length beside the search, so no carry chain follows
  // the choice
  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      fill_charged[c] = visit_credit[c][1] - deficit_t'(head_i[c].len);
    end
  end

  always_comb begin
    fill_hold_state  = fill_state;
    fill_taken_state = fill_hold_state;
    for (int c = 0; c < NUM_TC; c++) begin
      if (fill_onehot[c]) begin
        fill_taken_state.deficit[c] = fill_charged[c];
      end
    end
  end

  // Decision after a take
  // We decide among the other classes first, without the length. The selected class comes
  // last in the visiting order, so after its take it wins only by needing fewer rounds than
  // every other class, and then every other ready class is credited its rounds. The length
  // compares then pick between these two outcomes.
  logic [NUM_TC-1:0] other_ready;
  logic [MAX_ROUNDS:1] other_fewest;
  arb_state_t other_state;
  arb_state_t own_state;
  arb_state_t taken_state;
  logic [MAX_ROUNDS:0] own_rounds;
  logic own_wins;
  logic found;
  deficit_t taken_short;
  deficit_t taken_full;

  assign other_ready  = eligible & ~sel_onehot_q;

  assign other_fewest = fewest_rounds(other_ready, positive);

  always_comb begin
    other_state = decide(
      1'b0,
      sel_q,
      sel_onehot_q,
      head_valid_i,
      other_ready,
      positive,
      visit_credit,
      cleared,
      other_fewest
    );
    taken_short = '0;
    for (int k = 1; k <= MAX_ROUNDS; k++) begin
      taken_short |= other_fewest[k] ? taken_credit[k-1] : '0;
    end
    for (int c = 0; c < NUM_TC; c++) begin
      if (sel_onehot_q[c]) begin
        other_state.deficit[c] = taken_short;
      end
    end
  end

  always_comb begin
    found = 1'b0;
    for (int k = 0; k < MAX_ROUNDS; k++) begin
      own_rounds[k] = taken_positive[k] && !found;
      found = found || taken_positive[k];
    end
    own_rounds[MAX_ROUNDS] = !found;

    own_wins = other_ready == '0 || taken_positive[0];
    for (int k = 1; k < MAX_ROUNDS; k++) begin
      for (int j = k + 1; j <= MAX_ROUNDS; j++) begin
        if (taken_positive[k] && other_fewest[j]) begin
          own_wins = 1'b1;
        end
      end
    end

    taken_full = '0;
    for (int k = 0; k <= MAX_ROUNDS; k++) begin
      taken_full |= own_rounds[k] ? taken_credit[k] : '0;
    end

    own_state.sel_valid = 1'b1;
    own_state.sel = sel_q;
    own_state.sel_onehot = sel_onehot_q;
    for (int c = 0; c < NUM_TC; c++) begin
      own_state.deficit[c] = '0;
      for (int k = 0; k <= MAX_ROUNDS; k++) begin
        own_state.deficit[c] |= own_rounds[k] ? credit[c][k] : '0;
      end
      if (sel_onehot_q[c]) begin
        own_state.deficit[c] = taken_full;
      end else if (!head_valid_i[c]) begin
        if ((own_rounds & cleared[c]) != '0) begin
          own_state.deficit[c] = '0;
        end
      end else if (!other_ready[c]) begin
        own_state.deficit[c] = credit[c][0];
      end
    end
  end

  assign taken_state = own_wins ? own_state : other_state;

  // Held grant, and prompt grant
  // A prompt take is followed by the decision of a cycle without a grant, and its length is
  // charged to its class after the credits. Holding the selection instead left a spent
  // selection in place, and with classes in prompt debt no fill-in could take the next cycle.
  // The length is taken off every round's credit of the prompt class before the decision
  // picks one, as for a take of the selected class, so no subtractor follows the search.
  arb_state_t hold_state;
  arb_state_t prompt_taken_state;
  deficit_t [MAX_ROUNDS:0] prompt_credit;
  deficit_t [NUM_TC-1:0][MAX_ROUNDS:0] prompt_value;
  logic [NUM_TC-1:0] next_above_limit;

  always_comb begin
    hold_state.sel_valid = sel_valid_q;
    hold_state.sel = sel_q;
    hold_state.sel_onehot = sel_onehot_q;
    for (int c = 0; c < NUM_TC; c++) begin
      hold_state.deficit[c] = head_valid_i[c] || !above_zero[c] ? deficit_q[c] : '0;
    end

    for (int k = 0; k <= MAX_ROUNDS; k++) begin
      prompt_credit[k] = '0;
      for (int c = 0; c < NUM_TC; c++) begin
        prompt_credit[k] |= prompt_onehot[c] ? visit_credit[c][k] : '0;
      end
      prompt_credit[k] = prompt_credit[k] - deficit_t'(prompt_head.len);
    end
    for (int c = 0; c < NUM_TC; c++) begin
      prompt_value[c] = prompt_onehot[c] ? prompt_credit : visit_credit[c];
    end
  end

  assign prompt_taken_state = decide(
      keep_idle,
      sel_q,
      sel_onehot_q,
      head_valid_i,
      eligible,
      positive,
      prompt_value,
      cleared,
      idle_fewest
  );

  // The transport's ready only picks between finished decisions. The decisions after a take
  // carry the late length, so they pass the fewest multiplexers.
  arb_state_t next_state;

  // A prompt grant of the selected class is its own grant, charged before the decision.
  // Charging it after a decision that kept the class could leave the selection deep in debt,
  // which no fill-in can take over, and a class alone on the port then lost a cycle.
  logic prompt_is_sel;

  assign prompt_is_sel = sel_valid_q && prompt_onehot == sel_onehot_q;

  always_comb begin
    if (take) begin
      if (prompt_offer && !prompt_is_sel) begin
        next_state = prompt_taken_state;
      end else if (prompt_offer) begin
        next_state = taken_state;
      end else begin
        next_state = sel_offer ? taken_state : fill_taken_state;
      end
    end else if (!grant_valid) begin
      next_state = park_state;
    end else begin
      next_state = (prompt_offer || sel_offer) ? hold_state : fill_hold_state;
    end
  end

  // Prompt limit of each class, -2 x weight x 4,096
  // The bit is registered from the registered deficit, compared in its upper bits with the
  // negated weight, so it lags the deficit by a cycle. Comparing the next deficit instead put
  // the compare behind the decision and the prompt charge, which missed 3.0 ns in the full top.
  // Only a take lowers a deficit, so a class taken in the cycle is held back for the next one,
  // and the lag can only hold a prompt grant back, never let one past the limit.
  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      next_above_limit[c] =
          ($signed(deficit_q[c][DEFICIT_W-1:LIMIT_SHIFT]) >
           $signed(minus_weight_q[c][DEFICIT_W-LIMIT_SHIFT-1:0]) ||
           (deficit_q[c][DEFICIT_W-1:LIMIT_SHIFT] == minus_weight_q[c][DEFICIT_W-LIMIT_SHIFT-1:0] &&
            deficit_q[c][LIMIT_SHIFT-1:0] != '0)) && !(take && grant_tc == TC_W'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_q <= TC_W'(NUM_TC - 1);
      sel_onehot_q <= NUM_TC'(1) << (NUM_TC - 1);
      deficit_q <= '0;
      above_limit_q <= '1;
    end else begin
      sel_valid_q <= next_state.sel_valid;
      sel_q <= next_state.sel;
      sel_onehot_q <= next_state.sel_onehot;
      deficit_q <= next_state.deficit;
      above_limit_q <= next_above_limit;
    end
  end

  // Last prompt grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prompt_wait_q <= 1'b0;
      prompt_last_q <= TC_W'(NUM_TC - 1);
    end else begin
      prompt_wait_q <= grant_valid && prompt_offer && !gnt_ready_i;
      if (grant_valid && prompt_offer) begin
        prompt_last_q <= prompt_tc;
      end
    end
  end

  // Pause, builder ready, waiting grant, prompt flags and unpaused heads, one cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_q <= '0;
      builder_ready_q <= 1'b0;
      grant_wait_q <= 1'b0;
      prompt_q <= '0;
      fill_ready_q <= '0;
    end else begin
      pause_q <= pfc_i;
      builder_ready_q <= cnp_ready_i;
      grant_wait_q <= grant_valid && !gnt_ready_i;
      prompt_q <= head_prompt_i;
      fill_ready_q <= head_valid_i & ~pfc_i;
    end
  end

  // Statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_grants_o <= '0;
      stat_grant_bytes_o <= '0;
    end else begin
      stat_grants_o.valid <= take;
      stat_grants_o.tc <= grant_tc;
      stat_grants_o.amount <= BYTES_W'(1);
      stat_grant_bytes_o.valid <= take;
      stat_grant_bytes_o.tc <= grant_tc;
      stat_grant_bytes_o.amount <= BYTES_W'(grant_head.len);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{prm_i, glob_i};

  // Checks
`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_qp <= (1 << QPN_W))
    else $error("vg_txarb: QPN field too narrow for the configuration");
  end

  // The class of a waiting grant stays selected, or stays the prompt class for a prompt grant
  property p_grant_held;
    @(posedge clk_i) disable iff (!rst_ni) gnt_valid_o && !gnt_ready_i |=> (prompt_wait_q ?
        prompt_last_q : sel_q) == $past(
        gnt_o.tc
    ) && (gnt_valid_o ? $stable(
        gnt_o
    ) : !head_valid_i[$past(
        gnt_o.tc
    )] || pause_q[$past(
        gnt_o.tc
    )]);
  endproperty
  assert property (p_grant_held)
  else $error("vg_txarb: presented grant changed, or dropped without a pause or flush");

  property p_one_port;
    @(posedge clk_i) disable iff (!rst_ni) !(gnt_valid_o && cnp_valid_o);
  endproperty
  assert property (p_one_port)
  else $error("vg_txarb: grant and CNP request presented together");

  property p_no_paused_grant;
    @(posedge clk_i) disable iff (!rst_ni) gnt_valid_o |-> !pause_q[gnt_o.tc];
  endproperty
  assert property (p_no_paused_grant)
  else $error("vg_txarb: grant for a paused class");

  property p_no_paused_cnp;
    @(posedge clk_i) disable iff (!rst_ni) cnp_valid_o |-> !pause_q[cnp_o.tc];
  endproperty
  assert property (p_no_paused_cnp)
  else $error("vg_txarb: CNP request for a paused class");

  deficit_t fill_credit;

  always_comb begin
    fill_credit = '0;
    for (int c = 0; c < NUM_TC; c++) begin
      fill_credit |= fill_onehot[c] ? fill_state.deficit[c] : '0;
    end
  end

  property p_fill_positive;
    @(posedge clk_i) disable iff (!rst_ni) fill_offer && !sel_offer |-> fill_credit > 0;
  endproperty
  assert property (p_fill_positive)
  else $error("vg_txarb: fill-in grant from a class without deficit");

  // A waiting prompt grant holds the selection, and a prompt take charges a class the decision
  // may just have selected, so a spent selected class can also follow either
  property p_spent_after_fill;
    @(posedge clk_i) disable iff (!rst_ni) sel_valid_q && !sel_ready |-> $past(
        rst_ni && (take && !prompt_offer && !sel_offer || grant_valid && prompt_offer)
    );
  endproperty
  assert property (p_spent_after_fill)
  else $error("vg_txarb: selected class without deficit other than after a fill-in");

  // A held prompt grant stays presented even when a weight change has moved its limit
  property p_prompt_allowed;
    @(posedge clk_i) disable iff (!rst_ni) grant_valid && prompt_offer |-> prompt_wait_q ||
        above_limit_q[grant_tc] && prompt_q[grant_tc] && fill_ready_q[grant_tc];
  endproperty
  assert property (p_prompt_allowed)
  else $error("vg_txarb: prompt grant for a class that was not prompt or is too deep in debt");

  property p_prompt_holds_selection;
    @(posedge clk_i) disable iff (!rst_ni) rst_ni && take && prompt_offer && !prompt_is_sel && keep_idle |=> $stable(
        {sel_valid_q, sel_q}
    );
  endproperty
  assert property (p_prompt_holds_selection)
  else $error("vg_txarb: prompt take changed a selection that could go on");

  for (genvar c = 0; c < NUM_TC; c++) begin : g_deficit_check
    property p_deficit_bound;
      @(posedge clk_i) disable iff (!rst_ni)
        deficit_q[c] >= deficit_t'(DEFICIT_FLOOR) &&
        deficit_q[c] <= deficit_t'(255 << QUANTUM_SHIFT);
    endproperty
    assert property (p_deficit_bound)
    else $error("vg_txarb: deficit of class %0d out of range", c);

    property p_limit_flag;
      @(posedge clk_i) disable iff (!rst_ni) $past(
          rst_ni
      ) && $stable(
          weight_q[c]
      ) |-> above_limit_q[c] == ($past(
          deficit_q[c]
      ) > -deficit_t'({weight_q[c], LIMIT_SHIFT'(0)}) && !$past(
          take && grant_tc == TC_W'(c)
      ));
    endproperty
    assert property (p_limit_flag)
    else $error("vg_txarb: prompt limit flag of class %0d differs from its last deficit", c);

    property p_limit_safe;
      @(posedge clk_i) disable iff (!rst_ni) $past(
          rst_ni
      ) && $stable(
          weight_q[c]
      ) && above_limit_q[c] |-> deficit_q[c] > -deficit_t'({weight_q[c], LIMIT_SHIFT'(0)});
    endproperty
    assert property (p_limit_safe)
    else $error("vg_txarb: prompt limit flag of class %0d set with its deficit at the limit", c);

    property p_prompt_charge;
      @(posedge clk_i) disable iff (!rst_ni)
        rst_ni && take && prompt_offer && !prompt_is_sel && grant_tc == TC_W'(c) |=> deficit_q[c] == $past(
          idle_state.deficit[c]
      ) - deficit_t'($past(
          grant_head.len
      ));
    endproperty
    assert property (p_prompt_charge)
    else $error("vg_txarb: prompt take of class %0d charged the wrong amount", c);

    // Only the parked selected class may keep a credit without a head
    property p_headless_not_positive;
      @(posedge clk_i) disable iff (!rst_ni)
        rst_ni && !head_valid_i[c] && !(park && !grant_valid && sel_onehot_q[c]) |=>
        deficit_q[c] <= 0;
    endproperty
    assert property (p_headless_not_positive)
    else $error("vg_txarb: class %0d kept a positive deficit without a head", c);
  end

  // The sampled reset term keeps the edge that releases reset, whose flops still reset, out
  property p_park_kept;
    @(posedge clk_i) disable iff (!rst_ni)
      rst_ni && !grant_valid && park |=> sel_valid_q && $stable(
        sel_q
    );
  endproperty
  assert property (p_park_kept)
  else $error("vg_txarb: parked selection lost");

  property p_onehot_match;
    @(posedge clk_i) disable iff (!rst_ni) sel_onehot_q == NUM_TC'(1) << sel_q;
  endproperty
  assert property (p_onehot_match)
  else $error("vg_txarb: one-hot selection differs from the selected class");

  property p_weight_set;
    @(posedge clk_i) disable iff (!rst_ni) weight_q[sel_q] != '0;
  endproperty
  assert property (p_weight_set)
  else $error("vg_txarb: class weight of zero");

  property p_take_known;
    @(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {take_o, gnt_valid_o, cnp_valid_o}
    );
  endproperty
  assert property (p_take_known)
  else $error("vg_txarb: unknown handshake");
`endif

endmodule
