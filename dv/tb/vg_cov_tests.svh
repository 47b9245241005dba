// Directed tests for cover points that the other top-level tests leave unhit

class vg_cov_tests extends vg_tx_tests;

  bit feed_stop;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_cov(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "cov_modes": test_modes();
      "cov_cnp_cap": test_cnp_cap();
      "cov_destroy_in_flight": test_destroy_in_flight();
      default: handled = 1'b0;
    endcase
    if (handled && expect_fd != 0) $fclose(expect_fd);
    if (handled && marks_fd != 0) $fclose(marks_fd);
  endtask

  // ---------------------------------------------------------------------------------------------
  // One backlogged QP in every class, all classes in DCQCN, then static, then unlimited mode.
  // Every class must be granted in every mode, and in static mode each QP at its static rate.
  task automatic test_modes();
    int unsigned qpns[$];
    int unsigned static_rate = 10 * GBPS;
    vg_pkg::vg_mode_e modes[3] = '{vg_pkg::MODE_DCQCN, vg_pkg::MODE_STATIC, vg_pkg::MODE_UNLIMITED};
    bring_up();
    for (int c = 0; c < 8; c++) begin
      env.write_shadow(regs.class_addr(c, regs.STATIC_RATE), static_rate);
    end
    env.commit_expect(vg_pkg::ST_OK);
    for (int c = 0; c < 8; c++) create_range(300 + 16 * c, 1, c, qpns);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_1K});

    foreach (modes[m]) begin
      longint unsigned first, last;
      for (int c = 0; c < 8; c++) class_ctrl(c, modes[m], 1'b0);
      env.commit_expect(vg_pkg::ST_OK);
      env.wait_cycles(3000);
      first = vif.cycle;
      env.wait_cycles(30_000);
      last = vif.cycle;
      foreach (qpns[i]) begin
        longint unsigned grants = count_grants(qpns[i], first, last);
        real expected = real'(static_rate) * 31_250.0 / (8.0 * WIRE_1K) *
            real'(last - first) * NS_PER_CYCLE * 1.0e-9;
        $display("MEASURED: %s mode, class %0d: %0d grants in %0d cycles", modes[m].name(), i,
                 grants, last - first);
        if (grants == 0)
          st.error($sformatf("class %0d was not granted in %s mode", i, modes[m].name()));
        if (modes[m] == vg_pkg::MODE_STATIC && (real'(grants) < 0.95 * expected ||
                                                 real'(grants) > 1.05 * expected + 1.0))
          st.error($sformatf(
                   "class %0d in static mode: %0d grants, expected %0.1f", i, grants, expected));
      end
    end
    foreach (qpns[i]) stop_backlog(qpns[i]);
  endtask

  // ---------------------------------------------------------------------------------------------
  // A burst of marks for distinct QPs against the global CNP rate cap. No request may be lost,
  // and the accepted requests must fit the token bucket: at most CAP_BURST plus one per
  // CAP_INTERVAL cycles in any stretch of cycles.
  task automatic test_cnp_cap();
    int unsigned qpns[$];
    int unsigned interval = 120;
    int unsigned burst = 3;
    int unsigned marks = 24;
    longint unsigned cycles[$];
    bring_up();
    env.write_shadow(regs.CNP_CAP, {8'd0, 8'(burst), 16'(interval)});
    env.commit_expect(vg_pkg::ST_OK);
    create_range(500, marks, 2, qpns);
    env.pb.log.delete();

    // The marks come together, so the bucket empties and the rest wait for tokens
    foreach (qpns[i]) mark_now(qpns[i]);
    env.wait_cycles(interval * (marks + burst) + 2000);

    foreach (env.pb.log[i]) cycles.push_back(env.pb.log[i].cycle);
    $display("MEASURED: %0d of %0d CNP requests sent under a cap of %0d cycles, burst %0d",
             cycles.size(), marks, interval, burst);
    if (cycles.size() != marks)
      st.error($sformatf("%0d CNP requests sent for %0d marks", cycles.size(), marks));
    for (int i = 0; i < cycles.size(); i++) begin
      for (int j = i + 1; j < cycles.size(); j++) begin
        longint unsigned allowed = burst + (cycles[j] - cycles[i]) / interval + 1;
        if (j - i + 1 > allowed)
          st.error($sformatf(
                   "%0d requests in cycles %0d to %0d, the cap allows %0d",
                   j - i + 1,
                   cycles[i],
                   cycles[j],
                   allowed
                   ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Destroys of QPs whose CNPs and byte events stream into the event pipeline, one completion
  // a cycle with B = 64 and a CNP every 16 cycles, while they stay backlogged. No event may be
  // applied to a QP after its destroy record, and the transport flags any later grant.
  task automatic test_destroy_in_flight();
    int unsigned qpns[$];
    bring_up();
    class_ctrl(0, vg_pkg::MODE_DCQCN);
    env.write_shadow(regs.class_addr(0, regs.B_BYTES), 64);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(700, 8, 0, qpns);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_64}, 3);
    env.wait_cycles(2000);

    foreach (qpns[i]) begin
      int unsigned q = qpns[i];
      int unsigned first = env.trace.records.size();
      int unsigned applied = 0;
      bit destroyed = 1'b0;
      feed_stop = 1'b0;
      fork
        feed(q);
      join_none
      env.wait_cycles($urandom_range(200, 60));
      stop_backlog(q);
      env.destroy(q);
      env.wait_cycles(100);
      feed_stop = 1'b1;
      env.wait_cycles(200);

      for (int r = first; r < env.trace.records.size(); r++) begin
        vg_pkg::vg_trace_t t = env.trace.records[r];
        if (t.qpn != q) continue;
        if (t.cfg && !t.ctx.created) destroyed = 1'b1;
        else if (destroyed && !t.cfg) applied++;
      end
      $display("MEASURED: QP %0d destroyed under its own event stream, %0d events applied after",
               q, applied);
      if (!destroyed) st.error($sformatf("no destroy record for QP %0d", q));
      if (applied != 0)
        st.error($sformatf("%0d events applied to QP %0d after its destroy", applied, q));
    end
  endtask

  task automatic feed(int unsigned q);
    int unsigned step = 0;
    while (!feed_stop) begin
      env.tp.inject_completion(q, 64);
      if (step % 16 == 0) env.rx.send(q, 0, 1'b0, 1'b1);
      step++;
      @(posedge vif.clk);
    end
  endtask
endclass
