// Transmit-path tests for pacing corners: corrections, rate sweep, CNP effect and throughput

class vg_tx_pacing_tests extends vg_tx_defect_tests;

  // The interval is within 2^-15 of 256,000 / rate and a departure is truncated to 2^-16 ns,
  // so a spacing may fall short of the exact product by a little more than that
  localparam real SPACING_REL_SLACK = 1.0 / 16_384.0;
  localparam real SPACING_NS_SLACK = 0.01;
  localparam int unsigned CNP_LIMIT_CYCLES = 32;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_adj_slow_class": test_adj_slow_class();
      "tx_cnp_effect_loaded": test_cnp_effect_loaded();
      "tx_throughput_dcqcn": test_throughput_dcqcn();
      "tx_window_sweep": test_window_sweep();
      "tx_adj_positive": test_adj_positive();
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
  // 120 QPs of one class at 1 to 10 Gb/s send 64-byte payloads (162 bytes on the wire) while
  // every head is reported at +charged=N bytes (4,194 by default, a 4 KB payload), so every
  // report after a grant carries adj = 162 - N. With +report_delay=N the report leaves N
  // cycles after the grant, when the QP is already back in the calendar.
  task automatic test_adj_slow_class();
    int unsigned tier_gbps[4] = '{1, 2, 5, 10};
    int unsigned tier_qps[4] = '{64, 32, 16, 8};
    int unsigned charged = WIRE_4K;
    int unsigned delay = 0;
    int unsigned qpns[$];
    int unsigned rates[$];
    longint unsigned first;
    void'($value$plusargs("charged=%d", charged));
    void'($value$plusargs("report_delay=%d", delay));

    bring_up();
    env.tp.report_delay = delay;
    class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    foreach (tier_gbps[t]) begin
      int unsigned tier[$];
      create_range(2000 + 128 * t, tier_qps[t], 0, tier);
      foreach (tier[i]) begin
        qpns.push_back(tier[i]);
        rates.push_back(tier_gbps[t] * GBPS);
      end
    end
    foreach (qpns[i]) begin
      set_rate(qpns[i], rates[i]);
      env.tp.report_len[qpns[i]] = charged;
    end
    env.wait_cycles(200);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_64});

    // Two charged gaps at 1 Gb/s settle every QP into its schedule
    env.wait_cycles(25_000);
    first = vif.cycle;
    env.tp.adjusted = 0;
    idle_wait(150_000);
    $display(
        "MEASURED: %0d QPs in class 0, heads reported at %0d bytes after %0d cycles, %0d-byte packets sent: %0d grants corrected by %0d bytes",
        qpns.size(), charged, delay, WIRE_64, env.tp.adjusted, int'(WIRE_64) - int'(charged));
    if (env.tp.adjusted == 0) st.error("no grant was corrected, so adj was never negative");
    foreach (qpns[i])
      expect_rate(
          $sformatf(
          "%0dG_charged_%0d_sent_%0d_after_%0d_cycles", rates[i] / GBPS, charged, WIRE_64, delay),
          qpns[i], rates[i], first, vif.cycle, $sformatf("%0d", WIRE_64));
    foreach (qpns[i])
      expect_departures($sformatf(
                        "%0dG_charged_%0d_after_%0d_cycles", rates[i] / GBPS, charged, delay),
                        qpns[i], rates[i]);
  endtask

  // ---------------------------------------------------------------------------------------------
  // CNPs to QPs of a loaded class (64 QPs at 4 Gb/s, 162-byte packets) and to one QP alone in
  // its class at 400 Gb/s with 1,122-byte packets. Allowance 0 makes every grant's spacing to
  // the next at least the granted length times the interval it was computed with, so the
  // spacing after a grant 32 or more cycles past the CNP shows that the new rate was used.
  // A loaded QP is granted once in 108 cycles or more, so a CNP at a random time leaves a
  // grant within 8 cycles past the limit in about one trial of fifteen. Every fourth trial
  // therefore aims its CNP at 32 to 39 cycles ahead of the QP's next grant.
  task automatic test_cnp_effect_loaded();
    localparam int unsigned LOADED_QPS = 64;
    localparam int unsigned TRIALS = 200;
    int unsigned loaded[$], lone[$];
    int unsigned base_rate[int];
    int unsigned checked = 0, tight = 0, old_latest = 0;
    int unsigned trials_loaded = 0, trials_lone = 0, trials_aimed = 0;

    bring_up();
    for (int c = 0; c < 2; c++) begin
      class_ctrl(c, vg_pkg::MODE_DCQCN);
      env.write_shadow(regs.class_addr(c, regs.TIMERS), {4'd0, 12'd4095, 4'd0, 12'd4095});
      env.write_shadow(regs.class_addr(c, regs.B_BYTES), 32'h03FF_FFFF);
      env.write_shadow(regs.class_addr(c, regs.ALLOWANCE_NS), 0);
    end
    env.commit_expect(vg_pkg::ST_OK);
    create_range(3000, LOADED_QPS, 0, loaded);
    create_range(3100, 1, 1, lone);
    foreach (loaded[i]) base_rate[loaded[i]] = 4 * GBPS;
    base_rate[lone[0]] = 400 * GBPS;
    foreach (base_rate[q]) set_rate(q, base_rate[q]);

    // Completions would start byte events, so the pipeline has only the CNP to apply
    env.tp.cpl_enable = 1'b0;
    foreach (loaded[i]) keep_backlogged(loaded[i], '{WIRE_64});
    keep_backlogged(lone[0], '{WIRE_1K}, 6);
    env.wait_cycles(20_000);

    for (int trial = 0; trial < TRIALS; trial++) begin
      int unsigned q = trial % 4 == 3 ? lone[0] : loaded[$urandom_range(LOADED_QPS-1, 0)];
      int unsigned from, records;
      longint unsigned sent_at, cnp_at, limit;
      int unsigned new_rate = 0;
      real new_ivl;

      env.wait_cycles($urandom_range(200, 60));

      // Aimed trial: the next grant is predicted from the spacing of the QP's last two
      if (trial % 4 == 1) begin
        int unsigned lead = CNP_LIMIT_CYCLES + trials_aimed % 8;
        int unsigned seen = env.tp.grant_log.size();
        longint unsigned latest = 0, predicted = 0;
        limit = vif.cycle + 2000;
        while (predicted == 0 && vif.cycle < limit) begin
          @(posedge vif.clk);
          for (int g = seen; g < env.tp.grant_log.size(); g++)
          if (env.tp.grant_log[g].qpn == q) begin
            if (latest != 0) predicted = 2 * env.tp.grant_log[g].cycle - latest;
            latest = env.tp.grant_log[g].cycle;
          end
          seen = env.tp.grant_log.size();
        end
        if (predicted == 0) st.error($sformatf("QP %0d: not granted twice in 2,000 cycles", q));
        while (vif.cycle + 2 < predicted - lead) @(posedge vif.clk);
        trials_aimed++;
      end

      from = env.tp.grant_log.size();
      records = env.trace.records.size();
      sent_at = vif.cycle;
      mark_cnp(q);
      while (!rx_cnp_cycle.exists(q) || rx_cnp_cycle[q] < sent_at) @(posedge vif.clk);
      cnp_at = rx_cnp_cycle[q];

      // The new Rc from the CNP's trace record
      limit  = cnp_at + 100;
      while (new_rate == 0 && vif.cycle < limit) begin
        @(posedge vif.clk);
        for (int r = records; r < env.trace.records.size(); r++)
        if (env.trace.records[r].qpn == q && env.trace.records[r].op.cnp)
          new_rate = env.trace.records[r].ctx.rc;
        records = env.trace.records.size();
      end
      if (new_rate == 0) begin
        st.error($sformatf("no CNP record for QP %0d within 100 cycles of its CNP", q));
        continue;
      end
      new_ivl = 256_000.0 / real'(new_rate);

      // Wait for a grant 32 or more cycles after the CNP and the grant after it
      limit   = cnp_at + 4000;
      forever begin
        int unsigned n = 0;
        for (int g = from; g < env.tp.grant_log.size(); g++)
        if (env.tp.grant_log[g].qpn == q && env.tp.grant_log[g].cycle >= cnp_at + CNP_LIMIT_CYCLES)
          n++;
        if (n >= 2 || vif.cycle >= limit) break;
        repeat (16) @(posedge vif.clk);
      end

      // Every spacing from a grant after the CNP: short of the new product means the old
      // interval, which is a failure from the 32nd cycle on
      begin
        longint unsigned prev_cycle = 0;
        int unsigned prev_len = 0;
        bit have_prev = 1'b0;
        int unsigned pairs = 0;
        for (int g = from; g < env.tp.grant_log.size(); g++) begin
          vg_grant_rec_t rec = env.tp.grant_log[g];
          if (rec.qpn != q) continue;
          if (have_prev && prev_cycle >= cnp_at) begin
            real spacing = real'(rec.cycle - prev_cycle) * NS_PER_CYCLE;
            real needed = real'(prev_len) * new_ivl * (1.0 - SPACING_REL_SLACK) - SPACING_NS_SLACK;
            int unsigned after = prev_cycle - cnp_at;
            if (spacing < needed) begin
              if (after > old_latest) old_latest = after;
              if (after >= CNP_LIMIT_CYCLES)
                st.error($sformatf(
                         "QP %0d: grant %0d cycles after the CNP at cycle %0d is followed %0.1f ns later, the new rate needs %0.1f ns",
                         q,
                         after,
                         cnp_at,
                         spacing,
                         needed
                         ));
            end
            if (after >= CNP_LIMIT_CYCLES) begin
              pairs++;
              if (after < CNP_LIMIT_CYCLES + 8) tight++;
            end
          end
          prev_cycle = rec.cycle;
          prev_len   = rec.len;
          have_prev  = 1'b1;
        end
        if (pairs == 0)
          st.error($sformatf(
                   "QP %0d: no two grants from 32 cycles after the CNP at cycle %0d", q, cnp_at));
        checked += pairs;
      end
      if (q == lone[0]) trials_lone++;
      else trials_loaded++;

      // Back to the old rate before the next trial, well clear of the next CNP
      set_rate(q, base_rate[q]);
      st.progress();
    end
    $display(
        "MEASURED: CNP at rx_i to the pacer, %0d trials in a class of %0d QPs at 4 Gb/s (%0d aimed) and %0d on a lone QP at 400 Gb/s: latest grant spaced at the old rate %0d cycles after the CNP (limit %0d), %0d spacings checked from the limit on, %0d of them from grants within 8 cycles of it",
        trials_loaded, LOADED_QPS, trials_aimed, trials_lone, old_latest, CNP_LIMIT_CYCLES, checked,
        tight);
    if (tight < 10) st.error("too few grants just past the 32-cycle limit to measure it");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Every QP backlogged in DCQCN mode, each at its own Rc, packets of 162 to 4,194 bytes
  // mixed in every QP. A create takes the class MAX_RATE, so the QPs are created in four
  // rounds with new rates committed before each, which gives 32 rates from 2.1 to 3.65 times
  // the fair share, every one above 1 Gb/s. With +settle grants are held until every first
  // report is taken, every QP sends 1,122-byte packets for a while, and the mixed lengths
  // start after that.
  task automatic test_throughput_dcqcn();
    localparam int unsigned ROUNDS = 4;
    int unsigned lengths[4] = '{WIRE_64, WIRE_1K, WIRE_4K, 600};
    real mean_len = real'(WIRE_64 + WIRE_1K + WIRE_4K + 600) / 4.0;
    real fair = 1e9 / NS_PER_CYCLE / real'(st.num_qp) * mean_len * 8.0 / 31_250.0;
    bit settle = $test$plusargs("settle");
    int unsigned qpns[$];
    real ivl_ns[int];
    int unsigned rate_of[int];

    bring_up();
    for (int c = 0; c < 8; c++) class_ctrl(c, vg_pkg::MODE_DCQCN, 1'b0);
    axi.max_delay = 0;
    for (int r = 0; r < ROUNDS; r++) begin
      int unsigned rates[8];
      for (int c = 0; c < 8; c++) begin
        rates[c] = int'(fair * (2.1 + 0.05 * (4 * c + r)));
        env.write_shadow(regs.class_addr(c, regs.MAX_RATE), rates[c]);
      end
      env.commit_expect(vg_pkg::ST_OK);
      for (int unsigned q = r * st.num_qp / ROUNDS; q < (r + 1) * st.num_qp / ROUNDS; q++) begin
        env.create(q, q % 8);
        qpns.push_back(q);
        ivl_ns[q]  = 256_000.0 / real'(rates[q%8]);
        rate_of[q] = rates[q%8];
        if (q % 256 == 0) st.progress();
      end
    end
    $display("MEASURED: fair share at the mean length %0.1f bytes: %0.0f LSB (%0.3f Gb/s)",
             mean_len, fair, fair * 31_250.0 / 1e9);

    if (settle) begin
      longint unsigned limit = vif.cycle + 100_000;

      // Grants held until every first report has been taken, so that no report waits
      env.tp.hold = 1'b1;
      foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_1K}, 3);
      while (env.tp.reports.size() != 0 && vif.cycle < limit) @(posedge vif.clk);
      if (env.tp.reports.size() != 0) st.error("the first reports were not all taken");
      env.wait_cycles(2000);
      env.tp.hold = 1'b0;
      env.wait_cycles(3 * st.num_qp + 8000);
      measure_throughput("DCQCN rates, 1,122 bytes after the start", qpns, ivl_ns, 20_000);
      foreach (qpns[i]) begin
        keep_pattern[qpns[i]].delete();
        for (int k = 0; k < 4; k++) keep_pattern[qpns[i]].push_back(lengths[(qpns[i]+k)%4]);
      end
      env.wait_cycles(2 * st.num_qp);
    end else begin
      foreach (qpns[i]) begin
        int unsigned pattern[$];
        for (int k = 0; k < 4; k++) pattern.push_back(lengths[(qpns[i]+k)%4]);
        keep_backlogged(qpns[i], pattern, 3);
      end
      env.wait_cycles(3 * st.num_qp + 8000);
    end
    measure_throughput("DCQCN rates, 162 to 4,194 bytes mixed", qpns, ivl_ns, 60_000);
    foreach (qpns[i]) expect_departures("dcqcn_rates_mixed_lengths", qpns[i], rate_of[qpns[i]]);
  endtask

  // Window rate away from the round figures. First one QP alone at 400 Gb/s with 64-byte
  // payloads in DCQCN mode, then 24 QPs, three per class, at random rates from 1 to 400 Gb/s
  // (even in log) with three random payloads of 64 to 4,096 bytes each, taken in turn. The
  // rates are scaled down together, never below 1 Gb/s, until the QPs need at most 0.85 grants
  // per cycle.
  task automatic test_window_sweep();
    localparam int unsigned SWEEP_QPS = 24;
    localparam real LOAD_LIMIT = 0.85;
    localparam int unsigned WIRE_OVERHEAD = WIRE_64 - 64;
    int unsigned alone[$], qpns[$];
    int unsigned rates[SWEEP_QPS];
    int unsigned patterns[SWEEP_QPS][$];
    real gbps[SWEEP_QPS];
    real load = 0.0;
    longint unsigned first;

    bring_up();
    for (int c = 0; c < 8; c++) class_ctrl(c, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(600, 1, 0, alone);
    set_rate(alone[0], 400 * GBPS);
    keep_backlogged(alone[0], '{WIRE_64}, 6);
    env.wait_cycles(3000);
    first = vif.cycle;
    idle_wait(60_000);
    expect_rate("400G_162B_alone_dcqcn", alone[0], 400 * GBPS, first, vif.cycle);
    expect_departures("400G_162B_alone_dcqcn", alone[0], 400 * GBPS);
    stop_backlog(alone[0]);
    env.wait_cycles(200);

    for (int i = 0; i < SWEEP_QPS; i++) begin
      real mean_wire = 0.0;
      gbps[i] = 10.0 ** ($urandom_range(1_000_000, 0) / 1_000_000.0 * $log10(400.0));
      repeat (3) begin
        int unsigned wire_len = $urandom_range(4096, 64) + WIRE_OVERHEAD;
        patterns[i].push_back(wire_len);
        mean_wire += real'(wire_len) / 3.0;
      end
      load += gbps[i] * 1e9 / 8.0 / mean_wire * NS_PER_CYCLE * 1e-9;
    end
    while (load > LOAD_LIMIT) begin
      load = 0.0;
      for (int i = 0; i < SWEEP_QPS; i++) begin
        real mean_wire = real'(patterns[i][0] + patterns[i][1] + patterns[i][2]) / 3.0;
        gbps[i] = gbps[i] * 0.9 < 1.0 ? 1.0 : gbps[i] * 0.9;
        load += gbps[i] * 1e9 / 8.0 / mean_wire * NS_PER_CYCLE * 1e-9;
      end
    end
    for (int i = 0; i < SWEEP_QPS; i++) begin
      rates[i] = int'(gbps[i] * real'(GBPS));
      env.create(700 + i, i % 8);
      qpns.push_back(700 + i);
    end
    env.wait_cycles(200);
    for (int i = 0; i < SWEEP_QPS; i++) set_rate(qpns[i], rates[i]);
    foreach (qpns[i]) keep_backlogged(qpns[i], patterns[i], 6);
    $display("MEASURED: sweep QPs need %0.3f grants per cycle", load);
    env.wait_cycles(20_000);
    first = vif.cycle;
    idle_wait(100_000);
    foreach (qpns[i]) begin
      string lengths = $sformatf("%0d,%0d,%0d", patterns[i][0], patterns[i][1], patterns[i][2]);
      expect_rate($sformatf("%0.3fG_sent_%s", real'(rates[i]) / real'(GBPS), lengths), qpns[i],
                  rates[i], first, vif.cycle, lengths);
      expect_departures($sformatf("%0.3fG_sent_%s", real'(rates[i]) / real'(GBPS), lengths),
                        qpns[i], rates[i]);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // QPs at 40 to 80 Gb/s alternate 162- and 4,194-byte packets with every report sent at once.
  // The gap after a short packet is only 5 to 11 cycles, so the grant of the long packet
  // that follows is often charged 162 bytes and corrected by +4,032. Classes 0 to 3 hold one
  // such QP each, which stays in its class head register. Classes 4 to 7 hold the same rates
  // with seven 1 Gb/s QPs beside each, so the QP goes back to the calendar between grants.
  task automatic test_adj_positive();
    int unsigned gbps[4] = '{40, 50, 60, 80};
    int unsigned probes[$], companions[$];
    longint unsigned first;

    bring_up();
    for (int c = 0; c < 8; c++) class_ctrl(c, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    for (int c = 0; c < 8; c++) begin
      int unsigned q = 800 + 16 * c;
      env.create(q, c);
      probes.push_back(q);
      if (c >= 4)
        for (int k = 1; k < 8; k++) begin
          env.create(q + k, c);
          companions.push_back(q + k);
        end
    end
    env.wait_cycles(200);
    foreach (probes[i]) set_rate(probes[i], gbps[i%4] * GBPS);
    foreach (companions[i]) set_rate(companions[i], GBPS);
    foreach (probes[i]) keep_backlogged(probes[i], '{WIRE_64, WIRE_4K}, 4);
    foreach (companions[i]) keep_backlogged(companions[i], '{WIRE_4K});
    env.wait_cycles(10_000);
    first = vif.cycle;
    env.tp.adjusted = 0;
    idle_wait(120_000);
    $display("MEASURED: grants charged a length other than the packet sent: %0d", env.tp.adjusted);
    if (env.tp.adjusted == 0) st.error("every head was reported in time, so adj was never used");
    foreach (probes[i]) begin
      string company;

      // Assigned apart, since two string literals of a conditional are padded to one width
      if (i < 4) company = "alone";
      else company = "with_7_QPs_at_1G";
      expect_rate($sformatf("%0dG_162_4194_alternating_%s", gbps[i%4], company), probes[i],
                  gbps[i%4] * GBPS, first, vif.cycle, $sformatf("%0d,%0d", WIRE_64, WIRE_4K));
      expect_departures($sformatf("%0dG_162_4194_alternating_%s", gbps[i%4], company), probes[i],
                        gbps[i%4] * GBPS);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Grants per cycle over `cycles`, with the report path's state beside them. In the longest
  // run of ready cycles without a grant we count the QPs that the departure rule had already
  // made eligible: last grant at t with length L, so d <= t + L x ivl, eligible 16 ns later,
  // when no grant was corrected.
  task automatic measure_throughput(string label, int unsigned qpns[$], real ivl_ns[int],
                                    int unsigned cycles);
    int unsigned missed = 0, starved = 0, waiting_at_start = env.tp.reports.size();
    int unsigned run = 0, longest = 0, due_in_longest = 0, due_counted_at = 0;
    longint unsigned grants = 0, held = 0, start = vif.cycle, longest_at = 0;
    longint unsigned len_seen[int];
    longint unsigned last_cycle[int];
    int unsigned last_len[int];
    string lengths = "";
    foreach (env.tp.grant_log[g]) begin
      last_cycle[env.tp.grant_log[g].qpn] = env.tp.grant_log[g].cycle;
      last_len[env.tp.grant_log[g].qpn]   = env.tp.grant_log[g].len;
    end
    grants_seen.delete();
    env.tp.adjusted = 0;
    repeat (cycles) begin
      @(posedge vif.clk);
      if (vif.bl_valid && !vif.bl_ready) held++;
      if (vif.gnt_valid && vif.gnt_ready) begin
        grants++;
        if (!len_seen.exists(vif.gnt.len)) len_seen[vif.gnt.len] = 0;
        len_seen[vif.gnt.len]++;
        last_cycle[vif.gnt.qpn] = vif.cycle;
        last_len[vif.gnt.qpn] = vif.gnt.len;
        run = 0;
      end else if (vif.gnt_ready && !vif.cnp_valid) begin
        missed++;
        run++;
        if (run > longest) begin
          longest = run;
          longest_at = vif.cycle - run + 1;
        end

        // Counted once the run is 16 cycles long, far beyond any arbitration loss
        if (run == 16 && longest == 16 || run > 16 && run == longest && run % 64 == 0) begin
          int unsigned due = 0;
          foreach (last_cycle[q])
          if (ivl_ns.exists(
                  q
              ) && real'(last_cycle[q]) * NS_PER_CYCLE + real'(last_len[q]) * ivl_ns[q] + 16.0 <
                  real'(vif.cycle) * NS_PER_CYCLE)
            due++;
          due_in_longest = due;
          due_counted_at = run;
        end
      end else run = 0;
    end
    foreach (qpns[i]) if (!grants_seen.exists(qpns[i])) starved++;
    foreach (len_seen[len]) lengths = {lengths, $sformatf(" %0d x %0d B", len_seen[len], len)};
    $display(
        "MEASURED: %s, %0d QPs: %0d grants in %0d cycles, %0.4f per cycle, %0d ready cycles without a grant, %0d QPs without a grant",
        label, qpns.size(), grants, cycles, real'(grants) / real'(cycles), missed, starved);
    // A correction moves a departure by an amount the count leaves out
    if (env.tp.adjusted == 0)
      $display(
          "MEASURED: %s: longest run without a grant %0d cycles from cycle %0d, with %0d QPs eligible by the departure rule %0d cycles into it",
          label,
          longest,
          longest_at,
          due_in_longest,
          due_counted_at
      );
    else
      $display(
          "MEASURED: %s: longest run without a grant %0d cycles from cycle %0d (eligible QPs not counted, since grants were corrected)",
          label,
          longest,
          longest_at
      );
    $display(
        "MEASURED: %s: reports waiting in the transport %0d at the start and %0d at the end, %0d cycles with a report held off, %0d grants charged a length other than the packet sent, grants:%s",
        label, waiting_at_start, env.tp.reports.size(), held, env.tp.adjusted, lengths);
    if (missed != 0)
      st.error($sformatf("%s: %0d cycles with the transport ready and no grant", label, missed));
    if (starved != 0)
      st.error($sformatf("%s: %0d QPs got no grant in %0d cycles", label, starved, cycles));
    $fdisplay(expect_fd, "jain all_qps %0d %0d 0", start, vif.cycle);
  endtask
endclass
