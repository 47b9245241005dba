// Transmit-path tests of turns within a class over QP counts, report latencies and modes

class vg_tx_turn_sweep_tests extends vg_tx_turn_tests;

  // A report reaches the pacer's check two cycles after its acceptance, so a QP counts as
  // eligible from then on
  localparam int unsigned ELIGIBLE_CYCLES = 2;

  // QPNs are handed out by a stride of 67, which is odd, so no QPN repeats within 8,192
  int unsigned next_index;

  // Eligibility watch over the QPs of the count under test
  int unsigned watch_class[int];
  longint unsigned owed[int][$];
  int unsigned report_latency_min;
  int unsigned report_latency_max;
  longint unsigned ready_at[int];
  longint unsigned ready_grants[int];
  longint unsigned granted_at[int];
  int unsigned ready_order[8][$];
  longint unsigned ready_order_at[8][$];
  longint unsigned class_grants[8];
  longint unsigned ready_cycles;

  // Grants taken while an older eligible QP of the class waited
  longint unsigned ahead_cycle[$];
  int unsigned ahead_qpn[$];
  int unsigned ahead_waiting[$];
  longint unsigned ahead_since[$];
  longint unsigned ahead_previous[$];

  // Longest wait of an eligible QP, in grants of its class, and when it ended
  longint unsigned longest_wait[8];
  longint unsigned longest_wait_at[8];

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_sweep(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_turn_sweep": test_turn_sweep();
      "tx_fast_slow_spread_every": test_fast_slow_spread_every();
      default: handled = 1'b0;
    endcase
    if (!handled) return;
    if (expect_fd != 0) $fclose(expect_fd);
    if (marks_fd != 0) $fclose(marks_fd);
    expect_fd = 0;
    marks_fd  = 0;
    finish_transport();
  endtask

  // "2-16" or "100,300,1000"
  function automatic void parse_counts(string text, ref int unsigned counts[$]);
    int unsigned value = 0, from = 0;
    bit range = 1'b0;
    for (int i = 0; i <= text.len(); i++) begin
      byte c = i < text.len() ? text[i] : 8'h2C;
      if (c >= 8'h30 && c <= 8'h39) value = value * 10 + int'(c - 8'h30);
      else if (c == 8'h2D) begin
        from  = value;
        value = 0;
        range = 1'b1;
      end else if (c == 8'h2C) begin
        if (range) for (int unsigned n = from; n <= value; n++) counts.push_back(n);
        else counts.push_back(value);
        value = 0;
        range = 1'b0;
      end
    end
  endfunction

  function int unsigned new_qpn();
    int unsigned q = (13 + 67 * next_index) % st.num_qp;
    next_index++;
    return q;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Eligibility as seen at the ports: a QP of the count under test is eligible once the report
  // that follows its last grant has been accepted with a non-zero length. Reports of one QP
  // leave the transport in order, so a count of owed reports is enough.
  task automatic watch_eligible();
    forever begin
      @(posedge vif.clk);
      if (vif.gnt_ready) ready_cycles++;

      if (vif.bl_valid && vif.bl_ready && watch_class.exists(vif.bl.qpn)) begin
        int unsigned q = vif.bl.qpn;
        int unsigned c = watch_class[q];
        if (owed[q].size() != 0) begin
          int unsigned latency = int'(vif.cycle - owed[q].pop_front());
          if (latency < report_latency_min) report_latency_min = latency;
          if (latency > report_latency_max) report_latency_max = latency;
        end
        if (vif.bl.len == 0) ready_at.delete(q);
        else if (owed[q].size() == 0 && !ready_at.exists(q)) begin
          ready_at[q] = vif.cycle;
          ready_grants[q] = class_grants[c];
          ready_order[c].push_back(q);
          ready_order_at[c].push_back(vif.cycle);
        end
      end

      if (vif.gnt_valid && vif.gnt_ready && watch_class.exists(vif.gnt.qpn)) begin
        int unsigned q = vif.gnt.qpn;
        int unsigned c = watch_class[q];
        while (ready_order[c].size() != 0 && (!ready_at.exists(
            ready_order[c][0]
        ) || ready_at[ready_order[c][0]] != ready_order_at[c][0])) begin
          void'(ready_order[c].pop_front());
          void'(ready_order_at[c].pop_front());
        end

        // The oldest eligible QP other than q must not have waited since before q's last grant
        if (granted_at.exists(q))
          foreach (ready_order[c][i]) begin
            int unsigned p = ready_order[c][i];
            if (p == q || !ready_at.exists(p) || ready_at[p] != ready_order_at[c][i]) continue;
            if (ready_at[p] + ELIGIBLE_CYCLES <= granted_at[q]) begin
              ahead_cycle.push_back(vif.cycle);
              ahead_qpn.push_back(q);
              ahead_waiting.push_back(p);
              ahead_since.push_back(ready_at[p]);
              ahead_previous.push_back(granted_at[q]);
            end
            break;
          end

        if (ready_at.exists(q) && class_grants[c] - ready_grants[q] > longest_wait[c]) begin
          longest_wait[c] = class_grants[c] - ready_grants[q];
          longest_wait_at[c] = vif.cycle;
        end
        class_grants[c]++;
        granted_at[q] = vif.cycle;
        ready_at.delete(q);
        owed[q].push_back(vif.cycle);
      end
    end
  endtask

  function void watch_clear();
    watch_class.delete();
    owed.delete();
    ready_at.delete();
    ready_grants.delete();
    granted_at.delete();
    for (int c = 0; c < 8; c++) begin
      ready_order[c].delete();
      ready_order_at[c].delete();
      longest_wait[c] = 0;
      longest_wait_at[c] = 0;
    end
    ahead_cycle.delete();
    ahead_qpn.delete();
    ahead_waiting.delete();
    ahead_since.delete();
    ahead_previous.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Turns over a list of QP counts (+counts=2-16 or +counts=100,300,1000). For each count, N
  // fresh QPs in each of +classes=1 or 2 classes, all in +mode (unlimited, static at 400 Gb/s,
  // or DCQCN with RP off and every Rc at 400 Gb/s), always backlogged with 162-byte packets.
  // With +late each report is held 0 to 20 cycles more and gnt_ready_i is high three cycles
  // in four. Without late reports every QP is eligible in every cycle, and so is every
  // QP of an unlimited class with them, because such a QP is due again from each grant and
  // never waits for its reports. Every run of N grants of a class must then hold each of its
  // QPs. A paced QP with late reports can wait for them, so there only the QPs that have
  // reported since their last grant count as eligible.
  task automatic test_turn_sweep();
    string mode_name = "unlimited";
    string count_text = "8";
    int unsigned classes = 1;
    bit late = $test$plusargs("late");
    bit live = $test$plusargs("live");
    int unsigned counts[$];
    string failing = "";
    string late_text = "";

    void'($value$plusargs("mode=%s", mode_name));
    void'($value$plusargs("counts=%s", count_text));
    void'($value$plusargs("classes=%d", classes));
    parse_counts(count_text, counts);

    // Strings set by assignment, since a conditional operator on two literals pads the shorter
    // one with spaces in the coverage simulator
    if (late) late_text = ", late reports";

    bring_up();
    for (int c = 0; c < classes; c++)
      if (mode_name == "static") begin
        class_ctrl(c, vg_pkg::MODE_STATIC);
        env.write_shadow(regs.class_addr(c, regs.STATIC_RATE), 400 * GBPS);
      end else if (mode_name == "dcqcn") class_ctrl(c, vg_pkg::MODE_DCQCN, 1'b0);
      else class_ctrl(c, vg_pkg::MODE_UNLIMITED);
    env.commit_expect(vg_pkg::ST_OK);

    // Due reports that follow grants may pass one another, so each keeps its own delay
    // rather than the longest ahead of it
    if (late) begin
      env.tp.report_delay_spread = 20;
      env.tp.track_owed = 1'b1;
      env.tp.owed_first = 1'b1;
      env.tp.ready_pattern = '{1'b1, 1'b1, 1'b1, 1'b0};
    end
    fork
      watch_eligible();
    join_none

    foreach (counts[k]) begin
      int unsigned count = counts[k];
      int unsigned qpns[8][$];
      int unsigned all[$];
      longint unsigned span, first, last, limit;
      longint unsigned first_index, ready_first;
      bit fails = 1'b0;

      // Fresh QPs
      for (int c = 0; c < classes; c++)
      for (int i = 0; i < count; i++) begin
        int unsigned q = new_qpn();
        env.create(q, c);
        if (mode_name == "dcqcn") set_rate(q, 400 * GBPS);
        qpns[c].push_back(q);
        all.push_back(q);
        watch_class[q] = c;
        owed[q].delete();
      end
      env.wait_cycles(200);

      // The activations go in with grants held off, unless +live. Reports leave the transport
      // one per cycle, so activations still queued once grants come every cycle stay ahead of
      // every later report and delay it by as many cycles.
      env.tp.hold = !live;
      foreach (all[i]) keep_backlogged(all[i], '{WIRE_64});
      if (!live) begin
        limit = vif.cycle + 4 * all.size() + 1_000;
        while (env.tp.reports.size() != 0 && vif.cycle < limit) @(posedge vif.clk);
        env.wait_cycles(10);
        env.tp.hold = 1'b0;
      end

      // Every QP granted once, then settled
      limit = vif.cycle + 40 * all.size() + 5_000;
      foreach (all[i]) while (!grants_seen.exists(all[i]) && vif.cycle < limit) @(posedge vif.clk);
      env.wait_cycles(2 * all.size() + 500);

      span = (late ? 40 : 30) * all.size();
      if (span < 2_000) span = 2_000;
      first = vif.cycle;
      first_index = env.tp.grant_log.size();
      ready_first = ready_cycles;
      for (int c = 0; c < 8; c++) longest_wait[c] = 0;
      report_latency_min = '1;
      report_latency_max = 0;
      env.wait_cycles(span);
      last = vif.cycle;

      for (int c = 0; c < classes; c++)
      if (!check_sweep(
              $sformatf(
                  "%s%s, class %0d, %0d QPs", mode_name, late_text, c, count
              ),
              qpns[c],
              c,
              !late || mode_name == "unlimited",
              first_index,
              first,
              last
          ))
        fails = 1'b1;
      if (!check_port(first_index, ready_cycles - ready_first, first, last)) fails = 1'b1;
      $display("MEASURED: turns, %0d QPs: reports %0d to %0d cycles after their grants", count,
               report_latency_min, report_latency_max);
      if (fails) failing = $sformatf("%s %0d", failing, count);

      // The QPs run dry before the next count
      foreach (all[i]) stop_backlog(all[i]);
      limit = vif.cycle + 20 * all.size() + 5_000;
      while (vif.cycle < limit) begin
        bit busy = env.tp.reports.size() != 0;
        foreach (all[i]) if (env.tp.backlog(all[i]) != 0) busy = 1'b1;
        if (!busy) break;
        env.wait_cycles(10);
      end
      if (vif.cycle >= limit) st.error($sformatf("%0d QPs still backlogged after the run", count));
      env.wait_cycles(100);
      watch_clear();
      st.progress();
    end

    if (failing == "") failing = " none";
    $display("MEASURED: turns, %s%s, %0d class(es): counts failing:%s", mode_name, late_text,
             classes, failing);
  endtask

  // Grants per QP, runs of N grants of the class, and grants taken ahead of an eligible QP
  function bit check_sweep(string label, int unsigned qpns[$], int unsigned c, bit every_cycle,
                           longint unsigned first_index, longint unsigned first,
                           longint unsigned last);
    int unsigned index_of[int];
    int unsigned order[$];
    longint unsigned order_cycle[$];
    int unsigned got[], in_window[];
    int unsigned distinct = 0, bad = 0, ahead = 0, low, high = 0;
    longint unsigned first_bad = 0;
    int unsigned count = qpns.size();
    bit ok = 1'b1;

    foreach (qpns[i]) index_of[qpns[i]] = i;
    got = new[count];
    in_window = new[count];
    for (int g = first_index; g < env.tp.grant_log.size(); g++) begin
      vg_grant_rec_t rec = env.tp.grant_log[g];
      if (rec.cycle < first || rec.cycle >= last || !index_of.exists(rec.qpn)) continue;
      order.push_back(index_of[rec.qpn]);
      order_cycle.push_back(rec.cycle);
      got[index_of[rec.qpn]]++;
    end

    // Sliding window of N grants
    foreach (order[i]) begin
      if (in_window[order[i]]++ == 0) distinct++;
      if (i >= count && --in_window[order[i-count]] == 0) distinct--;
      if (i + 1 >= count && distinct != count) begin
        if (bad == 0) first_bad = order_cycle[i+1-count];
        bad++;
      end
    end

    low = order.size();
    foreach (got[i]) begin
      if (got[i] < low) low = got[i];
      if (got[i] > high) high = got[i];
    end

    foreach (ahead_cycle[i]) begin
      if (ahead_cycle[i] < first || ahead_cycle[i] >= last || watch_class[ahead_qpn[i]] != c)
        continue;
      ahead++;
      if (ahead <= 2)
        st.error($sformatf(
                 "%s: QP %0d granted at cycle %0d and again at %0d while QP %0d, eligible since cycle %0d, waited",
                 label,
                 ahead_qpn[i],
                 ahead_previous[i],
                 ahead_cycle[i],
                 ahead_waiting[i],
                 ahead_since[i]
                 ));
    end

    $display(
        "MEASURED: turns, %s: %0d grants in %0d cycles, %0d to %0d per QP, %0d of %0d runs of %0d grants without every QP, %0d grants ahead of an eligible QP, longest wait of an eligible QP %0d grants of the class (cycle %0d)",
        label, order.size(), last - first, low, high, bad,
        order.size() >= count ? order.size() - count + 1 : 0, count, ahead, longest_wait[c],
        longest_wait_at[c]);

    if (ahead != 0) begin
      st.error($sformatf(
               "%s: %0d grants went to a QP a second time while an eligible QP waited", label, ahead
               ));
      ok = 1'b0;
    end
    if (every_cycle && bad != 0) begin
      st.error($sformatf(
               "%s: %0d runs of %0d grants miss a QP, the first from cycle %0d",
               label,
               bad,
               count,
               first_bad
               ));
      ok = 1'b0;
    end
    if (every_cycle && high > low + 1) begin
      st.error($sformatf("%s: %0d to %0d grants per QP", label, low, high));
      ok = 1'b0;
    end
    if (low < 20) begin
      st.error($sformatf("%s: a QP got %0d grants, fewer than 20 turns", label, low));
      ok = 1'b0;
    end
    return ok;
  endfunction

  // A grant in every cycle that gnt_ready_i is high
  function bit check_port(longint unsigned first_index, longint unsigned ready,
                          longint unsigned first, longint unsigned last);
    longint unsigned grants = 0;
    for (int g = first_index; g < env.tp.grant_log.size(); g++)
    if (env.tp.grant_log[g].cycle >= first && env.tp.grant_log[g].cycle < last) grants++;
    $display("MEASURED: turns, port: %0d grants in %0d cycles, %0d of them with gnt_ready_i high",
             grants, last - first, ready);
    if (grants + 8 >= ready) return 1'b1;
    st.error(
        $sformatf(
        "%0d grants in %0d cycles, %0d of them with gnt_ready_i high", grants, last - first, ready
        ));
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // The load of tx_fast_slow_spread with one slow QP backlogged every +spread cycles: one DCQCN
  // class, one QP at 300 Gb/s and 81 at 1 Gb/s, K = T = 4,095 us and B = 2^26 - 1
  task automatic test_fast_slow_spread_every();
    localparam int unsigned FAST = 1000;
    int unsigned spread = 5;
    int unsigned qpns[$];
    longint unsigned first;
    void'($value$plusargs("spread=%d", spread));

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
      env.wait_cycles(spread);
    end

    env.wait_cycles(10_000);
    first = vif.cycle;
    idle_wait(140_000);
    expect_rate($sformatf("300G_162B_fast_every_%0d", spread), FAST, 300 * GBPS, first, vif.cycle);
    for (int i = 1; i < 82; i++)
      expect_rate($sformatf("1G_162B_slow_every_%0d_%0d", spread, qpns[i]), qpns[i], GBPS, first,
                  vif.cycle);
  endtask
endclass
