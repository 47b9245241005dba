// Transmit-path tests of destroys under a stream of corrections and of corrections in a head

class vg_tx_review_tests extends vg_tx_ramp_tests;

  localparam int unsigned SETTLE_CYCLES = 25_000;
  localparam int unsigned RUN_CYCLES = 150_000;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_destroy_corr_storm": test_destroy_corr_storm();
      "tx_destroy_slow_class": test_destroy_slow_class();
      "tx_head_neg_wrap": test_head_neg_wrap();
      default: handled = 1'b0;
    endcase
    if (!handled) begin
      super.run(name, handled);
      return;
    end
    if (expect_fd != 0) $fclose(expect_fd);
    if (marks_fd != 0) $fclose(marks_fd);
  endtask

  // Destroy with its duration taken from the CMD_STATUS samples around its completion. The
  // environment holds it to the completion bound.
  task automatic timed_destroy(int unsigned q);
    env.destroy(q);
    if (env.cmd_done_sample == 0)
      $display(
          "MEASURED: destroy of QP %0d still busy %0d cycles after its CMD write",
          q,
          env.cmd_busy_sample - env.cmd_performed
      );
    else
      $display(
          "MEASURED: destroy of QP %0d busy more than %0d cycles after its CMD write and done within %0d, trace record after %0d, bound %0d after the record with %0d QPs backlogged",
          q,
          env.cmd_busy_sample - env.cmd_performed,
          env.cmd_done_sample - env.cmd_performed,
          env.destroy_record - env.cmd_performed,
          env.destroy_limit,
          env.destroy_backlogged
      );
  endtask

  task automatic wait_until(longint unsigned cycle);
    if (vif.cycle < cycle) idle_wait(cycle - vif.cycle);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Every class keeps one QP at 40 Gb/s in its head register. Each cycles through eleven
  // lengths from 162 to 322 bytes and its reports leave 40 cycles after the grant, so nearly
  // every grant is charged a stale length and corrected. Two QPs per class at 1 Gb/s with
  // 4,194-byte packets wait in the calendar between grants. A ninth QP in class 0 is destroyed
  // 30,000 cycles into the run. +per_class=N, +fast_gbps=N and +step=N change the fast QPs
  // and their lengths, and +keep_victim leaves the destroy out.
  //
  // The fast QPs' window rates are checked only while they ask for 0.9 grants per cycle or
  // fewer, since the port gives one grant per cycle and their rates cannot all be met beyond.
  task automatic test_destroy_corr_storm();
    localparam int unsigned VICTIM = 4200;
    int unsigned fast_gbps = 40, step = 16, per_class = 1, count = 11;
    int unsigned fast_rate, pattern[$];
    int unsigned fast[$], slow[$], victim[$];
    string lengths = "";
    longint unsigned first, started, ended, fast_grants = 0;
    real mean_len = 0.0, demand;
    bit keep_victim = $test$plusargs("keep_victim");
    void'($value$plusargs("fast_gbps=%d", fast_gbps));
    void'($value$plusargs("step=%d", step));
    void'($value$plusargs("per_class=%d", per_class));
    fast_rate = fast_gbps * GBPS;

    bring_up();
    env.tp.report_delay = 40;
    for (int c = 0; c < 8; c++) class_ctrl(c, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    for (int i = 0; i < count; i++) begin
      pattern.push_back(WIRE_64 + step * i);
      mean_len += real'(WIRE_64 + step * i) / count;
      lengths = {lengths, i == 0 ? "" : ",", $sformatf("%0d", WIRE_64 + step * i)};
    end
    for (int c = 0; c < 8; c++) begin
      create_range(3000 + 16 * c, per_class, c, fast);
      create_range(4100 + 2 * c, 2, c, slow);
    end
    create_range(VICTIM, 1, 0, victim);
    foreach (fast[i]) set_rate(fast[i], fast_rate);
    foreach (slow[i]) set_rate(slow[i], GBPS);
    set_rate(VICTIM, GBPS);
    env.wait_cycles(200);
    foreach (fast[i]) keep_backlogged(fast[i], pattern, 6);
    foreach (slow[i]) keep_backlogged(slow[i], '{WIRE_4K});
    keep_backlogged(VICTIM, '{WIRE_4K});

    env.wait_cycles(SETTLE_CYCLES);
    first = vif.cycle;
    env.tp.adjusted = 0;
    idle_wait(30_000);

    // The stimulus: a correction on nearly every grant of the fast QPs
    foreach (fast[i]) fast_grants += count_grants(fast[i], first, vif.cycle);
    demand = real'(fast.size()) * fast_gbps / 8.0 / mean_len * NS_PER_CYCLE;
    $display(
        "MEASURED: %0d QPs at %0d Gb/s asking for %0.3f grants per cycle got %0d grants in %0d cycles, %0d corrected",
        fast.size(), fast_gbps, demand, fast_grants, vif.cycle - first, env.tp.adjusted);
    if (env.tp.adjusted * 10 < fast_grants * 8)
      st.error($sformatf("only %0d of %0d grants corrected", env.tp.adjusted, fast_grants));

    started = vif.cycle;
    if (!keep_victim) begin
      stop_backlog(VICTIM);
      timed_destroy(VICTIM);
    end
    ended = vif.cycle;
    wait_until(first + RUN_CYCLES);

    // Grants go on after the destroy, the calendar's QPs included
    foreach (fast[i])
      if (count_grants(fast[i], ended, vif.cycle) == 0)
        st.error($sformatf("QP %0d not granted after the destroy", fast[i]));
    foreach (slow[i])
      if (count_grants(slow[i], ended, vif.cycle) == 0)
        st.error($sformatf("QP %0d not granted after the destroy", slow[i]));
    $display("MEASURED: destroy from cycle %0d to %0d, run from %0d to %0d", started, ended, first,
             vif.cycle);
    if (demand <= 0.9)
      foreach (fast[i])
        expect_rate($sformatf("%0dG_%0d_lengths_after_40_cycles_destroy", fast_gbps, count),
                    fast[i], fast_rate, first, vif.cycle, lengths);
    foreach (slow[i]) expect_rate("1G_4194B_calendar_destroy", slow[i], GBPS, first, vif.cycle);
  endtask

  // ---------------------------------------------------------------------------------------------
  // The load of tx_adj_slow_class: 120 QPs of class 0 at 1 to 10 Gb/s send 162-byte packets
  // while every head is reported at 4,194 bytes, so each report corrects its grant by -4,032.
  // Eight QPs of class 1 at 5 Gb/s are destroyed in turn every 14,000 cycles, re-created and
  // backlogged again. The reports leave 10 cycles after their grants (+report_delay=N), so a
  // report reaches its QP only if the QP waits for it. A report at once still meets its QP on
  // the way back without a wait. +keep_others leaves the destroys out.
  task automatic test_destroy_slow_class();
    localparam int unsigned ROUNDS = 10;
    localparam int unsigned SPACING = 14_000;
    localparam int unsigned OTHER_RATE = 5 * GBPS;
    int unsigned tier_gbps[4] = '{1, 2, 5, 10};
    int unsigned tier_qps [4] = '{64, 32, 16, 8};
    int unsigned qpns[$], rates[$], others[$];
    int unsigned delay = 10;
    longint unsigned first;
    bit keep_others = $test$plusargs("keep_others");
    void'($value$plusargs("report_delay=%d", delay));

    bring_up();
    env.tp.report_delay = delay;
    class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    class_ctrl(1, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    foreach (tier_gbps[t]) begin
      int unsigned tier[$];
      create_range(2000 + 128 * t, tier_qps[t], 0, tier);
      foreach (tier[i]) begin
        qpns.push_back(tier[i]);
        rates.push_back(tier_gbps[t] * GBPS);
      end
    end
    create_range(2600, 8, 1, others);
    foreach (qpns[i]) begin
      set_rate(qpns[i], rates[i]);
      env.tp.report_len[qpns[i]] = WIRE_4K;
    end
    foreach (others[i]) set_rate(others[i], OTHER_RATE);
    env.wait_cycles(200);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_64});
    foreach (others[i]) keep_backlogged(others[i], '{WIRE_1K});

    env.wait_cycles(SETTLE_CYCLES);
    first = vif.cycle;
    env.tp.adjusted = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      int unsigned q = others[round%others.size()];
      wait_until(first + (round + 1) * SPACING);
      if (keep_others) continue;
      stop_backlog(q);
      timed_destroy(q);
      env.wait_cycles($urandom_range(40, 0));
      env.create(q, 1);
      set_rate(q, OTHER_RATE);
      env.wait_cycles(200);
      env.tp.sendq.delete(q);
      keep_backlogged(q, '{WIRE_1K});
    end
    wait_until(first + RUN_CYCLES);

    $display(
        "MEASURED: %0d destroys in class 1 while %0d grants of class 0 were corrected by %0d, reports %0d cycles late",
        keep_others ? 0 : ROUNDS, env.tp.adjusted, int'(WIRE_64) - int'(WIRE_4K), delay);
    if (env.tp.adjusted == 0) st.error("no grant was corrected, so adj was never negative");
    foreach (qpns[i])
      expect_rate($sformatf("%0dG_charged_4194_sent_162_after_%0d_destroys", rates[i] / GBPS, delay
                  ), qpns[i], rates[i], first, vif.cycle, $sformatf("%0d", WIRE_64));
    foreach (qpns[i])
      expect_departures($sformatf("%0dG_charged_4194_after_%0d_destroys", rates[i] / GBPS, delay),
                        qpns[i], rates[i]);
  endtask

  // ---------------------------------------------------------------------------------------------
  // A QP alone in a static class at 2 Gb/s, reported at 16,383 bytes and sending 64, so each
  // report corrects its grant by -16,319 bytes (-65.3 us). A grant's gap of 65.5 us keeps the
  // QP in its head register. The reports of five grants are held and then accepted back to
  // back 60 us after the fifth grant, when they are 60 to 322 us late. Every grant is then held
  // to the latest cycle that the grant-gap rule of the interface allows.
  task automatic test_head_neg_wrap();
    localparam int unsigned TC = 2;
    localparam int unsigned QPN = 600;
    localparam int unsigned HEAD_LEN = 16_383;
    localparam int unsigned SENT_LEN = 64;
    localparam int unsigned HELD = 5;
    localparam longint unsigned HOLD_CYCLES = 64'd1_000_000_000;
    int unsigned qpns[$];
    int unsigned allowance, seen;
    logic [31:0] stamp_ns;
    longint unsigned stamp_cycle, fifth = 0, released, limit, accepted[$];

    bring_up();
    class_ctrl(TC, vg_pkg::MODE_STATIC, 1'b0, 1'b0);
    env.write_shadow(regs.class_addr(TC, regs.STATIC_RATE), 2 * GBPS);
    env.commit_expect(vg_pkg::ST_OK);
    allowance = regs.class_params(TC).allowance_ns;
    create_range(QPN, 1, TC, qpns);

    // The timebase against the cycle count, for the post-step
    axi.read(regs.TIME_LO, stamp_ns);
    stamp_cycle = axi.ar_cycle + 2;

    // The activating report goes at once and every later one is held
    env.tp.report_len[QPN] = HEAD_LEN;
    env.tp.report_delay = HOLD_CYCLES;
    keep_backlogged(QPN, '{SENT_LEN}, 4);
    foreach (env.tp.report_due[i]) env.tp.report_due[i] = vif.cycle;

    limit = vif.cycle + HELD * 22_000 + 10_000;
    seen  = count_grants(QPN, 0, vif.cycle);
    while (fifth == 0 && vif.cycle < limit) begin
      @(posedge vif.clk);
      if (vif.cycle % 10_000 == 0) st.progress();
      if (vif.gnt_valid && vif.gnt_ready && vif.gnt.qpn == QPN) begin
        seen++;
        if (seen == HELD) fifth = vif.cycle;
      end
    end
    if (fifth == 0) begin
      st.error($sformatf("fewer than %0d grants of QP %0d by cycle %0d", HELD, QPN, vif.cycle));
      return;
    end
    @(posedge vif.clk);
    if (env.tp.reports.size() != HELD)
      st.error($sformatf("%0d reports held, expected %0d", env.tp.reports.size(), HELD));

    wait_until(fifth + longint'(60_000.0 / NS_PER_CYCLE));
    released = vif.cycle;
    foreach (env.tp.report_due[i]) env.tp.report_due[i] = vif.cycle;
    env.tp.report_delay = 0;
    while (accepted.size() < HELD && vif.cycle < released + 100) begin
      @(posedge vif.clk);
      if (vif.bl_valid && vif.bl_ready) accepted.push_back(vif.cycle);
    end
    if (accepted.size() < HELD || accepted[HELD-1] - accepted[0] != HELD - 1)
      st.error($sformatf("the %0d held reports were not accepted back to back", HELD));

    idle_wait(100_000);
    $display(
        "MEASURED: %0d reports of QP %0d with adj %0d accepted from cycle %0d, %0d cycles after its grant %0d, grants after the release at cycles %s",
        HELD, QPN, int'(SENT_LEN) - int'(HEAD_LEN), accepted.size() != 0 ? accepted[0] : 0,
        released - fifth, HELD, grants_after(QPN, released));
    $fdisplay(expect_fd, "latest 2G_16383B_held_corrections %0d %0d %0d %0d %0d %0d", QPN,
              2 * GBPS, allowance, stamp_cycle, stamp_ns, vif.cycle);
  endtask

  function string grants_after(int unsigned q, longint unsigned from);
    string text = "";
    int unsigned shown = 0;
    foreach (env.tp.grant_log[i])
    if (env.tp.grant_log[i].qpn == q && env.tp.grant_log[i].cycle >= from && shown < 4) begin
      text = {text, shown == 0 ? "" : " ", $sformatf("%0d", env.tp.grant_log[i].cycle)};
      shown++;
    end
    return text == "" ? "none" : text;
  endfunction
endclass
