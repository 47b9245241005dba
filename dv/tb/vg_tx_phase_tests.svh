// Window-rate tests of slow QPs beside busy classes at shifted phases of the arbitration rounds

class vg_tx_phase_tests extends vg_tx_rate_tests;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_phase(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_rate_slow_busy_phase": test_slow_busy_phase();
      default: handled = 1'b0;
    endcase
    if (!handled) return;
    if (expect_fd != 0) $fclose(expect_fd);
    if (marks_fd != 0) $fclose(marks_fd);
    expect_fd = 0;
    marks_fd  = 0;
    finish_transport();
  endtask

  // DCQCN class with fixed rates as in fixed_rate_class, at the given DRR weight
  task automatic weighted_class(int unsigned c, int unsigned weight);
    logic [31:0] ctrl = regs.CTRL_RESET;
    fixed_rate_class(c);
    ctrl[1:0]   = 2'(vg_pkg::MODE_DCQCN);
    ctrl[4]     = 1'b1;
    ctrl[5]     = 1'b1;
    ctrl[31:24] = 8'(weight);
    env.write_shadow(regs.class_addr(c, regs.CTRL), ctrl);
  endtask

  // Per-byte interval in ns that the reciprocal gives for a rate. The powers of two are built
  // by loops because the coverage simulator fails on a real power with a variable exponent.
  function real reciprocal_ns(int unsigned rate);
    int unsigned r = rate == 0 ? 1 : rate, lz = 0, p;
    longint unsigned m;
    real scale = 1.0, value;
    while (lz < 23 && r[23-lz] == 1'b0) lz++;
    m = longint'(r) << lz;
    p = m > 16_384_000 ? 22 : 21;
    for (int i = 0; i < int'(p); i++) scale *= 2.0;
    value = $floor(256_000.0 * scale / real'(m) + 0.5);
    for (int i = 0; i < int'(lz); i++) value *= 2.0;
    for (int i = 0; i < int'(p); i++) value /= 2.0;
    return value;
  endfunction

  // Lateness of every grant of the slow QPs from first to last: the grant cycle less the first
  // cycle whose timebase has passed the end of the 16 ns slot holding a departure. Two
  // departures are followed from each QP's first grant on. D of the grant rules bounds the
  // pacer from above and restarts at every late grant. The pacer's own d keeps its place
  // unless a grant comes more than the class allowance after it, so lateness against d is what
  // costs a window its rate. The first grant is taken to follow an activation that set d to
  // now less the allowance. Both hold only for QPs charged what they sent (no adj).
  function void report_lateness(int unsigned slow[$], int unsigned rate_of[int],
                                longint unsigned first, longint unsigned last);
    real bin_ns[6] = '{0.0, 64.0, 128.0, 256.0, 512.0, 1024.0};
    string bin_name[7] = '{"early", "0-64", "64-128", "128-256", "256-512", "512-1024", "1024+"};
    string rule_name[2] = '{"D", "d"};
    longint unsigned bin_count[2][7];
    longint unsigned grants[2], above[2], worst_cycle[2];
    real total_ns[2], worst_ns[2];
    int unsigned worst_qpn[2];

    for (int k = 0; k < 2; k++) begin
      foreach (bin_count[k][b]) bin_count[k][b] = 0;
      grants[k] = 0;
      above[k] = 0;
      total_ns[k] = 0.0;
      worst_ns[k] = -1.0e9;
      worst_qpn[k] = 0;
      worst_cycle[k] = 0;
    end

    foreach (slow[i]) begin
      int unsigned q = slow[i];
      real upper_ivl = 256_000.0 / real'(rate_of[q]) * (1.0 + 2.0 ** -15);
      real pacer_ivl = reciprocal_ns(rate_of[q]);
      real allowance = real'(regs.class_params(st.qp_tc[q]).allowance_ns);
      real dep[2], qp_total[2], qp_worst[2];
      longint unsigned qp_grants[2], qp_above[2];
      bit have_dep = 1'b0;

      for (int k = 0; k < 2; k++) begin
        dep[k] = 0.0;
        qp_total[k] = 0.0;
        qp_worst[k] = -1.0e9;
        qp_grants[k] = 0;
        qp_above[k] = 0;
      end

      foreach (env.tp.grant_log[g]) begin
        vg_grant_rec_t rec = env.tp.grant_log[g];
        real t;
        if (rec.qpn != q) continue;
        t = now_ns(rec.cycle);
        if (rec.len != WIRE_4K)
          st.error($sformatf(
                   "slow QP %0d granted %0d bytes at cycle %0d, the lateness needs %0d",
                   q,
                   rec.len,
                   rec.cycle,
                   WIRE_4K
                   ));

        if (have_dep && rec.cycle >= first && rec.cycle <= last)
          for (int k = 0; k < 2; k++) begin
            real late_ns = (real'(rec.cycle) - real'(due_cycle(dep[k]) - 1)) * NS_PER_CYCLE;
            int unsigned b = 0;
            while (b < 6 && late_ns >= bin_ns[b]) b++;
            bin_count[k][b]++;
            grants[k]++;
            qp_grants[k]++;
            total_ns[k] += late_ns;
            qp_total[k] += late_ns;
            if (late_ns > 256.0) begin
              above[k]++;
              qp_above[k]++;
            end
            if (late_ns > qp_worst[k]) qp_worst[k] = late_ns;
            if (late_ns > worst_ns[k]) begin
              worst_ns[k] = late_ns;
              worst_qpn[k] = q;
              worst_cycle[k] = rec.cycle;
            end
          end

        // D of the grant rules and the pacer's d
        if (!have_dep) begin
          dep[0] = t;
          dep[1] = t - allowance;
        end
        if (dep[0] < t) dep[0] = t;
        if (dep[1] < t - allowance) dep[1] = t - allowance;
        dep[0] += real'(rec.len) * upper_ivl;
        dep[1] += real'(rec.len) * pacer_ivl;
        have_dep = 1'b1;
      end

      if (qp_grants[0] == 0) st.error($sformatf("slow QP %0d has no grant to measure", q));
      else
        $display(
            "MEASURED: lateness QP %0d class %0d: %0d grants, against D worst %0.1f ns, mean %0.1f ns, %0d above 256 ns; against d worst %0.1f ns, mean %0.1f ns, %0d above 256 ns",
            q,
            st.qp_tc[q],
            qp_grants[0],
            qp_worst[0],
            qp_total[0] / real'(qp_grants[0]),
            qp_above[0],
            qp_worst[1],
            qp_total[1] / real'(qp_grants[1]),
            qp_above[1]
        );
    end

    for (int k = 0; k < 2; k++) begin
      string text = "";
      if (grants[k] == 0) continue;
      $display(
          "MEASURED: lateness of %0d slow grants against %s: worst %0.1f ns (QP %0d at cycle %0d), mean %0.1f ns, %0.2f%% above 256 ns",
          grants[k], rule_name[k], worst_ns[k], worst_qpn[k], worst_cycle[k],
          total_ns[k] / real'(grants[k]), 100.0 * real'(above[k]) / real'(grants[k]));
      foreach (bin_count[k][b])
      text = {text, $sformatf(" %s ns: %0d", bin_name[b], bin_count[k][b])};
      $display("MEASURED: lateness distribution against %s:%s", rule_name[k], text);
    end
  endfunction

  // Lateness of every grant of the given QPs against the pacer's d of section Pacer, written
  // one grant a line to lateness.txt for the window check's report. The first grant is taken
  // to follow an activation that set d to now less the allowance.
  function void write_lateness(int unsigned qpns[$], int unsigned rate_of[int],
                               longint unsigned first, longint unsigned last);
    int fd = $fopen("lateness.txt", "w");
    longint unsigned grants = 0, above = 0, worst_cycle = 0;
    real worst_ns = -1.0e9;
    int unsigned worst_qpn = 0;

    if (fd == 0) begin
      st.error("cannot open lateness.txt");
      return;
    end
    $fdisplay(fd, "# qpn cycle lateness_ns");
    foreach (qpns[i]) begin
      int unsigned q = qpns[i];
      real ivl = reciprocal_ns(rate_of[q]);
      real allowance = real'(regs.class_params(st.qp_tc[q]).allowance_ns);
      real dep = 0.0;
      bit have_dep = 1'b0;

      foreach (env.tp.grant_log[g]) begin
        vg_grant_rec_t rec = env.tp.grant_log[g];
        real t;
        if (rec.qpn != q) continue;
        t = now_ns(rec.cycle);
        if (have_dep) begin
          real late_ns = (real'(rec.cycle) - real'(due_cycle(dep) - 1)) * NS_PER_CYCLE;
          $fdisplay(fd, "%0d %0d %0.1f", q, rec.cycle, late_ns);
          if (rec.cycle >= first && rec.cycle <= last) begin
            grants++;
            if (late_ns > 256.0) above++;
            if (late_ns > worst_ns) begin
              worst_ns = late_ns;
              worst_qpn = q;
              worst_cycle = rec.cycle;
            end
          end
        end
        if (!have_dep || dep < t - allowance) dep = t - allowance;
        dep += real'(rec.len) * ivl;
        have_dep = 1'b1;
      end
    end
    $fclose(fd);
    $display(
        "MEASURED: lateness of %0d slow grants against d: worst %0.1f ns (QP %0d at cycle %0d), %0d more than 256 ns",
        grants, worst_ns, worst_qpn, worst_cycle, above);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // The load of tx_rate_slow_busy, with the slow QPs started at a chosen phase of the busy
  // classes' rounds. Classes 0 to +classes=N - 1 (8) each hold two QPs at +fast_gbps=N (80)
  // cycling through eleven lengths from 162 to 202 bytes, and +slow=N (1) QPs with 4,194-byte
  // packets. The fast QPs are made backlogged first and released together. The slow QPs are
  // activated +offset=N cycles after that release, each one +stagger=N cycles after the one
  // before it. Slow QP i of the test runs at entry i mod n of +slow_mbps=list (1000), so
  // slightly different rates make the slow QPs drift through each other's phases. With
  // +weights=list the classes take those DRR weights. Reports leave 40 cycles after the grant.
  // Every 100 us window of every slow QP over +run_cycles=N (600,000) is held to 0.5%, and so
  // is every window of every fast QP when the fast QPs together ask for less than one grant
  // per cycle. With +lateness each slow grant is also timed against D and against the pacer's
  // departure rule, and the spread of both printed.
  task automatic test_slow_busy_phase();
    localparam int unsigned STEP = 4;
    localparam int unsigned COUNT = 11;
    localparam longint unsigned SETTLE = 25_000;
    localparam longint unsigned SLOW_SETTLE = 15_000;
    int unsigned classes = 8, slow_per_class = 1, fast_gbps = 80;
    int unsigned offset = 0, stagger = 0;
    longint unsigned run_cycles = 600_000;
    int unsigned slow_mbps[$], weights[$];
    int unsigned pattern[$], fast[$], slow[$], all[$], rate_of[int];
    longint unsigned released, activated, first, last;
    real mean_len = 0.0, fast_demand;
    bit hold_fast;
    int unsigned longest;
    string text, list;

    void'($value$plusargs("classes=%d", classes));
    void'($value$plusargs("slow=%d", slow_per_class));
    void'($value$plusargs("fast_gbps=%d", fast_gbps));
    void'($value$plusargs("offset=%d", offset));
    void'($value$plusargs("stagger=%d", stagger));
    void'($value$plusargs("run_cycles=%d", run_cycles));
    if ($value$plusargs("slow_mbps=%s", list)) parse_list(list, slow_mbps);
    else slow_mbps.push_back(1000);
    if ($value$plusargs("weights=%s", list)) parse_list(list, weights);
    foreach (slow_mbps[i])
      if (slow_mbps[i] < 1000 || slow_mbps[i] > 400_000)
        st.error($sformatf(
                 "slow rate %0d Mb/s is outside the 1 to 400 Gb/s of the window rule", slow_mbps[i]
                 ));
    if (weights.size() != 0 && weights.size() != classes)
      st.error($sformatf("%0d weights given for %0d classes", weights.size(), classes));

    // Classes and QPs
    late_reports(40, 40);
    axi.max_delay = 0;
    for (int c = 0; c < classes; c++) begin
      if (weights.size() == classes) weighted_class(c, weights[c]);
      else fixed_rate_class(c);
    end
    env.commit_expect(vg_pkg::ST_OK);
    for (int i = 0; i < COUNT; i++) pattern.push_back(WIRE_64 + STEP * i);
    foreach (pattern[i]) mean_len += real'(pattern[i]) / real'(COUNT);
    for (int c = 0; c < classes; c++) begin
      create_range(3000 + 16 * c, 2, c, fast);
      create_range(4100 + 4 * c, slow_per_class, c, slow);
    end
    foreach (fast[i]) begin
      set_rate(fast[i], fast_gbps * GBPS);
      rate_of[fast[i]] = fast_gbps * GBPS;
    end
    foreach (slow[i]) begin
      int unsigned rate = slow_mbps[i%slow_mbps.size()] * GBPS / 1000;
      set_rate(slow[i], rate);
      rate_of[slow[i]] = rate;
    end
    all = {fast, slow};

    // The port carries one grant per cycle, so fast QPs that ask for more cannot get their rate
    fast_demand = real'(fast.size()) * real'(fast_gbps) * NS_PER_CYCLE / (8.0 * mean_len);
    hold_fast = fast_demand < 1.0;
    $display(
        "MEASURED: %0d fast QPs at %0d Gb/s ask for %0.3f grants per cycle, so their windows are %s",
        fast.size(), fast_gbps, fast_demand, hold_fast ? "held to 0.5%" : "printed only");
    env.wait_cycles(200);

    // Busy classes first. Grants wait until their activations have left the report queue.
    env.tp.hold = 1'b1;
    foreach (fast[i]) keep_backlogged(fast[i], pattern, 6);
    env.wait_cycles(2_000);
    env.tp.hold = 1'b0;
    released = vif.cycle;
    refusals_on = 1'b1;
    fork
      watch_refusals();
    join_none

    // Slow QPs at their phase. Their activations go ahead of the reports owed for grants,
    // which at one grant per cycle never run out and would hold them back indefinitely.
    env.tp.activations_first = 1'b1;
    foreach (slow[i]) begin
      wait_until(released + offset + longint'(i) * stagger);
      keep_backlogged(slow[i], '{WIRE_4K});
    end
    activated = vif.cycle;
    wait_until(activated + 200);
    foreach (slow[i])
      if (!env.tp.reported.exists(slow[i]))
        st.error($sformatf(
                 "slow QP %0d not activated 200 cycles after its report was queued", slow[i]));
    env.tp.activations_first = 1'b0;
    $display("MEASURED: grants released at cycle %0d, slow QPs activated from cycle %0d to %0d",
             released, released + offset, activated);

    // Measured run
    wait_until(
        released + SETTLE > activated + SLOW_SETTLE ? released + SETTLE : activated + SLOW_SETTLE);
    start_watch(all, rate_of);
    first = vif.cycle;
    idle_wait(run_cycles);
    last = vif.cycle;
    watching = 1'b0;
    refusals_on = 1'b0;
    @(posedge vif.clk);

    text = port_summary(first, last, longest);
    $display("MEASURED: %0d classes, %0d fast and %0d slow QPs: %s", classes, fast.size(),
             slow.size(), text);
    $display(
        "MEASURED: %0d cycles with a report refused from the release of the grants to the end of the run (first %0d, last %0d), %0d reports that empty a QP",
        refused_cycles, refused_first, refused_last, emptied);
    $display(
        "MEASURED: grant-gap rule: %0d QPs became waiting, %0d cycles counted, longest counted run without a grant %0d cycles from cycle %0d",
        waiting_seen, counted_cycles, counted_longest, counted_longest_at);
    if (counted_longest > 8)
      st.error($sformatf(
               "%0d counted cycles in a row without a grant from cycle %0d, the grant-gap rule allows 8",
               counted_longest,
               counted_longest_at
               ));
    if ($test$plusargs("lateness")) begin
      report_lateness(slow, rate_of, first, last);
      write_lateness(slow, rate_of, first, last);
    end

    // Window rate
    foreach (fast[i]) begin
      longint unsigned bytes = 0;
      foreach (env.tp.grant_log[g])
      if (env.tp.grant_log[g].qpn == fast[i] && env.tp.grant_log[g].cycle >= first &&
            env.tp.grant_log[g].cycle <= last)
        bytes += env.tp.grant_log[g].len;
      $display("MEASURED: fast QP %0d in class %0d: %0.2f Gb/s charged over the run", fast[i],
               st.qp_tc[fast[i]], real'(bytes) * 8.0 / (real'(last - first) * NS_PER_CYCLE));
      if (hold_fast)
        expect_rate_sent($sformatf("%0dG_fast_beside_%0d_slow_per_class", fast_gbps, slow_per_class
                         ), fast[i], rate_of[fast[i]], first, last);
    end
    foreach (slow[i])
      expect_rate_sent($sformatf(
                       "%0dM_4194B_beside_%0d_busy_classes_%0d_per_class_offset_%0d_stagger_%0d",
                       rate_of[slow[i]] / 32,
                       classes,
                       slow_per_class,
                       offset,
                       stagger
                       ), slow[i], rate_of[slow[i]], first, last);
    $display(
        "MEASURED: %0d reports after grants, longest %0d cycles after the grant not counting cycles with bl_ready_o low, %0d over %0d",
        env.tp.owed_reports, env.tp.owed_latency_max, env.tp.owed_late, env.tp.owed_limit);

    // Rates stayed put
    foreach (all[i]) check_rc(all[i], rate_of[all[i]]);
  endtask

endclass
