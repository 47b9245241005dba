// Transmit-path tests for arbitration under pause, negative corrections and the last-CNP wrap

class vg_tx_defect_tests extends vg_tx_tests;

  // Slack beyond one quantum for the share over the whole unpaused window, which starts and
  // ends inside rounds
  localparam int unsigned WINDOW_SLACK_BYTES = 16_383;

  // Prompt grants stop at a debt of this many quanta of the class (section Arbitration)
  localparam int unsigned PROMPT_QUANTA = 2;

  // The arbitration self-test counts breaches here instead of failing the run
  bit arb_quiet;
  int unsigned arb_breaches;

  // Accepted grants of the unpaused phase, in order
  int unsigned grant_tc[$];
  int unsigned grant_len[$];

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_arb_pause": test_arb_pause();
      "tx_adj_negative": test_adj_negative();
      "tx_np_scrub": test_np_scrub();
      "tx_arb_check_selftest": test_arb_check_selftest();
      default: handled = 1'b0;
    endcase
    if (!handled) begin
      super.run(name, handled);
      return;
    end
    if (expect_fd != 0) $fclose(expect_fd);
    if (marks_fd != 0) $fclose(marks_fd);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Arbitration bounds
  function void arb_breach(string msg);
    if (arb_quiet) arb_breaches++;
    else st.error(msg);
  endfunction

  // Classes that may be prompt. The ports do not show departures, so we take the worst case
  // the specification allows: a DCQCN or static class can hold a QP that waits for its
  // departure, and an unlimited class cannot, since its backlogged QPs are eligible at once.
  // The tests set the modes before they create QPs, so no QP is left in the calendar.
  function logic [7:0] prompt_capable();
    logic [7:0] mask;
    for (int c = 0; c < 8; c++) mask[c] = regs.class_params(c).mode != vg_pkg::MODE_UNLIMITED;
    return mask;
  endfunction

  function longint unsigned prompt_limit(int unsigned weight);
    return longint'(PROMPT_QUANTA) * weight * 4096;
  endfunction

  // Service bound W_c = r_c x S_c + (r_c + 1) x P_c of a class that stays unpaused with a
  // head. A visit of another class j takes ceil(q_j / l_j) grants and one lost cycle, and a
  // prompt class j takes at most ceil(2 x q_j / l_j) prompt grants between two credits. D_c
  // in r_c = ceil((L_c + D_c) / q_c) is 2 x q_c whenever c may be prompt, because the ports do
  // not show whether its last grant was a prompt one.
  function longint unsigned service_bound(int unsigned c, int unsigned weights[8],
                                          int unsigned shortest[8], int unsigned longest_c,
                                          logic [7:0] prompt);
    longint unsigned quantum = longint'(weights[c]) * 4096;
    longint unsigned debt = prompt[c] ? prompt_limit(weights[c]) : 0;
    longint unsigned rounds = (longest_c + debt + quantum - 1) / quantum;
    longint unsigned round_cycles = 0, prompt_grants = 0;
    for (int j = 0; j < 8; j++)
    if (j != c) begin
      longint unsigned q = longint'(weights[j]) * 4096;
      round_cycles += (q + shortest[j] - 1) / shortest[j] + 1;
      if (prompt[j]) prompt_grants += (prompt_limit(weights[j]) + shortest[j] - 1) / shortest[j];
    end
    return rounds * round_cycles + (rounds + 1) * prompt_grants;
  endfunction

  function void check_service(int unsigned c, longint unsigned waited, longint unsigned bound);
    if (waited > bound)
      arb_breach($sformatf(
                 "class %0d waited %0d unpaused cycles for a grant, bound %0d", c, waited, bound));
  endfunction

  // Whole-round error allowed to class c: its longest packet less one byte, widened by two
  // quanta when c may be prompt (section Byte share bound)
  function longint share_slack(int unsigned c, int unsigned weight, int unsigned longest,
                               logic [7:0] prompt);
    return longint'(longest) - 1 + (prompt[c] ? longint'(prompt_limit(weight)) : 0);
  endfunction

  // First grant of each visit of class lead. A prompt grant of another class inside the visit
  // does not end it, so grants of classes that may be prompt are passed over when looking
  // back for the class granted before.
  function void visit_starts(int unsigned lead, logic [7:0] prompt, ref int unsigned starts[$]);
    int earlier = -1;
    starts.delete();
    foreach (grant_tc[i]) begin
      if (grant_tc[i] == lead && earlier >= 0 && earlier != lead) starts.push_back(i);
      if (!prompt[grant_tc[i]]) earlier = grant_tc[i];
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Every class backlogged with 64-byte payloads under random pauses for 1.2 ms
  task automatic test_arb_pause();
    int unsigned weights[8] = '{255, 1, 255, 3, 64, 1, 128, 17};
    int unsigned shortest[8] = '{8{WIRE_64}};
    int unsigned qpns[$];
    longint unsigned bytes[8], unpaused[8], grants[8], wait_now[8], wait_worst[8], bound[8];
    logic [7:0] pause_history[2];
    logic [7:0] prompt;
    longint unsigned run_cycles = longint'(1_200_000.0 / NS_PER_CYCLE);
    real rate_sum = 0.0;
    int unsigned weight_sum = 0;

    bring_up();
    for (int c = 0; c < 8; c++) begin
      logic [31:0] ctrl = regs.CTRL_RESET;
      ctrl[1:0]   = 2'(vg_pkg::MODE_UNLIMITED);
      ctrl[31:24] = 8'(weights[c]);
      env.write_shadow(regs.class_addr(c, regs.CTRL), ctrl);
      weight_sum += weights[c];
    end
    env.commit_expect(vg_pkg::ST_OK);
    prompt = prompt_capable();
    for (int c = 0; c < 8; c++) create_range(100 + 16 * c, 16, c, qpns);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_64}, 3);
    env.wait_cycles(2000);
    for (int c = 0; c < 8; c++) begin
      bound[c] = service_bound(c, weights, shortest, WIRE_64, prompt);
      bytes[c] = 0;
      unpaused[c] = 0;
      grants[c] = 0;
      wait_now[c] = 0;
      wait_worst[c] = 0;
    end
    foreach (pause_history[i]) pause_history[i] = '0;

    // Rounds of 60,000 cycles. In the first 6,000 every class is paused about once per 1,500
    // cycles for about 40 cycles, and a class being granted is paused one time in 50
    // besides, so pauses find the selected class with its deficit still positive. In the
    // rest only the classes below weight 255 are paused at random, so the weight-255
    // classes stay unpaused for longer than their service bound.
    for (longint unsigned i = 0; i < run_cycles; i++) begin
      bit pressure = i % 60_000 < 6_000;
      @(posedge vif.clk);
      if (vif.cycle % 10_000 == 0) st.progress();
      for (int c = 0; c < 8; c++)
      if (env.mac.pause[c])
        env.mac.pause[c] = $urandom_range(39, 0) != 0 || (!pressure && weights[c] == 255);
      else if ((pressure || weights[c] != 255) && $urandom_range(1499, 0) == 0)
        env.mac.pause[c] = 1'b1;
      if (pressure && vif.gnt_valid && vif.gnt_ready && $urandom_range(49, 0) == 0)
        env.mac.pause[vif.gnt.tc] = 1'b1;
      pause_history[1] = pause_history[0];
      pause_history[0] = vif.pfc_pause;
      for (int c = 0; c < 8; c++) begin
        // The bound's interval needs the pause bit low from the cycle before, and counts
        // only cycles with the transport ready and no CNP request presented
        bit open = !pause_history[0][c] && !pause_history[1][c];
        bit counted = vif.gnt_ready && !vif.cnp_valid;
        if (!vif.pfc_pause[c]) unpaused[c]++;
        if (vif.gnt_valid && vif.gnt_ready && vif.gnt.tc == c) begin
          bytes[c] += vif.gnt.len;
          grants[c]++;
          wait_now[c] = 0;
        end else if (!open) wait_now[c] = 0;
        else if (counted) begin
          wait_now[c]++;
          if (wait_now[c] > wait_worst[c]) wait_worst[c] = wait_now[c];
        end
      end
    end
    env.mac.pause = '0;

    for (int c = 0; c < 8; c++)
      if (unpaused[c] != 0) rate_sum += real'(bytes[c]) / real'(unpaused[c]);
    for (int c = 0; c < 8; c++) begin
      real rate = unpaused[c] != 0 ? real'(bytes[c]) / real'(unpaused[c]) : 0.0;
      $display(
          "MEASURED: class %0d weight %0d: %0d grants, %0d bytes in %0d unpaused cycles, share %0.4f over unpaused time against weight share %0.4f, longest unpaused wait %0d cycles (bound %0d)",
          c, weights[c], grants[c], bytes[c], unpaused[c], rate_sum > 0.0 ? rate / rate_sum : 0.0,
          real'(weights[c]) / real'(weight_sum), wait_worst[c], bound[c]);
      check_service(c, wait_worst[c], bound[c]);
      if (grants[c] == 0) st.error($sformatf("class %0d was never granted", c));
    end

    // No pause and 4,194-byte packets for about 45 rounds: every class must get its weight
    // share of the bytes within one quantum and 16,383 bytes, and over the whole rounds
    // within one packet less one byte (both widened by the prompt limit for a class that may
    // be prompt)
    foreach (qpns[i]) keep_pattern[qpns[i]] = '{WIRE_4K};
    env.wait_cycles(2000);
    for (int c = 0; c < 8; c++) bytes[c] = 0;
    grant_tc.delete();
    grant_len.delete();
    repeat (32_000) begin
      @(posedge vif.clk);
      if (vif.gnt_valid && vif.gnt_ready) begin
        bytes[vif.gnt.tc] += vif.gnt.len;
        grant_tc.push_back(vif.gnt.tc);
        grant_len.push_back(vif.gnt.len);
      end
    end
    check_round_shares(weights, WIRE_4K, prompt);
    begin
      longint unsigned total = 0;
      real rounds;
      foreach (bytes[c]) total += bytes[c];
      rounds = real'(total) / (real'(weight_sum) * 4096.0);
      for (int c = 0; c < 8; c++) begin
        real expected = rounds * real'(weights[c]) * 4096.0;
        real debt = prompt[c] ? real'(prompt_limit(weights[c])) : 0.0;
        real slack = real'(weights[c]) * 4096.0 + real'(WINDOW_SLACK_BYTES) + debt;
        $display(
            "MEASURED: unpaused, class %0d weight %0d: %0d bytes, %0.0f at its weight share over %0.1f rounds (tolerance %0.0f)",
            c, weights[c], bytes[c], expected, rounds, slack);
        if (real'(bytes[c]) < expected - slack || real'(bytes[c]) > expected + slack)
          arb_breach($sformatf(
                     "class %0d got %0d bytes with no pause, its weight share is %0.0f",
                     c,
                     bytes[c],
                     expected
                     ));
      end
    end
  endtask

  // Byte share bound over whole rounds with every class backlogged and none paused. A run of
  // grants of one class is a visit, and the span from the first whole visit of the lead class
  // to its last visit holds whole rounds, one per visit of that class. The lead is the
  // heaviest class that cannot be prompt, so its quantum must cover its packets and every
  // visit then starts with a grant, and a second such class must exist, so that another
  // class is granted between two visits. Over R rounds each class must get
  // R x weight x 4,096 bytes within its longest packet less one byte, and within two quanta
  // more if it may be prompt.
  function void check_round_shares(int unsigned weights[8], int unsigned longest,
                                   logic [7:0] prompt);
    longint unsigned span_bytes[8];
    longint worst_low[8], worst_high[8];
    int unsigned starts[$];
    int unsigned rounds;
    int lead = -1;
    int unsigned covering = 0;
    if (grant_tc.size() == 0) begin
      arb_breach("no grant in the unpaused phase");
      return;
    end
    foreach (grant_len[i])
    if (grant_len[i] > longest)
      arb_breach($sformatf(
                 "class %0d granted %0d bytes, longer than any head queued (%0d)",
                 grant_tc[i],
                 grant_len[i],
                 longest
                 ));

    // The lead is served on every one of its visits, so its runs count the rounds
    foreach (weights[c])
    if (!prompt[c] && longint'(weights[c]) * 4096 >= longest) begin
      covering++;
      if (lead < 0 || weights[c] > weights[lead]) lead = c;
    end
    if (covering < 2) begin
      arb_breach(
          "fewer than two classes that cannot be prompt have a quantum that covers a packet, so the port cannot show the rounds");
      return;
    end
    visit_starts(lead, prompt, starts);
    rounds = starts.size() == 0 ? 0 : starts.size() - 1;
    if (rounds < 10) begin
      arb_breach($sformatf("only %0d whole rounds of class %0d in the unpaused phase", rounds, lead
                 ));
      return;
    end

    // Every whole-round span inside the phase is checked, from each visit start of the lead
    // to each later one, so the worst error is taken over all of them
    foreach (worst_low[c]) begin
      worst_low[c]  = 0;
      worst_high[c] = 0;
    end
    begin
      longint unsigned prefix[8][$];
      foreach (span_bytes[c]) span_bytes[c] = 0;
      foreach (starts[k]) begin
        if (k > 0)
          for (int unsigned i = starts[k-1]; i < starts[k]; i++)
          span_bytes[grant_tc[i]] += grant_len[i];
        for (int c = 0; c < 8; c++) prefix[c].push_back(span_bytes[c]);
      end
      for (int unsigned a = 0; a < starts.size(); a++)
      for (int unsigned b = a + 1; b < starts.size(); b++)
      for (int c = 0; c < 8; c++) begin
        longint error_bytes = longint'(prefix[c][b] - prefix[c][a]) -
            longint'(b - a) * weights[c] * 4096;
        if (error_bytes < worst_low[c]) worst_low[c] = error_bytes;
        if (error_bytes > worst_high[c]) worst_high[c] = error_bytes;
      end
    end

    for (int c = 0; c < 8; c++) begin
      longint expected = longint'(rounds) * weights[c] * 4096;
      longint error_bytes = longint'(span_bytes[c]) - expected;
      longint slack = share_slack(c, weights[c], longest, prompt);
      $display(
          "MEASURED: unpaused, %0d whole rounds: class %0d weight %0d got %0d bytes against %0d, off by %0d, over every whole-round span off by %0d to %0d (bound %0d either way)",
          rounds, c, weights[c], span_bytes[c], expected, error_bytes, worst_low[c], worst_high[c],
          slack);
      if (-worst_low[c] > slack || worst_high[c] > slack)
        arb_breach($sformatf(
                   "class %0d was off its weight by %0d to %0d bytes over whole rounds, bound %0d",
                   c,
                   worst_low[c],
                   worst_high[c],
                   slack
                   ));
    end
  endfunction

  // Byte share bound over whole rounds as check_round_shares, with the rounds counted on the
  // visits of class `lead` and class `left_out` reported but not held to the bound, since it
  // does not show a head in every cycle
  function void check_shares_beside(int unsigned weights[8], int unsigned longest,
                                    int unsigned lead, int unsigned left_out, logic [7:0] prompt);
    int unsigned starts[$];
    longint unsigned prefix[8][$], span_bytes[8];
    longint worst_low[8], worst_high[8];
    if (prompt[lead]) begin
      arb_breach($sformatf("class %0d may be prompt, so its visits cannot count the rounds", lead));
      return;
    end
    visit_starts(lead, prompt, starts);
    if (starts.size() < 11) begin
      arb_breach($sformatf("only %0d visits of class %0d with no pause", starts.size(), lead));
      return;
    end
    foreach (span_bytes[c]) begin
      span_bytes[c] = 0;
      worst_low[c]  = 0;
      worst_high[c] = 0;
    end
    foreach (starts[k]) begin
      if (k > 0)
        for (int unsigned i = starts[k-1]; i < starts[k]; i++)
        span_bytes[grant_tc[i]] += grant_len[i];
      for (int c = 0; c < 8; c++) prefix[c].push_back(span_bytes[c]);
    end
    for (int unsigned a = 0; a < starts.size(); a++)
    for (int unsigned b = a + 1; b < starts.size(); b++)
    for (int c = 0; c < 8; c++) begin
      longint error_bytes = longint'(prefix[c][b] - prefix[c][a]) -
          longint'(b - a) * weights[c] * 4096;
      if (error_bytes < worst_low[c]) worst_low[c] = error_bytes;
      if (error_bytes > worst_high[c]) worst_high[c] = error_bytes;
    end
    for (int c = 0; c < 8; c++) begin
      longint slack = share_slack(c, weights[c], longest, prompt);
      if (c == left_out) begin
        $display("MEASURED: no pause, %0d whole rounds: class %0d weight %0d got %0d bytes",
                 starts.size() - 1, c, weights[c], span_bytes[c]);
        continue;
      end
      $display(
          "MEASURED: no pause, %0d whole rounds: class %0d weight %0d got %0d bytes, over every whole-round span off its quantum by %0d to %0d (bound %0d either way)",
          starts.size() - 1, c, weights[c], span_bytes[c], worst_low[c], worst_high[c], slack);
      if (-worst_low[c] > slack || worst_high[c] > slack)
        arb_breach($sformatf(
                   "class %0d was off its weight by %0d to %0d bytes over whole rounds, bound %0d",
                   c,
                   worst_low[c],
                   worst_high[c],
                   slack
                   ));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // The arbitration checks fed with figures and grant traces made up to meet or break the
  // bounds of sections Service bound and Byte share bound. No traffic is run.
  task automatic test_arb_check_selftest();
    int unsigned ones[8] = '{8{1}};
    int unsigned heavy[8] = '{1, 255, 255, 255, 255, 255, 255, 255};
    int unsigned short_heads[8] = '{8{162}};
    int unsigned lone[8] = '{255, 1, 255, 3, 64, 1, 128, 17};
    int unsigned lone_heads[8] = '{4194, 162, 162, 162, 162, 162, 162, 162};
    int unsigned weights[8] = '{2, 2, 1, 1, 1, 1, 1, 1};
    logic [7:0] prompt = 8'b0000_0100;
    logic [7:0] heavy_prompt = 8'b0000_0010;

    // Examples of section Service bound, and class 1 of tx_arb_lone_slow
    expect_figure("W_c, weight 1", service_bound(0, ones, short_heads, 162, '0), 189);
    expect_figure("W_c, every class prompt", service_bound(0, ones, short_heads, 162, '1), 1995);
    expect_figure("W_c, others weight 255", service_bound(0, heavy, short_heads, 162, '0), 45_143);
    expect_figure("W_c, 16,383-byte heads", service_bound(0, ones, short_heads, 16_383, '0), 756);
    expect_figure("W_c, lone prompt class", service_bound(1, lone, lone_heads, 162, 8'd1), 13_091);
    expect_figure("W_c, weight 2 classes prompt", service_bound(0, weights, short_heads, 162, '1),
                  2274);

    arb_quiet = 1'b1;
    arb_breaches = 0;
    check_service(0, 1995, 1995);
    expect_breaches("a wait of W_c", 0);
    check_service(0, 1996, 1995);
    expect_breaches("a wait one cycle past W_c", 1);

    // Class 2 may be prompt. A prompt grant inside a visit of the lead must not count a round.
    made_up_rounds(1, 0, 1'b0);
    check_round_shares(weights, 4096, prompt);
    expect_breaches("whole rounds at the weights", 0);
    made_up_rounds(1, 0, 1'b1);
    check_round_shares(weights, 4096, prompt);
    check_shares_beside(weights, 4096, 0, 7, prompt);
    expect_breaches("prompt grants inside the lead's visits, paid back", 0);
    made_up_rounds(1, 1, 1'b0);
    check_round_shares(weights, 4096, prompt);
    expect_breaches("one packet more for a class that cannot be prompt", 1);
    made_up_rounds(1, 1, 1'b0);
    check_shares_beside(weights, 4096, 0, 7, prompt);
    expect_breaches("the same, rounds counted beside a left-out class", 1);
    made_up_rounds(2, 2, 1'b0);
    check_round_shares(weights, 4096, prompt);
    expect_breaches("8,192 bytes more for a class of weight 1 that may be prompt", 0);
    made_up_rounds(2, 3, 1'b0);
    check_round_shares(weights, 4096, prompt);
    expect_breaches("12,288 bytes more for a class of weight 1 that may be prompt", 1);
    made_up_rounds(2, 3, 1'b0);
    check_shares_beside(weights, 4096, 0, 7, prompt);
    expect_breaches("the same, rounds counted beside a left-out class", 1);

    // Class 1 of weight 2 may be prompt instead, so its two quanta are 16,384 bytes
    made_up_rounds(1, 4, 1'b0);
    check_round_shares(weights, 4096, heavy_prompt);
    check_shares_beside(weights, 4096, 0, 7, heavy_prompt);
    expect_breaches("16,384 bytes more for a class of weight 2 that may be prompt", 0);
    made_up_rounds(1, 5, 1'b0);
    check_round_shares(weights, 4096, heavy_prompt);
    expect_breaches("20,480 bytes more for a class of weight 2 that may be prompt", 1);
    made_up_rounds(1, 5, 1'b0);
    check_shares_beside(weights, 4096, 0, 7, heavy_prompt);
    expect_breaches("the same, rounds counted beside a left-out class", 1);
    check_shares_beside(weights, 4096, 2, 7, prompt);
    expect_breaches("rounds counted on a class that may be prompt", 1);
    arb_quiet = 1'b0;
  endtask

  function void expect_figure(string what, longint unsigned got, longint unsigned want);
    $display("MEASURED: self-test, %s: %0d (specification %0d)", what, got, want);
    if (got != want) st.error($sformatf("%s is %0d, the specification gives %0d", what, got, want));
  endfunction

  function void expect_breaches(string what, int unsigned want);
    $display("MEASURED: self-test, %s: %0d breaches (expected %0d)", what, arb_breaches, want);
    if ((arb_breaches == 0) != (want == 0))
      st.error($sformatf("%s: the checks found %0d breaches, expected %0d", what, arb_breaches, want
               ));
    arb_breaches = 0;
  endfunction

  // Sixteen rounds of 4,096-byte grants in the order 0 0 1 1 2 3 4 5 6 7. Class `extra` gets
  // `count` more grants at the end of round 5. With `prompt_grants` class 2 is also granted
  // inside the visit of class 0 in rounds 3 and 4, and pays that back by missing its turn in
  // rounds 8 and 9.
  function void made_up_rounds(int unsigned extra, int unsigned count, bit prompt_grants);
    grant_tc.delete();
    grant_len.delete();
    for (int r = 0; r < 16; r++) begin
      int unsigned order[$] = '{0, 0, 1, 1, 2, 3, 4, 5, 6, 7};
      if (prompt_grants && (r == 3 || r == 4)) order = '{0, 2, 0, 1, 1, 2, 3, 4, 5, 6, 7};
      if (prompt_grants && (r == 8 || r == 9)) order = '{0, 0, 1, 1, 3, 4, 5, 6, 7};
      if (r == 5) repeat (count) order.push_back(extra);
      foreach (order[i]) begin
        grant_tc.push_back(order[i]);
        grant_len.push_back(4096);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Every head reported at 4,194 bytes while the packets sent are shorter, so each report
  // carries a negative correction for the grant before it. With +report_delay=N the
  // transport sends each report N cycles after the grant, once the QP has been placed again.
  task automatic test_adj_negative();
    int unsigned gbps[4] = '{1, 25, 100, 400};
    int unsigned delay = 0;
    int unsigned qpns[$];
    int unsigned patterns[4][$];
    longint unsigned first;
    patterns[0] = '{162, 1122, 600, 4194, 162};
    patterns[1] = '{162, 1122, 300};
    patterns[2] = '{1122, 162, 4194, 64};
    patterns[3] = '{1122, 4194, 2000, 162};
    void'($value$plusargs("report_delay=%d", delay));
    bring_up();
    env.tp.report_delay = delay;
    for (int c = 0; c < 4; c++) class_ctrl(c, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    for (int i = 0; i < 4; i++) begin
      int unsigned q = 500 + i;
      env.create(q, i);
      qpns.push_back(q);
      set_rate(q, gbps[i] * GBPS);
      env.tp.report_len[q] = WIRE_4K;
    end
    env.wait_cycles(200);
    foreach (qpns[i]) keep_backlogged(qpns[i], patterns[i]);
    env.wait_cycles(10_000);
    first = vif.cycle;
    env.tp.adjusted = 0;
    idle_wait(200_000);
    $display("MEASURED: grants charged a length other than the packet sent: %0d", env.tp.adjusted);
    if (env.tp.adjusted == 0) st.error("no grant was corrected, so adj was never negative");
    for (int i = 0; i < 4; i++) begin
      string lengths = "";
      for (int k = 0; k < patterns[i].size(); k++)
      lengths = {lengths, k == 0 ? "" : ",", $sformatf("%0d", patterns[i][k])};
      expect_rate($sformatf("%0dG_reported_4194_after_%0d_cycles_sent_%s", gbps[i], delay, lengths),
                  qpns[i], gbps[i] * GBPS, first, vif.cycle, lengths);
      expect_departures($sformatf("%0dG_reported_4194_after_%0d_cycles", gbps[i], delay), qpns[i],
                        gbps[i] * GBPS);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // CE marks in every cycle for one wrap of the 30-bit last-CNP time, in the proof
  // configuration with the timebase at its largest increment. QPs 2 and 3 are marked once
  // at the start and again just past the wrap, where a time kept modulo 2^30 would still
  // look recent.
  task automatic test_np_scrub();
    localparam logic [31:0] FAST_TB_INC = 32'hFFFF_FFFF;
    localparam longint unsigned WRAP_NS = 64'd1 << vg_pkg::NP_TS_W;
    localparam int unsigned N_NS = 50_000;
    int unsigned qpns[$];
    int unsigned probes[2] = '{2, 3};
    longint unsigned probe_fraction[2] = '{5, 2};
    longint unsigned probe_at[2];
    real ns_per_cycle = real'(FAST_TB_INC) / 16_777_216.0;
    int unsigned probes_sent = 0;
    int unsigned mark_pct = 100;

    void'($value$plusargs("mark_pct=%d", mark_pct));
    bring_up();
    env.write_shadow(regs.TB_INC, FAST_TB_INC);
    env.commit_expect(vg_pkg::ST_OK);
    $fdisplay(expect_fd, "tb_inc %0d", FAST_TB_INC);
    create_range(0, 4, 0, qpns);

    foreach (probes[i]) begin
      mark_now(probes[i]);
      while (!last_accept.exists(probes[i])) @(posedge vif.clk);
      probe_at[i] = last_accept[probes[i]] +
          longint'((real'(WRAP_NS) + real'(N_NS) / real'(probe_fraction[i])) / ns_per_cycle);
    end
    $display("MEASURED: probe QPs stamped at cycles %0d and %0d, marked again at %0d and %0d",
             last_accept[probes[0]], last_accept[probes[1]], probe_at[0], probe_at[1]);

    // One mark per cycle on QPs 0 and 1, except in the probe cycles (+mark_pct=N leaves
    // cycles without a mark, to show that the probes then get their requests)
    while (probes_sent < 2 || vif.cycle < probe_at[1] + 4000) begin
      bit probed = 1'b0;
      @(posedge vif.clk);
      foreach (probes[i])
      if (vif.cycle + 2 == probe_at[i]) begin
        env.rx.send(probes[i], 0, 1'b1, 1'b0);
        probes_sent++;
        probed = 1'b1;
      end
      if (!probed && env.rx.queue.size() < 2 && $urandom_range(99, 0) < mark_pct)
        env.rx.send($urandom_range(1, 0), 0, 1'b1, 1'b0);
    end
    idle_wait(2000);
    foreach (probes[i])
      if (!last_accept.exists(probes[i]) || last_accept[probes[i]] < probe_at[i])
        st.error($sformatf(
                 "no CNP request for QP %0d when it was marked %0.0f ns after its last",
                 probes[i],
                 real'(WRAP_NS) + real'(N_NS) / real'(probe_fraction[i])
                 ));
    note_np_classes();
    $fdisplay(expect_fd, "np_check");
  endtask
endclass
