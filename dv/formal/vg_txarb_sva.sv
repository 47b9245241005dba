// Arbiter rules as concurrent assertions, bound into vg_txarb
module vg_txarb_sva
  import vg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_TC-1:0] pfc_i,
    input logic [NUM_TC-1:0] head_valid_i,
    input vg_head_t [NUM_TC-1:0] head_i,
    input logic [NUM_TC-1:0] head_prompt_i,
    input logic take_o,
    input logic [TC_W-1:0] take_tc_o,
    input logic cnp_valid_i,
    input logic cnp_ready_o,
    input vg_cnpreq_t cnp_i,
    input logic cnp_valid_o,
    input logic cnp_ready_i,
    input vg_cnpreq_t cnp_o,
    input logic gnt_valid_o,
    input logic gnt_ready_i,
    input vg_grant_t gnt_o,
    input logic sel_valid_q,
    input logic sel_ready,
    input logic [NUM_TC-1:0] fill_candidates,
    input logic [NUM_TC-1:0] one_visit,
    input logic [TC_W-1:0] sel_q,
    input logic [NUM_TC-1:0][22:0] deficit_q,
    input logic [NUM_TC-1:0] above_limit_q,
    input logic [NUM_TC-1:0][7:0] weight_q,
    input logic prompt_offer
);

  logic [1:0] up_cycles;
  logic [NUM_TC-1:0] pause_q;
  logic [NUM_TC-1:0] pause_qq;
  logic builder_ready_q;
  logic grant_wait_q;
  logic [TC_W-1:0] grant_tc_q;
  logic [NUM_TC-1:0] head_valid_q;
  logic cnp_due;
  logic withdrawal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) up_cycles <= '0;
    else if (up_cycles != 2'd3) up_cycles <= up_cycles + 2'd1;
  end

  always_ff @(posedge clk_i) begin
    pause_q <= pfc_i;
    pause_qq <= pause_q;
    builder_ready_q <= cnp_ready_i;
    grant_wait_q <= gnt_valid_o && !gnt_ready_i;
    grant_tc_q <= gnt_o.tc;
    head_valid_q <= head_valid_i;
  end

  assign cnp_due = cnp_valid_i && !pause_q[cnp_i.tc] && builder_ready_q && !grant_wait_q;
  assign withdrawal = grant_wait_q && (!head_valid_i[grant_tc_q] || pause_q[grant_tc_q]);

  // Prompt class from the port history and the deficits
  logic [NUM_TC-1:0] prompt_q;
  logic [NUM_TC-1:0] limit_ok;
  logic [NUM_TC-1:0] prompt_candidates;
  logic prompt_wait_q;
  logic [TC_W-1:0] prompt_last_q;
  logic prompt_found;
  logic [TC_W-1:0] prompt_tc;
  logic prompt_due;

  // The limit is seen a cycle late, and a class taken in a cycle is held back in the next
  logic [NUM_TC-1:0] limit_seen_q;

  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      limit_ok[c] = $signed(deficit_q[c]) > -2 * int'(weight_q[c]) * 4096;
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
      limit_seen_q <= '1;
    end else begin
      prompt_q <= head_prompt_i;
      for (int c = 0; c < NUM_TC; c++) begin
        limit_seen_q[c] <= limit_ok[c] && !(take_o && take_tc_o == TC_W'(c));
      end
      prompt_wait_q <= prompt_due && !gnt_ready_i;
      if (prompt_due) prompt_last_q <= prompt_tc;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || up_cycles == '0); no_grant_paused :
  assert property (gnt_valid_o |-> !pause_q[gnt_o.tc])
  else $error("vg_txarb_sva: grant to a class paused in the previous cycle");

  grant_is_head :
  assert property (gnt_valid_o |-> head_valid_i[gnt_o.tc] && gnt_o.qpn == head_i[gnt_o.tc].qpn &&
                   gnt_o.len == head_i[gnt_o.tc].len)
  else $error("vg_txarb_sva: grant without a head of its class");

  one_offer :
  assert property (!(cnp_valid_o && gnt_valid_o))
  else $error("vg_txarb_sva: CNP request and grant in one cycle");

  cnp_allowed :
  assert property (cnp_valid_o |-> cnp_due && cnp_o == cnp_i)
  else $error("vg_txarb_sva: CNP request presented against the rules");

  cnp_first :
  assert property (cnp_due |-> cnp_valid_o)
  else $error("vg_txarb_sva: waiting CNP request not presented");

  cnp_handshake :
  assert property ((cnp_valid_i && cnp_ready_o) == (cnp_valid_o && cnp_ready_i))
  else $error("vg_txarb_sva: CNP handshake not passed through");

  take_is_transfer :
  assert property (take_o == (gnt_valid_o && gnt_ready_i) && (take_o -> take_tc_o == gnt_o.tc))
  else $error("vg_txarb_sva: take differs from the grant handshake");

  grant_held :
  assert property (grant_wait_q && head_valid_i[grant_tc_q] && !pause_q[grant_tc_q] |->
                   cnp_valid_o || (gnt_valid_o && gnt_o.tc == grant_tc_q))
  else $error("vg_txarb_sva: waiting grant dropped");

  grant_withdrawn :
  assert property (withdrawal |-> !gnt_valid_o)
  else $error("vg_txarb_sva: withdrawn grant replaced by another");

  no_idle_cycle :
  assert property (up_cycles == 2'd3 && !cnp_valid_o && head_valid_i != '0 &&
                   head_valid_i == head_valid_q && (head_valid_i & (pause_q | pause_qq)) == '0 &&
                   !(!sel_ready && fill_candidates == '0) |-> gnt_valid_o)
  else $error("vg_txarb_sva: no grant although a class is eligible");

  no_idle_fill :
  assert property (up_cycles == 2'd3 && !cnp_valid_o && !withdrawal &&
                   (head_valid_i & head_valid_q & ~pause_q & one_visit) != '0 &&
                   (head_valid_q & ~head_valid_i) == '0 |-> gnt_valid_o)
  else $error("vg_txarb_sva: no fill-in grant although a class kept an unpaused head");

  prompt_granted :
  assert property (prompt_due |-> gnt_valid_o && gnt_o.tc == prompt_tc)
  else $error("vg_txarb_sva: prompt class not granted ahead of the round");

  prompt_only_due :
  assert property (gnt_valid_o && prompt_offer |-> prompt_due)
  else $error("vg_txarb_sva: prompt grant where none was due");

  prompt_allowed :
  assert property (gnt_valid_o && prompt_offer && !prompt_wait_q |->
                   prompt_q[gnt_o.tc] && limit_ok[gnt_o.tc] && above_limit_q[gnt_o.tc])
  else $error("vg_txarb_sva: prompt grant for a class not prompt or too deep in debt");

  // Decision of a cycle without a grant, as a prompt take is followed by it
  logic [NUM_TC-1:0] eligible;
  logic keep;
  logic [2:0] rounds[NUM_TC];
  logic [2:0] fewest;
  logic [TC_W-1:0] next_tc;
  logic [TC_W-1:0] place[NUM_TC];
  logic next_found;
  logic decided_valid;
  logic [TC_W-1:0] decided_tc;
  int quantum[NUM_TC];
  int kept[NUM_TC];
  int decided[NUM_TC];
  int visits;

  always_comb begin
    eligible = head_valid_i & ~pause_q;
    keep = sel_valid_q && eligible[sel_q] && $signed(deficit_q[sel_q]) > 0;

    // Rounds each class needs, six at most
    fewest = 3'd6;
    for (int c = 0; c < NUM_TC; c++) begin
      quantum[c] = int'(weight_q[c]) * 4096;
      kept[c] = int'($signed(deficit_q[c]));
      place[c] = TC_W'(c) - sel_q - TC_W'(1);
      rounds[c] = 3'd6;
      for (int k = 5; k >= 1; k--) begin
        if (kept[c] + k * quantum[c] > 0) rounds[c] = 3'(k);
      end
      if (kept[c] > 0) rounds[c] = 3'd1;
      if (eligible[c] && rounds[c] < fewest) fewest = rounds[c];
    end

    // First class in the visiting order with the fewest rounds
    next_found = 1'b0;
    next_tc = sel_q;
    for (int step = 1; step <= NUM_TC; step++) begin
      if (!next_found && eligible[TC_W'(sel_q+TC_W'(step))] &&
          rounds[TC_W'(sel_q+TC_W'(step))] == fewest) begin
        next_found = 1'b1;
        next_tc = TC_W'(sel_q + TC_W'(step));
      end
    end

    decided_valid = keep || next_found;
    decided_tc = keep ? sel_q : next_tc;
    for (int c = 0; c < NUM_TC; c++) begin
      visits = place[c] <= place[next_tc] ? int'(fewest) : int'(fewest) - 1;
      if (!head_valid_i[c]) begin
        decided[c] = kept[c] > 0 ? '0 : kept[c];
        if (!keep && next_found && kept[c] <= 0) begin
          decided[c] = kept[c] + visits * quantum[c] > 0 ? '0 : kept[c] + visits * quantum[c];
        end
      end else if (!keep && eligible[c] && kept[c] <= 0) begin
        decided[c] = kept[c] + visits * quantum[c];
      end else begin
        decided[c] = kept[c];
      end
    end
  end

  // A prompt take keeps a selection that can go on and otherwise makes the next decision. The
  // prompt class is charged after the credits, and the others get only the credits. A prompt
  // take of the selected class itself is that class's own grant and is not checked here.
  logic prompt_taken_q;
  logic [TC_W-1:0] prompt_taken_tc_q;
  logic [LEN_W-1:0] prompt_taken_len_q;
  logic decided_valid_q;
  logic [TC_W-1:0] decided_tc_q;
  int decided_q[NUM_TC];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prompt_taken_q <= 1'b0;
    else prompt_taken_q <= prompt_due && gnt_ready_i && !(sel_valid_q && sel_q == prompt_tc);
  end

  always_ff @(posedge clk_i) begin
    prompt_taken_tc_q <= prompt_tc;
    prompt_taken_len_q <= head_i[prompt_tc].len;
    decided_valid_q <= decided_valid;
    decided_tc_q <= decided_tc;
    decided_q <= decided;
  end

  prompt_decision :
  assert property (prompt_taken_q |-> sel_valid_q == decided_valid_q && sel_q == decided_tc_q)
  else $error("vg_txarb_sva: prompt take not followed by the decision without a grant");

  for (genvar c = 0; c < NUM_TC; c++) begin : g_class
    prompt_charged :
    assert property (prompt_taken_q && prompt_taken_tc_q == TC_W'(c) |->
                     deficit_q[c] == 23'(decided_q[c] - int'(prompt_taken_len_q)))
    else $error("vg_txarb_sva: prompt take of class %0d charged the wrong amount", c);

    prompt_others_credited :
    assert property (prompt_taken_q && prompt_taken_tc_q != TC_W'(c) |-> int'($signed(
        deficit_q[c]
    )) == decided_q[c])
    else $error("vg_txarb_sva: prompt take left class %0d other than the decision credits it", c);

    deficit_range :
    assert property ($signed(
        deficit_q[c]
    ) >= -2 * int'(weight_q[c]) * 4096 - (1 << LEN_W) + 2 && $signed(
        deficit_q[c]
    ) <= int'(weight_q[c]) * 4096)
    else $error("vg_txarb_sva: deficit of class %0d out of range", c);

    limit_flag :
    assert property (above_limit_q[c] == limit_seen_q[c])
    else $error("vg_txarb_sva: prompt limit flag of class %0d differs from its last deficit", c);

    limit_safe :
    assert property ($stable(weight_q[c]) && above_limit_q[c] |-> limit_ok[c])
    else $error("vg_txarb_sva: prompt limit flag of class %0d set at the limit", c);

    // Only a parked selected class may keep a credit without a head
    headless_not_positive :
    assert property (!head_valid_i[c] &&
                     !(!gnt_valid_o && (head_valid_i & ~pause_q) == '0 && sel_q == TC_W'(c)) |=>
                     $signed(
        deficit_q[c]
    ) <= 0)
    else $error("vg_txarb_sva: class %0d kept a positive deficit without a head", c);
  end

endmodule
