// Transmit-path tests of turns within a class while every class is loaded

class vg_tx_turn_release_tests extends vg_tx_turn_sweep_tests;

  // When a QP is granted again, no other QP of its class may have been eligible for
  // MARGIN_CYCLES or more at the QP's previous grant without a grant in between. We take a QP
  // as eligible, from the ports, once all of these hold:
  //   * its last grant was taken, or before its first grant its activation was accepted
  //   * every report owed for its grants was accepted and has reached the pacer's check
  //     (2 cycles), applied a changed length (6) or landed a positive correction (52), as the
  //     interface specification gives them in section Backlog reports
  //   * in a paced class, the timebase has passed the end of the 16 ns slot that holds the
  //     reference departure D of section Grants, which bounds the pacer's own from above
  // Each is a latest time, so a QP can be eligible sooner than we take it to be.
  //
  // The margin is the 64 cycles that section Grants allows for the calendar walk and a QP's
  // return through the schedule pipeline. We leave out the 4k added there for the QPs the
  // walk hands on ahead of a due one, because under this load k counts nearly every QP. That
  // would allow about 700 cycles, several rounds of a class, and the check could never fail.
  // The longest wait of every class is printed, so the distance to the margin can be seen.
  localparam int unsigned MARGIN_CYCLES = 64;
  localparam int unsigned CHECK_CYCLES = 2;
  localparam int unsigned APPLY_CYCLES = 6;
  localparam int unsigned CORRECTION_CYCLES = 52;
  localparam real SLOT_NS = 16.0;

  // A replaced rate stays in force for 16 cycles after the next one
  localparam int unsigned RATE_TAIL = 16;

  // Port view of every loaded QP
  int unsigned load_class[int];
  int unsigned load_len[int];
  real load_departure[int];
  int unsigned load_rate[int];
  int unsigned load_rate_before[int];
  longint unsigned load_rate_until[int];
  real load_interval[int];
  longint unsigned load_owed[int][$];
  longint unsigned load_settled[int];
  longint unsigned load_granted[int];
  longint unsigned load_active[int];
  int unsigned load_qps[8][$];
  bit load_paced[8];
  real load_static[8];

  // Results per class
  longint unsigned load_grants[8];
  longint unsigned load_ahead[8];
  longint unsigned load_waits[8];
  longint load_longest[8];
  longint unsigned load_longest_at[8];
  longint unsigned load_ready;
  int unsigned load_latency_min;
  int unsigned load_latency_max;
  int unsigned load_rate_changes;
  bit load_checking;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_release(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_turns_release_busy": test_turns_release_busy();
      default: handled = 1'b0;
    endcase
    if (!handled) return;
    if (expect_fd != 0) $fclose(expect_fd);
    if (marks_fd != 0) $fclose(marks_fd);
    expect_fd = 0;
    marks_fd  = 0;
    finish_transport();
  endtask

  function real rate_interval(int unsigned rate);
    if (rate == 0) rate = 1;
    return 256_000.0 / real'(rate) * (1.0 + 1.0 / 32768.0);
  endfunction

  function real qp_interval(int unsigned q);
    int unsigned c = load_class[q];
    real ivl;
    if (!load_paced[c]) return 0.0;
    if (load_static[c] != 0.0) return load_static[c];
    ivl = rate_interval(load_rate[q]);
    if (vif.cycle < load_rate_until[q] && rate_interval(load_rate_before[q]) > ivl)
      ivl = rate_interval(load_rate_before[q]);
    return ivl;
  endfunction

  // First cycle whose timebase has passed the end of the slot that holds D
  function longint unsigned due_cycle(int unsigned q);
    return longint'($floor((load_departure[q] + SLOT_NS) / NS_PER_CYCLE)) + 1;
  endfunction

  function longint unsigned eligible_from(int unsigned q);
    longint unsigned from = load_granted.exists(q) ? load_granted[q] + 1 : load_active[q];
    if (load_settled[q] > from) from = load_settled[q];
    if (load_paced[load_class[q]] && due_cycle(q) > from) from = due_cycle(q);
    return from;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Port watch: D, owed reports and grants of every loaded QP
  task automatic watch_load();
    int records;
    records = env.trace.records.size();
    forever begin
      @(posedge vif.clk);
      if (vif.gnt_ready) load_ready++;

      for (int r = records; r < env.trace.records.size(); r++) load_trace(env.trace.records[r]);
      records = env.trace.records.size();

      if (vif.bl_valid && vif.bl_ready && load_class.exists(vif.bl.qpn))
        load_report(vif.bl.qpn, vif.bl.len, env.tp.adj_value(vif.bl.adj));
      if (vif.gnt_valid && vif.gnt_ready && load_class.exists(vif.gnt.qpn))
        load_grant(vif.gnt.qpn, vif.gnt.len);
    end
  endtask

  // The load never changes a rate, but a change seen in the trace still raises the interval
  function void load_trace(vg_pkg::vg_trace_t t);
    int unsigned q = t.qpn;
    if (!load_class.exists(q) || t.cfg || t.ctx.rc == load_rate[q]) return;
    load_rate_changes++;
    load_rate_before[q] = load_rate[q];
    load_rate_until[q] = vif.cycle + RATE_TAIL;
    load_rate[q] = t.ctx.rc;
    if (qp_interval(q) > load_interval[q]) load_interval[q] = qp_interval(q);
  endfunction

  function void load_report(int unsigned q, int unsigned len, int adj);
    real now_ns = real'(vif.cycle) * NS_PER_CYCLE;
    longint unsigned settled = vif.cycle + CHECK_CYCLES;
    if (len == 0) begin
      st.error($sformatf("QP %0d of the load reported empty at cycle %0d", q, vif.cycle));
      return;
    end

    // Activation or the report owed for a grant
    if (load_owed[q].size() == 0) begin
      load_active[q] = vif.cycle;
      if (!load_departure.exists(q) || load_departure[q] < now_ns) load_departure[q] = now_ns;
    end else begin
      int unsigned latency = int'(vif.cycle - load_owed[q].pop_front());
      if (latency < load_latency_min) load_latency_min = latency;
      if (latency > load_latency_max) load_latency_max = latency;
    end

    if (load_len.exists(q) && load_len[q] != len) settled = vif.cycle + APPLY_CYCLES;
    if (adj > 0) begin
      settled = vif.cycle + CORRECTION_CYCLES;
      load_departure[q] += real'(adj) * load_interval[q];
    end
    if (!load_settled.exists(q) || settled > load_settled[q]) load_settled[q] = settled;
    load_len[q] = len;
  endfunction

  function void load_grant(int unsigned q, int unsigned len);
    int unsigned c = load_class[q];
    real now_ns = real'(vif.cycle) * NS_PER_CYCLE;
    bit found = 1'b0;
    longint unsigned previous = 0;

    // The QP of the class that has waited longest since before this QP's previous grant
    if (load_granted.exists(q)) begin
      longint unsigned oldest = 0;
      int unsigned waiting = 0;
      previous = load_granted[q];
      foreach (load_qps[c][i]) begin
        int unsigned p = load_qps[c][i];
        longint unsigned from;
        if (p == q || !load_active.exists(p) || load_owed[p].size() != 0) continue;
        if (load_granted.exists(p) && load_granted[p] >= previous) continue;
        from = eligible_from(p);
        if (from > previous) continue;
        if (!found || from < oldest) begin
          found = 1'b1;
          oldest = from;
          waiting = p;
        end
      end
      if (found && load_checking) begin
        longint wait_cycles = longint'(previous - oldest);
        load_waits[c]++;
        if (wait_cycles > load_longest[c]) begin
          load_longest[c] = wait_cycles;
          load_longest_at[c] = vif.cycle;
        end
        if (wait_cycles >= MARGIN_CYCLES) begin
          string due_text = "";
          if (load_paced[c]) due_text = $sformatf("due %0d, ", due_cycle(waiting));
          load_ahead[c]++;
          if (load_ahead[c] <= 3)
            st.error($sformatf(
                     "class %0d: QP %0d granted at cycle %0d and again at %0d while QP %0d, eligible from cycle %0d (%sreports in %0d), waited %0d cycles",
                     c,
                     q,
                     previous,
                     vif.cycle,
                     waiting,
                     oldest,
                     due_text,
                     load_settled[waiting],
                     wait_cycles
                     ));
        end
      end
    end

    if (load_checking) load_grants[c]++;
    load_departure[q] = (load_departure[q] > now_ns ? load_departure[q] : now_ns) +
        real'(len) * load_interval[q];
    load_interval[q] = qp_interval(q);
    load_granted[q] = vif.cycle;
    load_owed[q].push_back(vif.cycle);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // +classes=N classes with maximum rate 50 x (c + 1) Gb/s, DCQCN with K = T = 4,095 us
  // (+modes=dcqcn), or with every second class static at its maximum rate or unlimited
  // (+modes=mixed). The classes keep the reset weight unless +weights=w0,w1,.. gives one per
  // class. +qps=N QPs (QPN 1 + 21 i in class i mod classes, 160 by default) go backlogged in
  // one burst, each with packets of random length from 162 to 4,194 bytes, or of the one wire
  // length that +sizes=s0,s1,.. gives its class (0 keeps the random lengths). Each report
  // follows its grant by +report_min to +report_max cycles. +ready_gaps holds gnt_ready_i
  // low one cycle in four, and +ready_pct=N high in N% of cycles at random.
  task automatic test_turns_release_busy();
    int unsigned qps = 160;
    int unsigned classes = 8;
    int unsigned weights[$];
    int unsigned sizes[$];
    string list;
    string modes = "dcqcn";
    int unsigned report_min = 0;
    int unsigned report_max = 20;
    int unsigned run = 100_000;
    int unsigned ready_pct = 100;
    bit ready_gaps;
    int unsigned all[$];
    longint unsigned first, last, limit;
    int unsigned low, high;
    longint unsigned grants;
    string failing;

    ready_gaps = $test$plusargs("ready_gaps");
    void'($value$plusargs("classes=%d", classes));
    void'($value$plusargs("modes=%s", modes));
    void'($value$plusargs("report_min=%d", report_min));
    void'($value$plusargs("report_max=%d", report_max));
    void'($value$plusargs("run=%d", run));
    void'($value$plusargs("qps=%d", qps));
    if ($value$plusargs("weights=%s", list)) parse_list(list, weights);
    if ($value$plusargs("sizes=%s", list)) parse_list(list, sizes);
    if (report_max < report_min) report_max = report_min;
    if (classes < 1 || classes > 8) st.error($sformatf("+classes=%0d is outside 1 to 8", classes));
    if (qps < classes || qps > 390)
      st.error($sformatf("+qps=%0d is outside %0d to 390", qps, classes));
    while (weights.size() < classes) weights.push_back(1);
    while (sizes.size() < classes) sizes.push_back(0);
    for (int c = 0; c < classes; c++) begin
      if (weights[c] < 1 || weights[c] > 255)
        st.error($sformatf("class %0d: weight %0d is outside 1 to 255", c, weights[c]));
      if (sizes[c] != 0 && (sizes[c] < WIRE_64 || sizes[c] > WIRE_4K))
        st.error($sformatf("class %0d: packets of %0d bytes", c, sizes[c]));
    end

    contract_up(report_min);
    env.tp.report_delay_spread = report_max - report_min;

    // Classes
    for (int c = 0; c < classes; c++) begin
      int unsigned rate = 50 * (c + 1) * GBPS;
      load_static[c] = 0.0;
      load_paced[c] = 1'b1;
      env.write_shadow(regs.class_addr(c, regs.MAX_RATE), rate);
      env.write_shadow(regs.class_addr(c, regs.TIMERS), {4'd0, 12'd4095, 4'd0, 12'd4095});
      if (modes == "mixed" && c % 4 == 1) begin
        class_ctrl(c, vg_pkg::MODE_STATIC, 1'b1, 1'b1, weights[c]);
        env.write_shadow(regs.class_addr(c, regs.STATIC_RATE), rate);
        load_static[c] = rate_interval(rate);
      end else if (modes == "mixed" && c % 4 == 3) begin
        class_ctrl(c, vg_pkg::MODE_UNLIMITED, 1'b1, 1'b1, weights[c]);
        load_paced[c] = 1'b0;
      end else class_ctrl(c, vg_pkg::MODE_DCQCN, 1'b1, 1'b1, weights[c]);
    end
    env.commit_expect(vg_pkg::ST_OK);

    // QPs, each created at its class maximum
    for (int i = 0; i < qps; i++) begin
      int unsigned q = (1 + 21 * i) % 8191;
      int unsigned c = i % classes;
      env.create(q, c);
      load_class[q] = c;
      load_rate[q] = 50 * (c + 1) * GBPS;
      load_rate_before[q] = load_rate[q];
      load_rate_until[q] = 0;
      load_settled[q] = 0;
      load_owed[q].delete();
      load_qps[c].push_back(q);
      all.push_back(q);
    end
    foreach (all[i]) load_interval[all[i]] = qp_interval(all[i]);
    env.wait_cycles(200);

    if (ready_gaps) env.tp.ready_pattern = '{1'b1, 1'b1, 1'b1, 1'b0};
    if ($value$plusargs("ready_pct=%d", ready_pct)) env.tp.ready_pct = ready_pct;
    load_latency_min = '1;
    load_latency_max = 0;
    fork
      watch_load();
    join_none

    // The burst goes in with grants held off. The transport sends one report per cycle, and
    // with a grant in every cycle the reports queued behind the activations would stay that
    // far behind their grants for the rest of the run.
    env.tp.hold = 1'b1;
    foreach (all[i]) begin
      int unsigned lengths[$];
      int unsigned size = sizes[load_class[all[i]]];
      repeat (4093) lengths.push_back(size != 0 ? size : $urandom_range(WIRE_4K, WIRE_64));
      keep_backlogged(all[i], lengths);
    end
    limit = vif.cycle + 4 * qps + 1_000;
    while (load_active.size() < qps && vif.cycle < limit) @(posedge vif.clk);
    if (load_active.size() < qps)
      st.error($sformatf("%0d of %0d activations accepted by cycle %0d", load_active.size(), qps,
                         vif.cycle));
    env.wait_cycles(10);
    env.tp.hold = 1'b0;
    first = vif.cycle;
    load_checking = 1'b1;
    idle_wait(run);
    last = vif.cycle;
    load_checking = 1'b0;

    // Results
    low  = '1;
    high = 0;
    foreach (all[i]) begin
      int unsigned n = grants_seen.exists(all[i]) ? grants_seen[all[i]] : 0;
      if (n < low) low = n;
      if (n > high) high = n;
    end
    failing = "";
    grants = 0;
    for (int c = 0; c < classes; c++) begin
      grants += load_grants[c];
      $display(
          "MEASURED: turns under load, class %0d (weight %0d, %0d QPs, %s bytes): %0d grants, %0d of them again for a QP while another was eligible, the longest such wait %0d cycles (grant at cycle %0d), %0d with a wait of %0d cycles or more",
          c, weights[c], load_qps[c].size(), sizes[c] != 0 ? $sformatf("%0d", sizes[c]) :
          "162 to 4,194", load_grants[c], load_waits[c], load_longest[c], load_longest_at[c],
          load_ahead[c], MARGIN_CYCLES);
      if (load_ahead[c] != 0) begin
        failing = $sformatf("%s %0d", failing, c);
        st.error($sformatf(
                 "class %0d: %0d grants went to a QP again while another QP of the class waited",
                 c,
                 load_ahead[c]
                 ));
      end
    end
    if (failing == "") failing = " none";
    $display(
        "MEASURED: turns under load, %s, %0d classes: %0d grants in %0d cycles, %0d with gnt_ready_i high, %0d to %0d per QP, reports %0d to %0d cycles after their grants, %0d rate changes, classes failing:%s",
        modes, classes, grants, last - first, load_ready, low, high,
        load_latency_min, load_latency_max, load_rate_changes, failing);

    // The load must be live for the check to mean anything
    if (low < 20) st.error($sformatf("a QP of the load got %0d grants, fewer than 20 turns", low));
  endtask
endclass
