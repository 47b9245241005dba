// Transmit-path tests of the grant ramp after reset and of a lone static QP across a pause

class vg_tx_ramp_tests extends vg_tx_corr_tests;

  localparam int unsigned COLD_STEADY_CYCLES = 100_000;

  // 100 us of block time is 33,300 cycles at 333 MHz
  localparam int unsigned PAUSE_CYCLES = 33_300;
  localparam int unsigned WINDOW_SPAN = 133_200;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_cold_start": test_cold_start();
      "tx_static_lone_pause": test_static_lone_pause();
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
  // Every QP is created, then all 8,192 are made backlogged in one cycle. Classes 0 to 3 are
  // unlimited and 4 to 7 static at 400 Gb/s, and each QP keeps one length, 162 or 4,194 bytes,
  // so no report corrects a grant. The transport queues one report per head change and
  // presents one per cycle in order, so the reports after the first grants wait behind the
  // 8,192 first reports for as long as that takes.
  task automatic test_cold_start();
    int unsigned qpns[$];
    int unsigned granted[int];
    longint unsigned backlogged_at, first_grant = 0, ramp_end = 0;
    longint unsigned ramp_grants = 0, ramp_missed = 0, steady_grants = 0, steady_missed = 0;
    longint unsigned reports_taken = 0, report_held = 0, all_granted_at = 0;
    int unsigned reports_at_ramp_end, deepest_waiting = 0, starved = 0;

    bring_up();
    for (int c = 0; c < 8; c++)
      class_ctrl(c, c < 4 ? vg_pkg::MODE_UNLIMITED : vg_pkg::MODE_STATIC, 1'b0, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    axi.max_delay = 0;
    for (int unsigned q = 0; q < st.num_qp; q++) begin
      env.create(q, q % 8);
      qpns.push_back(q);
      if (q % 256 == 0) st.progress();
    end
    env.wait_cycles(200);

    // All backlogged at once: one report per QP is queued in this cycle
    backlogged_at = vif.cycle;
    foreach (qpns[i]) keep_backlogged(qpns[i], '{(qpns[i] / 8) % 2 == 0 ? WIRE_64 : WIRE_4K}, 3);

    // Ramp: the first num_qp grants
    while (ramp_grants < st.num_qp && vif.cycle < backlogged_at + 4 * st.num_qp + 10_000) begin
      @(posedge vif.clk);
      if (vif.bl_valid && vif.bl_ready) reports_taken++;
      if (vif.bl_valid && !vif.bl_ready) report_held++;
      if (env.tp.reports.size() > deepest_waiting) deepest_waiting = env.tp.reports.size();
      if (vif.gnt_valid && vif.gnt_ready) begin
        if (ramp_grants == 0) first_grant = vif.cycle;
        ramp_grants++;
        ramp_end = vif.cycle;
        if (!granted.exists(vif.gnt.qpn)) granted[vif.gnt.qpn] = 0;
        granted[vif.gnt.qpn]++;
      end else if (ramp_grants != 0 && vif.gnt_ready && !vif.cnp_valid) ramp_missed++;
    end
    reports_at_ramp_end = env.tp.reports.size();
    if (ramp_grants < st.num_qp)
      st.error($sformatf(
               "only %0d grants in %0d cycles after every QP was backlogged",
               ramp_grants,
               vif.cycle - backlogged_at
               ));
    $display(
        "MEASURED: cold start ramp: first grant %0d cycles after the %0d QPs were backlogged, grant %0d %0d cycles after it, %0.4f grants per cycle from the first grant (%0.4f from the backlog), %0d ready cycles without a grant, %0d distinct QPs granted",
        first_grant - backlogged_at, st.num_qp, ramp_grants, ramp_end - first_grant,
        real'(ramp_grants) / real'(ramp_end - first_grant + 1),
        real'(ramp_grants) / real'(ramp_end - backlogged_at + 1), ramp_missed, granted.size());
    $display(
        "MEASURED: cold start ramp: %0d reports taken, %0d cycles with a report held off, %0d reports waiting in the transport at most and %0d at the ramp's end",
        reports_taken, report_held, deepest_waiting, reports_at_ramp_end);
    if (ramp_missed != 0)
      st.error($sformatf(
               "cold start ramp: %0d ready cycles without a grant between the first grant and grant %0d",
               ramp_missed,
               st.num_qp
               ));

    // The next 100,000 cycles
    grants_seen.delete();
    report_held = 0;
    repeat (COLD_STEADY_CYCLES) begin
      @(posedge vif.clk);
      if (vif.bl_valid && !vif.bl_ready) report_held++;
      if (vif.gnt_valid && vif.gnt_ready) begin
        steady_grants++;
        granted[vif.gnt.qpn] = 1;
        if (all_granted_at == 0 && granted.size() == st.num_qp) all_granted_at = vif.cycle;
      end else if (vif.gnt_ready && !vif.cnp_valid) steady_missed++;
    end
    foreach (qpns[i]) if (!grants_seen.exists(qpns[i])) starved++;
    $display(
        "MEASURED: cold start, next %0d cycles: %0d grants, %0.4f per cycle, %0d ready cycles without a grant, %0d QPs without a grant, %0d cycles with a report held off, %0d reports waiting at the end",
        COLD_STEADY_CYCLES, steady_grants, real'(steady_grants) / real'(COLD_STEADY_CYCLES),
        steady_missed, starved, report_held, env.tp.reports.size());
    if (steady_missed != 0)
      st.error($sformatf(
               "cold start: %0d ready cycles without a grant in the %0d cycles after the ramp",
               steady_missed,
               COLD_STEADY_CYCLES
               ));
    if (all_granted_at != 0)
      $display(
          "MEASURED: cold start: every QP had its first grant %0d cycles after the backlog",
          all_granted_at - backlogged_at
      );
    if (starved != 0)
      st.error($sformatf(
               "cold start: %0d QPs got no grant in the %0d cycles after the ramp",
               starved,
               COLD_STEADY_CYCLES
               ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // A lone QP at 1 Gb/s with 4 KB payloads in a static class, then its class paused by PFC for
  // 100 us and released. The post-step holds every grant to the departure rule and takes the
  // window rate before the pause and after the release.
  task automatic test_static_lone_pause();
    localparam int unsigned QP = 77;
    localparam int unsigned TC = 2;
    int unsigned qpns[$];
    longint unsigned first, paused, released, grants_before;
    int unsigned allowance;

    bring_up();
    class_ctrl(TC, vg_pkg::MODE_STATIC, 1'b0, 1'b0);
    env.write_shadow(regs.class_addr(TC, regs.STATIC_RATE), GBPS);
    env.commit_expect(vg_pkg::ST_OK);
    allowance = regs.class_params(TC).allowance_ns;
    create_range(QP, 1, TC, qpns);
    keep_backlogged(QP, '{WIRE_4K}, 4);
    env.wait_cycles(20_000);
    first = vif.cycle;
    idle_wait(WINDOW_SPAN);
    expect_rate("1G_4194B_static_before_pause", QP, GBPS, first, vif.cycle);

    // The pause starts at a random point between two departures
    idle_wait($urandom_range(11_000, 0));
    env.mac.pause[TC] = 1'b1;
    paused = vif.cycle;
    env.wait_cycles(3);
    grants_before = count_grants(QP, 0, vif.cycle);
    idle_wait(PAUSE_CYCLES - 3);
    if (count_grants(QP, 0, vif.cycle) != grants_before)
      st.error($sformatf(
               "%0d grants while class %0d was paused",
               count_grants(
                   QP, 0, vif.cycle
               ) - grants_before,
               TC
               ));
    env.mac.pause[TC] = 1'b0;
    released = vif.cycle;
    idle_wait(WINDOW_SPAN);
    expect_rate("1G_4194B_static_after_pause", QP, GBPS, released, vif.cycle);
    $fdisplay(expect_fd, "departure 1G_4194B_static %0d %0d %0d", QP, GBPS, allowance);
    $display("MEASURED: class %0d paused from cycle %0d to %0d, allowance %0d ns", TC, paused,
             released, allowance);
  endtask
endclass
