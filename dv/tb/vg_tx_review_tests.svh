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
      "tx_alt_jump": test_alt_jump();
      "tx_destroy_loaded": test_destroy_loaded();
      "tx_destroy_granted": test_destroy_granted();
      "tx_destroy_paused": test_destroy_paused();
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

  // ---------------------------------------------------------------------------------------------
  // One QP alone in a static class at 400 Gb/s sends runs of 162-byte packets and runs of
  // 4,194-byte packets in turn, reported at once. A new length applies only a few cycles after
  // its report, so the first grants of each long run are charged 162 bytes and corrected by
  // +4,032 (80.6 ns each). +short_run=N and +long_run=N set the runs.
  task automatic test_alt_jump();
    localparam int unsigned TC = 3;
    localparam int unsigned QPN = 900;
    int unsigned short_run = 120, long_run = 24;
    int unsigned qpns[$], pattern[$];
    int unsigned rate;
    longint unsigned first, grants;
    string lengths = "";
    void'($value$plusargs("short_run=%d", short_run));
    void'($value$plusargs("long_run=%d", long_run));

    bring_up();
    env.tp.report_delay = 0;
    class_ctrl(TC, vg_pkg::MODE_STATIC);
    env.commit_expect(vg_pkg::ST_OK);
    rate = regs.class_params(TC).static_rate;
    if (rate != 400 * GBPS)
      st.error($sformatf("class %0d static rate %0d, not 400 Gb/s", TC, rate));
    create_range(QPN, 1, TC, qpns);
    repeat (short_run) pattern.push_back(WIRE_64);
    repeat (long_run) pattern.push_back(WIRE_4K);
    foreach (pattern[i]) lengths = {lengths, i == 0 ? "" : ",", $sformatf("%0d", pattern[i])};
    keep_backlogged(QPN, pattern, 6);

    env.wait_cycles(5000);
    first = vif.cycle;
    env.tp.adjusted = 0;
    idle_wait(150_000);

    // The stimulus: corrections after the switches to long packets
    grants = count_grants(QPN, first, vif.cycle);
    $display(
        "MEASURED: %0d grants in %0d cycles, %0d switches to %0d-byte packets, %0d grants charged a length other than the packet sent",
        grants, vif.cycle - first, grants / pattern.size(), WIRE_4K, env.tp.adjusted);
    if (env.tp.adjusted == 0) st.error("every switch was reported in time, so adj was never used");
    expect_rate("400G_162_4194_runs", QPN, rate, first, vif.cycle, lengths);
    expect_departures("400G_162_4194_runs", QPN, rate);
  endtask

  // ---------------------------------------------------------------------------------------------
  // The load of tx_throughput_dcqcn with +settle on QPs 0 to count - 1, class q % classes, in
  // DCQCN mode. Every QP ends up backlogged with 162- to 4,194-byte packets mixed and its
  // reports in time.
  task automatic load_classes(int unsigned classes, int unsigned count, ref int unsigned qpns[$],
                              ref int unsigned rate_of[int]);
    localparam int unsigned ROUNDS = 4;
    int unsigned lengths[4] = '{WIRE_64, WIRE_1K, WIRE_4K, 600};
    real mean_len = real'(WIRE_64 + WIRE_1K + WIRE_4K + 600) / 4.0;
    real fair = 1e9 / NS_PER_CYCLE / real'(st.num_qp) * mean_len * 8.0 / 31_250.0;
    longint unsigned limit;

    for (int c = 0; c < classes; c++) class_ctrl(c, vg_pkg::MODE_DCQCN, 1'b0);
    for (int r = 0; r < ROUNDS; r++) begin
      int unsigned rates[8];
      for (int c = 0; c < classes; c++) begin
        rates[c] = int'(fair * (2.1 + 0.05 * (4 * c + r)));
        env.write_shadow(regs.class_addr(c, regs.MAX_RATE), rates[c]);
      end
      env.commit_expect(vg_pkg::ST_OK);
      for (int unsigned q = r * count / ROUNDS; q < (r + 1) * count / ROUNDS; q++) begin
        env.create(q, q % classes);
        qpns.push_back(q);
        rate_of[q] = rates[q%classes];
        if (q % 256 == 0) st.progress();
      end
    end

    // First reports all taken before any grant
    limit = vif.cycle + 100_000;
    env.tp.hold = 1'b1;
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_1K}, 3);
    while (env.tp.reports.size() != 0 && vif.cycle < limit) @(posedge vif.clk);
    if (env.tp.reports.size() != 0) st.error("the first reports were not all taken");
    env.wait_cycles(2000);
    env.tp.hold = 1'b0;
    env.wait_cycles(3 * st.num_qp + 8000);

    // Mixed lengths from here on
    foreach (qpns[i]) begin
      keep_pattern[qpns[i]].delete();
      for (int k = 0; k < 4; k++) keep_pattern[qpns[i]].push_back(lengths[(qpns[i]+k)%4]);
    end
    env.wait_cycles(2 * st.num_qp);
  endtask

  // Port watch of the loaded tests. Every cycle is logged as 0 (transport not ready or a CNP
  // request presented), 1 (grant), 2 (no grant while a backlogged QP is due) or 3 (no grant,
  // nothing due). D of section Grants is kept for every watched QP from the grant log.
  localparam byte PORT_OFF = 0;
  localparam byte PORT_GRANT = 1;
  localparam byte PORT_DUE = 2;
  localparam byte PORT_NONE = 3;
  byte port_log[$];
  longint unsigned watch_first;
  bit watching;
  real watch_stamp_ns;
  longint unsigned watch_stamp_cycle;

  // Grant-gap rule: cycles counted and the longest counted run
  longint unsigned counted_cycles;
  int unsigned counted_longest;
  longint unsigned counted_longest_at;
  longint unsigned waiting_seen;
  int unsigned unwatch[$];

  function real now_ns(longint unsigned cycle);
    return watch_stamp_ns + (real'(cycle) - real'(watch_stamp_cycle)) * NS_PER_CYCLE;
  endfunction

  // First cycle whose timebase has passed the end of the 16 ns slot holding d
  function longint unsigned due_cycle(real d);
    real slot_end = ($floor(d / 16.0) + 1.0) * 16.0;
    longint signed c = longint'($floor((slot_end - watch_stamp_ns) / NS_PER_CYCLE)) +
        longint'(watch_stamp_cycle);
    while (now_ns(c) <= slot_end) c++;
    return c + 1;
  endfunction

  task automatic watch_port(int unsigned qpns[$], int unsigned rate_of[int]);
    real ivl[int], d[int];
    longint unsigned due_at[int], wait_from[int];
    int unsigned head[int], tc_of[int];
    int unsigned due_list[longint unsigned][$];
    int unsigned wait_list[longint unsigned][$];
    bit is_due[int], is_waiting[int];
    int unsigned not_due = 0, run = 0;
    int unsigned waiting[8];
    longint unsigned clock = 0, last_change[8];
    int unsigned wait_cycles = 64 + 4 * (qpns.size() - 1);

    foreach (qpns[i]) begin
      int unsigned q = qpns[i];
      ivl[q] = 256_000.0 / real'(rate_of[q]) * (1.0 + 2.0 ** -15);
      tc_of[q] = st.qp_tc[q];
      head[q] = env.tp.backlog(q) != 0 ? env.tp.sendq[q][0] : 0;
    end
    for (int c = 0; c < 8; c++) last_change[c] = 0;
    foreach (env.tp.grant_log[g]) begin
      int unsigned q = env.tp.grant_log[g].qpn;
      real t = now_ns(env.tp.grant_log[g].cycle);
      if (!ivl.exists(q)) continue;
      if (!d.exists(q) || d[q] < t) d[q] = t;
      d[q] += real'(env.tp.grant_log[g].len) * ivl[q];
    end
    watch_first = vif.cycle + 1;
    foreach (ivl[q]) begin
      if (!d.exists(q)) d[q] = now_ns(vif.cycle);
      due_at[q] = due_cycle(d[q]);
      if (due_at[q] > vif.cycle) begin
        due_list[due_at[q]].push_back(q);
        not_due++;
      end else begin
        is_due[q] = 1'b1;
        wait_from[q] = clock + wait_cycles;
        wait_list[wait_from[q]].push_back(q);
      end
    end

    while (watching) begin
      @(posedge vif.clk);
      if (vif.pfc_pause != 0) st.error("a class was paused in a test without pause");

      // Destroyed QPs leave the watch
      while (unwatch.size() != 0) begin
        int unsigned q = unwatch.pop_front();
        if (!ivl.exists(q)) continue;
        if (!is_due[q]) not_due--;
        if (is_waiting[q]) waiting[tc_of[q]]--;
        ivl.delete(q);
        is_due[q] = 1'b0;
        is_waiting[q] = 1'b0;
      end

      // QPs falling due this cycle start their wait
      if (due_list.exists(vif.cycle)) begin
        int unsigned falling[$] = due_list[vif.cycle];
        foreach (falling[i]) begin
          int unsigned q = falling[i];
          if (!ivl.exists(q) || is_due[q] || due_at[q] != vif.cycle) continue;
          is_due[q] = 1'b1;
          not_due--;
          wait_from[q] = clock + wait_cycles;
          wait_list[wait_from[q]].push_back(q);
        end
        due_list.delete(vif.cycle);
      end

      clock++;
      if (wait_list.exists(clock)) begin
        int unsigned starting[$] = wait_list[clock];
        foreach (starting[i]) begin
          int unsigned q = starting[i];
          if (!ivl.exists(q) || !is_due[q] || is_waiting[q] || wait_from[q] != clock) continue;
          is_waiting[q] = 1'b1;
          waiting[tc_of[q]]++;
          waiting_seen++;
        end
        wait_list.delete(clock);
      end

      // Reports that change the length, empty the QP or carry a positive adj
      if (vif.bl_valid && vif.bl_ready && ivl.exists(vif.bl.qpn)) begin
        int unsigned q = vif.bl.qpn;
        if (vif.bl.len != head[q] || env.tp.adj_value(vif.bl.adj) > 0)
          last_change[tc_of[q]] = vif.cycle;
        head[q] = vif.bl.len;
      end

      // Grant: the QP's D moves and it is due again later
      if (vif.gnt_valid && vif.gnt_ready && ivl.exists(vif.gnt.qpn)) begin
        int unsigned q = vif.gnt.qpn;
        real t = now_ns(vif.cycle);
        if (!is_due[q]) not_due--;
        if (is_waiting[q]) waiting[tc_of[q]]--;
        is_due[q] = 1'b0;
        is_waiting[q] = 1'b0;
        d[q] = (d[q] > t ? d[q] : t) + real'(vif.gnt.len) * ivl[q];
        due_at[q] = due_cycle(d[q]);
        due_list[due_at[q]].push_back(q);
        not_due++;
      end

      // Port state of the cycle
      if (!vif.gnt_ready || vif.cnp_valid) port_log.push_back(PORT_OFF);
      else if (vif.gnt_valid) port_log.push_back(PORT_GRANT);
      else if (ivl.size() > not_due) port_log.push_back(PORT_DUE);
      else port_log.push_back(PORT_NONE);

      // Counted cycles of the grant-gap rule
      if (vif.gnt_valid && vif.gnt_ready) run = 0;
      else if (vif.gnt_ready && !vif.cnp_valid) begin
        bit counted = 1'b0;
        for (int c = 0; c < 8; c++)
        if (waiting[c] != 0 && vif.cycle > last_change[c] + 64) counted = 1'b1;
        if (counted) begin
          counted_cycles++;
          run++;
          if (run > counted_longest) begin
            counted_longest = run;
            counted_longest_at = vif.cycle - run + 1;
          end
        end
      end
    end
  endtask

  // Grants, ready cycles without a grant and the longest run without a grant while a QP is
  // due, over cycles first to last of the port watch
  function string port_summary(longint unsigned first, longint unsigned last,
                               output int unsigned longest_due);
    longint unsigned grants = 0, idle = 0, ready = 0;
    int unsigned run = 0;
    longest_due = 0;
    for (longint unsigned c = first; c <= last; c++) begin
      byte s;
      if (c < watch_first || c - watch_first >= port_log.size()) continue;
      s = port_log[c-watch_first];
      if (s != PORT_OFF) ready++;
      if (s == PORT_GRANT) grants++;
      if (s == PORT_DUE || s == PORT_NONE) idle++;
      if (s == PORT_DUE) begin
        run++;
        if (run > longest_due) longest_due = run;
      end else if (s != PORT_OFF) run = 0;
    end
    return $sformatf(
        "%0d grants in %0d ready cycles (%0.4f per cycle), %0d ready cycles without a grant, longest run without a grant while a QP was due %0d cycles",
        grants, ready, ready == 0 ? 0.0 : real'(grants) / real'(ready), idle, longest_due);
  endfunction

  task automatic start_watch(int unsigned qpns[$], int unsigned rate_of[int]);
    logic [31:0] stamp;
    axi.read(regs.TIME_LO, stamp);
    watch_stamp_cycle = axi.ar_cycle + 2;
    watch_stamp_ns = real'(stamp);
    watching = 1'b1;
    fork
      watch_port(qpns, rate_of);
    join_none
    @(posedge vif.clk);
  endtask

  // Destroy with the grant-gap rule counted throughout. The destroyed QP leaves the watch at
  // the CMD write.
  task automatic counted_destroy(int unsigned q);
    unwatch.push_back(q);
    timed_destroy(q);
  endtask

  // ---------------------------------------------------------------------------------------------
  // The load of tx_throughput_dcqcn with +settle, 8,192 QPs over the 8 classes, and 24 QPs
  // (+destroys=N) destroyed one by one, 4,000 to 7,000 cycles apart so that they land at
  // random points of the calendar walk. Around each destroy we log grants per cycle and the
  // longest run without a grant while a QP is due, and hold the port to the grant-gap rule
  // throughout, destroys included.
  task automatic test_destroy_loaded();
    localparam int unsigned SPACING = 4000;
    localparam int unsigned AROUND = 2000;
    int unsigned destroys = 24;
    localparam int unsigned TAIL = 20_000;
    int unsigned qpns[$], rate_of[int], victims[$];
    longint unsigned first, last_done = 0;
    longint unsigned span_first[$], span_last[$];
    bit granted[int];
    int unsigned starved = 0, longest, worst_quiet;
    string text;

    int unsigned longest_any = 0;
    void'($value$plusargs("destroys=%d", destroys));

    bring_up();
    axi.max_delay = 0;
    load_classes(8, st.num_qp, qpns, rate_of);
    start_watch(qpns, rate_of);
    first = vif.cycle;

    for (int i = 0; i < destroys; i++) begin
      int unsigned q = (1000 + 337 * i) % st.num_qp;
      wait_until(vif.cycle + SPACING + $urandom_range(3000, 0));
      span_first.push_back(vif.cycle);
      counted_destroy(q);
      stop_backlog(q);
      victims.push_back(q);
      span_last.push_back(env.cmd_done_sample);
      last_done = env.cmd_done_sample;
    end
    wait_until(last_done + TAIL);
    watching = 1'b0;
    @(posedge vif.clk);

    // Each destroy against the same span just before it
    for (int i = 0; i < destroys; i++) begin
      int unsigned quiet;
      text = port_summary(span_first[i] - AROUND, span_first[i] - 1, quiet);
      $display("MEASURED: %0d cycles before destroy %0d: %s", AROUND, i, text);
      text = port_summary(span_first[i], span_last[i] + 64, longest);
      $display("MEASURED: destroy %0d of QP %0d, cycles %0d to %0d (CMD write to CMD_BUSY seen low + 64): %s",
               i, victims[i], span_first[i], span_last[i] + 64, text);
      text = port_summary(span_last[i] + 65, span_last[i] + 64 + AROUND, quiet);
      $display("MEASURED: %0d cycles after destroy %0d: %s", AROUND, i, text);
      if (longest > longest_any) longest_any = longest;
    end
    $display(
        "MEASURED: %0d destroys, longest run without a grant while a QP was due from a CMD write to 64 cycles after CMD_BUSY was seen low: %0d cycles",
        destroys, longest_any);
    text = port_summary(first, span_first[0] - 1, worst_quiet);
    $display("MEASURED: before the first destroy, cycles %0d to %0d: %s", first, span_first[0] - 1,
             text);

    // Grant-gap rule: at most 8 counted cycles in a row without a grant
    $display(
        "MEASURED: grant-gap rule: %0d QPs became waiting, %0d cycles counted, longest counted run without a grant %0d cycles from cycle %0d",
        waiting_seen, counted_cycles, counted_longest, counted_longest_at);
    if (counted_longest > 8)
      st.error($sformatf(
               "%0d counted cycles in a row without a grant from cycle %0d, the grant-gap rule allows 8",
               counted_longest, counted_longest_at));

    // Every QP left is still served after the destroys
    foreach (victims[i]) granted[victims[i]] = 1'b1;
    foreach (env.tp.grant_log[g])
    if (env.tp.grant_log[g].cycle > last_done) granted[env.tp.grant_log[g].qpn] = 1'b1;
    foreach (qpns[i]) if (!granted.exists(qpns[i])) starved++;
    if (starved != 0)
      st.error($sformatf("%0d QPs not granted in the %0d cycles after the last destroy", starved,
                         TAIL));
  endtask

  // ---------------------------------------------------------------------------------------------
  // A QP alone in static class 7 at 400 Gb/s with 162-byte packets stays in its class head
  // while classes 0 to 6 carry the load of tx_throughput_dcqcn. It is destroyed, re-created
  // and backlogged again in four rounds. Grants of the QP are counted from the destroy's CMD
  // write, its trace record and the fall of CMD_BUSY, which lies after the last CMD_STATUS
  // read that saw it high and no later than the first that saw it low. The interface
  // specification (Destroy time) allows no grant presented more than 16 cycles after the trace
  // record.
  task automatic test_destroy_granted();
    localparam int unsigned TC = 7;
    localparam int unsigned ROUNDS = 4;
    localparam int unsigned LAST_GRANT = 16;
    int unsigned victim = st.num_qp - 1;
    int unsigned qpns[$], rate_of[int], rate;
    longint unsigned after_write = 0, after_record = 0, after_busy = 0, after_done = 0;

    bring_up();
    axi.max_delay = 0;
    class_ctrl(TC, vg_pkg::MODE_STATIC);
    load_classes(7, st.num_qp - 1, qpns, rate_of);
    rate = regs.class_params(TC).static_rate;
    if (rate != 400 * GBPS)
      st.error($sformatf("class %0d static rate %0d, not 400 Gb/s", TC, rate));

    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned earlier, write_cycle, record, busy, done;
      int unsigned from = env.tp.grant_log.size();
      int unsigned n_write = 0, n_record = 0, n_busy = 0, n_done = 0, n_late = 0;
      longint unsigned last_shown = 0;
      env.create(victim, TC);
      env.wait_cycles(200);
      env.tp.sendq.delete(victim);
      keep_backlogged(victim, '{WIRE_64}, 6);
      env.wait_cycles(3000 + $urandom_range(1000, 0));

      // The stimulus: the QP is granted in the cycles just before its destroy
      earlier = count_grants(victim, vif.cycle - 1000, vif.cycle);
      if (earlier == 0)
        st.error($sformatf("QP %0d not granted in the 1,000 cycles before its destroy", victim));

      timed_destroy(victim);
      write_cycle = env.cmd_performed;
      record = env.destroy_record;
      busy = env.cmd_busy_sample;
      done = env.cmd_done_sample;
      stop_backlog(victim);
      idle_wait(2000);

      for (int g = from; g < env.tp.grant_log.size(); g++) begin
        vg_grant_rec_t r = env.tp.grant_log[g];
        if (r.qpn != victim || r.cycle < write_cycle) continue;
        n_write++;
        if (r.cycle > record) n_record++;
        if (r.shown > last_shown) last_shown = r.shown;
        if (r.shown > record + LAST_GRANT) n_late++;
        if (r.shown > busy) n_busy++;
        if (done != 0 && r.shown >= done) n_done++;
      end
      $display(
          "MEASURED: round %0d: QP %0d granted %0d times in the 1,000 cycles before its destroy, CMD write at %0d, trace record %0d, CMD_BUSY high at %0d and low at %0d; grants taken from the CMD write %0d, after the trace record %0d, shown after the last busy read %0d, shown from the first done read on %0d, last shown %0d cycles after the trace record",
          round, victim, earlier, write_cycle, record, busy, done, n_write, n_record, n_busy, n_done,
          longint'(last_shown) - longint'(record));
      after_write += n_write;
      after_record += n_record;
      after_busy += n_busy;
      after_done += n_done;
      if (done == 0) st.error($sformatf("destroy %0d of QP %0d never seen complete", round, victim));
      if (n_late != 0)
        st.error($sformatf(
                 "destroy %0d: %0d grants of QP %0d presented more than %0d cycles after the trace record",
                 round, n_late, victim, LAST_GRANT));
      if (n_done != 0)
        st.error($sformatf(
                 "destroy %0d: %0d grants of QP %0d presented after CMD_BUSY fell", round, n_done,
                 victim));
    end
    $display(
        "MEASURED: %0d destroys of a QP kept in its class head: %0d grants from the CMD write, %0d after the trace record, %0d shown after the last busy read, %0d shown after CMD_BUSY fell",
        ROUNDS, after_write, after_record, after_busy, after_done);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Class 3 is paused with 64 QPs backlogged, so its prefetch queue is full and most of its QPs
  // wait on its eligible lists. In each of six rounds one of them is destroyed, created again
  // in class 0 and reported backlogged there. Each destroy must keep to its bound, the create
  // must not wait for the paused class, and the QP must be granted in class 0 while class 3 is
  // still paused. Once class 3 is released, every QP left in it must be granted in class 3.
  task automatic test_destroy_paused();
    localparam int unsigned PAUSED_TC = 3;
    localparam int unsigned NEW_TC = 0;
    localparam int unsigned FIRST = 200;
    localparam int unsigned COUNT = 64;
    localparam int unsigned ROUNDS = 6;
    localparam int unsigned SERVE_CYCLES = 2000;
    int unsigned qpns[$], victims[$], stayed[$], served = 0;
    longint unsigned released;
    bit moved[int];

    bring_up();
    axi.max_delay = 0;
    class_ctrl(NEW_TC, vg_pkg::MODE_STATIC, 1'b0, 1'b0);
    env.write_shadow(regs.class_addr(NEW_TC, regs.STATIC_RATE), 10 * GBPS);
    class_ctrl(PAUSED_TC, vg_pkg::MODE_STATIC, 1'b0, 1'b0);
    env.write_shadow(regs.class_addr(PAUSED_TC, regs.STATIC_RATE), 10 * GBPS);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(FIRST, COUNT, PAUSED_TC, qpns);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_64});
    env.wait_cycles(5000);
    env.mac.pause[PAUSED_TC] = 1'b1;
    idle_wait(5000);

    for (int round = 0; round < ROUNDS; round++) begin
      int unsigned q;
      longint unsigned create_cycles, from;
      do q = FIRST + $urandom_range(COUNT - 1, 0); while (moved.exists(q));
      moved[q] = 1'b1;
      victims.push_back(q);
      timed_destroy(q);
      stop_backlog(q);
      idle_wait(10);
      env.create(q, NEW_TC);
      create_cycles = env.cmd_done_sample - env.cmd_performed;
      idle_wait(200);
      env.tp.sendq.delete(q);
      from = vif.cycle;
      keep_backlogged(q, '{WIRE_64});
      idle_wait(SERVE_CYCLES);
      $display(
          "MEASURED: round %0d: QP %0d destroyed in paused class %0d, created again in class %0d within %0d cycles of its CMD write, %0d grants in the next %0d cycles",
          round, q, PAUSED_TC, NEW_TC, create_cycles, count_grants(q, from, vif.cycle),
          SERVE_CYCLES);
      if (count_grants(q, from, vif.cycle) == 0)
        st.error($sformatf("QP %0d not granted in class %0d after it was created again", q,
                           NEW_TC));
    end

    env.mac.pause[PAUSED_TC] = 1'b0;
    released = vif.cycle;
    env.wait_cycles(20_000);
    foreach (qpns[i]) if (!moved.exists(qpns[i])) stayed.push_back(qpns[i]);
    foreach (stayed[i])
    if (count_grants(stayed[i], released, vif.cycle) != 0) served++;
    else
      st.error($sformatf("QP %0d of class %0d not granted after its class was released",
                         stayed[i], PAUSED_TC));
    foreach (env.tp.grant_log[g]) begin
      vg_grant_rec_t r = env.tp.grant_log[g];
      if (r.cycle < released) continue;
      if (moved.exists(r.qpn) && r.tc != NEW_TC)
        st.error($sformatf("QP %0d granted in class %0d after it moved to class %0d", r.qpn,
                           r.tc, NEW_TC));
      if (!moved.exists(r.qpn) && r.qpn >= FIRST && r.qpn < FIRST + COUNT && r.tc != PAUSED_TC)
        st.error($sformatf("QP %0d of class %0d granted in class %0d", r.qpn, PAUSED_TC, r.tc));
    end
    $display("MEASURED: %0d of the %0d QPs left in class %0d granted within 20,000 cycles of its release",
             served, stayed.size(), PAUSED_TC);
  endtask
endclass
