// Formal harness for the transmit arbiter at the proof size
module fv_txarb
  import vg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_TC-1:0] pfc_i,
    input logic [NUM_TC-1:0] head_valid_i,
    input vg_head_t [NUM_TC-1:0] head_i,
    input logic [NUM_TC-1:0] head_prompt_i,
    input logic cnp_valid_i,
    input vg_cnpreq_t cnp_i,
    input logic cnp_ready_i,
    input logic gnt_ready_i
);

  logic take;
  logic [TC_W-1:0] take_tc;
  logic cnp_ready_o;
  logic cnp_valid_o;
  vg_cnpreq_t cnp_o;
  logic gnt_valid_o;
  vg_grant_t gnt_o;
  vg_stat_inc_t stat_grants;
  vg_stat_inc_t stat_grant_bytes;

  // Fixed weights of 1 to 3 keep the deficit arithmetic constant-folded
  vg_class_param_t [NUM_TC-1:0] prm;
  vg_glob_param_t glob;

  for (genvar c = 0; c < NUM_TC; c++) begin : g_param
    always_comb begin
      prm[c] = CLASS_PARAM_RESET;
      prm[c].weight = 8'(1 + c % 3);
    end
  end

  assign glob = GLOB_PARAM_RESET;

  vg_txarb #(
      .CFG       (VG_CFG_PROOF),
      .head_t    (vg_head_t),
      .cnpreq_t  (vg_cnpreq_t),
      .grant_t   (vg_grant_t),
      .stat_inc_t(vg_stat_inc_t)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .prm_i             (prm),
      .glob_i            (glob),
      .pfc_i             (pfc_i),
      .head_valid_i      (head_valid_i),
      .head_i            (head_i),
      .head_prompt_i     (head_prompt_i),
      .take_o            (take),
      .take_tc_o         (take_tc),
      .cnp_valid_i       (cnp_valid_i),
      .cnp_ready_o       (cnp_ready_o),
      .cnp_i             (cnp_i),
      .cnp_valid_o       (cnp_valid_o),
      .cnp_ready_i       (cnp_ready_i),
      .cnp_o             (cnp_o),
      .gnt_valid_o       (gnt_valid_o),
      .gnt_ready_i       (gnt_ready_i),
      .gnt_o             (gnt_o),
      .stat_grants_o     (stat_grants),
      .stat_grant_bytes_o(stat_grant_bytes)
  );

  // Reset in the first cycle only
  logic started = 1'b0;
  logic [1:0] up_cycles;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb assume (rst_ni == started);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_cycles <= '0;
    end else if (up_cycles != 2'd3) begin
      up_cycles <= up_cycles + 2'd1;
    end
  end

  // The notification point holds a request from its first cycle at the port until it is taken
  always_ff @(posedge clk_i) begin
    if (started && $past(rst_ni) && $past(cnp_valid_o && !cnp_ready_o)) begin
      assume (cnp_valid_i && cnp_i == $past(cnp_i));
    end
  end

  // Port history
  logic [NUM_TC-1:0] pause_q;
  logic [NUM_TC-1:0] pause_qq;
  logic builder_ready_q;
  logic grant_wait_q;
  logic [TC_W-1:0] grant_tc_q;
  logic [NUM_TC-1:0] head_valid_q;

  always_ff @(posedge clk_i) begin
    pause_q <= pfc_i;
    pause_qq <= pause_q;
    builder_ready_q <= cnp_ready_i;
    grant_wait_q <= gnt_valid_o && !gnt_ready_i;
    grant_tc_q <= gnt_o.tc;
    head_valid_q <= head_valid_i;
  end

  logic cnp_due;
  logic grant_due;
  logic fill_due;
  logic held_due;
  logic withdrawal;

  assign cnp_due = cnp_valid_i && !pause_q[cnp_i.tc] && builder_ready_q && !grant_wait_q;
  assign held_due = grant_wait_q && head_valid_i[grant_tc_q] && !pause_q[grant_tc_q];

  // A waiting grant whose class is paused or has lost its head is withdrawn
  assign withdrawal = grant_wait_q && !held_due;

  // A fill-in that spent its class's deficit, or a prompt take that charged a kept selected
  // class to zero or below, leaves the cycle after it empty when no class of the fill-in set
  // reaches a positive deficit with one visit
  assign grant_due = !cnp_valid_o && (head_valid_i != '0) && (head_valid_i == head_valid_q) &&
                     ((head_valid_i & (pause_q | pause_qq)) == '0) &&
                     !(!dut.sel_ready && dut.fill_candidates == '0);

  // Some class shows an unpaused head in this cycle and the last, and one visit turns its
  // deficit positive, while no class lost its head and no grant is withdrawn
  assign fill_due = !cnp_valid_o && !withdrawal &&
                    (head_valid_i & head_valid_q & ~pause_q & dut.one_visit) != '0 &&
                    (head_valid_q & ~head_valid_i) == '0;

  // Prompt grants
  // The prompt class is modelled from the port history and the deficits, and the state a
  // prompt take leaves is compared with the decision of a cycle without a grant, made from
  // the state before it.
  // The prompt limit is two quanta, and a prompt take from just above it can go one longest
  // packet less one further
  localparam int DEFICIT_W = 23;

  function automatic int prompt_limit(input int c);
    return -2 * (1 + c % 3) * 4096;
  endfunction

  logic [NUM_TC-1:0] prompt_q;
  logic [NUM_TC-1:0] limit_ok;
  // The limit is seen a cycle late, and a class taken in a cycle is held back in the next
  logic [NUM_TC-1:0] limit_seen_q;
  logic [NUM_TC-1:0] prompt_candidates;
  logic prompt_wait_q;
  logic [TC_W-1:0] prompt_last_q;
  logic prompt_found;
  logic [TC_W-1:0] prompt_tc;
  logic prompt_due;
  logic prompt_taken_q;
  logic [TC_W-1:0] prompt_taken_tc_q;
  logic [LEN_W-1:0] prompt_taken_len_q;
  logic [NUM_TC-1:0] head_taken_q;
  logic signed [DEFICIT_W-1:0] deficit_before[NUM_TC];
  logic [NUM_TC-1:0] parked_q;
  logic [NUM_TC-1:0] credited_debt;

  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      limit_ok[c] = int'(dut.deficit_q[c]) > prompt_limit(c);
    end
    prompt_candidates = prompt_q & head_valid_q & ~pause_q & limit_seen_q;
    prompt_found = 1'b0;
    prompt_tc = '0;
    if (prompt_wait_q) begin
      prompt_found = 1'b1;
      prompt_tc = prompt_last_q;
    end else if (!grant_wait_q) begin
      for (int step = 1; step <= NUM_TC; step++) begin
        if (!prompt_found && prompt_candidates[TC_W'(prompt_last_q+TC_W'(step))]) begin
          prompt_found = 1'b1;
          prompt_tc = TC_W'(prompt_last_q + TC_W'(step));
        end
      end
    end
  end

  assign prompt_due = prompt_found && head_valid_i[prompt_tc] && !pause_q[prompt_tc] &&
                      !cnp_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prompt_q <= '0;
      prompt_wait_q <= 1'b0;
      prompt_last_q <= TC_W'(NUM_TC - 1);
      prompt_taken_q <= 1'b0;
      parked_q <= '0;
      limit_seen_q <= '1;
    end else begin
      prompt_q <= head_prompt_i;
      for (int c = 0; c < NUM_TC; c++) begin
        limit_seen_q[c] <= limit_ok[c] && !(take && gnt_o.tc == TC_W'(c));
      end
      prompt_wait_q <= prompt_due && !gnt_ready_i;
      if (prompt_due) prompt_last_q <= prompt_tc;
      // The take is recorded from the port, so the charge checks below are one step deep.
      // prompt_granted and prompt_only_due tie it to the modelled prompt class.
      prompt_taken_q <= take && dut.prompt_offer && !dut.prompt_is_sel;
      for (int c = 0; c < NUM_TC; c++) begin
        parked_q[c] <= !gnt_valid_o && (head_valid_i & ~pause_q) == '0 && !head_valid_i[c] &&
                       dut.sel_q == TC_W'(c);
      end
    end
  end

  // Decision of a cycle without a grant
  // Sums are two bits wider than the deficit, so six visits from the floor cannot wrap.
  localparam int SUM_W = DEFICIT_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic [NUM_TC-1:0] eligible;
  logic keep;
  logic [2:0] rounds[NUM_TC];
  logic [2:0] fewest;
  logic [TC_W-1:0] place[NUM_TC];
  logic next_found;
  logic [TC_W-1:0] next_tc;
  logic [2:0] visits;
  sum_t kept[NUM_TC];
  sum_t credited[NUM_TC][7];
  sum_t decided[NUM_TC];
  logic decided_valid;
  logic [TC_W-1:0] decided_tc;
  logic decided_valid_q;
  logic [TC_W-1:0] decided_tc_q;
  sum_t decided_q[NUM_TC];

  always_comb begin
    eligible = head_valid_i & ~pause_q;
    keep = dut.sel_valid_q && eligible[dut.sel_q] && dut.deficit_q[dut.sel_q] > 0;

    // Rounds each class needs, six at most
    fewest = 3'd6;
    for (int c = 0; c < NUM_TC; c++) begin
      kept[c]  = SUM_W'(dut.deficit_q[c]);
      place[c] = TC_W'(c) - dut.sel_q - TC_W'(1);
      for (int k = 0; k <= 6; k++) begin
        credited[c][k] = kept[c] + SUM_W'(k * (1 + c % 3) * 4096);
      end
      rounds[c] = 3'd6;
      for (int k = 5; k >= 1; k--) begin
        if (credited[c][k] > 0) rounds[c] = 3'(k);
      end
      if (kept[c] > 0) rounds[c] = 3'd1;
      if (eligible[c] && rounds[c] < fewest) fewest = rounds[c];
    end

    // First class after the selected one that needs the fewest rounds
    next_found = 1'b0;
    next_tc = dut.sel_q;
    for (int step = 1; step <= NUM_TC; step++) begin
      if (!next_found && eligible[TC_W'(dut.sel_q+TC_W'(step))] &&
          rounds[TC_W'(dut.sel_q+TC_W'(step))] == fewest) begin
        next_found = 1'b1;
        next_tc = TC_W'(dut.sel_q + TC_W'(step));
      end
    end

    // Classes up to the new one get all the rounds, the rest one fewer, and a class without a
    // head never goes above zero
    decided_valid = keep || next_found;
    decided_tc = keep ? dut.sel_q : next_tc;
    for (int c = 0; c < NUM_TC; c++) begin
      visits = place[c] <= place[next_tc] ? fewest : fewest - 3'd1;
      if (!head_valid_i[c]) begin
        decided[c] = kept[c] > 0 ? '0 : kept[c];
        if (!keep && next_found && kept[c] <= 0) begin
          decided[c] = credited[c][visits] > 0 ? '0 : credited[c][visits];
        end
      end else if (!keep && eligible[c] && kept[c] <= 0) begin
        decided[c] = credited[c][visits];
      end else begin
        decided[c] = kept[c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    prompt_taken_tc_q <= gnt_o.tc;
    prompt_taken_len_q <= gnt_o.len;
    head_taken_q <= head_valid_i;
    decided_valid_q <= decided_valid;
    decided_tc_q <= decided_tc;
    decided_q <= decided;
    for (int c = 0; c < NUM_TC; c++) deficit_before[c] <= dut.deficit_q[c];
  end

  // A class without a head and in debt whose deficit rose, which only a decision's visits do
  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      credited_debt[c] = !head_taken_q[c] && deficit_before[c] < 0 &&
                         dut.deficit_q[c] > deficit_before[c];
    end
  end

  // Checks
  always_ff @(posedge clk_i) begin
    if (rst_ni && up_cycles != '0) begin
      no_grant_paused : assert (!gnt_valid_o || !pause_q[gnt_o.tc]);
      grant_is_head :
      assert (!gnt_valid_o || (head_valid_i[gnt_o.tc] &&
                                               gnt_o.qpn == head_i[gnt_o.tc].qpn &&
                                               gnt_o.len == head_i[gnt_o.tc].len));
      one_offer : assert (!(cnp_valid_o && gnt_valid_o));
      cnp_allowed : assert (!cnp_valid_o || (cnp_due && cnp_o == cnp_i));
      cnp_first : assert (!cnp_due || cnp_valid_o);
      cnp_handshake : assert ((cnp_valid_i && cnp_ready_o) == (cnp_valid_o && cnp_ready_i));
      take_is_transfer : assert (take == (gnt_valid_o && gnt_ready_i));
      take_class : assert (!take || take_tc == gnt_o.tc);
      grant_held : assert (!held_due || cnp_valid_o || (gnt_valid_o && gnt_o.tc == grant_tc_q));
      grant_withdrawn : assert (!withdrawal || !gnt_valid_o);
      prompt_granted : assert (!prompt_due || (gnt_valid_o && gnt_o.tc == prompt_tc));
      prompt_only_due : assert (!(gnt_valid_o && dut.prompt_offer) || prompt_due);
      prompt_allowed :
      assert (!(gnt_valid_o && dut.prompt_offer) || prompt_wait_q ||
              (prompt_q[gnt_o.tc] && limit_ok[gnt_o.tc] && dut.above_limit_q[gnt_o.tc]));

      // Induction invariants
      // The induction step starts from any state, so we tie the harness's copies of the port
      // history to the arbiter's registers and the registered weights to their fixed values.
      copy_pause : assert (pause_q == dut.pause_q);
      copy_builder_ready : assert (builder_ready_q == dut.builder_ready_q);
      copy_grant_wait : assert (grant_wait_q == dut.grant_wait_q);
      copy_prompt : assert (prompt_q == dut.prompt_q);
      copy_fill_set : assert ((head_valid_q & ~pause_q) == dut.fill_ready_q);
      copy_prompt_wait :
      assert (prompt_wait_q == dut.prompt_wait_q && prompt_last_q == dut.prompt_last_q);
      selection_onehot : assert (dut.sel_onehot_q == NUM_TC'(1) << dut.sel_q);
      for (int c = 0; c < NUM_TC; c++) begin
        assert (dut.weight_q[c] == 8'(1 + c % 3) &&
                dut.triple_weight_q[c] == 10'(3 * (1 + c % 3)) &&
                dut.five_weight_q[c] == 11'(5 * (1 + c % 3)) &&
                dut.minus_weight_q[c] == -11'(1 + c % 3));
      end
      // A waiting prompt grant keeps its class above the limit, and any other waiting grant
      // belongs to the selected class with its deficit above zero
      held_prompt_limit :
      assert (!prompt_wait_q || (grant_wait_q && dut.above_limit_q[prompt_last_q]));
      held_grant_class :
      assert (!grant_wait_q || (prompt_wait_q ? prompt_last_q == grant_tc_q :
                                dut.sel_valid_q && dut.sel_q == grant_tc_q &&
                                dut.deficit_q[grant_tc_q] > 0));

      // Deficit range, prompt limit flag, no credit kept without a head
      for (int c = 0; c < NUM_TC; c++) begin
        assert (int'(dut.deficit_q[c]) >= prompt_limit(
            c
        ) - (1 << LEN_W) + 2 && int'(dut.deficit_q[c]) <= (1 + c % 3) * 4096);
        assert (dut.above_limit_q[c] == limit_seen_q[c]);
        assert (!dut.above_limit_q[c] || limit_ok[c]);
        assert (head_taken_q[c] || parked_q[c] || int'(dut.deficit_q[c]) <= 0);
      end
      if (prompt_taken_q) begin
        prompt_decision : assert (dut.sel_valid_q == decided_valid_q && dut.sel_q == decided_tc_q);
        // The prompt class is charged after the credits, the others get only the credits
        for (int c = 0; c < NUM_TC; c++) begin
          if (TC_W'(c) == prompt_taken_tc_q) begin
            // The charge is compared in the deficit's own width, because the engine then needs
            // no range invariant for it. The range check above rules out a wrap.
            assert (dut.deficit_q[c] == DEFICIT_W'(decided_q[c]) - DEFICIT_W'(prompt_taken_len_q));
          end else begin
            assert (SUM_W'(dut.deficit_q[c]) == decided_q[c]);
          end
        end
      end
    end
    if (rst_ni && up_cycles == 2'd3) begin
      no_idle_cycle : assert (!grant_due || gnt_valid_o);
      no_idle_fill : assert (!fill_due || gnt_valid_o);
    end
  end

  // Reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_grant_taken : cover (take && gnt_o.tc == 3'd5);
      cover_cnp_sent : cover (cnp_valid_o && cnp_ready_i);
      cover_withdrawn : cover (grant_wait_q && !gnt_valid_o && !cnp_valid_o);
      cover_back_to_back : cover (take && grant_wait_q == 1'b0 && $past(take));
      cover_fill_in : cover (take && dut.fill_offer && !dut.sel_offer && !dut.prompt_offer);
      cover_prompt_grant : cover (take && dut.prompt_offer);
      cover_prompt_waits : cover (gnt_valid_o && !gnt_ready_i && dut.prompt_offer);
      cover_debt_credited : cover (credited_debt != '0);
    end
  end

endmodule
