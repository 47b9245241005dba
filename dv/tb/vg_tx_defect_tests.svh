// Transmit-path tests for arbitration under pause, negative corrections and the last-CNP wrap

class vg_tx_defect_tests extends vg_tx_tests;

  // Slack beyond one quantum for the share over the whole unpaused window, which starts and
  // ends inside rounds
  localparam int unsigned WINDOW_SLACK_BYTES = 16_383;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_arb_pause": test_arb_pause();
      "tx_adj_negative": test_adj_negative();
      "tx_np_scrub": test_np_scrub();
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
  // Service bound W_c of a class that stays unpaused with a head: r_c rounds of every other
  // class j, each round ceil(weight_j x 4,096 / shortest_j) grants and one lost cycle
  function longint unsigned service_bound(int unsigned c, int unsigned weights[8],
                                          int unsigned shortest[8], int unsigned longest_c);
    longint unsigned quantum = longint'(weights[c]) * 4096;
    longint unsigned rounds = (longest_c + quantum - 1) / quantum;
    longint unsigned round_cycles = 0;
    for (int j = 0; j < 8; j++)
    if (j != c) begin
      longint unsigned q = longint'(weights[j]) * 4096;
      round_cycles += (q + shortest[j] - 1) / shortest[j] + 1;
    end
    return rounds * round_cycles;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Every class backlogged with 64-byte payloads under random pauses for 1.2 ms
  task automatic test_arb_pause();
    int unsigned weights[8] = '{255, 1, 255, 3, 64, 1, 128, 17};
    int unsigned shortest[8] = '{8{WIRE_64}};
    int unsigned qpns[$];
    longint unsigned bytes[8], unpaused[8], grants[8], wait_now[8], wait_worst[8], bound[8];
    logic [7:0] pause_history[2];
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
    for (int c = 0; c < 8; c++) create_range(100 + 16 * c, 16, c, qpns);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_64}, 3);
    env.wait_cycles(2000);
    for (int c = 0; c < 8; c++) begin
      bound[c] = service_bound(c, weights, shortest, WIRE_64);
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
      if (wait_worst[c] > bound[c])
        st.error($sformatf(
                 "class %0d waited %0d unpaused cycles for a grant, bound %0d",
                 c,
                 wait_worst[c],
                 bound[c]
                 ));
      if (grants[c] == 0) st.error($sformatf("class %0d was never granted", c));
    end

    // No pause and 4,194-byte packets for about 45 rounds: every class must get its weight
    // share of the bytes within one quantum and 16,383 bytes, and over the whole rounds
    // within one packet less one byte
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
    check_round_shares(weights, WIRE_4K);
    begin
      longint unsigned total = 0;
      real rounds;
      foreach (bytes[c]) total += bytes[c];
      rounds = real'(total) / (real'(weight_sum) * 4096.0);
      for (int c = 0; c < 8; c++) begin
        real expected = rounds * real'(weights[c]) * 4096.0;
        real slack = real'(weights[c]) * 4096.0 + real'(WINDOW_SLACK_BYTES);
        $display(
            "MEASURED: unpaused, class %0d weight %0d: %0d bytes, %0.0f at its weight share over %0.1f rounds (tolerance %0.0f)",
            c, weights[c], bytes[c], expected, rounds, slack);
        if (real'(bytes[c]) < expected - slack || real'(bytes[c]) > expected + slack)
          st.error($sformatf(
                   "class %0d got %0d bytes with no pause, its weight share is %0.0f",
                   c,
                   bytes[c],
                   expected
                   ));
      end
    end
  endtask

  // Accepted grants of the unpaused phase, in order
  int unsigned grant_tc [$];
  int unsigned grant_len[$];

  // Byte share bound over whole rounds with every class backlogged and none paused. A run of
  // grants of one class is a visit, and the span from the first whole visit of the heaviest
  // class to its last visit holds whole rounds, one per visit of that class. This needs the
  // heaviest class's quantum to cover its packets, so that every visit starts with a grant,
  // and a second class of that kind, so that another class is granted between two visits.
  // Over R rounds each class must get R x weight x 4,096 bytes within its longest packet
  // less one byte.
  function void check_round_shares(int unsigned weights[8], int unsigned longest);
    longint unsigned span_bytes[8];
    longint worst_low[8], worst_high[8];
    int unsigned first = 0, last = 0, rounds = 0;
    int unsigned lead;
    int unsigned covering = 0;
    longint slack = longint'(longest) - 1;
    if (grant_tc.size() == 0) begin
      st.error("no grant in the unpaused phase");
      return;
    end
    foreach (grant_len[i])
    if (grant_len[i] > longest)
      st.error($sformatf(
               "class %0d granted %0d bytes, longer than any head queued (%0d)",
               grant_tc[i],
               grant_len[i],
               longest
               ));

    // The heaviest class is served on every one of its visits, so its runs count the rounds
    foreach (weights[c]) if (longint'(weights[c]) * 4096 >= longest) covering++;
    if (covering < 2) begin
      st.error(
          "fewer than two classes have a quantum that covers a packet, so the port cannot show the rounds");
      return;
    end
    lead = 0;
    for (int c = 1; c < 8; c++) if (weights[c] > weights[lead]) lead = c;
    for (int unsigned i = 1; i < grant_tc.size(); i++)
    if (grant_tc[i] == lead && grant_tc[i-1] != lead) begin
      if (rounds == 0) first = i;
      last = i;
      rounds++;
    end
    rounds = rounds == 0 ? 0 : rounds - 1;
    if (rounds < 10) begin
      st.error($sformatf("only %0d whole rounds of class %0d in the unpaused phase", rounds, lead));
      return;
    end

    // Every whole-round span inside the phase is checked, from each visit start of the lead
    // to each later one, so the worst error is taken over all of them
    foreach (worst_low[c]) begin
      worst_low[c]  = 0;
      worst_high[c] = 0;
    end
    begin
      int unsigned starts[$];
      longint unsigned prefix[8][$];
      for (int unsigned i = first; i <= last; i++)
      if (grant_tc[i] == lead && grant_tc[i-1] != lead) starts.push_back(i);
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
      $display(
          "MEASURED: unpaused, %0d whole rounds: class %0d weight %0d got %0d bytes against %0d, off by %0d, over every whole-round span off by %0d to %0d (bound %0d either way)",
          rounds, c, weights[c], span_bytes[c], expected, error_bytes, worst_low[c], worst_high[c],
          slack);
      if (-worst_low[c] > slack || worst_high[c] > slack)
        st.error($sformatf(
                 "class %0d was off its weight by %0d to %0d bytes over whole rounds, bound %0d",
                 c,
                 worst_low[c],
                 worst_high[c],
                 slack
                 ));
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
