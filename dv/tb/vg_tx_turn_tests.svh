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
  // +qps=N QPs of class 0, unlimited or static at 400 Gb/s (+mode=static), always backlogged
  // with 162-byte packets. In both modes every QP is eligible in every cycle, because an
  // unlimited QP is eligible at once and a static QP at 400 Gb/s granted one cycle in N keeps
  // its departure far behind the timebase. The reports keep the length, so nothing holds a
  // QP either. Turns therefore leave no slack: every run of N consecutive grants must hold
  // every QP exactly once.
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
    end else class_ctrl(0, vg_pkg::MODE_UNLIMITED);
    env.commit_expect(vg_pkg::ST_OK);
    for (int i = 0; i < count; i++) begin
      env.create(13 + 67 * i, 0);
      qpns.push_back(13 + 67 * i);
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
    int unsigned order [$];
    int unsigned grants[int];
    int unsigned bad = 0, low = 0, high = 0;
    foreach (qpns[i]) grants[qpns[i]] = 0;
    foreach (env.tp.grant_log[g])
    if (env.tp.grant_log[g].cycle >= first && env.tp.grant_log[g].cycle < last) begin
      order.push_back(env.tp.grant_log[g].qpn);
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
                   "%s: the %0d grants from grant %0d of the span (cycle %0d on) hold only %0d QPs",
                   label,
                   qpns.size(),
                   i,
                   first,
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
    int unsigned qpns[$];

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
endclass
