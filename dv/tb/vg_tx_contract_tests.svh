// Transmit-path tests of the report contract, destroys under load and idle arbiter cycles

class vg_tx_contract_tests extends vg_tx_review_tests;

  // Bounds taken for a destroy: its QP's last grant shown after its trace record, and the fall
  // of CMD_BUSY after that record whatever the backlog
  localparam int unsigned DESTROY_GRANT_CYCLES = 64;
  localparam int unsigned DESTROY_BUSY_CYCLES = 96;

  // Command window of the grant-gap watch in force
  bit in_command;
  longint unsigned command_end;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_alt_lone": test_alt_lone();
      "tx_slow_class_true": test_slow_class_true();
      "tx_destroy_paused_recreate": test_destroy_paused_recreate();
      "tx_arb_lone_slow": test_arb_lone_slow();
      "tx_alt_class_burst": test_alt_class_burst();
      default: handled = 1'b0;
    endcase
    if (!handled) super.run(name, handled);
    else begin
      if (expect_fd != 0) $fclose(expect_fd);
      if (marks_fd != 0) $fclose(marks_fd);
    end
    if (handled && expect_fd != 0) finish_transport();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Common steps

  // The transport keeps the report contract: every report that follows a grant is due `delay`
  // cycles after it and goes ahead of activations of other QPs
  task automatic contract_up(int unsigned delay);
    bring_up();
    env.tp.report_delay = delay;
    env.tp.track_owed   = 1'b1;
    env.tp.owed_first   = 1'b1;
  endtask

  // Set by a contract test, checked once the drain at the end has taken every report
  string contract_label;

  function void expect_contract(string label);
    contract_label = label;
  endfunction

  // QPs of the transport that still hold packets, destroyed QPs left out
  function int unsigned queued_qps();
    int unsigned n = 0;
    foreach (env.tp.sendq[q]) if (env.tp.sendq[q].size() != 0 && st.is_created(q)) n++;
    return n;
  endfunction

  // End of every transmit test. The queues run dry so that each report owed for a grant is
  // taken before the TX check balances the charges, and the class settings that check needs
  // are appended to tx_expect.txt. Tests whose logs the TX check does not read pass +no_drain.
  task automatic finish_transport();
    int fd;
    if ($test$plusargs("no_drain")) return;
    drain_transport();
    fd = $fopen("tx_expect.txt", "a");
    if (fd == 0) begin
      st.error("cannot append to tx_expect.txt");
      return;
    end
    if (contract_label != "") check_contract(fd, contract_label);
    note_classes(fd);
    $fclose(fd);
  endtask

  task automatic drain_transport();
    longint unsigned start = vif.cycle, limit = vif.cycle + 300_000;
    longint unsigned grants = env.tp.grant_log.size();
    int unsigned dead_qps = 0, dead_packets = 0;
    int unsigned dead[$];
    keep_pattern.delete();
    env.tp.hold = 1'b0;
    env.tp.ready_pattern.delete();
    env.tp.ready_pct = 100;
    env.mac.pause = '0;

    // A destroyed QP is never granted again, so its packets would keep the drain waiting
    foreach (env.tp.sendq[q])
      if (env.tp.sendq[q].size() != 0 && !st.is_created(q)) dead.push_back(q);
    foreach (dead[i]) begin
      dead_qps++;
      dead_packets += env.tp.sendq[dead[i]].size();
      env.tp.sendq.delete(dead[i]);
    end

    while ((env.tp.reports.size() != 0 || queued_qps() != 0) && vif.cycle < limit) idle_wait(100);
    idle_wait(200);
    $display(
        "MEASURED: drain at the end: cycles %0d to %0d, %0d grants, %0d reports waiting and %0d QPs with packets left, %0d packets of %0d destroyed QPs discarded",
        start, vif.cycle, env.tp.grant_log.size() - grants, env.tp.reports.size(), queued_qps(),
        dead_packets, dead_qps);
    if (env.tp.reports.size() != 0 || queued_qps() != 0)
      st.error($sformatf(
               "transport not empty 300,000 cycles into the drain, %0d reports waiting",
               env.tp.reports.size()
               ));
  endtask

  // Mode, allowance and static rate of every class as last committed, the cycle that commit
  // completed, and the QPs that were destroyed at some point, whose departures restart at
  // their create
  function void note_classes(int fd);
    longint unsigned since = env.commit_done.size() != 0 ? env.commit_done[$] : 0;
    for (int c = 0; c < 8; c++) begin
      vg_pkg::vg_class_param_t p = regs.class_params(c);
      $fdisplay(fd, "class %0d %0d %0d %0d %0d", c, p.mode, p.allowance_ns, p.static_rate, since);
    end
    foreach (st.destroying[q]) $fdisplay(fd, "destroyed %0d", q);
  endfunction

  // The transport's own latency must stay inside the contract, or the test proves nothing
  function void check_contract(int fd, string label);
    $display(
        "MEASURED: report contract %s: %0d reports after grants, longest %0d cycles after the grant not counting cycles with bl_ready_o low (report taken at cycle %0d), %0d over %0d, %0d cycles with bl_ready_o low",
        label, env.tp.owed_reports, env.tp.owed_latency_max, env.tp.owed_latency_at,
        env.tp.owed_late, env.tp.owed_limit, env.tp.ready_low_cycles);
    if (env.tp.owed_reports == 0) st.error("no report followed a grant");
    if (env.tp.owed_late != 0)
      st.error($sformatf(
               "%0d reports left later than %0d cycles after their grant",
               env.tp.owed_late,
               env.tp.owed_limit
               ));
    $fdisplay(fd, "contract %s", label);
  endfunction

  function real mean_gap_cycles(int unsigned rate, real mean_len);
    return mean_len * 256_000.0 / real'(rate) / NS_PER_CYCLE;
  endfunction

  function longint unsigned first_grant(int unsigned q, longint unsigned from);
    foreach (env.tp.grant_log[g])
    if (env.tp.grant_log[g].qpn == q && env.tp.grant_log[g].cycle >= from)
      return env.tp.grant_log[g].cycle;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One QP alone in static class 3 at +mbps=N (400 Gb/s by default) alternates 162- and
  // 4,194-byte packets, and every report leaves +report_delay=N cycles after its grant. The
  // next departure after a short packet is usually closer than the report, so the long packet
  // goes out charged 162 bytes and is corrected by +4,032, and the short one after it by
  // -4,032. The mean gap is 58 cycles at 100 Gb/s and 14.5 at 400 Gb/s, so those two runs lie
  // outside the condition of the window target (mean gap longer than the report latency) and
  // are held to it all the same.
  task automatic test_alt_lone();
    localparam int unsigned TC = 3;
    localparam int unsigned QPN = 900;
    localparam int unsigned RUN = 200_000;
    int unsigned mbps = 400_000, delay = 60;
    int unsigned qpns[$], rate;
    longint unsigned first, last, grants;
    real   gap;
    string label;
    void'($value$plusargs("mbps=%d", mbps));
    void'($value$plusargs("report_delay=%d", delay));
    rate  = mbps * 32;
    gap   = mean_gap_cycles(rate, real'(WIRE_64 + WIRE_4K) / 2.0);
    label = $sformatf("%0dM_162_4194_alternating_after_%0d_cycles", mbps, delay);

    contract_up(delay);
    class_ctrl(TC, vg_pkg::MODE_STATIC);
    env.write_shadow(regs.class_addr(TC, regs.STATIC_RATE), rate);
    env.commit_expect(vg_pkg::ST_OK);
    if (regs.class_params(TC).static_rate != rate)
      st.error($sformatf(
               "class %0d static rate %0d, not %0d", TC, regs.class_params(TC).static_rate, rate));
    create_range(QPN, 1, TC, qpns);
    keep_backlogged(QPN, '{WIRE_64, WIRE_4K}, 6);

    env.wait_cycles(10_000);
    first = vif.cycle;
    env.tp.adjusted = 0;
    idle_wait(RUN);
    last   = vif.cycle;
    grants = count_grants(QPN, first, last);
    $display(
        "MEASURED: %s: %0d grants, %0d charged other than the packet sent, mean gap %0.1f cycles against a report latency of %0d (%s the window target's condition)",
        label, grants, env.tp.adjusted, gap, delay, gap > real'(delay) ? "inside" : "outside");
    if (env.tp.adjusted == 0) st.error("every head was reported in time, so adj was never used");

    expect_rate(label, QPN, rate, first, last, $sformatf("%0d,%0d", WIRE_64, WIRE_4K));
    expect_contract(label);
  endtask

  // ---------------------------------------------------------------------------------------------
  // The 120 QPs of tx_adj_slow_class (class 0, 1 to 10 Gb/s) with true heads: each QP sends one
  // length, 162, 1,122 or 4,194 bytes by QPN, and reports it. Reports leave +report_delay=N
  // cycles after the grant (40 by default), so adj stays zero and a QP waits for its report in
  // the return path only while its next departure is far enough ahead. The port is watched as
  // in tx_destroy_loaded.
  task automatic test_slow_class_true();
    int unsigned tier_gbps[4] = '{1, 2, 5, 10};
    int unsigned tier_qps[4] = '{64, 32, 16, 8};
    int unsigned lengths[3] = '{WIRE_64, WIRE_1K, WIRE_4K};
    int unsigned delay = 40;
    int unsigned qpns[$], rate_of[int], length_of[int];
    longint unsigned first, last;
    int unsigned longest;
    string text;
    void'($value$plusargs("report_delay=%d", delay));

    contract_up(delay);
    axi.max_delay = 0;
    class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    foreach (tier_gbps[t]) begin
      int unsigned tier[$];
      create_range(2000 + 128 * t, tier_qps[t], 0, tier);
      foreach (tier[i]) begin
        qpns.push_back(tier[i]);
        rate_of[tier[i]]   = tier_gbps[t] * GBPS;
        length_of[tier[i]] = lengths[tier[i]%3];
      end
    end
    foreach (qpns[i]) set_rate(qpns[i], rate_of[qpns[i]]);
    env.wait_cycles(200);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{length_of[qpns[i]]});

    env.wait_cycles(25_000);
    start_watch(qpns, rate_of);
    first = vif.cycle;
    idle_wait(150_000);
    last = vif.cycle;
    watching = 1'b0;
    @(posedge vif.clk);

    text = port_summary(first, last, longest);
    begin
      longint unsigned previous = first, gap = 0, gap_at = first;
      foreach (env.tp.grant_log[g]) begin
        longint unsigned c = env.tp.grant_log[g].cycle;
        if (c < first || c > last) continue;
        if (c - previous > gap) begin
          gap = c - previous;
          gap_at = previous;
        end
        previous = c;
      end
      $display("MEASURED: longest run without any grant: %0d cycles from cycle %0d", gap - 1,
               gap_at + 1);
    end
    $display("MEASURED: %0d QPs in class 0, true lengths, reports after %0d cycles: %s",
             qpns.size(), delay, text);
    $display(
        "MEASURED: grant-gap rule: %0d QPs became waiting, %0d cycles counted, longest counted run without a grant %0d cycles from cycle %0d",
        waiting_seen, counted_cycles, counted_longest, counted_longest_at);
    if (counted_longest > 8)
      st.error($sformatf(
               "%0d counted cycles in a row without a grant from cycle %0d, the grant-gap rule allows 8",
               counted_longest,
               counted_longest_at
               ));

    foreach (qpns[i]) begin
      int unsigned q = qpns[i];
      expect_rate($sformatf("%0dG_true_%0d_after_%0d_cycles", rate_of[q] / GBPS, length_of[q], delay
                  ), q, rate_of[q], first, last, $sformatf("%0d", length_of[q]));
    end
    expect_contract($sformatf("true_lengths_after_%0d_cycles", delay));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Port watch that runs through pauses and destroys. A class takes part in the grant-gap
  // count only while its pause bit was low in the cycle and the three before. Destroys open
  // no command window, creates do. A destroyed QP leaves the watch at its CMD write and a
  // re-created one joins it when its first report is taken.
  int unsigned gap_leave[$];
  int unsigned gap_join[int];
  longint unsigned joined_at[int];

  // Latest first grant after an activating report under the grant-gap rule, with k other QPs
  // backlogged. The report and the create before it each keep the class out of the count for
  // 64 cycles, and the QP is due at the end of the 16 ns slot it lands in.
  function longint unsigned first_grant_bound(int unsigned others);
    return 64 + 64 + 6 + 64 + 4 * others + 8;
  endfunction

  task automatic watch_gaps(int unsigned qpns[$], int unsigned rate_of[int]);
    real ivl[int], d[int];
    longint unsigned due_at[int], wait_from[int];
    int unsigned head[int], tc_of[int];
    int unsigned due_list [longint unsigned][$];
    int unsigned wait_list[longint unsigned][$];
    bit is_due[int], is_waiting[int];
    int unsigned waiting [8];
    int unsigned run = 0;
    longint unsigned clock = 0, last_change[8];
    logic [7:0] pause_history[4];
    int unsigned wait_cycles = 64 + 4 * (qpns.size() - 1);

    foreach (qpns[i]) begin
      int unsigned q = qpns[i];
      ivl[q]   = 256_000.0 / real'(rate_of[q]) * (1.0 + 2.0 ** -15);
      tc_of[q] = st.qp_tc[q];
      head[q]  = env.tp.backlog(q) != 0 ? env.tp.sendq[q][0] : 0;
    end
    for (int c = 0; c < 8; c++) begin
      last_change[c] = 0;
      waiting[c] = 0;
    end
    foreach (pause_history[i]) pause_history[i] = '1;
    foreach (env.tp.grant_log[g]) begin
      int unsigned q = env.tp.grant_log[g].qpn;
      real t = now_ns(env.tp.grant_log[g].cycle);
      if (!ivl.exists(q)) continue;
      if (!d.exists(q) || d[q] < t) d[q] = t;
      d[q] += real'(env.tp.grant_log[g].len) * ivl[q];
    end
    foreach (ivl[q]) begin
      if (!d.exists(q)) d[q] = now_ns(vif.cycle);
      due_at[q] = due_cycle(d[q]);
      is_due[q] = 1'b0;
      is_waiting[q] = 1'b0;
      due_list[due_at[q]>vif.cycle?due_at[q] : vif.cycle+1].push_back(q);
    end

    while (watching) begin
      @(posedge vif.clk);
      pause_history[3] = pause_history[2];
      pause_history[2] = pause_history[1];
      pause_history[1] = pause_history[0];
      pause_history[0] = vif.pfc_pause;

      // Destroyed QPs leave
      while (gap_leave.size() != 0) begin
        int unsigned q = gap_leave.pop_front();
        if (!ivl.exists(q)) continue;
        if (is_waiting[q]) waiting[tc_of[q]]--;
        ivl.delete(q);
        is_due[q] = 1'b0;
        is_waiting[q] = 1'b0;
      end

      // Re-created QPs join at their first report
      if (vif.bl_valid && vif.bl_ready && vif.bl.len != 0 && gap_join.exists(vif.bl.qpn)) begin
        int unsigned q = vif.bl.qpn;
        ivl[q] = 256_000.0 / real'(gap_join[q]) * (1.0 + 2.0 ** -15);
        tc_of[q] = vif.bl.tc;
        head[q] = vif.bl.len;
        d[q] = now_ns(vif.cycle);
        due_at[q] = due_cycle(d[q]);
        is_due[q] = 1'b0;
        is_waiting[q] = 1'b0;
        due_list[due_at[q]].push_back(q);
        gap_join.delete(q);
        joined_at[q] = vif.cycle;
      end

      if (due_list.exists(vif.cycle)) begin
        int unsigned falling[$] = due_list[vif.cycle];
        foreach (falling[i]) begin
          int unsigned q = falling[i];
          if (!ivl.exists(q) || is_due[q] || due_at[q] > vif.cycle) continue;
          is_due[q] = 1'b1;
          wait_from[q] = clock + wait_cycles;
          wait_list[wait_from[q]].push_back(q);
        end
        due_list.delete(vif.cycle);
      end

      if (in_command && vif.cycle > command_end) in_command = 1'b0;
      if (!in_command) clock++;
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

      if (vif.bl_valid && vif.bl_ready && ivl.exists(vif.bl.qpn)) begin
        int unsigned q = vif.bl.qpn;
        if (vif.bl.len != head[q] || env.tp.adj_value(vif.bl.adj) > 0)
          last_change[tc_of[q]] = vif.cycle;
        head[q] = vif.bl.len;
      end

      if (vif.gnt_valid && vif.gnt_ready && ivl.exists(vif.gnt.qpn)) begin
        int unsigned q = vif.gnt.qpn;
        real t = now_ns(vif.cycle);
        if (is_waiting[q]) waiting[tc_of[q]]--;
        is_due[q] = 1'b0;
        is_waiting[q] = 1'b0;
        d[q] = (d[q] > t ? d[q] : t) + real'(vif.gnt.len) * ivl[q];
        due_at[q] = due_cycle(d[q]);
        due_list[due_at[q]>vif.cycle?due_at[q] : vif.cycle+1].push_back(q);
      end

      if (vif.gnt_valid && vif.gnt_ready) run = 0;
      else if (vif.gnt_ready && !vif.cnp_valid && !in_command) begin
        bit counted = 1'b0;
        for (int c = 0; c < 8; c++)
        if (waiting[c] != 0 && vif.cycle > last_change[c] + 64 &&
            !pause_history[0][c] && !pause_history[1][c] && !pause_history[2][c] &&
            !pause_history[3][c])
          counted = 1'b1;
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

  // Destroy of a QP that leaves the gap watch. Grants of the QP shown after its trace record
  // are counted up to `create_cycle`, the CMD write of its create.
  longint unsigned destroy_at[int];
  longint unsigned record_at[int];

  task automatic unwindowed_destroy(int unsigned q);
    gap_leave.push_back(q);
    stop_backlog(q);
    timed_destroy(q);
    destroy_at[q] = env.cmd_performed;
    record_at[q]  = env.destroy_record;
    $display(
        "MEASURED: destroy of QP %0d: CMD_BUSY high %0d cycles after the trace record at the last busy read, low by %0d, %0d QPs backlogged",
        q, env.cmd_busy_sample - env.destroy_record, env.cmd_done_sample - env.destroy_record,
        env.destroy_backlogged);
    if (env.destroy_record != 0 && env.cmd_busy_sample > env.destroy_record + DESTROY_BUSY_CYCLES)
      st.error($sformatf(
               "destroy of QP %0d: CMD_BUSY high %0d cycles after its trace record, the bound taken is %0d",
               q,
               env.cmd_busy_sample - env.destroy_record,
               DESTROY_BUSY_CYCLES
               ));
  endtask

  task automatic windowed_create(int unsigned q, int unsigned tc);
    in_command  = 1'b1;
    command_end = '1;
    env.create(q, tc);
    command_end = env.cmd_done_sample + 64;
  endtask

  function void check_destroyed_grants(int unsigned q, longint unsigned create_cycle);
    longint unsigned last_shown = 0;
    int unsigned late = 0;
    foreach (env.tp.grant_log[g]) begin
      vg_grant_rec_t r = env.tp.grant_log[g];
      if (r.qpn != q || r.cycle < destroy_at[q] || r.shown >= create_cycle) continue;
      if (r.shown > last_shown) last_shown = r.shown;
      if (r.shown > record_at[q] + DESTROY_GRANT_CYCLES) late++;
    end
    $display(
        "MEASURED: QP %0d: grants taken from its destroy's CMD write up to its create: last shown %0d cycles after the trace record, %0d shown more than %0d cycles after it",
        q, last_shown == 0 ? 0 : longint'(last_shown) - longint'(record_at[q]), late,
        DESTROY_GRANT_CYCLES);
    if (late != 0)
      st.error($sformatf(
               "QP %0d: %0d grants shown more than %0d cycles after its destroy's trace record",
               q,
               late,
               DESTROY_GRANT_CYCLES
               ));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Class 2 (static 10 Gb/s, 24 QPs) is paused until every QP in it is due, so that most of
  // them sit in its eligible list. QP 2123 of that class is destroyed, and so is QP 3100 of
  // class 3 (static 1 Gb/s, 4,194-byte packets) just after a grant, while its next departure
  // lies 33 us ahead in the calendar. Each is created again at once in class 5 (static
  // 20 Gb/s) and reported backlogged. Class 0 (16 QPs at 2 to 20 Gb/s) and the rest of
  // classes 3 and 5 run throughout. The bound taken for a destroyed QP's last grant is 64
  // cycles after the destroy's trace record, and for the fall of CMD_BUSY 96 cycles after
  // it, whatever the backlog.
  task automatic test_destroy_paused_recreate();
    localparam int unsigned PAUSED_TC = 2;
    localparam int unsigned SLOW_TC = 3;
    localparam int unsigned NEW_TC = 5;
    localparam int unsigned IN_LIST = 2123;
    localparam int unsigned IN_SLOT = 3100;
    int unsigned tier_gbps[4] = '{2, 5, 10, 20};
    int unsigned qpns[$], rate_of[int], paused[$], movers[2];
    int unsigned group[$];
    longint unsigned first, last, released, created_at[int];
    int unsigned lost = 0;

    contract_up(40);
    axi.max_delay = 0;
    class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    class_ctrl(PAUSED_TC, vg_pkg::MODE_STATIC);
    env.write_shadow(regs.class_addr(PAUSED_TC, regs.STATIC_RATE), 10 * GBPS);
    class_ctrl(SLOW_TC, vg_pkg::MODE_STATIC);
    env.write_shadow(regs.class_addr(SLOW_TC, regs.STATIC_RATE), 1 * GBPS);
    class_ctrl(NEW_TC, vg_pkg::MODE_STATIC);
    env.write_shadow(regs.class_addr(NEW_TC, regs.STATIC_RATE), 20 * GBPS);
    env.commit_expect(vg_pkg::ST_OK);

    create_range(3000, 16, 0, group);
    foreach (group[i]) begin
      set_rate(group[i], tier_gbps[i%4] * GBPS);
      rate_of[group[i]] = tier_gbps[i%4] * GBPS;
    end
    qpns = group;
    group.delete();
    create_range(2100, 24, PAUSED_TC, paused);
    foreach (paused[i]) rate_of[paused[i]] = 10 * GBPS;
    create_range(IN_SLOT, 4, SLOW_TC, group);
    foreach (group[i]) rate_of[group[i]] = 1 * GBPS;
    qpns = {qpns, group};
    group.delete();
    create_range(3500, 4, NEW_TC, group);
    foreach (group[i]) rate_of[group[i]] = 20 * GBPS;
    qpns = {qpns, group};
    env.wait_cycles(200);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{st.qp_tc[qpns[i]] == SLOW_TC ? WIRE_4K : WIRE_1K});
    foreach (paused[i]) keep_backlogged(paused[i], '{WIRE_1K});

    env.wait_cycles(15_000);
    start_gap_watch({qpns, paused}, rate_of);
    first = vif.cycle;
    idle_wait(20_000);

    // Every QP of class 2 falls due while the class is paused
    env.mac.pause[PAUSED_TC] = 1'b1;
    idle_wait(3000);

    unwindowed_destroy(IN_LIST);
    env.tp.sendq.delete(IN_LIST);
    created_at[IN_LIST] = vif.cycle;
    windowed_create(IN_LIST, NEW_TC);
    gap_join[IN_LIST] = 20 * GBPS;
    keep_backlogged(IN_LIST, '{WIRE_1K});

    // QP 3100 is destroyed 200 cycles after a grant, with its next departure 33 us ahead
    begin
      longint unsigned from = vif.cycle, limit = vif.cycle + 20_000;
      while (count_grants(IN_SLOT, from, vif.cycle) == 0 && vif.cycle < limit) idle_wait(10);
      if (vif.cycle >= limit) st.error($sformatf("QP %0d not granted in 20,000 cycles", IN_SLOT));
      idle_wait(200);
    end
    unwindowed_destroy(IN_SLOT);
    env.tp.sendq.delete(IN_SLOT);
    created_at[IN_SLOT] = vif.cycle;
    windowed_create(IN_SLOT, NEW_TC);
    gap_join[IN_SLOT] = 20 * GBPS;
    keep_backlogged(IN_SLOT, '{WIRE_1K});

    idle_wait(3000);
    env.mac.pause[PAUSED_TC] = 1'b0;
    released = vif.cycle;
    idle_wait(120_000);
    last = vif.cycle;
    watching = 1'b0;
    @(posedge vif.clk);

    movers[0] = IN_LIST;
    movers[1] = IN_SLOT;
    foreach (movers[i]) begin
      int unsigned q = movers[i];
      int unsigned others = qpns.size() + paused.size() - 1;
      longint unsigned granted, bound = first_grant_bound(others);
      check_destroyed_grants(q, created_at[q]);
      granted = first_grant(q, created_at[q]);
      if (!joined_at.exists(q)) begin
        st.error($sformatf("no report of QP %0d was taken after its create", q));
        continue;
      end
      $display(
          "MEASURED: QP %0d re-created in class %0d, CMD write at %0d, report taken at %0d, first grant %0d cycles after the report (bound %0d with %0d other QPs backlogged)",
          q, NEW_TC, created_at[q], joined_at[q],
          granted == 0 ? -1 : longint'(granted) - longint'(joined_at[q]), bound, others);
      if (granted == 0) st.error($sformatf("QP %0d never granted after its create", q));
      else if (granted > joined_at[q] + bound)
        st.error($sformatf(
                 "QP %0d first granted %0d cycles after its report, bound %0d",
                 q,
                 granted - joined_at[q],
                 bound
                 ));
      expect_rate($sformatf("20G_recreated_QP_%0d", q), q, 20 * GBPS, joined_at[q], last, $sformatf(
                  "%0d", WIRE_1K));
    end

    // No QP of the paused class is lost
    foreach (paused[i])
      if (paused[i] != IN_LIST && count_grants(paused[i], released, last) == 0) lost++;
    $display(
        "MEASURED: class %0d released at cycle %0d: %0d of %0d QPs not granted again by cycle %0d",
        PAUSED_TC, released, lost, paused.size() - 1, last);
    if (lost != 0)
      st.error($sformatf("%0d QPs of paused class %0d lost after release", lost, PAUSED_TC));

    $display(
        "MEASURED: grant-gap rule through destroys: %0d QPs became waiting, %0d cycles counted, longest counted run without a grant %0d cycles from cycle %0d",
        waiting_seen, counted_cycles, counted_longest, counted_longest_at);
    if (counted_longest > 8)
      st.error($sformatf(
               "%0d counted cycles in a row without a grant from cycle %0d, the grant-gap rule allows 8",
               counted_longest,
               counted_longest_at
               ));

    foreach (qpns[i])
      if (qpns[i] != IN_SLOT) begin
        int unsigned length = st.qp_tc[qpns[i]] == SLOW_TC ? WIRE_4K : WIRE_1K;
        expect_rate($sformatf("%0dG_%0d_beside_destroys", rate_of[qpns[i]] / GBPS, length), qpns[i],
                    rate_of[qpns[i]], first, last, $sformatf("%0d", length));
      end
    expect_contract("destroy_paused_recreate");
  endtask

  task automatic start_gap_watch(int unsigned qpns[$], int unsigned rate_of[int]);
    logic [31:0] stamp;
    axi.read(regs.TIME_LO, stamp);
    watch_stamp_cycle = axi.ar_cycle + 2;
    watch_stamp_ns = real'(stamp);
    watching = 1'b1;
    fork
      watch_gaps(qpns, rate_of);
    join_none
    @(posedge vif.clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // The classes of tx_arb_pause with class 0 (weight 255, the heaviest) in static mode at
  // 1 Gb/s holding one QP with 4,194-byte packets, so that it shows a head only now and then.
  // Classes 1 to 7 are unlimited with 16 QPs each and 162-byte packets, paused at random as in
  // tx_arb_pause. The service bound is checked for classes 1 to 7, whose heads never run out,
  // and the byte share over whole rounds for the same classes with 4,194-byte packets. Class 0
  // may be prompt, which widens the bound of the others by its prompt grants. A cycle
  // with the transport ready, no CNP request and no grant while one of classes 1 to 7 was
  // unpaused in it and the three cycles before is an idle cycle, since such a class is always
  // backlogged and due.
  task automatic test_arb_lone_slow();
    localparam int unsigned LONE = 100;
    int unsigned weights[8] = '{255, 1, 255, 3, 64, 1, 128, 17};
    int unsigned shortest[8] = '{
        WIRE_4K,
        WIRE_64,
        WIRE_64,
        WIRE_64,
        WIRE_64,
        WIRE_64,
        WIRE_64,
        WIRE_64
    };
    int unsigned qpns[$], lone[$];
    longint unsigned bytes[8], grants[8], wait_now[8], wait_worst[8], bound[8];
    logic [7:0] pause_history[4];
    logic [7:0] prompt;
    longint unsigned run_cycles = longint'(1_200_000.0 / NS_PER_CYCLE);
    longint unsigned idle = 0, idle_at = 0, idle_selected = 0, idle_released = 0, idle_pressure = 0;
    longint unsigned selected_paused_at = 0, released_at = 0;
    int unsigned last_tc = 0;
    int pause_fd;
    int unsigned idle_run = 0, idle_longest = 0;

    contract_up(0);
    for (int c = 0; c < 8; c++) begin
      logic [31:0] ctrl = regs.CTRL_RESET;
      ctrl[1:0]   = 2'(c == 0 ? vg_pkg::MODE_STATIC : vg_pkg::MODE_UNLIMITED);
      ctrl[31:24] = 8'(weights[c]);
      env.write_shadow(regs.class_addr(c, regs.CTRL), ctrl);
    end
    env.write_shadow(regs.class_addr(0, regs.STATIC_RATE), 1 * GBPS);
    env.commit_expect(vg_pkg::ST_OK);
    prompt = prompt_capable();
    create_range(LONE, 1, 0, lone);
    for (int c = 1; c < 8; c++) create_range(200 + 16 * c, 16, c, qpns);

    // Every class is held paused while its QPs are activated. Otherwise the reports owed for
    // grants, which go first, take every report cycle once one class is granted in every
    // cycle, and the last classes get no head for most of the run.
    env.mac.pause = '1;
    keep_backlogged(LONE, '{WIRE_4K}, 3);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_64}, 3);
    env.wait_cycles(1000);
    env.mac.pause = '0;
    env.wait_cycles(2000);
    for (int c = 0; c < 8; c++) begin
      bound[c] = service_bound(c, weights, shortest, WIRE_64, prompt);
      bytes[c] = 0;
      grants[c] = 0;
      wait_now[c] = 0;
      wait_worst[c] = 0;
    end
    foreach (pause_history[i]) pause_history[i] = '0;
    pause_fd = $fopen("pauses.txt", "w");
    if (pause_fd != 0) $fdisplay(pause_fd, "# cycle pfc_pause_i from that cycle on");

    // Pauses as in tx_arb_pause
    for (longint unsigned i = 0; i < run_cycles; i++) begin
      bit pressure = i % 60_000 < 6_000;
      bit open_class = 1'b0;
      @(posedge vif.clk);
      if (vif.cycle % 10_000 == 0) st.progress();
      for (int c = 0; c < 8; c++)
      if (env.mac.pause[c])
        env.mac.pause[c] = $urandom_range(39, 0) != 0 || (!pressure && weights[c] == 255);
      else if ((pressure || weights[c] != 255) && $urandom_range(1499, 0) == 0)
        env.mac.pause[c] = 1'b1;
      if (pressure && vif.gnt_valid && vif.gnt_ready && $urandom_range(49, 0) == 0)
        env.mac.pause[vif.gnt.tc] = 1'b1;
      pause_history[3] = pause_history[2];
      pause_history[2] = pause_history[1];
      pause_history[1] = pause_history[0];
      pause_history[0] = vif.pfc_pause;
      if (pause_history[0][last_tc] && !pause_history[1][last_tc]) selected_paused_at = vif.cycle;
      if ((~pause_history[0] & pause_history[1]) != 0) released_at = vif.cycle;
      if (pause_fd != 0 && pause_history[0] != pause_history[1])
        $fdisplay(pause_fd, "%0d %b", vif.cycle, pause_history[0]);
      for (int c = 0; c < 8; c++) begin
        bit open = !pause_history[0][c] && !pause_history[1][c];
        bit counted = vif.gnt_ready && !vif.cnp_valid;
        if (c != 0 && open && !pause_history[2][c] && !pause_history[3][c]) open_class = 1'b1;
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

      // Idle port beside a class that shows a head
      if (vif.gnt_ready && !vif.cnp_valid && !vif.gnt_valid && open_class) begin
        idle++;
        idle_run++;
        if (vif.cycle < selected_paused_at + 8) idle_selected++;
        else if (vif.cycle < released_at + 8) idle_released++;
        if (pressure) idle_pressure++;
        if (idle_run > idle_longest) begin
          idle_longest = idle_run;
          idle_at = vif.cycle - idle_run + 1;
        end
      end else idle_run = 0;
      if (vif.gnt_valid && vif.gnt_ready) last_tc = vif.gnt.tc;
    end
    env.mac.pause = '0;
    if (pause_fd != 0) $fclose(pause_fd);

    for (int c = 0; c < 8; c++) begin
      $display(
          "MEASURED: class %0d weight %0d: %0d grants, %0d bytes, longest unpaused wait %0d cycles (bound %0d%s)",
          c, weights[c], grants[c], bytes[c], wait_worst[c], bound[c],
          c == 0 ? ", not held to it, its lone QP is not always due" : "");
      if (c != 0) check_service(c, wait_worst[c], bound[c]);
      if (grants[c] == 0) st.error($sformatf("class %0d was never granted", c));
    end
    $display(
        "MEASURED: idle port while an unpaused class was backlogged and due: %0d cycles in %0d, longest run %0d from cycle %0d; %0d within 8 cycles of a pause of the last granted class, %0d more within 8 cycles of a release, %0d in the phases of frequent pauses",
        idle, run_cycles, idle_longest, idle_at, idle_selected, idle_released, idle_pressure);
    if (idle != 0)
      st.error($sformatf(
               "%0d cycles without a grant while an unpaused class had a head, longest run %0d from cycle %0d",
               idle,
               idle_longest,
               idle_at
               ));

    // Byte shares with no pause and 4,194-byte packets in classes 1 to 7
    foreach (qpns[i]) keep_pattern[qpns[i]] = '{WIRE_4K};
    env.wait_cycles(2000);
    grant_tc.delete();
    grant_len.delete();
    repeat (32_000) begin
      @(posedge vif.clk);
      if (vif.gnt_valid && vif.gnt_ready) begin
        grant_tc.push_back(vif.gnt.tc);
        grant_len.push_back(vif.gnt.len);
      end
    end
    check_shares_beside(weights, WIRE_4K, 2, 0, prompt);

    expect_contract("arb_lone_slow");
  endtask

  // ---------------------------------------------------------------------------------------------
  // The load of tx_alt_class with reports 60 cycles late (32 QPs of class 0 at 12.5 Gb/s,
  // 162 and 4,194 bytes alternating) while class 1 (static 4 Gb/s, 1,122-byte packets) has
  // 100 created QPs that are all reported backlogged in one cycle, 50,000 cycles into the run.
  // The transport sends the reports that follow grants ahead of the activations, so the
  // contract holds through the burst.
  task automatic test_alt_class_burst();
    localparam int unsigned QPS = 32;
    localparam int unsigned RATE = 400_000;
    localparam int unsigned BURST = 100;
    localparam int unsigned BURST_TC = 1;
    int unsigned delay = 60;
    int unsigned qpns[$], burst[$];
    longint unsigned first, activated, last;
    void'($value$plusargs("report_delay=%d", delay));

    contract_up(delay);
    axi.max_delay = 0;
    class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    class_ctrl(BURST_TC, vg_pkg::MODE_STATIC);
    env.write_shadow(regs.class_addr(BURST_TC, regs.STATIC_RATE), 4 * GBPS);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(1200, QPS, 0, qpns);
    create_range(5000, BURST, BURST_TC, burst);
    foreach (qpns[i]) set_rate(qpns[i], RATE);
    env.wait_cycles(200);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_64, WIRE_4K});

    env.wait_cycles(10_000);
    first = vif.cycle;
    env.tp.adjusted = 0;
    idle_wait(50_000);
    activated = vif.cycle;
    foreach (burst[i]) keep_backlogged(burst[i], '{WIRE_1K}, 3);
    idle_wait(150_000);
    last = vif.cycle;
    $display(
        "MEASURED: %0d QPs activated at cycle %0d beside %0d QPs at 12.5 Gb/s: %0d grants charged other than the packet sent, most reports waiting in the transport %0d",
        BURST, activated, QPS, env.tp.adjusted, env.tp.deepest_reports);
    if (env.tp.adjusted == 0) st.error("every head was reported in time, so adj was never used");

    foreach (qpns[i])
      expect_rate($sformatf("12.5G_162_4194_alternating_after_%0d_cycles_beside_burst", delay),
                  qpns[i], RATE, first, last, $sformatf("%0d,%0d", WIRE_64, WIRE_4K));
    foreach (burst[i])
      expect_rate("4G_1122_burst", burst[i], 4 * GBPS, activated + 5000, last, $sformatf(
                  "%0d", WIRE_1K));
    expect_contract($sformatf("alt_class_burst_after_%0d_cycles", delay));
  endtask
endclass
