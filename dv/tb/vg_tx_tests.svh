// Transmit-path tests: throughput, pacing accuracy, notification point, destroy and RED

class vg_tx_tests;
  vg_env env;
  vg_tb_state st;
  vg_reg_model regs;
  vg_axil_driver axi;
  virtual vg_tb_if vif;
  vg_red_switch red;

  localparam int unsigned WIRE_64 = 162;
  localparam int unsigned WIRE_1K = 1122;
  localparam int unsigned WIRE_4K = 4194;
  localparam int unsigned GBPS = 32_000;
  localparam real NS_PER_CYCLE = 50_381_707.0 / 16_777_216.0;

  // Backlog kept by adding one packet after every grant
  int unsigned keep_pattern[int][$];
  int unsigned keep_index[int];

  // Monitor logs
  int marks_fd;
  int expect_fd;
  longint unsigned rx_cnp_cycle[int];
  longint unsigned cnp_first_seen[int];
  longint unsigned last_accept[int];
  bit cnp_shown;
  longint unsigned grants_seen[int];

  // Destroyed QPs: when the destroy completed and when the re-created QP was reported again
  longint unsigned done_at[int];
  longint unsigned reported_at[int];
  bit watch_stop;

  function new(vg_env env);
    this.env = env;
    st = env.st;
    regs = env.regs;
    axi = env.axi;
    vif = env.vif;
  endfunction

  task automatic run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_np_latency": test_np_latency();
      "tx_np_window": test_np_window();
      "tx_np_pause": test_np_pause();
      "tx_throughput": test_throughput();
      "tx_window_alone": test_window_alone();
      "tx_window_mix": test_window_mix();
      "tx_cnp_effect": test_cnp_effect();
      "tx_pause_release": test_pause_release();
      "tx_fair_backpressure": test_fair_backpressure();
      "tx_destroy": test_destroy();
      "tx_mode_change": test_mode_change();
      "tx_adj_mix": test_adj_mix();
      "tx_fast_slow": test_fast_slow();
      "tx_red": test_red();
      "tx_report_after_create": test_report_after_create();
      default: handled = 1'b0;
    endcase
    if (handled && expect_fd != 0) $fclose(expect_fd);
    if (handled && marks_fd != 0) $fclose(marks_fd);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Common steps
  task automatic bring_up();
    env.reset($urandom_range(8, 1));
    env.wait_init_done();
    marks_fd  = $fopen("tx_marks.txt", "w");
    expect_fd = $fopen("tx_expect.txt", "w");
    if (marks_fd == 0 || expect_fd == 0) st.error("cannot open the test's output files");
    $fdisplay(expect_fd, "tb_inc %0d", regs.active[regs.TB_INC+regs.ACTIVE_OFFSET]);
    fork
      monitor();
    join_none
  endtask

  task automatic monitor();
    forever begin
      @(posedge vif.clk);
      if (vif.rx_valid && !vif.rx.cnp && vif.rx.ce && marks_fd != 0)
        $fdisplay(marks_fd, "%0d %0d %0d", vif.cycle, vif.rx.qpn, vif.rx.tc);
      if (vif.rx_valid && vif.rx.cnp) rx_cnp_cycle[vif.rx.qpn] = vif.cycle;

      if (vif.cnp_valid && !cnp_first_seen.exists(vif.cnp.qpn))
        cnp_first_seen[vif.cnp.qpn] = vif.cycle;
      if (vif.cnp_valid && vif.cnp_ready) begin
        last_accept[vif.cnp.qpn] = vif.cycle;
        cnp_first_seen.delete(vif.cnp.qpn);
      end

      if (vif.gnt_valid && vif.gnt_ready) begin
        int unsigned q = vif.gnt.qpn;
        if (!grants_seen.exists(q)) grants_seen[q] = 0;
        grants_seen[q]++;
        if (keep_pattern.exists(q)) env.tp.add_packet(q, next_length(q));
      end
    end
  endtask

  function int unsigned next_length(int unsigned q);
    int unsigned len = keep_pattern[q][keep_index[q]%keep_pattern[q].size()];
    keep_index[q]++;
    return len;
  endfunction

  // A QP stays backlogged with `depth` packets queued in the transport
  function void keep_backlogged(int unsigned q, int unsigned pattern[$], int unsigned depth = 4);
    keep_pattern[q] = pattern;
    keep_index[q]   = 0;
    repeat (depth) env.tp.add_packet(q, next_length(q));
  endfunction

  function void stop_backlog(int unsigned q);
    keep_pattern.delete(q);
  endfunction

  // Waits while the ports are quiet on purpose, so the idle watchdog does not fire
  task automatic idle_wait(longint unsigned cycles);
    longint unsigned end_cycle = vif.cycle + cycles;
    while (vif.cycle < end_cycle) begin
      @(posedge vif.clk);
      if (vif.cycle % 10_000 == 0) st.progress();
    end
  endtask

  task automatic create_range(int unsigned first, int unsigned count, int unsigned tc,
                              ref int unsigned qpns[$]);
    for (int unsigned q = first; q < first + count; q++) begin
      env.create(q, tc);
      qpns.push_back(q);
    end

    // A report straight after a create is lost by the block, so the first report waits
    env.wait_cycles(200);
  endtask

  task automatic class_ctrl(int unsigned c, int unsigned mode, bit rp_en = 1'b1, bit np_en = 1'b1,
                            int unsigned weight = 1);
    logic [31:0] v = regs.CTRL_RESET;
    v[1:0]   = 2'(mode);
    v[4]     = rp_en;
    v[5]     = np_en;
    v[31:24] = 8'(weight);
    env.write_shadow(regs.class_addr(c, regs.CTRL), v);
  endtask

  // "1000,1010,1020"
  function automatic void parse_list(string text, ref int unsigned values[$]);
    int unsigned value = 0;
    bit digits = 1'b0;
    for (int i = 0; i <= text.len(); i++) begin
      byte c = i < text.len() ? text[i] : 8'h2C;
      if (c >= 8'h30 && c <= 8'h39) begin
        value  = value * 10 + int'(c - 8'h30);
        digits = 1'b1;
      end else if (c == 8'h2C) begin
        if (!digits) st.error($sformatf("empty entry in the list \"%s\"", text));
        else values.push_back(value);
        value  = 0;
        digits = 1'b0;
      end else st.error($sformatf("bad character in the list \"%s\"", text));
    end
  endfunction

  // Rc and Rt to `rate` with alpha 1.0 and the stage counters cleared
  task automatic set_rate(int unsigned q, int unsigned rate);
    vg_pkg::vg_rp_ctx_t ctx = '0;
    vg_pkg::vg_status_e status;
    ctx.rc = 24'(rate);
    ctx.rt = 24'(rate);
    ctx.alpha = vg_pkg::ALPHA_ONE;
    env.ctx_write(q, ctx, status);
    if (status != vg_pkg::ST_OK) st.error($sformatf("context write QP %0d: %s", q, status.name()));
  endtask

  function void expect_rate(string label, int unsigned q, int unsigned rate, longint unsigned first,
                            longint unsigned last, string pattern = "");
    $fdisplay(expect_fd, "rate %s %0d %0d %0d %0d %s", label, q, rate, first, last, pattern);
  endfunction

  // Every grant of the QP is held to its departure, with each correction in flight placed
  // where it gives the earliest departure. Only for a QP whose interval stays fixed.
  function void expect_departures(string label, int unsigned q, int unsigned rate);
    vg_pkg::vg_class_param_t p = regs.class_params(st.qp_tc[q]);
    $fdisplay(expect_fd, "departures %s %0d %0d %0d", label, q, rate, p.allowance_ns);
  endfunction

  function void note_np_classes();
    for (int c = 0; c < 8; c++)
    $fdisplay(expect_fd, "np_class %0d %0d", c, regs.active[regs.class_addr(c, regs.N_NS, 1'b1)]);
    foreach (st.qp_tc[q]) $fdisplay(expect_fd, "np_qp %0d %0d", q, st.qp_tc[q]);
  endfunction

  // Sends a mark when the rx pipe is free, so it is at rx_i one or two cycles later
  task automatic mark_now(int unsigned q);
    while (env.rx.queue.size() != 0) @(posedge vif.clk);
    env.rx.send(q, st.qp_tc[q], 1'b1, 1'b0);
  endtask

  // True when a mark now could land within a few ns of the N boundary of an earlier CNP
  function bit near_boundary(int unsigned q, int unsigned n_ns);
    real since;
    if (!last_accept.exists(q)) return 1'b0;
    since = real'(vif.cycle + 2 - last_accept[q]) * NS_PER_CYCLE;
    return since > real'(n_ns) - 12.0 && since < real'(n_ns) + 12.0;
  endfunction

  function longint unsigned count_grants(int unsigned q, longint unsigned first,
                                         longint unsigned last);
    longint unsigned n = 0;
    foreach (env.tp.grant_log[i])
    if (env.tp.grant_log[i].qpn == q && env.tp.grant_log[i].cycle >= first &&
          env.tp.grant_log[i].cycle <= last)
      n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // A marked packet to its first CNP request, builder ready and queue empty
  task automatic test_np_latency();
    int unsigned qpns[$], data[$];
    int unsigned worst = 0, total = 0, count = 0, worst_accept = 0;

    bring_up();
    create_range(0, 200, 0, qpns);
    create_range(300, 4, 1, data);
    foreach (data[i]) keep_backlogged(data[i], '{WIRE_1K});
    env.wait_cycles(500);

    foreach (qpns[i]) begin
      longint unsigned mark_cycle, shown, limit;
      int unsigned q = qpns[i];
      mark_now(q);
      mark_cycle = vif.cycle + 1;
      limit = vif.cycle + 2000;
      while (!(vif.cnp_valid && vif.cnp.qpn == q) && vif.cycle < limit) @(posedge vif.clk);
      shown = vif.cycle;
      while (!(vif.cnp_valid && vif.cnp_ready && vif.cnp.qpn == q) && vif.cycle < limit)
      @(posedge vif.clk);
      if (vif.cycle >= limit) begin
        st.error($sformatf("no CNP request for QP %0d within 2,000 cycles of its mark", q));
        continue;
      end
      if (vif.cnp.tc != 7) st.error($sformatf("CNP request class %0d, CNP_CLASS is 7", vif.cnp.tc));

      // The mark can reach rx_i a cycle after mark_cycle, which only lengthens the figure
      if (shown - mark_cycle > worst) worst = shown - mark_cycle;
      if (vif.cycle - mark_cycle > worst_accept) worst_accept = vif.cycle - mark_cycle;
      total += shown - mark_cycle;
      count++;
      if (shown - mark_cycle > 64)
        st.error($sformatf(
                 "QP %0d: CNP request presented %0d cycles after the mark", q, shown - mark_cycle));
      env.wait_cycles($urandom_range(150, 60));
    end
    $display(
        "MEASURED: CE mark at rx_i to CNP request presented: mean %0.1f, worst %0d cycles over %0d marks (limit 64)",
        real'(total) / real'(count), worst, count);
    $display("MEASURED: CE mark at rx_i to CNP request accepted: worst %0d cycles", worst_accept);
    note_np_classes();
    $fdisplay(expect_fd, "np_check");
  endtask

  // ---------------------------------------------------------------------------------------------
  // No QP gets two requests within N, with the queue filled by the cap and the builder
  task automatic test_np_window();
    int unsigned qpns[$], fill[$];
    longint unsigned first_mark[int];
    logic [63:0] dropped;
    logic [31:0] irq;

    bring_up();
    env.write_shadow(regs.class_addr(1, regs.N_NS), 3_000);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(0, 16, 0, qpns);
    create_range(16, 16, 1, qpns);
    env.pb.ready_pct = 60;

    // Random marks, no cap
    repeat (120_000) begin
      @(posedge vif.clk);
      if ($urandom_range(99, 0) < 6 && env.rx.queue.size() == 0) begin
        int unsigned q = qpns[$urandom_range(qpns.size()-1, 0)];
        int unsigned n_ns = st.qp_tc[q] == 0 ? 50_000 : 3_000;
        if (!near_boundary(q, n_ns)) env.rx.send(q, st.qp_tc[q], 1'b1, 1'b0);
      end
    end

    // Rate cap of one token per 400 cycles and a slow builder fill the queue
    env.write_shadow(regs.CNP_CAP, {8'd0, 8'd1, 16'd400});
    env.commit_expect(vg_pkg::ST_OK);
    env.pb.ready_pct = 40;
    create_range(100, 200, 2, fill);
    env.wait_cycles(200);
    foreach (fill[i]) begin
      env.rx.send(fill[i], 2, 1'b1, 1'b0);
      first_mark[fill[i]] = vif.cycle + 1 + i;
    end

    // The first 56 are marked again just after N from their first mark while many still wait
    for (int i = 0; i < 56; i++) begin
      longint unsigned at = first_mark[fill[i]] + longint'(50_300.0 / NS_PER_CYCLE);
      while (vif.cycle < at) @(posedge vif.clk);
      if (!near_boundary(fill[i], 50_000)) env.rx.send(fill[i], 2, 1'b1, 1'b0);
      if (vif.cycle % 5000 == 0) st.progress();
    end

    // Drain, then marks again at random with the cap still on
    idle_wait(64 * 400 + 2000);
    repeat (60_000) begin
      @(posedge vif.clk);
      if ($urandom_range(99, 0) < 2 && env.rx.queue.size() == 0) begin
        int unsigned q = fill[$urandom_range(fill.size()-1, 0)];
        if (last_accept.exists(q) && !near_boundary(q, 50_000)) env.rx.send(q, 2, 1'b1, 1'b0);
      end
      if (vif.cycle % 5000 == 0) st.progress();
    end
    env.pb.ready_pct = 100;
    idle_wait(64 * 400 + 2000);

    env.snapshot();
    env.class_stat(2, vg_pkg::SC_CNP_DROPPED, dropped);
    axi.read(regs.IRQ_STATUS, irq);
    if (dropped == 0) st.error("the queue never overflowed, so the fill case was not reached");
    if (!irq[regs.IRQ_CNP_QUEUE_FULL])
      st.error("CNP_QUEUE_FULL not set after requests were dropped");
    $display("MEASURED: CNP requests dropped on a full queue: %0d", dropped);
    note_np_classes();
    $fdisplay(expect_fd, "np_dropped 2 %0d", dropped);
    $fdisplay(expect_fd, "np_check");
  endtask

  // ---------------------------------------------------------------------------------------------
  // CNP requests pass while every data class is paused
  task automatic test_np_pause();
    int unsigned qpns[$], marked[$];
    longint unsigned paused_at, grants_before, worst = 0;

    bring_up();
    for (int c = 0; c < 7; c++) create_range(10 * c, 2, c, qpns);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_1K});
    env.wait_cycles(2000);
    if (env.tp.grant_log.size() == 0) st.error("no grant before the pause");

    env.mac.pause = 8'h7F;
    env.wait_cycles(4);
    paused_at = vif.cycle;
    grants_before = env.tp.grant_log.size();
    for (int i = 0; i < 28; i++) begin
      int unsigned q;
      longint unsigned mark_cycle, limit;
      if (i < qpns.size()) q = qpns[i];
      else begin
        q = 100 + i;
        env.create(q, i % 7);
      end
      mark_now(q);
      mark_cycle = vif.cycle + 1;
      limit = vif.cycle + 500;
      while (!(vif.cnp_valid && vif.cnp_ready && vif.cnp.qpn == q) && vif.cycle < limit)
      @(posedge vif.clk);
      if (vif.cycle >= limit)
        st.error($sformatf("no CNP request for QP %0d with the data classes paused", q));
      else if (vif.cycle - mark_cycle > worst) worst = vif.cycle - mark_cycle;
      env.wait_cycles(100);
      st.progress();
    end
    if (env.tp.grant_log.size() != grants_before)
      st.error(
          $sformatf(
          "%0d grants while every data class was paused", env.tp.grant_log.size() - grants_before));
    $display("MEASURED: with classes 0 to 6 paused, worst mark to CNP request accepted %0d cycles",
             worst);

    // The CNP class paused as well: nothing is presented until it is released
    env.mac.pause = 8'hFF;
    env.wait_cycles(4);
    begin
      longint unsigned shown = 0;
      env.create(150, 0);
      mark_now(150);
      repeat (400) begin
        @(posedge vif.clk);
        if (vif.cnp_valid) shown++;
      end
      if (shown != 0)
        st.error($sformatf("CNP request presented in %0d cycles with the CNP class paused", shown));
      env.mac.pause = 8'h7F;
      repeat (100) @(posedge vif.clk);
      if (env.pb.log.size() == 0 || env.pb.log[$].qpn != 150)
        st.error("CNP request held by the paused CNP class not sent after the release");
    end

    env.mac.pause = 8'h00;
    env.wait_cycles(2000);
    if (env.tp.grant_log.size() == grants_before) st.error("no grant after the pause was released");
    note_np_classes();
    $fdisplay(expect_fd, "np_check");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Every QP backlogged, one grant per cycle
  task automatic test_throughput();
    int unsigned payload = 64;
    string layout = "one";
    int unsigned wire_len, rate, missed = 0;
    longint unsigned grants = 0, cycles = 0, start;
    int unsigned qpns[$];

    void'($value$plusargs("payload=%d", payload));
    void'($value$plusargs("layout=%s", layout));
    wire_len = payload == 64 ? WIRE_64 : WIRE_4K;

    // Each QP a little above its fair share so the block, not the rates, sets the grant rate
    rate = int'(1.1 * 1e9 / (3.003003 * 8192.0) * real'(wire_len) * 8.0 / 31_250.0) + 1;
    bring_up();
    for (int c = 0; c < 8; c++) begin
      class_ctrl(c, vg_pkg::MODE_STATIC);
      env.write_shadow(regs.class_addr(c, regs.STATIC_RATE), rate);
    end
    env.commit_expect(vg_pkg::ST_OK);
    env.tp.cpl_enable = 1'b1;
    axi.max_delay = 0;
    for (int unsigned q = 0; q < st.num_qp; q++) begin
      env.create(q, layout == "one" ? 0 : q % 8);
      qpns.push_back(q);
      if (q % 256 == 0) st.progress();
    end
    foreach (qpns[i]) keep_backlogged(qpns[i], '{wire_len}, 3);

    // Warm up for three rounds of every QP, then measure
    env.wait_cycles(3 * st.num_qp + 8000);
    start = vif.cycle;
    grants_seen.delete();
    repeat (60_000) begin
      @(posedge vif.clk);
      cycles++;
      if (vif.gnt_valid && vif.gnt_ready) grants++;
      else if (vif.gnt_ready && !vif.cnp_valid) missed++;
    end
    $display(
        "MEASURED: %0d QPs, %s class layout, %0d-byte payloads (%0d on the wire): %0d grants in %0d cycles, %0.4f per cycle, %0d ready cycles without a grant",
        st.num_qp, layout, payload, wire_len, grants, cycles, real'(grants) / real'(cycles),
        missed);
    if (missed != 0)
      st.error($sformatf("%0d cycles with the transport ready and no grant", missed));
    begin
      int unsigned starved = 0;
      foreach (qpns[i]) if (!grants_seen.exists(qpns[i])) starved++;
      $display("MEASURED: QPs without a grant in the measured 60,000 cycles: %0d", starved);
      if (starved != 0) st.error($sformatf("%0d QPs got no grant in 60,000 cycles", starved));
    end
    $fdisplay(expect_fd, "jain all_qps %0d %0d 0", start, vif.cycle);
  endtask

  // ---------------------------------------------------------------------------------------------
  // One QP alone at 400 Gb/s with 64-byte payloads, static mode
  task automatic test_window_alone();
    int unsigned qpns[$];
    longint unsigned first;
    bring_up();
    class_ctrl(0, vg_pkg::MODE_STATIC);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(7, 1, 0, qpns);
    keep_backlogged(7, '{WIRE_64}, 6);
    env.wait_cycles(3000);
    first = vif.cycle;
    env.wait_cycles(120_000);
    expect_rate("400G_162B_alone", 7, 400 * GBPS, first, vif.cycle);
  endtask

  // Rates from 1 to 400 Gb/s and 64 B to 4 KB payloads side by side
  task automatic test_window_mix();
    int unsigned gbps[11] = '{1, 1, 1, 10, 10, 10, 100, 100, 100, 400, 400};
    int unsigned wires[11] = '{
        WIRE_64,
        WIRE_1K,
        WIRE_4K,
        WIRE_64,
        WIRE_1K,
        WIRE_4K,
        WIRE_64,
        WIRE_1K,
        WIRE_4K,
        WIRE_1K,
        WIRE_4K
    };
    int unsigned qpns[$];
    longint unsigned first;
    bring_up();
    for (int c = 0; c < 8; c++) class_ctrl(c, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    for (int i = 0; i < 11; i++) begin
      int unsigned q = 20 + 3 * i;
      env.create(q, i % 8);
      qpns.push_back(q);
      set_rate(q, gbps[i] * GBPS);
    end
    foreach (qpns[i]) keep_backlogged(qpns[i], '{wires[i]});
    env.wait_cycles(20_000);
    first = vif.cycle;
    idle_wait(220_000);
    foreach (qpns[i])
      expect_rate($sformatf("%0dG_%0dB", gbps[i], wires[i]), qpns[i], gbps[i] * GBPS, first,
                  vif.cycle);
  endtask

  // ---------------------------------------------------------------------------------------------
  // CNP at rx_i to the first grant spaced at the new rate
  task automatic test_cnp_effect();
    int unsigned qpns[$];
    int unsigned q = 10;
    int unsigned rate = 10 * GBPS;
    int unsigned seen_old_max = 0, seen_new_min = 1000, late = 0, trials = 0, beyond = 0;
    real gap_old = real'(WIRE_4K) * 256_000.0 / real'(rate) / NS_PER_CYCLE;

    bring_up();
    env.write_shadow(regs.class_addr(0, regs.TIMERS), {4'd0, 12'd4095, 4'd0, 12'd4095});
    env.write_shadow(regs.class_addr(0, regs.B_BYTES), 32'h03FF_FFFF);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(q, 1, 0, qpns);
    set_rate(q, rate);
    env.tp.cpl_enable = 1'b0;
    keep_backlogged(q, '{WIRE_4K});

    for (int lead = 0; lead < 56; lead++) begin
      longint unsigned g0, g1, g2, g3, cnp_at, predicted;
      int unsigned n0;
      int unsigned delta, spacing;

      // Two grants at the old rate give the phase
      n0 = env.tp.grant_log.size();
      while (env.tp.grant_log.size() < n0 + 3) @(posedge vif.clk);
      g0 = env.tp.grant_log[n0+1].cycle;
      g1 = env.tp.grant_log[n0+2].cycle;
      predicted = g1 + (g1 - g0);
      while (vif.cycle + 2 < predicted - lead) @(posedge vif.clk);
      n0 = env.tp.grant_log.size() - 1;
      mark_cnp(q);
      while (!rx_cnp_cycle.exists(q) || rx_cnp_cycle[q] < g1) @(posedge vif.clk);
      cnp_at = rx_cnp_cycle[q];

      // The first grant at or after the CNP and the spacing that follows it
      while (env.tp.grant_log[n0].cycle < cnp_at) begin
        while (env.tp.grant_log.size() <= n0 + 1) @(posedge vif.clk);
        n0++;
      end
      while (env.tp.grant_log.size() < n0 + 2) begin
        @(posedge vif.clk);
        if (vif.cycle % 5000 == 0) st.progress();
      end
      g2 = env.tp.grant_log[n0].cycle;
      g3 = env.tp.grant_log[n0+1].cycle;
      delta = g2 - cnp_at;
      spacing = g3 - g2;
      trials++;
      if (real'(spacing) > 1.5 * gap_old) begin
        if (delta < seen_new_min) seen_new_min = delta;
      end else begin
        if (delta > seen_old_max) seen_old_max = delta;
        if (delta >= 32) late++;
      end
      if (delta >= 32) beyond++;
      $display(
          "trial %0d: CNP at %0d, next grant %0d cycles later, then %0d cycles to the next (old gap %0.1f)",
          lead, cnp_at, delta, spacing, gap_old);

      // Back to the old rate before the next trial
      set_rate(q, rate);
      n0 = env.tp.grant_log.size();
      while (env.tp.grant_log.size() < n0 + 2) @(posedge vif.clk);
    end
    $display(
        "MEASURED: CNP at rx_i to the pacer: latest grant still at the old spacing %0d cycles after the CNP, earliest at the new spacing %0d cycles after (limit 32, %0d trials, %0d at 32 or more)",
        seen_old_max, seen_new_min, trials, beyond);
    if (late != 0)
      st.error($sformatf("%0d grants 32 or more cycles after a CNP kept the old spacing", late));
    if (beyond < 5) st.error("too few trials with the grant 32 or more cycles after the CNP");
  endtask

  task automatic mark_cnp(int unsigned q);
    while (env.rx.queue.size() != 0) @(posedge vif.clk);
    env.rx.send(q, st.qp_tc[q], 1'b0, 1'b1);
  endtask

  // ---------------------------------------------------------------------------------------------
  // A class paused for 1 ms and released keeps its rate afterwards
  task automatic test_pause_release();
    int unsigned qpns[$];
    longint unsigned first, paused, released, grants_paused;
    bring_up();
    class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(40, 2, 0, qpns);
    set_rate(40, GBPS);
    set_rate(41, 10 * GBPS);
    keep_backlogged(40, '{WIRE_64});
    keep_backlogged(41, '{WIRE_1K});
    env.wait_cycles(5000);
    first = vif.cycle;
    idle_wait(60_000);
    expect_rate("1G_162B_before_pause", 40, GBPS, first, vif.cycle);
    expect_rate("10G_1122B_before_pause", 41, 10 * GBPS, first, vif.cycle);

    env.mac.pause[0] = 1'b1;
    env.wait_cycles(6);
    paused = vif.cycle;
    grants_paused = env.tp.grant_log.size();
    idle_wait(longint'(1_000_000.0 / NS_PER_CYCLE));
    if (env.tp.grant_log.size() != grants_paused)
      st.error($sformatf(
               "%0d grants while class 0 was paused", env.tp.grant_log.size() - grants_paused));
    env.mac.pause[0] = 1'b0;
    released = vif.cycle;
    idle_wait(60_000);
    expect_rate("1G_162B_after_1ms_pause", 40, GBPS, released, vif.cycle);
    expect_rate("10G_1122B_after_1ms_pause", 41, 10 * GBPS, released, vif.cycle);
    $display("MEASURED: class 0 paused from cycle %0d to %0d", paused, released);
  endtask

  // Two line-rate QPs of one class under grant back-pressure take turns
  task automatic test_fair_backpressure();
    int unsigned qpns[$];
    longint unsigned first;
    int unsigned run = 0, longest = 0, previous = 0;
    bring_up();
    class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(50, 2, 0, qpns);
    keep_backlogged(50, '{WIRE_64}, 6);
    keep_backlogged(51, '{WIRE_64}, 6);
    env.tp.ready_pct = 50;
    env.wait_cycles(2000);
    foreach (qpns[i])
      if (!env.tp.reported.exists(qpns[i]))
        st.error($sformatf("QP %0d has no accepted backlog report", qpns[i]));
    first = vif.cycle;
    env.wait_cycles(60_000);
    foreach (env.tp.grant_log[i]) begin
      if (env.tp.grant_log[i].cycle < first) continue;
      if (env.tp.grant_log[i].qpn == previous) run++;
      else run = 1;
      previous = env.tp.grant_log[i].qpn;
      if (run > longest) longest = run;
    end
    $display(
        "MEASURED: two line-rate QPs at 50%% grant readiness: longest run of one QP %0d grants",
        longest);
    report_drops();
    $fdisplay(expect_fd, "jain two_line_rate_qps %0d %0d 0.99 50 51", first, vif.cycle);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Destroy wherever the QP sits in the pacer, re-create at once
  task automatic test_destroy();
    int unsigned fast[$], slow[$], all[$];
    int unsigned kinds[4];
    bring_up();
    class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    class_ctrl(1, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(200, 48, 0, fast);
    create_range(300, 16, 1, slow);
    foreach (slow[i]) set_rate(slow[i], GBPS);
    foreach (fast[i]) keep_backlogged(fast[i], '{WIRE_64}, 3);
    foreach (slow[i]) keep_backlogged(slow[i], '{WIRE_4K}, 3);
    env.tp.ready_pct = 30;
    all = fast;
    foreach (slow[i]) all.push_back(slow[i]);
    env.wait_cycles(30_000);

    fork
      watch_destroyed();
    join_none

    for (int round = 0; round < 48; round++) begin
      int unsigned kind = round % 4;
      int unsigned q;
      longint unsigned reported_before;
      case (kind)
        // A presented grant: the transport holds it
        0: begin
          env.tp.hold = 1'b1;
          while (!vif.gnt_valid) @(posedge vif.clk);
          env.wait_cycles($urandom_range(6, 2));
          q = vif.gnt_valid ? vif.gnt.qpn : fast[0];
        end
        // A slow QP waiting in the calendar
        1: q = slow[$urandom_range(slow.size()-1, 0)];
        // A fast QP just granted, back in an eligible list or the prefetch
        2: begin
          while (!(vif.gnt_valid && vif.gnt_ready)) @(posedge vif.clk);
          q = fast[$urandom_range(fast.size()-1, 0)];
        end
        // The QP granted in this very cycle, most likely still in its class head register
        default: begin
          while (!(vif.gnt_valid && vif.gnt_ready && vif.gnt.tc == 0)) @(posedge vif.clk);
          q = vif.gnt.qpn;
        end
      endcase
      kinds[kind]++;
      st.note($sformatf("destroy QP %0d (case %0d)", q, kind));
      stop_backlog(q);
      done_at.delete(q);
      reported_at.delete(q);
      env.destroy(q);
      done_at[q]  = vif.cycle;
      env.tp.hold = 1'b0;
      env.wait_cycles($urandom_range(40, 0));

      // Re-created at once, and reported again once the create has settled
      env.create(q, st.qp_tc.exists(q) ? st.qp_tc[q] : (q >= 300 ? 1 : 0));
      if (q >= 300) set_rate(q, GBPS);
      env.wait_cycles(200);
      reported_before = env.tp.reports.size();
      env.tp.sendq.delete(q);
      keep_backlogged(q, q >= 300 ? '{WIRE_4K} : '{WIRE_64}, 3);
      while (env.tp.reports.size() != 0) @(posedge vif.clk);
      @(posedge vif.clk);
      reported_at[q] = vif.cycle;
      env.wait_cycles($urandom_range(800, 100));
      st.progress();
    end
    watch_stop = 1'b1;

    // Every QP is still granted
    begin
      longint unsigned first = vif.cycle;
      env.tp.ready_pct = 100;
      idle_wait(140_000);
      foreach (all[i])
      if (count_grants(all[i], first, vif.cycle) == 0)
        st.error($sformatf("QP %0d not granted after the destroys", all[i]));
    end
    report_drops();
    $display(
        "MEASURED: destroys with the QP presented %0d, in the calendar %0d, just granted %0d, at the class head %0d",
        kinds[0], kinds[1], kinds[2], kinds[3]);
  endtask

  // Backlog report drop counters
  task automatic report_drops();
    logic [63:0] value;
    env.snapshot();
    for (int k = vg_pkg::PD_BL_BAD_QPN; k <= vg_pkg::PD_BL_BAD_CLASS; k++) begin
      env.port_drop(k, value);
      $display("MEASURED: port drop counter %s: %0d", vg_pkg::vg_port_drop_e'(k), value);
    end
  endtask

  // Grants between a destroy completing and the next report of the re-created QP
  task automatic watch_destroyed();
    while (!watch_stop) begin
      @(posedge vif.clk);
      if (vif.gnt_valid && done_at.exists(
              vif.gnt.qpn
          ) && (!reported_at.exists(
              vif.gnt.qpn
          ) || vif.cycle <= reported_at[vif.gnt.qpn]))
        st.error($sformatf("grant for QP %0d presented after its destroy completed", vif.gnt.qpn));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Mode changes under traffic take effect between grants
  task automatic test_mode_change();
    int unsigned qpns[$];
    int unsigned modes[6] = '{0, 1, 2, 0, 1, 0};
    int unsigned static_rate = 5 * GBPS;
    int unsigned dcqcn_rate[2] = '{20 * GBPS, 50 * GBPS};
    bring_up();
    class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    env.write_shadow(regs.class_addr(0, regs.STATIC_RATE), static_rate);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(60, 2, 0, qpns);
    set_rate(60, dcqcn_rate[0]);
    set_rate(61, dcqcn_rate[1]);
    keep_backlogged(60, '{WIRE_1K});
    keep_backlogged(61, '{WIRE_1K});
    env.wait_cycles(5000);

    foreach (modes[p]) begin
      longint unsigned first, last, grants;
      if (p != 0) begin
        class_ctrl(0, modes[p], 1'b0);
        env.commit_expect(vg_pkg::ST_OK);
      end
      env.wait_cycles(longint'(12_000.0 / NS_PER_CYCLE));
      first = vif.cycle;
      env.wait_cycles(longint'(240_000.0 / NS_PER_CYCLE));
      last = vif.cycle;
      case (modes[p])
        0:
        for (int i = 0; i < 2; i++)
        expect_rate($sformatf("phase%0d_dcqcn_qp%0d", p, i), qpns[i], dcqcn_rate[i], first, last);
        1:
        for (int i = 0; i < 2; i++)
        expect_rate($sformatf("phase%0d_static_qp%0d", p, i), qpns[i], static_rate, first, last);
        default: begin
          grants = count_grants(60, first, last) + count_grants(61, first, last);
          $display("MEASURED: phase %0d unlimited: %0.3f grants per cycle for two QPs", p,
                   real'(grants) / real'(last - first));
          if (real'(grants) < 0.9 * real'(last - first))
            st.error($sformatf("unlimited mode gave %0d grants in %0d cycles", grants, last - first
                     ));
        end
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Heads reported after the grant: 162 and 4,194 bytes alternating at 200 Gb/s
  task automatic test_adj_mix();
    int unsigned qpns[$];
    longint unsigned first;
    bring_up();
    class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(70, 1, 0, qpns);
    set_rate(70, 200 * GBPS);
    keep_backlogged(70, '{WIRE_64, WIRE_4K}, 4);
    env.wait_cycles(5000);
    first = vif.cycle;
    env.tp.adjusted = 0;
    env.wait_cycles(150_000);
    $display("MEASURED: grants charged a length other than the packet sent: %0d", env.tp.adjusted);
    if (env.tp.adjusted == 0) st.error("every head was reported in time, so adj was never used");
    expect_rate("200G_162_4194_alternating_sent_bytes", 70, 200 * GBPS, first, vif.cycle, $sformatf(
                "%0d,%0d", WIRE_64, WIRE_4K));
    expect_departures("200G_162_4194_alternating", 70, 200 * GBPS);
  endtask

  // One fast QP and 81 slow ones share a class
  task automatic test_fast_slow();
    int unsigned qpns[$];
    longint unsigned first;
    bring_up();
    class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(1000, 82, 0, qpns);
    set_rate(1000, 300 * GBPS);
    for (int i = 1; i < 82; i++) set_rate(qpns[i], GBPS);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_64});
    env.wait_cycles(10_000);
    first = vif.cycle;
    idle_wait(140_000);
    expect_rate("300G_162B_fast", 1000, 300 * GBPS, first, vif.cycle);
    for (int i = 1; i < 82; i++)
      expect_rate($sformatf("1G_162B_slow_%0d", qpns[i]), qpns[i], GBPS, first, vif.cycle);
  endtask

  // ---------------------------------------------------------------------------------------------
  // A backlog report accepted right after the create command completes
  task automatic test_report_after_create();
    int unsigned lost = 0;
    bring_up();
    for (int i = 0; i < 12; i++) begin
      int unsigned q = 400 + i;
      int unsigned gap = i < 4 ? 0 : (i < 8 ? 8 * (i - 3) : 100 * (i - 7));
      env.create(q, i % 2);
      env.wait_cycles(gap);
      keep_backlogged(q, '{WIRE_1K});
      env.wait_cycles(3000);
      if (count_grants(q, 0, vif.cycle) == 0) begin
        lost++;
        st.error($sformatf(
                 "QP %0d reported %0d cycles after its create completed is never granted", q, gap));
      end
    end
    $display("MEASURED: QPs reported just after their create and never granted: %0d of 12", lost);
    report_drops();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Four senders through a RED-marking bottleneck, with this block as the receiver
  task automatic test_red();
    int unsigned qpns[$];
    longint unsigned first;
    real mean_depth;
    bring_up();
    create_range(80, 4, 0, qpns);
    red = new(st, env.rx);
    foreach (qpns[i]) red.watched[qpns[i]] = 1'b1;
    fork
      red.run();
    join_none
    env.tp.cpl_enable = 1'b1;
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_1K});
    idle_wait(longint'(2_000_000.0 / NS_PER_CYCLE));
    first = vif.cycle;
    red.start_measure();
    idle_wait(longint'(2_000_000.0 / NS_PER_CYCLE));
    mean_depth = red.depth_sum / real'(red.depth_samples);
    foreach (qpns[i])
      $display(
          "MEASURED: RED flow QP %0d: %0.2f Gb/s through the bottleneck, %0d marks, %0d CNPs returned",
          qpns[i],
          real'(red.delivered[qpns[i]]) * 8.0 / (real'(vif.cycle - first) * NS_PER_CYCLE),
          red.marked.exists(
              qpns[i]
          ) ? red.marked[qpns[i]] : 0,
          red.cnps_returned.exists(
              qpns[i]
          ) ? red.cnps_returned[qpns[i]] : 0
      );
    $display(
        "MEASURED: RED queue depth over the last 2 ms: mean %0.0f bytes, max %0d bytes (Kmin %0.0f, Kmax %0.0f, Pmax %0.2f, bottleneck %0.1f Gb/s)",
        mean_depth, red.depth_max, red.kmin, red.kmax, red.pmax,
        red.drain_per_cycle * 8.0 / NS_PER_CYCLE);
    $fdisplay(expect_fd, "jain_values red_flows 0.9 %0d %0d %0d %0d", red.delivered[qpns[0]],
              red.delivered[qpns[1]], red.delivered[qpns[2]], red.delivered[qpns[3]]);
    foreach (qpns[i])
      if (!red.cnps_returned.exists(qpns[i]))
        st.error($sformatf("flow QP %0d never got a CNP", qpns[i]));
    note_np_classes();
    $fdisplay(expect_fd, "np_spacing");
  endtask
endclass
