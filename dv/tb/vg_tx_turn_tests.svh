// Transmit-path tests of turns within a class, spread slow QPs, head lengths and CNP latency

class vg_tx_turn_tests extends vg_tx_contract_tests;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_turns(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_turns": test_turns();
      "tx_fast_slow_spread": test_fast_slow_spread();
      "tx_head_lengths_random": test_head_lengths_random();
      "tx_cnp_effect_busy": test_cnp_effect_busy();
      default: handled = 1'b0;
    endcase
    if (!handled) return;
    if (expect_fd != 0) $fclose(expect_fd);
    if (marks_fd != 0) $fclose(marks_fd);
    expect_fd = 0;
    marks_fd  = 0;
    finish_transport();
  endtask

  // ---------------------------------------------------------------------------------------------
  // +qps=N QPs of class 0, unlimited, static at 400 Gb/s (+mode=static) or DCQCN with every Rc
  // at 400 Gb/s and RP off (+mode=dcqcn), always backlogged with 162-byte packets. In every
  // mode each QP is eligible in every cycle, because an unlimited QP is eligible at once and
  // a paced QP at 400 Gb/s granted one cycle in N keeps its departure far behind the timebase.
  // The reports keep the length, so nothing holds a QP either. Turns therefore leave no slack,
  // and every run of N consecutive grants must hold each QP once.
  task automatic test_turns();
    localparam int unsigned SETTLE = 1_000;
    localparam int unsigned SPAN = 3_000;
    int unsigned count = 8;
    string mode_name = "unlimited";
    int unsigned qpns[$];
    longint unsigned first;
    void'($value$plusargs("qps=%d", count));
    void'($value$plusargs("mode=%s", mode_name));

    bring_up();
    if (mode_name == "static") begin
      class_ctrl(0, vg_pkg::MODE_STATIC);
      env.write_shadow(regs.class_addr(0, regs.STATIC_RATE), 400 * GBPS);
    end else if (mode_name == "dcqcn") class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    else class_ctrl(0, vg_pkg::MODE_UNLIMITED);
    env.commit_expect(vg_pkg::ST_OK);
    for (int i = 0; i < count; i++) begin
      env.create(13 + 67 * i, 0);
      qpns.push_back(13 + 67 * i);
      if (mode_name == "dcqcn") set_rate(13 + 67 * i, 400 * GBPS);
    end
    env.wait_cycles(200);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_64});

    env.wait_cycles(SETTLE);
    first = vif.cycle;
    env.wait_cycles(SPAN);
    check_turns($sformatf("%0d QPs, %s", count, mode_name), qpns, first, vif.cycle);
  endtask

  function void check_turns(string label, int unsigned qpns[$], longint unsigned first,
                            longint unsigned last);
    int unsigned order[$];
    longint unsigned order_cycle[$];
    int unsigned grants[int];
    int unsigned bad = 0, low = 0, high = 0;
    foreach (qpns[i]) grants[qpns[i]] = 0;
    foreach (env.tp.grant_log[g])
    if (env.tp.grant_log[g].cycle >= first && env.tp.grant_log[g].cycle < last) begin
      order.push_back(env.tp.grant_log[g].qpn);
      order_cycle.push_back(env.tp.grant_log[g].cycle);
      if (grants.exists(env.tp.grant_log[g].qpn)) grants[env.tp.grant_log[g].qpn]++;
    end

    // Every run of N consecutive grants
    for (int i = 0; i + qpns.size() <= order.size(); i++) begin
      bit seen[int];
      for (int k = i; k < i + qpns.size(); k++) seen[order[k]] = 1'b1;
      if (seen.size() != qpns.size()) begin
        bad++;
        if (bad <= 5)
          st.error($sformatf(
                   "%s: the %0d grants from cycle %0d hold only %0d QPs",
                   label,
                   qpns.size(),
                   order_cycle[i],
                   seen.size()
                   ));
      end
    end
    if (bad > 5) st.error($sformatf("%s: %0d further runs without every QP", label, bad - 5));

    low  = order.size();
    high = 0;
    foreach (grants[q]) begin
      if (grants[q] < low) low = grants[q];
      if (grants[q] > high) high = grants[q];
    end
    $display(
        "MEASURED: turns, %s: %0d grants in %0d cycles, %0d to %0d per QP, %0d of %0d runs of %0d grants without every QP",
        label, order.size(), last - first, low, high, bad, order.size() - qpns.size() + 1,
        qpns.size());
    foreach (qpns[i])
    $display("MEASURED: turns, %s: QP %0d %0d grants", label, qpns[i], grants[qpns[i]]);
    if (order.size() < last - first - 8)
      st.error($sformatf("%s: %0d grants in %0d cycles", label, order.size(), last - first));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One DCQCN class at 300 Gb/s for one QP and 1 Gb/s for 81 others. The fast QP is backlogged
  // first and then one slow QP every 5 cycles, so the slow QPs fall due in successive 16 ns
  // slots. K = T = 4,095 us and B = 2^26 - 1 keep timer and byte events from changing a rate.
  task automatic test_fast_slow_spread();
    localparam int unsigned FAST = 1000;
    int unsigned qpns[$];
    longint unsigned first;

    bring_up();
    class_ctrl(0, vg_pkg::MODE_DCQCN);
    env.write_shadow(regs.class_addr(0, regs.TIMERS), {4'd0, 12'd4095, 4'd0, 12'd4095});
    env.write_shadow(regs.class_addr(0, regs.B_BYTES), 32'h03FF_FFFF);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(FAST, 82, 0, qpns);
    set_rate(FAST, 300 * GBPS);
    for (int i = 1; i < 82; i++) set_rate(qpns[i], GBPS);
    env.wait_cycles(200);

    foreach (qpns[i]) begin
      keep_backlogged(qpns[i], '{WIRE_64});
      env.wait_cycles(5);
    end

    env.wait_cycles(10_000);
    first = vif.cycle;
    idle_wait(140_000);
    expect_rate("300G_162B_fast_spread", FAST, 300 * GBPS, first, vif.cycle);
    for (int i = 1; i < 82; i++)
      expect_rate($sformatf("1G_162B_slow_spread_%0d", qpns[i]), qpns[i], GBPS, first, vif.cycle);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Proof configuration: four QPs, each alone in its class (0 and 2 static at 40 Gb/s, 1 and 3
  // unlimited), random lengths of 162 to 1,598 bytes with true reports 0 to 20 cycles after
  // each grant, and gnt_ready_i high three cycles in four
  task automatic test_head_lengths_random();
    localparam int unsigned RUN = 60_000;

    contract_up(0);
    env.tp.report_delay_spread = 20;
    for (int c = 0; c < 4; c++) begin
      if (c % 2 == 0) begin
        class_ctrl(c, vg_pkg::MODE_STATIC);
        env.write_shadow(regs.class_addr(c, regs.STATIC_RATE), 40 * GBPS);
      end else class_ctrl(c, vg_pkg::MODE_UNLIMITED);
    end
    env.commit_expect(vg_pkg::ST_OK);
    for (int q = 0; q < 4; q++) env.create(q, q);
    env.wait_cycles(200);

    env.tp.ready_pattern = '{1'b1, 1'b1, 1'b1, 1'b0};
    for (int q = 0; q < 4; q++) begin
      int unsigned lengths[$];
      repeat (4093) lengths.push_back($urandom_range(1598, 162));
      keep_backlogged(q, lengths);
    end

    idle_wait(RUN);
    expect_contract("random_162_to_1598_reported_0_to_20_cycles_late");
  endtask

  // ---------------------------------------------------------------------------------------------
  // CNP at rx_i to the pacer under the requirements' load. 8,191 QPs of class 0 (DCQCN, reset
  // timers) take one CNP each per 50 us round, in a new random order every round, so the gap
  // between two CNPs of a QP runs from 0 to 100 us and the 55 us timers fire for the longer
  // ones. A completion is presented in every cycle. The probe QP is alone in class 1 at
  // 400 Gb/s with 1,122-byte packets and allowance 0, so the spacing after each of its grants
  // shows whether the grant was placed with the old or the new interval. With +random_times
  // the CNPs of a round come at random times, so they bunch up at rx_i now and then.
  bit load_stop;
  longint unsigned load_cnps;

  task automatic test_cnp_effect_busy();
    localparam int unsigned PROBE = 8191;
    localparam int unsigned LOAD_QPS = 8191;
    localparam int unsigned ROUND = 16_650;
    localparam int unsigned WARM_ROUNDS = 3;
    localparam int unsigned TRIALS = 300;
    int unsigned qpns[$];
    int unsigned histogram_old[int], histogram_new[int];
    int unsigned worst_old = 0, worst_new = 0, late = 0, trials = 0, timer_records = 0;
    int unsigned cnp_records = 0;
    longint unsigned completions_from, trials_from, cnps_from;
    longint unsigned records_from;

    bring_up();
    env.write_shadow(regs.class_addr(1, regs.TIMERS), {4'd0, 12'd4095, 4'd0, 12'd4095});
    env.write_shadow(regs.class_addr(1, regs.B_BYTES), 32'h03FF_FFFF);
    env.write_shadow(regs.class_addr(1, regs.ALLOWANCE_NS), 0);
    env.commit_expect(vg_pkg::ST_OK);
    axi.max_delay = 0;
    for (int unsigned q = 0; q < LOAD_QPS; q++) begin
      env.create(q, 0);
      if (q % 256 == 0) st.progress();
    end
    create_range(PROBE, 1, 1, qpns);
    set_rate(PROBE, 400 * GBPS);
    keep_backlogged(PROBE, '{WIRE_1K}, 6);

    // Completions of the probe's grants go at once, so they never hold up the load's
    env.tp.cpl_delay_min = 0;
    env.tp.cpl_delay_max = 0;
    fork
      cnp_load(LOAD_QPS, ROUND);
      completion_load(LOAD_QPS);
    join_none
    idle_wait(WARM_ROUNDS * ROUND);
    records_from = env.trace.records.size();
    completions_from = total_completions();
    cnps_from = load_cnps;
    trials_from = vif.cycle;

    for (int trial = 0; trial < TRIALS; trial++) begin
      int unsigned from, records;
      longint unsigned sent_at, cnp_at, limit;
      int unsigned new_rate = 0, last_old = 0, first_new = 0;
      bit have_old = 1'b0, have_new = 1'b0;
      real new_ivl;

      env.wait_cycles($urandom_range(300, 120));
      from = env.tp.grant_log.size();
      records = env.trace.records.size();
      sent_at = vif.cycle;
      mark_cnp(PROBE);
      while (!rx_cnp_cycle.exists(PROBE) || rx_cnp_cycle[PROBE] < sent_at) @(posedge vif.clk);
      cnp_at = rx_cnp_cycle[PROBE];

      // New Rc from the CNP record
      limit  = cnp_at + 2000;
      while (new_rate == 0 && vif.cycle < limit) begin
        @(posedge vif.clk);
        for (int r = records; r < env.trace.records.size(); r++)
        if (env.trace.records[r].qpn == PROBE && env.trace.records[r].op.cnp)
          new_rate = env.trace.records[r].ctx.rc;
        records = env.trace.records.size();
      end
      if (new_rate == 0) begin
        st.error($sformatf(
                 "no CNP record for the probe within 2,000 cycles of its CNP at %0d", cnp_at));
        continue;
      end
      new_ivl = 256_000.0 / real'(new_rate);

      // Grants until two have come at the new spacing
      limit   = vif.cycle + 4000;
      while (vif.cycle < limit) begin
        int unsigned fresh = 0;
        longint unsigned prev = 0;
        int unsigned prev_len = 0;
        for (int g = from; g < env.tp.grant_log.size(); g++) begin
          vg_grant_rec_t rec = env.tp.grant_log[g];
          if (rec.qpn != PROBE) continue;
          if (prev >= cnp_at && real'(rec.cycle - prev) * NS_PER_CYCLE >=
              real'(prev_len) * new_ivl * (1.0 - SPACING_REL_SLACK) - SPACING_NS_SLACK)
            fresh++;
          prev = rec.cycle;
          prev_len = rec.len;
        end
        if (fresh >= 2) break;
        repeat (8) @(posedge vif.clk);
      end

      // Each spacing from a grant at or after the CNP: short of the new product means the
      // grant was placed with the old interval
      begin
        longint unsigned prev = 0;
        int unsigned prev_len = 0;
        for (int g = from; g < env.tp.grant_log.size(); g++) begin
          vg_grant_rec_t rec = env.tp.grant_log[g];
          if (rec.qpn != PROBE) continue;
          if (prev >= cnp_at) begin
            int unsigned after = prev - cnp_at;
            real spacing = real'(rec.cycle - prev) * NS_PER_CYCLE;
            real needed = real'(prev_len) * new_ivl * (1.0 - SPACING_REL_SLACK) - SPACING_NS_SLACK;
            if (spacing < needed) begin
              if (have_new)
                st.error($sformatf(
                         "probe grant %0d cycles after the CNP at %0d spaced at the old rate after one at the new",
                         after,
                         cnp_at
                         ));
              have_old = 1'b1;
              last_old = after;
              if (after >= CNP_LIMIT_CYCLES) begin
                late++;
                if (late <= 5)
                  st.error($sformatf(
                           "probe grant %0d cycles after the CNP at cycle %0d is followed %0.1f ns later, the new rate needs %0.1f ns",
                           after,
                           cnp_at,
                           spacing,
                           needed
                           ));
              end
            end else if (!have_new) begin
              have_new  = 1'b1;
              first_new = after;
            end
          end
          prev = rec.cycle;
          prev_len = rec.len;
        end
      end
      if (!have_new) begin
        st.error($sformatf("no probe grant at the new spacing after the CNP at %0d", cnp_at));
        continue;
      end
      trials++;
      if (have_old) begin
        histogram_old[last_old/8]++;
        if (last_old > worst_old) worst_old = last_old;
      end else histogram_old[-1]++;
      histogram_new[first_new/8]++;
      if (first_new > worst_new) worst_new = first_new;

      set_rate(PROBE, 400 * GBPS);
      st.progress();
    end
    load_stop = 1'b1;

    foreach (env.trace.records[r]) begin
      if (r < records_from || env.trace.records[r].cfg) continue;
      if (env.trace.records[r].op.alpha_decay || env.trace.records[r].op.inc_timer) timer_records++;
      if (env.trace.records[r].op.cnp) cnp_records++;
    end
    $display(
        "MEASURED: load over the %0d cycles of the trials: %0d CNPs to %0d QPs of class 0 (%0d applied with the probe's), %0d timer records, %0d completions",
        vif.cycle - trials_from, load_cnps - cnps_from, LOAD_QPS, cnp_records, timer_records,
        total_completions() - completions_from);
    $display(
        "MEASURED: CNP at rx_i to the pacer under load, %0d trials: latest grant at the old spacing %0d cycles after the CNP, first grant at the new spacing at most %0d cycles after it, %0d grants at the old spacing from %0d cycles on",
        trials, worst_old, worst_new, late, CNP_LIMIT_CYCLES);
    foreach (histogram_old[b])
      if (b < 0)
        $display(
            "MEASURED: trials with no grant at the old spacing after the CNP: %0d", histogram_old[b]
        );
      else
        $display(
            "MEASURED: latest grant at the old spacing %0d to %0d cycles after the CNP: %0d trials",
            8 * b,
            8 * b + 7,
            histogram_old[b]
        );
    foreach (histogram_new[b])
      $display(
          "MEASURED: first grant at the new spacing %0d to %0d cycles after the CNP: %0d trials",
          8 * b,
          8 * b + 7,
          histogram_new[b]
      );
    if (late > 5) st.error($sformatf("%0d further late grants", late - 5));
    if (timer_records == 0) st.error("no timer event fired during the trials");
    if (trials < TRIALS / 2) st.error($sformatf("only %0d of %0d trials measured", trials, TRIALS));

    // A trial without a grant at the old spacing after the CNP bounds nothing from below
    if (histogram_old.exists(-1) && histogram_old[-1] > trials / 2)
      st.error($sformatf(
               "%0d of %0d trials had no grant at the old spacing after the CNP, so the probe's grants do not show the latency",
               histogram_old[-1],
               trials
               ));
  endtask

  function longint unsigned total_completions();
    longint unsigned n = 0;
    for (int c = 0; c < 8; c++) n += env.tp.cpl_count[c];
    return n;
  endfunction

  // One CNP per QP per round, each round in a new random order. The rx model queues CNPs that
  // fall due together and drives one per cycle.
  task automatic cnp_load(int unsigned count, int unsigned round);
    int unsigned order[$];
    int unsigned offset[$];
    bit random_times = $test$plusargs("random_times");
    for (int unsigned q = 0; q < count; q++) order.push_back(q);
    while (!load_stop) begin
      longint unsigned start = vif.cycle;
      order.shuffle();

      // Evenly spaced, or each at a uniform random time of the round (+random_times)
      offset.delete();
      for (int unsigned i = 0; i < count; i++)
      offset.push_back(random_times ? $urandom_range(round - 1, 0) : i * round / count);
      offset.sort();
      foreach (order[i]) begin
        longint unsigned due = start + offset[i];
        while (vif.cycle < due) @(posedge vif.clk);
        if (load_stop) break;

        // The rx port assumes 16 cycles between CNPs of one QP
        if (env.rx.cnp_age(order[i]) < 32) continue;
        env.rx.send(order[i], 0, 1'b0, 1'b1);
        load_cnps++;
      end
    end
  endtask

  task automatic completion_load(int unsigned count);
    while (!load_stop) begin
      @(posedge vif.clk);
      if (env.tp.cpl_q.size() < 2)
        env.tp.inject_completion($urandom_range(count - 1, 0), $urandom_range(WIRE_4K, WIRE_64));
    end
  endtask
endclass
