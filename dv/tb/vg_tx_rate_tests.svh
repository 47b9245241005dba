// Transmit-path tests of the window rate under late reports, corrections and busy classes

class vg_tx_rate_tests extends vg_tx_contract_tests;

  // Corrections seen at bl_i per QP while counting
  bit counting_adj;
  int unsigned adj_up[int];
  int unsigned adj_down[int];

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_rate(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_rate_alt_random": test_rate_alt_random();
      "tx_rate_alt_seeds": test_rate_alt_seeds();
      "tx_rate_alt_shared": test_rate_alt_shared();
      "tx_rate_slow_busy": test_rate_slow_busy();
      "tx_rate_corr_odd": test_rate_corr_odd();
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
  // Common steps

  // DCQCN class with RP on whose rates no event moves: timers of 4,095 us, B of 2^26 - 1
  // bytes, and no CNP in the test
  task automatic fixed_rate_class(int unsigned c);
    class_ctrl(c, vg_pkg::MODE_DCQCN);
    env.write_shadow(regs.class_addr(c, regs.TIMERS), {4'd0, 12'd4095, 4'd0, 12'd4095});
    env.write_shadow(regs.class_addr(c, regs.B_BYTES), 32'h03FF_FFFF);
  endtask

  // Reports follow their grants after a random delay_min to delay_max cycles, taken after
  // the grant's own cycle, so they are accepted 1 to delay_max + 1 cycles after it
  task automatic late_reports(int unsigned delay_min, int unsigned delay_max);
    contract_up(delay_min);
    env.tp.report_delay_spread = delay_max - delay_min;
  endtask

  function void expect_rate_sent(string label, int unsigned q, int unsigned rate,
                                 longint unsigned first, longint unsigned last);
    $fdisplay(expect_fd, "rate_sent %s %0d %0d %0d %0d", label, q, rate, first, last);
  endfunction

  // Timebase sample for the post-step's grant-gap check of a lone QP
  logic [31:0] stamp_ns;
  longint unsigned stamp_cycle;

  task automatic stamp_timebase();
    axi.read(regs.TIME_LO, stamp_ns);
    stamp_cycle = axi.ar_cycle + 2;
  endtask

  function void expect_latest(string label, int unsigned q, int unsigned rate);
    $fdisplay(expect_fd, "latest %s %0d %0d %0d %0d %0d %0d", label, q, rate, regs.class_params(
              st.qp_tc[q]).allowance_ns, stamp_cycle, stamp_ns, vif.cycle);
  endfunction

  // The window rule holds only while the rate stays put, so Rc is read back at the end
  task automatic check_rc(int unsigned q, int unsigned rate);
    vg_pkg::vg_rp_ctx_t ctx;
    vg_pkg::vg_status_e status;
    env.ctx_read(q, ctx, status);
    if (status != vg_pkg::ST_OK) st.error($sformatf("context read QP %0d: %s", q, status.name()));
    else if (ctx.rc != rate)
      st.error($sformatf("QP %0d: Rc %0d at the end, %0d was written", q, ctx.rc, rate));
  endtask

  task automatic count_corrections();
    forever begin
      @(posedge vif.clk);
      if (counting_adj && vif.bl_valid && vif.bl_ready) begin
        int adj = env.tp.adj_value(vif.bl.adj);
        int unsigned q = vif.bl.qpn;
        if (!adj_up.exists(q)) begin
          adj_up[q]   = 0;
          adj_down[q] = 0;
        end
        if (adj > 0) adj_up[q]++;
        else if (adj < 0) adj_down[q]++;
      end
    end
  endtask

  // Cycles with bl_ready_o low while a report was presented, and reports that empty a QP,
  // from the call on
  longint unsigned refused_cycles;
  longint unsigned refused_first;
  longint unsigned refused_last;
  longint unsigned emptied;
  bit refusals_on;

  task automatic watch_refusals();
    forever begin
      @(posedge vif.clk);
      if (!refusals_on) continue;
      if (vif.bl_valid && vif.bl_ready && vif.bl.len == 0) emptied++;
      if (vif.rst_n && vif.bl_valid && !vif.bl_ready) begin
        if (refused_cycles == 0) refused_first = vif.cycle;
        refused_last = vif.cycle;
        refused_cycles++;
      end
    end
  endtask

  function bit drained(int unsigned q);
    return env.tp.backlog(q) == 0 && env.tp.reports.size() == 0;
  endfunction

  task automatic wait_drained(int unsigned q);
    longint unsigned limit = vif.cycle + 100_000;
    while (!drained(q) && vif.cycle < limit) idle_wait(10);
    if (!drained(q)) st.error($sformatf("QP %0d not drained in 100,000 cycles", q));
  endtask

  // ---------------------------------------------------------------------------------------------
  // One QP alone in DCQCN class 2 at +mbps=N (12.5 Gb/s by default) alternates 162- and
  // 4,194-byte packets. The report after each grant is held a random +delay_min=N to
  // +delay_max=N cycles (0 to 60), so a long packet is often granted at 162 bytes and
  // corrected by +4,032, and the short one after it at 4,194 bytes and corrected by -4,032.
  // Every 100 us window from the activation on is measured in bytes sent, and every grant is
  // held to the grant-gap rule for a lone QP.
  task automatic test_rate_alt_random();
    localparam int unsigned TC = 2;
    localparam int unsigned QPN = 1;
    int unsigned mbps = 12_500, delay_min = 0, delay_max = 60, run_cycles = 200_000;
    int unsigned qpns[$], rate;
    longint unsigned first, last, grants;
    string label;
    void'($value$plusargs("mbps=%d", mbps));
    void'($value$plusargs("delay_min=%d", delay_min));
    void'($value$plusargs("delay_max=%d", delay_max));
    void'($value$plusargs("run_cycles=%d", run_cycles));
    rate  = mbps * 32;
    label = $sformatf("%0dM_162_4194_reports_%0d_to_%0d_late", mbps, delay_min, delay_max);

    late_reports(delay_min, delay_max);
    fixed_rate_class(TC);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(QPN, 1, TC, qpns);
    set_rate(QPN, rate);
    env.wait_cycles(200);
    stamp_timebase();

    first = vif.cycle;
    env.tp.adjusted = 0;
    keep_backlogged(QPN, '{WIRE_64, WIRE_4K}, 6);
    idle_wait(run_cycles);
    last   = vif.cycle;
    grants = count_grants(QPN, first, last);
    $display(
        "MEASURED: %s: %0d grants, %0d charged other than the packet sent, mean gap %0.1f cycles",
        label, grants, env.tp.adjusted, mean_gap_cycles(rate, real'(WIRE_64 + WIRE_4K) / 2.0));
    if (env.tp.adjusted == 0) st.error("every head was reported in time, so adj was never used");

    expect_rate_sent(label, QPN, rate, first, last);
    expect_latest(label, QPN, rate);
    expect_contract(label);
    stop_backlog(QPN);
    wait_drained(QPN);
    check_rc(QPN, rate);
  endtask

  // ---------------------------------------------------------------------------------------------
  // The load of tx_rate_alt_random at 12.5 Gb/s in +runs=N runs (16) of +run_cycles=N cycles
  // (120,000) one after another. Each run seeds the transport with its own number, backlogs
  // the QP afresh and lets it drain, and its windows are checked on their own, so the checker
  // prints the worst window of every seed.
  task automatic test_rate_alt_seeds();
    localparam int unsigned TC = 2;
    localparam int unsigned QPN = 1;
    localparam int unsigned REST = 2_000;
    int unsigned mbps = 12_500, runs = 16, run_cycles = 120_000;
    int unsigned qpns[$], rate;
    longint unsigned first, last, adjusted = 0;
    void'($value$plusargs("mbps=%d", mbps));
    void'($value$plusargs("runs=%d", runs));
    void'($value$plusargs("run_cycles=%d", run_cycles));
    rate = mbps * 32;

    late_reports(0, 60);
    fixed_rate_class(TC);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(QPN, 1, TC, qpns);
    set_rate(QPN, rate);
    env.wait_cycles(200);
    stamp_timebase();

    for (int unsigned seed = 1; seed <= runs; seed++) begin
      env.tp.reseed = seed;
      env.wait_cycles(2);
      first = vif.cycle;
      env.tp.adjusted = 0;
      keep_backlogged(QPN, '{WIRE_64, WIRE_4K}, 6);
      idle_wait(run_cycles);
      last = vif.cycle;
      stop_backlog(QPN);
      $display("MEASURED: seed %0d: cycles %0d to %0d, %0d grants, %0d charged other than sent",
               seed, first, last, count_grants(QPN, first, last), env.tp.adjusted);
      if (env.tp.adjusted == 0) st.error($sformatf("seed %0d: adj was never used", seed));
      adjusted += env.tp.adjusted;
      expect_rate_sent($sformatf("%0dM_162_4194_reports_0_to_60_late_seed_%0d", mbps, seed), QPN,
                       rate, first, last);
      wait_drained(QPN);
      idle_wait(REST);
    end
    expect_latest($sformatf("%0d_seeds", runs), QPN, rate);
    expect_contract($sformatf("%0d_seeds", runs));
    check_rc(QPN, rate);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Proof configuration: every QP in DCQCN class 2. QP 1 alternates 162- and 4,194-byte
  // packets at 12.5 Gb/s beside QP 0 at 25 Gb/s, QP 2 at 50 Gb/s (1,122 bytes) and QP 3 at
  // 100 Gb/s (4,194 bytes), so it leaves the class head register between grants. Every report
  // is held a random 0 to 60 cycles.
  task automatic test_rate_alt_shared();
    localparam int unsigned TC = 2;
    int unsigned gbps[4] = '{25, 12, 50, 100};
    int unsigned qpns[$], rate_of[4];
    longint unsigned first, last;

    late_reports(0, 60);
    fixed_rate_class(TC);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(0, 4, TC, qpns);
    foreach (qpns[i]) begin
      rate_of[i] = i == 1 ? 12_500 * 32 : gbps[i] * GBPS;
      set_rate(qpns[i], rate_of[i]);
    end
    env.wait_cycles(200);

    first = vif.cycle;
    env.tp.adjusted = 0;
    keep_backlogged(0, '{WIRE_1K}, 6);
    keep_backlogged(1, '{WIRE_64, WIRE_4K}, 6);
    keep_backlogged(2, '{WIRE_1K}, 6);
    keep_backlogged(3, '{WIRE_4K}, 6);
    idle_wait(200_000);
    last = vif.cycle;
    $display("MEASURED: shared class: %0d grants of QP 1, %0d charged other than the packet sent",
             count_grants(1, first, last), env.tp.adjusted);
    if (env.tp.adjusted == 0) st.error("every head was reported in time, so adj was never used");

    foreach (qpns[i])
      expect_rate_sent($sformatf("%0dM_QP_%0d_shared_reports_0_to_60_late", rate_of[i] / 32, i),
                       qpns[i], rate_of[i], first, last);
    expect_contract("shared_class_reports_0_to_60_late");
    foreach (qpns[i]) stop_backlog(qpns[i]);
    foreach (qpns[i]) wait_drained(qpns[i]);
    foreach (qpns[i]) check_rc(qpns[i], rate_of[i]);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Classes 0 to +classes=N - 1 (8) each hold two QPs at 80 Gb/s cycling through eleven
  // lengths from 162 to 202 bytes, and +slow=N (1) QPs at 1 Gb/s with 4,194-byte packets.
  // Reports leave 40 cycles after the grant. The fast QPs ask for more than the port can
  // give, so only the slow QPs' windows are held to 0.5%, and the fast ones are printed. The
  // grant-gap rule is applied to the port throughout. With +check_ready the test also fails
  // on any report refused while no activation waits, since no QP empties in the run. Those
  // refusals make every later report late at one grant per cycle, so the transport's
  // latency is printed here and not held to the contract.
  task automatic test_rate_slow_busy();
    localparam int unsigned FAST_RATE = 80 * GBPS;
    localparam int unsigned STEP = 4;
    localparam int unsigned COUNT = 11;
    int unsigned classes = 8, slow_per_class = 1;
    int unsigned pattern[$], fast[$], slow[$], all[$], rate_of[int];
    longint unsigned first, last;
    int unsigned longest;
    string text;
    bit check_ready = $test$plusargs("check_ready");
    void'($value$plusargs("classes=%d", classes));
    void'($value$plusargs("slow=%d", slow_per_class));

    late_reports(40, 40);
    axi.max_delay = 0;
    for (int c = 0; c < classes; c++) fixed_rate_class(c);
    env.commit_expect(vg_pkg::ST_OK);
    for (int i = 0; i < COUNT; i++) pattern.push_back(WIRE_64 + STEP * i);
    for (int c = 0; c < classes; c++) begin
      create_range(3000 + 16 * c, 2, c, fast);
      create_range(4100 + 4 * c, slow_per_class, c, slow);
    end
    foreach (fast[i]) begin
      set_rate(fast[i], FAST_RATE);
      rate_of[fast[i]] = FAST_RATE;
    end
    foreach (slow[i]) begin
      set_rate(slow[i], GBPS);
      rate_of[slow[i]] = GBPS;
    end
    env.wait_cycles(200);

    // Grants wait until the activations have left the report queue. At one grant per cycle
    // reports leave only as fast as they come, so the cycles of bl_ready_o low behind the
    // activations would make every later report late.
    env.tp.hold = 1'b1;
    foreach (fast[i]) keep_backlogged(fast[i], pattern, 6);
    foreach (slow[i]) keep_backlogged(slow[i], '{WIRE_4K});
    all = {fast, slow};
    env.wait_cycles(2_000);
    env.tp.hold = 1'b0;
    refusals_on = 1'b1;
    fork
      watch_refusals();
    join_none

    env.wait_cycles(25_000);
    start_watch(all, rate_of);
    first = vif.cycle;
    idle_wait(150_000);
    last = vif.cycle;
    watching = 1'b0;
    refusals_on = 1'b0;
    @(posedge vif.clk);

    text = port_summary(first, last, longest);
    $display("MEASURED: %0d classes, %0d fast and %0d slow QPs: %s", classes, fast.size(),
             slow.size(), text);
    // Every QP stays backlogged and no command runs, so nothing waits behind an activation
    $display(
        "MEASURED: %0d cycles with a report refused from the release of the grants to the end of the run (first %0d, last %0d), %0d reports that empty a QP",
        refused_cycles, refused_first, refused_last, emptied);
    if (check_ready && refused_cycles != 0 && emptied == 0)
      st.error($sformatf(
               "bl_ready_o low in %0d cycles with a report presented and no activation waiting",
               refused_cycles
               ));
    $display(
        "MEASURED: grant-gap rule: %0d QPs became waiting, %0d cycles counted, longest counted run without a grant %0d cycles from cycle %0d",
        waiting_seen, counted_cycles, counted_longest, counted_longest_at);
    if (counted_longest > 8)
      st.error($sformatf(
               "%0d counted cycles in a row without a grant from cycle %0d, the grant-gap rule allows 8",
               counted_longest,
               counted_longest_at
               ));
    foreach (fast[i]) begin
      longint unsigned bytes = 0;
      foreach (env.tp.grant_log[g])
      if (env.tp.grant_log[g].qpn == fast[i] && env.tp.grant_log[g].cycle >= first &&
            env.tp.grant_log[g].cycle <= last)
        bytes += env.tp.grant_log[g].len;
      if (i < 2 || i == fast.size() - 1)
        $display(
            "MEASURED: fast QP %0d in class %0d: %0.2f Gb/s charged over the run",
            fast[i],
            st.qp_tc[fast[i]],
            real'(bytes) * 8.0 / (real'(last - first) * NS_PER_CYCLE)
        );
    end
    foreach (slow[i])
      expect_rate_sent($sformatf(
                       "1G_4194B_beside_%0d_busy_classes_%0d_per_class", classes, slow_per_class),
                       slow[i], GBPS, first, last);
    $display(
        "MEASURED: %0d reports after grants, longest %0d cycles after the grant not counting cycles with bl_ready_o low, %0d over %0d",
        env.tp.owed_reports, env.tp.owed_latency_max, env.tp.owed_late, env.tp.owed_limit);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Proof configuration at 200 Gb/s: QP 0 alone in class 0, which keeps it in its class head
  // register, and QPs 1 and 2 together in class 1, which pass through the return path. Every
  // QP sends 1,122-byte packets with one in eight, at random, of 162 to 4,194 bytes, and its
  // reports leave 60 cycles after the grant. The gap is about 15 cycles, so three or four
  // grants are taken while a report is owed, and each odd packet brings a correction whichever
  // way the pacer holds the QP. The window rate is taken in bytes sent, and every correction
  // must be reported, balanced against the bytes sent and charged in the departures.
  task automatic test_rate_corr_odd();
    localparam int unsigned RATE = 200 * GBPS;
    localparam int unsigned PATTERN = 96;
    int unsigned qpns[$], group[$];
    int unsigned delay = 60;
    longint unsigned first, last;
    void'($value$plusargs("report_delay=%d", delay));

    late_reports(delay, delay);
    fixed_rate_class(0);
    fixed_rate_class(1);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(0, 1, 0, qpns);
    create_range(1, 2, 1, group);
    qpns = {qpns, group};
    foreach (qpns[i]) set_rate(qpns[i], RATE);
    env.wait_cycles(200);
    foreach (qpns[i]) begin
      int unsigned pattern[$];
      for (int k = 0; k < PATTERN; k++)
      pattern.push_back($urandom_range(7, 0) == 0 ? $urandom_range(WIRE_4K, WIRE_64) : WIRE_1K);
      keep_backlogged(qpns[i], pattern, 6);
    end
    fork
      count_corrections();
    join_none

    env.wait_cycles(5_000);
    first = vif.cycle;
    env.tp.adjusted = 0;
    counting_adj = 1'b1;
    idle_wait(150_000);
    last = vif.cycle;
    counting_adj = 1'b0;

    foreach (qpns[i]) begin
      int unsigned q = qpns[i];
      int unsigned up = adj_up.exists(q) ? adj_up[q] : 0;
      int unsigned down = adj_down.exists(q) ? adj_down[q] : 0;
      $display("MEASURED: QP %0d in class %0d: %0d grants, %0d positive and %0d negative adj", q,
               st.qp_tc[q], count_grants(q, first, last), up, down);
      if (up < 20 || down < 20)
        st.error($sformatf(
                 "QP %0d: %0d positive and %0d negative corrections, 20 of each needed", q, up, down
                 ));
      expect_rate_sent($sformatf("200G_1122B_odd_lengths_QP_%0d_reports_%0d_late", q, delay), q,
                       RATE, first, last);
      expect_departures($sformatf("200G_odd_lengths_class_%0d", st.qp_tc[q]), q, RATE);
    end
    $display("MEASURED: %0d grants charged other than the packet sent", env.tp.adjusted);
    expect_contract($sformatf("odd_lengths_reports_%0d_late", delay));
    foreach (qpns[i]) stop_backlog(qpns[i]);
    foreach (qpns[i]) wait_drained(qpns[i]);
    foreach (qpns[i]) check_rc(qpns[i], RATE);
  endtask

endclass
