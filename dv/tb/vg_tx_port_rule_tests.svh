// Port rules under pause, destroy and commit: grant withdrawal, CNP requests, creates, departures

class vg_tx_port_rule_tests extends vg_tx_contract_tests;

  // Grant watch
  longint unsigned withdrawals_paused;
  longint unsigned withdrawals_destroyed;
  longint unsigned grants_replaced;

  // CNP request watch: first presentation of each request and the destroys it may meet
  longint unsigned cnp_presented_at[int];
  longint unsigned destroyed_at[int];
  bit cnp_commit_running;
  int unsigned cnp_class_before;
  int unsigned cnp_class_after;
  vg_cnp_rec_t cnp_accepted[$];

  // Departure watch: a lower bound of each QP's departure in ns, 0 for none
  real departure_low[int];
  real interval_ns[int];
  bit unlimited_window[8];
  longint unsigned departures_checked;
  real departure_margin_least;
  real watch_ns_at_stamp;
  longint unsigned watch_cycle_at_stamp;
  real watch_ns_per_cycle;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_port(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_grant_withdraw": test_grant_withdraw();
      "tx_grant_withdraw_random": test_grant_withdraw_random();
      "tx_np_destroy_queued": test_np_destroy_queued();
      "tx_np_class_change": test_np_class_change();
      "tx_np_depth": test_np_depth();
      "tx_create_under_traffic": test_create_under_traffic();
      "tx_paced_mode_pause": test_paced_mode_pause();
      "tx_paced_mode_pause_random": test_paced_mode_pause_random();
      default: handled = 1'b0;
    endcase
    if (handled && expect_fd != 0) $fclose(expect_fd);
    if (handled && marks_fd != 0) $fclose(marks_fd);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Common steps

  // A held grant keeps its payload until it is taken or falls. A grant in cycle t must belong
  // to a class that was not paused in cycle t-1.
  task automatic watch_grants();
    bit waiting = 1'b0;
    vg_pkg::vg_grant_t held;
    logic [vg_pkg::NUM_TC-1:0] pause_before = '0;
    forever begin
      @(posedge vif.clk);
      if (!vif.blk_rst_n) begin
        waiting = 1'b0;
        continue;
      end

      if (vif.gnt_valid && pause_before[vif.gnt.tc])
        st.error_kind("grant after pause", $sformatf(
                      "grant for QP %0d presented in class %0d, paused in the cycle before",
                      vif.gnt.qpn,
                      vif.gnt.tc
                      ));

      if (waiting && !vif.gnt_valid) begin
        if (pause_before[held.tc]) withdrawals_paused++;
        else withdrawals_destroyed++;
      end else if (waiting && vif.gnt !== held) begin
        string state = st.is_destroying(held.qpn) ? "being destroyed" : "live";
        grants_replaced++;
        st.error_kind(pause_before[held.tc] ? "replaced at pause" : "replaced at destroy",
                      $sformatf(
                      "grant QP %0d class %0d len %0d replaced by QP %0d class %0d len %0d with gnt_valid_o high (pause %b, QP %0d %s)",
                      held.qpn,
                      held.tc,
                      held.len,
                      vif.gnt.qpn,
                      vif.gnt.tc,
                      vif.gnt.len,
                      pause_before,
                      held.qpn,
                      state
                      ));
      end

      waiting = vif.gnt_valid && !vif.gnt_ready;
      held = vif.gnt;
      pause_before = vif.pfc_pause;
    end
  endtask

  // Waits until a grant is presented with the transport held off, and returns it
  task automatic presented_grant(output vg_pkg::vg_grant_t g, input int unsigned limit = 2000);
    longint unsigned deadline = vif.cycle + limit;
    while (!vif.gnt_valid && vif.cycle < deadline) @(posedge vif.clk);
    if (!vif.gnt_valid) st.error($sformatf("no grant presented within %0d cycles", limit));
    g = vif.gnt;
  endtask

  // A QP is created again after a destroy with a fresh send queue
  task automatic recreate(int unsigned q, int unsigned tc, int unsigned len);
    int unsigned none[$];
    env.tp.sendq.delete(q);
    create_range(q, 1, tc, none);
    keep_backlogged(q, '{len});
  endtask

  // Every CNP request is checked at its first presentation: its class must be the CNP class in
  // force, and its QP must not have been destroyed since the mark. Accepted requests are kept.
  task automatic watch_cnp();
    bit held = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.blk_rst_n) begin
        held = 1'b0;
        continue;
      end
      if (vif.cnp_valid && !held) begin
        int unsigned q = vif.cnp.qpn;
        int unsigned expected = regs.active[regs.CNP_CLASS+regs.ACTIVE_OFFSET];
        if (!cnp_presented_at.exists(q)) cnp_presented_at[q] = vif.cycle;
        if (cnp_commit_running) begin
          if (vif.cnp.tc != cnp_class_before && vif.cnp.tc != cnp_class_after)
            st.error($sformatf(
                     "CNP request for QP %0d presented in class %0d while CNP_CLASS went from %0d to %0d",
                     q,
                     vif.cnp.tc,
                     cnp_class_before,
                     cnp_class_after
                     ));
        end else if (vif.cnp.tc != expected)
          st.error($sformatf(
                   "CNP request for QP %0d presented in class %0d, CNP_CLASS is %0d",
                   q,
                   vif.cnp.tc,
                   expected
                   ));
        if (destroyed_at.exists(q) && destroyed_at[q] <= cnp_presented_at[q])
          st.error($sformatf(
                   "CNP request for QP %0d first presented in cycle %0d, after its destroy completed in cycle %0d",
                   q,
                   cnp_presented_at[q],
                   destroyed_at[q]
                   ));
      end
      if (vif.cnp_valid && vif.cnp_ready) begin
        vg_cnp_rec_t r;
        r.cycle = vif.cycle;
        r.qpn = vif.cnp.qpn;
        r.tc = vif.cnp.tc;
        cnp_accepted.push_back(r);
        cnp_presented_at.delete(r.qpn);
      end
      held = vif.cnp_valid && !vif.cnp_ready;
    end
  endtask

  // Destroy of a QP whose CNP requests may still be queued
  task automatic destroy_marked(int unsigned q);
    stop_backlog(q);
    env.destroy(q);
    destroyed_at[q] = env.cmd_done_sample != 0 ? env.cmd_done_sample : vif.cycle;
  endtask

  task automatic commit_cnp_class(int unsigned c);
    cnp_class_before = regs.active[regs.CNP_CLASS+regs.ACTIVE_OFFSET];
    cnp_class_after  = c;
    env.write_shadow(regs.CNP_CLASS, c);
    cnp_commit_running = 1'b1;
    env.commit_expect(vg_pkg::ST_OK);
    cnp_commit_running = 1'b0;
  endtask

  function int unsigned accepted_for(int unsigned q, longint unsigned from);
    int unsigned n = 0;
    foreach (cnp_accepted[i]) if (cnp_accepted[i].qpn == q && cnp_accepted[i].cycle >= from) n++;
    return n;
  endfunction

  function int unsigned accepted_since(longint unsigned from);
    int unsigned n = 0;
    foreach (cnp_accepted[i]) if (cnp_accepted[i].cycle >= from) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Proof size. Classes 1 and 3 are unlimited, QP 1 (300-byte packets) in class 1 and QP 3
  // (400 bytes) in class 3, both kept backlogged. With gnt_ready_i low the class of the grant on
  // show is paused and released, 24 times. QP 2 (350 bytes) then joins class 1 and the QP on
  // show is destroyed while held and created again, 12 times, so that half the destroys leave
  // another QP of the same class backlogged. Grants are taken for a while between rounds.
  task automatic test_grant_withdraw();
    localparam int unsigned PAUSE_ROUNDS = 24;
    localparam int unsigned DESTROY_ROUNDS = 12;
    int unsigned qpns[$];
    int unsigned len_of[int];
    int unsigned same_class_destroys = 0;
    vg_pkg::vg_grant_t g;

    bring_up();
    fork
      watch_grants();
    join_none
    class_ctrl(1, vg_pkg::MODE_UNLIMITED, 1'b0, 1'b0);
    class_ctrl(3, vg_pkg::MODE_UNLIMITED, 1'b0, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    len_of[1] = 300;
    len_of[2] = 350;
    len_of[3] = 400;
    create_range(1, 1, 1, qpns);
    create_range(3, 1, 3, qpns);
    env.tp.hold = 1'b1;
    keep_backlogged(1, '{len_of[1]});
    keep_backlogged(3, '{len_of[3]});

    // Pause the class on show
    for (int r = 0; r < PAUSE_ROUNDS; r++) begin
      env.tp.hold = 1'b1;
      env.wait_cycles($urandom_range(12, 4));
      presented_grant(g);
      env.wait_cycles($urandom_range(6, 0));
      env.mac.pause[g.tc] = 1'b1;
      env.wait_cycles($urandom_range(40, 8));
      env.mac.pause[g.tc] = 1'b0;
      env.wait_cycles($urandom_range(20, 4));
      env.tp.hold = 1'b0;
      env.wait_cycles($urandom_range(30, 5));
    end

    // Destroy the QP on show
    recreate(2, 1, len_of[2]);
    for (int r = 0; r < DESTROY_ROUNDS; r++) begin
      int unsigned q;
      env.tp.hold = 1'b1;
      env.wait_cycles($urandom_range(12, 4));
      presented_grant(g);
      q = g.qpn;
      if (q != 3) same_class_destroys++;
      env.wait_cycles($urandom_range(6, 0));
      stop_backlog(q);
      env.destroy(q);
      env.wait_cycles($urandom_range(20, 4));
      env.tp.hold = 1'b0;
      recreate(q, q == 3 ? 3 : 1, len_of[q]);
      env.wait_cycles($urandom_range(30, 5));
    end

    env.tp.hold = 1'b0;
    env.wait_cycles(500);
    $display(
        "MEASURED: %0d grants, %0d withdrawals by pause, %0d by destroy, %0d held grants replaced with gnt_valid_o high",
        env.tp.grant_log.size(), withdrawals_paused, withdrawals_destroyed, grants_replaced);
    if (withdrawals_paused == 0) st.error("no grant was withdrawn by a pause");
    if (withdrawals_destroyed == 0) st.error("no grant was withdrawn by a destroy");
    $display("MEASURED: %0d of %0d destroys left another QP of the class backlogged",
             same_class_destroys, DESTROY_ROUNDS);
    if (same_class_destroys == 0) st.error("no destroy left another QP of its class backlogged");
    foreach (qpns[i])
      if (count_grants(qpns[i], vif.cycle - 400, vif.cycle) == 0)
        st.error($sformatf("QP %0d not granted at the end", qpns[i]));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Full size, three QPs in each class, classes unlimited, static at 50 Gb/s or DCQCN (RP off)
  // in turn, packets of 64 to 4,200 bytes. For 80,000 cycles gnt_ready_i is high in 40% of
  // cycles and every pause bit toggles at random, about every 250 cycles. Every 4,000 cycles
  // the transport holds off and the QP on show is destroyed and created again.
  task automatic test_grant_withdraw_random();
    localparam int unsigned RUN_CYCLES = 80_000;
    localparam int unsigned DESTROY_EVERY = 4000;
    int unsigned qpns[$];
    int unsigned lengths[int][$];
    int unsigned destroys = 0;
    longint unsigned deadline;
    vg_pkg::vg_grant_t g;

    bring_up();
    fork
      watch_grants();
    join_none
    for (int c = 0; c < 8; c++) begin
      class_ctrl(c,
                 c % 3 == 0 ? vg_pkg::MODE_UNLIMITED :
                 c % 3 == 1 ? vg_pkg::MODE_STATIC : vg_pkg::MODE_DCQCN,
                 1'b0, 1'b0);
      env.write_shadow(regs.class_addr(c, regs.STATIC_RATE), 50 * GBPS);
    end
    env.commit_expect(vg_pkg::ST_OK);
    for (int c = 0; c < 8; c++) create_range(100 + 10 * c, 3, c, qpns);
    foreach (qpns[i]) begin
      repeat (5) lengths[qpns[i]].push_back($urandom_range(4200, 64));
      keep_backlogged(qpns[i], lengths[qpns[i]]);
    end

    env.tp.ready_pct = 40;
    env.mac.toggle_permille = 4;
    deadline = vif.cycle + RUN_CYCLES;
    while (vif.cycle < deadline) begin
      int unsigned q;
      env.wait_cycles(DESTROY_EVERY);
      env.tp.hold = 1'b1;
      env.wait_cycles(4);
      presented_grant(g, 20_000);
      if (!vif.gnt_valid) begin
        env.tp.hold = 1'b0;
        continue;
      end
      q = g.qpn;
      stop_backlog(q);
      env.destroy(q);
      destroys++;
      env.tp.hold = 1'b0;
      env.tp.sendq.delete(q);
      begin
        int unsigned none[$];
        create_range(q, 1, g.tc, none);
      end
      keep_backlogged(q, lengths[q]);
    end

    env.mac.toggle_permille = 0;
    env.mac.pause = '0;
    env.tp.ready_pct = 100;
    env.wait_cycles(3000);
    $display(
        "MEASURED: %0d grants, %0d destroys, %0d withdrawals by pause, %0d by destroy, %0d held grants replaced with gnt_valid_o high",
        env.tp.grant_log.size(), destroys, withdrawals_paused, withdrawals_destroyed,
        grants_replaced);
    if (withdrawals_paused == 0) st.error("no grant was withdrawn by a pause");
    if (withdrawals_destroyed == 0) st.error("no grant was withdrawn by a destroy");
    foreach (qpns[i])
      if (count_grants(qpns[i], vif.cycle - 2500, vif.cycle) == 0)
        st.error($sformatf("QP %0d not granted at the end", qpns[i]));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Proof size, class 0 in DCQCN mode with N at 1 us. With the packet builder held off, QPs 0
  // and 1 are marked in that order, QP 0 is destroyed and the builder is released: only QP 1's
  // request may be sent. QP 0 is created again and the round is repeated with QP 0 marked
  // behind QP 1, and once with QP 0 marked alone. Last, QP 0 is destroyed while its request is
  // presented and not taken, and that request must still be sent.
  task automatic test_np_destroy_queued();
    int unsigned qpns[$];
    int unsigned order[3][$] = '{'{0, 1}, '{1, 0}, '{0}};
    string marked;
    logic [63:0] sent, dropped;

    bring_up();
    fork
      watch_cnp();
    join_none
    env.write_shadow(regs.class_addr(0, regs.N_NS), 1_000);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(0, 2, 0, qpns);

    foreach (order[r]) begin
      longint unsigned from;
      env.pb.hold = 1'b1;
      env.wait_cycles(400);
      from   = vif.cycle;
      marked = "";
      foreach (order[r][i]) begin
        mark_now(order[r][i]);
        marked = {marked, i == 0 ? "" : " then ", $sformatf("%0d", order[r][i])};
        env.wait_cycles(4);
      end
      env.wait_cycles(40);
      destroy_marked(0);
      env.wait_cycles(20);
      env.pb.hold = 1'b0;
      env.wait_cycles(300);
      $display(
          "MEASURED: round %0d, marks for QP %s, QP 0 destroyed: %0d requests for QP 0 and %0d for QP 1 accepted",
          r, marked, accepted_for(0, from), accepted_for(1, from));
      if (accepted_for(0, from) != 0)
        st.error($sformatf("round %0d: a request for destroyed QP 0 was sent", r));
      if (order[r].size() > 1 && accepted_for(1, from) != 1)
        st.error($sformatf(
                 "round %0d: %0d requests for QP 1 sent, expected 1", r, accepted_for(1, from)));
      destroyed_at.delete(0);
      create_range(0, 1, 0, qpns);
    end

    // A request presented and not taken before the destroy is still sent. With cnp_ready_i
    // alternating, every presentation meets a low ready.
    begin
      longint unsigned from, deadline;
      env.wait_cycles(400);
      env.pb.ready_pattern = '{1'b1, 1'b0};
      from = vif.cycle;
      mark_now(0);
      deadline = vif.cycle + 200;
      while (!(vif.cnp_valid && vif.cnp.qpn == 0) && vif.cycle < deadline) @(posedge vif.clk);
      if (vif.cycle >= deadline) st.error("the request for QP 0 was never presented");
      env.wait_cycles(4);
      destroy_marked(0);
      env.pb.ready_pattern.delete();
      env.wait_cycles(300);
      $display(
          "MEASURED: request for QP 0 presented and not taken before its destroy: %0d accepted",
          accepted_for(0, from));
      if (accepted_for(0, from) != 1)
        st.error($sformatf(
                 "%0d requests sent for QP 0, presented before its destroy, expected 1",
                 accepted_for(
                     0, from
                 )
                 ));
    end

    env.snapshot();
    env.class_stat(7, vg_pkg::SC_CNP_SENT, sent);
    env.class_stat(0, vg_pkg::SC_CNP_DROPPED, dropped);
    $display("MEASURED: CNP_SENT %0d, requests accepted %0d, CNP_DROPPED %0d", sent,
             cnp_accepted.size(), dropped);
    if (sent != cnp_accepted.size())
      st.error($sformatf("CNP_SENT %0d, %0d requests accepted", sent, cnp_accepted.size()));
    if (dropped != 0) st.error($sformatf("CNP_DROPPED %0d with the queue never full", dropped));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Proof size. With the packet builder held off, QPs 0 and 1 of DCQCN class 0 are marked under
  // CNP_CLASS 7, a commit sets CNP_CLASS to 2 and class 7 is paused. Both requests must go out
  // in class 2 once the builder is released. The pause of class 7 is then lifted, and the
  // round is repeated the other way round with class 2 paused.
  task automatic test_np_class_change();
    int unsigned qpns[$];
    int unsigned classes[2][2] = '{'{7, 2}, '{2, 7}};
    logic [63:0] sent[8];

    bring_up();
    fork
      watch_cnp();
    join_none
    env.write_shadow(regs.class_addr(0, regs.N_NS), 1_000);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(0, 2, 0, qpns);

    foreach (classes[r]) begin
      longint unsigned from, released;
      int unsigned old_class = classes[r][0], new_class = classes[r][1];
      if (regs.active[regs.CNP_CLASS+regs.ACTIVE_OFFSET] != old_class) commit_cnp_class(old_class);
      env.pb.hold = 1'b1;
      env.wait_cycles(400);
      from = vif.cycle;
      mark_now(0);
      env.wait_cycles(4);
      mark_now(1);
      env.wait_cycles(40);
      commit_cnp_class(new_class);
      env.mac.pause[old_class] = 1'b1;
      env.wait_cycles(10);
      env.pb.hold = 1'b0;
      env.wait_cycles(300);
      released = vif.cycle;
      $display(
          "MEASURED: round %0d, CNP_CLASS %0d to %0d with class %0d paused: %0d of 2 requests sent in 300 cycles",
          r, old_class, new_class, old_class, accepted_since(from));
      if (accepted_since(from) != 2)
        st.error($sformatf(
                 "round %0d: %0d of 2 requests sent while only the old CNP class %0d was paused",
                 r,
                 accepted_since(
                     from
                 ),
                 old_class
                 ));
      env.mac.pause[old_class] = 1'b0;
      env.wait_cycles(300);
      foreach (cnp_accepted[i]) begin
        longint unsigned at = cnp_accepted[i].cycle;
        string side = at >= released ? "after" : "before";
        if (at < from) continue;
        $display(
            "MEASURED: round %0d, request for QP %0d accepted in class %0d, %0d cycles %s the pause was lifted",
            r, cnp_accepted[i].qpn, cnp_accepted[i].tc,
            at >= released ? at - released : released - at, side);
      end
    end

    env.snapshot();
    for (int c = 0; c < 8; c++) env.class_stat(c, vg_pkg::SC_CNP_SENT, sent[c]);
    for (int c = 0; c < 8; c++) begin
      int unsigned n = 0;
      foreach (cnp_accepted[i]) if (cnp_accepted[i].tc == c) n++;
      if (sent[c] != n)
        st.error($sformatf("CNP_SENT of class %0d is %0d, %0d accepted", c, sent[c], n));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Full size. 72 QPs of DCQCN class 0 (N at 1 us) are marked once each, one per cycle, while
  // the head of the CNP queue is held back by +np_hold=builder (cnp_ready_i low), pause (the CNP
  // class paused) or cap (no token left). Once released, at most np_queue_depth (64) requests
  // may come out, the others must be dropped and counted, and each mark is sent or dropped.
  task automatic test_np_depth();
    localparam int unsigned DEPTH = 64;
    localparam int unsigned MARKED = 72;
    localparam int unsigned PRIMER = 100;
    string hold = "builder";
    int unsigned qpns[$], primer[$];
    longint unsigned from, released;
    int unsigned sent_held, sent_after, missing = 0;
    logic [63:0] dropped, sent;
    logic [31:0] irq;
    void'($value$plusargs("np_hold=%s", hold));

    bring_up();
    fork
      watch_cnp();
    join_none
    env.write_shadow(regs.class_addr(0, regs.N_NS), 1_000);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(0, MARKED, 0, qpns);
    create_range(PRIMER, 1, 0, primer);
    axi.write(regs.IRQ_STATUS, '1);

    // Hold the head back
    case (hold)
      "builder": env.pb.hold = 1'b1;
      "pause":   env.mac.pause[7] = 1'b1;
      "cap": begin
        // One token every 65,535 cycles, and the one left is spent on the primer
        env.write_shadow(regs.CNP_CAP, {8'd0, 8'd1, 16'hFFFF});
        env.commit_expect(vg_pkg::ST_OK);
        mark_now(PRIMER);
        env.wait_cycles(200);
        if (accepted_for(PRIMER, 0) != 1) st.error("the primer request was not sent");
      end
      default:   st.error($sformatf("unknown +np_hold=%s", hold));
    endcase
    env.wait_cycles(20);

    from = vif.cycle;
    foreach (qpns[i]) env.rx.send(qpns[i], 0, 1'b1, 1'b0);
    env.wait_cycles(MARKED + 200);
    sent_held = accepted_since(from);

    // Release
    released  = vif.cycle;
    case (hold)
      "builder": env.pb.hold = 1'b0;
      "pause":   env.mac.pause[7] = 1'b0;
      "cap": begin
        env.write_shadow(regs.CNP_CAP, {8'd0, 8'd1, 16'd0});
        env.commit_expect(vg_pkg::ST_OK);
      end
    endcase
    env.wait_cycles(1000);
    sent_after = accepted_since(released);

    env.snapshot();
    env.class_stat(0, vg_pkg::SC_CNP_DROPPED, dropped);
    env.class_stat(7, vg_pkg::SC_CNP_SENT, sent);
    axi.read(regs.IRQ_STATUS, irq);
    foreach (qpns[i]) if (accepted_for(qpns[i], from) == 0) missing++;
    $display(
        "MEASURED: head held back by %s: %0d marks, %0d requests sent while held, %0d after the release, %0d QPs without a request, CNP_DROPPED %0d, CNP_QUEUE_FULL %0d",
        hold, MARKED, sent_held, sent_after, missing, dropped, irq[regs.IRQ_CNP_QUEUE_FULL]);
    if (sent_after > DEPTH)
      st.error($sformatf(
               "%0d requests waited behind the %s, np_queue_depth is %0d", sent_after, hold, DEPTH
               ));
    if (sent_held + sent_after + dropped != MARKED)
      st.error($sformatf(
               "%0d sent and %0d dropped for %0d marks", sent_held + sent_after, dropped, MARKED));
    if (missing != dropped)
      st.error($sformatf("%0d marked QPs got no request, CNP_DROPPED is %0d", missing, dropped));
    if (dropped != 0 && !irq[regs.IRQ_CNP_QUEUE_FULL])
      st.error("CNP_QUEUE_FULL not set with requests dropped");
    if (sent != cnp_accepted.size())
      st.error($sformatf("CNP_SENT %0d, %0d requests accepted", sent, cnp_accepted.size()));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Full size. Right after reset class 0 is committed to unlimited and QPs 3, 10, 17 and 24 are
  // created and kept backlogged with 500-byte packets, with gnt_ready_i high and a report after
  // every grant, so that a grant and a report are taken in every cycle. After INIT_DONE QPs
  // 8190, 4097 and 1000 are created in turn under that traffic. The traffic is stopped while a
  // create is still busy 20,000 cycles after its CMD write, so that the test goes on, and it is
  // started again for the next. Last, QP 8189 is created on the idle block.
  localparam int unsigned CREATE_LOAD_CYCLES = 500;
  localparam int unsigned CREATE_STOP_AFTER = 20_000;
  localparam int unsigned CREATE_BUSY_LIMIT = 96;

  int unsigned loaded_qpns[$];

  task automatic test_create_under_traffic();
    int unsigned late[3] = '{8190, 4097, 1000};

    // Bring-up without waiting for the sweep
    env.reset($urandom_range(8, 1));
    marks_fd  = $fopen("tx_marks.txt", "w");
    expect_fd = $fopen("tx_expect.txt", "w");
    fork
      monitor();
    join_none
    class_ctrl(0, vg_pkg::MODE_UNLIMITED, 1'b0, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    loaded_qpns = '{3, 10, 17, 24};
    foreach (loaded_qpns[i]) env.create(loaded_qpns[i], 0);
    env.wait_cycles(200);
    foreach (loaded_qpns[i]) keep_backlogged(loaded_qpns[i], '{500}, 6);
    env.wait_init_done();
    $display("MEASURED: grants from cycle %0d",
             env.tp.grant_log.size() != 0 ? env.tp.grant_log[0].cycle : 0);

    foreach (late[i]) begin
      if (env.tp.hold) begin
        env.tp.hold = 1'b0;
        foreach (loaded_qpns[k]) keep_backlogged(loaded_qpns[k], '{500}, 1);
        env.wait_cycles(200);
      end
      timed_create(late[i], 1'b1);
    end

    foreach (loaded_qpns[i]) stop_backlog(loaded_qpns[i]);
    env.tp.hold = 1'b0;
    env.wait_cycles(3000);
    timed_create(8189, 1'b0);
  endtask

  // One create held to the bound of CMD_BUSY low within 96 cycles of its trace record
  task automatic timed_create(int unsigned qpn, bit loaded);
    longint unsigned written, stopped = 0, record = 0;
    longint unsigned grants_before = 0, reports_before = 0;
    int unsigned records;
    vg_pkg::vg_status_e status;
    bit finished = 1'b0;
    string load = "on the idle block";

    // The load: a grant and a report taken in every cycle
    if (loaded) begin
      repeat (CREATE_LOAD_CYCLES) begin
        @(posedge vif.clk);
        if (vif.gnt_valid && vif.gnt_ready) grants_before++;
        if (vif.bl_valid && vif.bl_ready) reports_before++;
      end
      load = $sformatf(
          "after %0d grants and %0d reports in %0d cycles",
          grants_before,
          reports_before,
          CREATE_LOAD_CYCLES
      );
      if (grants_before != CREATE_LOAD_CYCLES || reports_before != CREATE_LOAD_CYCLES)
        st.error($sformatf("create of QP %0d %s, not one of each per cycle", qpn, load));
    end

    records = env.trace.records.size();
    fork
      begin
        env.command(regs.OP_CREATE, qpn, 0, status);
        finished = 1'b1;
      end
      begin
        env.wait_cycles(CREATE_STOP_AFTER);
        if (!finished && loaded) begin
          foreach (loaded_qpns[i]) stop_backlog(loaded_qpns[i]);
          env.tp.hold = 1'b1;
          stopped = vif.cycle;
        end
      end
    join
    written = env.cmd_performed;
    if (status != vg_pkg::ST_OK) st.error($sformatf("create of QP %0d: %s", qpn, status.name()));
    for (int i = records; i < env.trace.records.size(); i++)
      if (env.trace.records[i].cfg && env.trace.records[i].ctx.created &&
          env.trace.records[i].qpn == qpn) begin
        record = env.trace.cycles[i];
        break;
      end

    $display(
        "MEASURED: create of QP %0d %s: trace record %0d cycles after its CMD write, seen busy %0d and done %0d cycles after it%s",
        qpn, load, record != 0 ? record - written : 0, env.cmd_busy_sample - written,
        env.cmd_done_sample - written, stopped != 0 ? $sformatf
        (", traffic stopped %0d cycles after it", stopped - written) : "");
    if (stopped != 0)
      st.error($sformatf(
               "create of QP %0d still busy %0d cycles after its CMD write while grants were taken in every cycle; done %0d cycles after the traffic stopped",
               qpn,
               stopped - written,
               env.cmd_done_sample - stopped
               ));
    else if (record == 0) st.error($sformatf("create of QP %0d left no trace record", qpn));
    else if (env.cmd_busy_sample > record + CREATE_BUSY_LIMIT)
      st.error($sformatf(
               "create of QP %0d %s still busy %0d cycles after its trace record, bound %0d",
               qpn,
               load,
               env.cmd_busy_sample - record,
               CREATE_BUSY_LIMIT
               ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // The timebase runs at +ns_per_cycle=N (6 by default). QP 20 in static class 2 and QP 40 in
  // DCQCN class 4 (RP off, Rc set), QPs 1 and 2 at proof size, both run at 500 Mb/s, 16 ns per
  // byte, and are given two 2,000-byte packets per round. After the first grants both classes are paused, committed to unlimited,
  // committed back U cycles later and released, with U of 200, 50, 2,000 and 600. Every grant
  // of the two QPs is held to a lower bound of its departure.
  task automatic test_paced_mode_pause();
    localparam int unsigned STATIC_TC = 2;
    localparam int unsigned DCQCN_TC = 4;
    localparam int unsigned RATE = 16_000;
    localparam int unsigned PACKET = 2000;
    int unsigned unlimited_cycles[4] = '{200, 50, 2000, 600};
    int unsigned static_qp = st.num_qp > 40 ? 20 : 1;
    int unsigned dcqcn_qp = st.num_qp > 40 ? 40 : 2;
    int unsigned ns_per_cycle = 6;
    logic [31:0] tb_inc;
    int unsigned qpns[$];
    logic [31:0] stamp;
    void'($value$plusargs("ns_per_cycle=%d", ns_per_cycle));
    tb_inc = 32'(ns_per_cycle) << 24;

    bring_up();
    env.write_shadow(regs.TB_INC, tb_inc);
    class_ctrl(STATIC_TC, vg_pkg::MODE_STATIC, 1'b0, 1'b0);
    env.write_shadow(regs.class_addr(STATIC_TC, regs.STATIC_RATE), RATE);
    class_ctrl(DCQCN_TC, vg_pkg::MODE_DCQCN, 1'b0, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(static_qp, 1, STATIC_TC, qpns);
    create_range(dcqcn_qp, 1, DCQCN_TC, qpns);
    set_rate(dcqcn_qp, RATE);
    env.wait_cycles(200);

    // Timebase against the cycle count
    axi.read(regs.TIME_LO, stamp);
    watch_cycle_at_stamp = axi.ar_cycle + 2;
    watch_ns_at_stamp = real'(stamp);
    watch_ns_per_cycle = real'(tb_inc) / 16_777_216.0;
    foreach (qpns[i]) begin
      departure_low[qpns[i]] = 0.0;
      interval_ns[qpns[i]]   = 256_000.0 / RATE * (1.0 - 1.0 / 16_384.0);
    end
    fork
      watch_departures();
    join_none

    foreach (unlimited_cycles[r]) begin
      longint unsigned start = vif.cycle, paused, released;
      foreach (qpns[i]) repeat (2) env.tp.add_packet(qpns[i], PACKET);
      wait_grants(qpns, start, 1, 20_000);
      env.wait_cycles(100);

      // Pause, unlimited and back, release
      paused = vif.cycle;
      env.mac.pause[STATIC_TC] = 1'b1;
      env.mac.pause[DCQCN_TC] = 1'b1;
      env.wait_cycles(20);
      unlimited_window[STATIC_TC] = 1'b1;
      unlimited_window[DCQCN_TC]  = 1'b1;
      class_ctrl(STATIC_TC, vg_pkg::MODE_UNLIMITED, 1'b0, 1'b0);
      class_ctrl(DCQCN_TC, vg_pkg::MODE_UNLIMITED, 1'b0, 1'b0);
      env.commit_expect(vg_pkg::ST_OK);
      env.wait_cycles(unlimited_cycles[r]);
      class_ctrl(STATIC_TC, vg_pkg::MODE_STATIC, 1'b0, 1'b0);
      class_ctrl(DCQCN_TC, vg_pkg::MODE_DCQCN, 1'b0, 1'b0);
      env.commit_expect(vg_pkg::ST_OK);
      unlimited_window[STATIC_TC] = 1'b0;
      unlimited_window[DCQCN_TC]  = 1'b0;
      env.wait_cycles(20);
      env.mac.pause[STATIC_TC] = 1'b0;
      env.mac.pause[DCQCN_TC] = 1'b0;
      released = vif.cycle;

      wait_grants(qpns, start, 2, 12_000);
      foreach (qpns[i]) begin
        longint unsigned shown[$];
        foreach (env.tp.grant_log[k])
        if (env.tp.grant_log[k].qpn == qpns[i] && env.tp.grant_log[k].cycle >= start)
          shown.push_back(env.tp.grant_log[k].shown);
        if (shown.size() >= 2)
          $display(
              "MEASURED: round %0d, %0d cycles unlimited, QP %0d: second grant shown %0.2f us after the first, %0.2f us after the release, packet time %0.2f us",
              r,
              unlimited_cycles[r],
              qpns[i],
              real'(shown[1] - shown[0]) * watch_ns_per_cycle / 1000.0,
              (real'(shown[1]) - real'(released)) * watch_ns_per_cycle / 1000.0,
              PACKET * 256_000.0 / RATE / 1000.0
          );
      end

      // The QPs go idle and past their departures before the next round
      idle_wait(12_000);
    end

    $display("MEASURED: %0d grants held to their departure bound, least margin %0.1f ns",
             departures_checked, departure_margin_least);
    if (departures_checked < 2 * (2 * $size(unlimited_cycles) - 1))
      st.error($sformatf("only %0d grants checked against their departure", departures_checked));
  endtask

  // The timebase runs at +ns_per_cycle=N (6 by default). Classes 1 and 2 are static at 1 and
  // 2 Gb/s, classes 3 and 4 DCQCN (RP off) with their two QPs at 1 and 3 Gb/s, and every QP is
  // kept backlogged with 2,000-byte packets. In each of 16 events one class is paused, committed
  // to unlimited and back 50 to 3,000 cycles later and released, at random points. Every grant
  // of every QP is held to a lower bound of its departure.
  task automatic test_paced_mode_pause_random();
    localparam int unsigned EVENTS = 16;
    localparam int unsigned PACKET = 2000;
    int unsigned static_rate[5] = '{0, GBPS, 2 * GBPS, 0, 0};
    int unsigned dcqcn_rate[2] = '{GBPS, 3 * GBPS};
    int unsigned ns_per_cycle = 6;
    logic [31:0] tb_inc;
    int unsigned qpns[$];
    logic [31:0] stamp;
    void'($value$plusargs("ns_per_cycle=%d", ns_per_cycle));
    tb_inc = 32'(ns_per_cycle) << 24;

    bring_up();
    env.write_shadow(regs.TB_INC, tb_inc);
    for (int c = 1; c <= 4; c++) begin
      class_ctrl(c, c <= 2 ? vg_pkg::MODE_STATIC : vg_pkg::MODE_DCQCN, 1'b0, 1'b0);
      if (c <= 2) env.write_shadow(regs.class_addr(c, regs.STATIC_RATE), static_rate[c]);
    end
    env.commit_expect(vg_pkg::ST_OK);
    for (int c = 1; c <= 4; c++) create_range(200 + 10 * c, 2, c, qpns);
    for (int c = 3; c <= 4; c++)
      for (int i = 0; i < 2; i++) set_rate(200 + 10 * c + i, dcqcn_rate[i]);
    env.wait_cycles(200);

    // Timebase against the cycle count
    axi.read(regs.TIME_LO, stamp);
    watch_cycle_at_stamp = axi.ar_cycle + 2;
    watch_ns_at_stamp = real'(stamp);
    watch_ns_per_cycle = real'(tb_inc) / 16_777_216.0;
    foreach (qpns[i]) begin
      int unsigned c = st.qp_tc[qpns[i]];
      int unsigned rate = c <= 2 ? static_rate[c] : dcqcn_rate[qpns[i]%10];
      departure_low[qpns[i]] = 0.0;
      interval_ns[qpns[i]]   = 256_000.0 / rate * (1.0 - 1.0 / 16_384.0);
    end
    fork
      watch_departures();
    join_none
    foreach (qpns[i]) keep_backlogged(qpns[i], '{PACKET}, 3);
    env.wait_cycles(5000);

    for (int e = 0; e < EVENTS; e++) begin
      int unsigned c = $urandom_range(4, 1);
      int unsigned mode = c <= 2 ? vg_pkg::MODE_STATIC : vg_pkg::MODE_DCQCN;
      int unsigned unlimited_for = $urandom_range(3000, 50);
      env.mac.pause[c] = 1'b1;
      env.wait_cycles($urandom_range(300, 5));
      unlimited_window[c] = 1'b1;
      class_ctrl(c, vg_pkg::MODE_UNLIMITED, 1'b0, 1'b0);
      env.commit_expect(vg_pkg::ST_OK);
      env.wait_cycles(unlimited_for);
      class_ctrl(c, mode, 1'b0, 1'b0);
      env.commit_expect(vg_pkg::ST_OK);
      unlimited_window[c] = 1'b0;
      env.wait_cycles($urandom_range(200, 5));
      env.mac.pause[c] = 1'b0;
      idle_wait($urandom_range(8000, 2000));
    end

    $display(
        "MEASURED: %0d events, %0d grants held to their departure bound, least margin %0.1f ns",
        EVENTS, departures_checked, departure_margin_least);
    foreach (qpns[i])
      if (grants_seen.exists(qpns[i]) ? grants_seen[qpns[i]] < 4 : 1'b1)
        st.error($sformatf("QP %0d granted fewer than 4 times", qpns[i]));
  endtask

  task automatic wait_grants(int unsigned qpns[$], longint unsigned from, int unsigned count,
                             int unsigned limit);
    longint unsigned deadline = vif.cycle + limit;
    bit short;
    do begin
      @(posedge vif.clk);
      short = 1'b0;
      foreach (qpns[i]) if (count_grants(qpns[i], from, vif.cycle) < count) short = 1'b1;
    end while (short && vif.cycle < deadline);
    if (short) st.error($sformatf("%0d grants per QP not seen within %0d cycles", count, limit));
  endtask

  function real stamp_ns(longint unsigned cycle);
    return watch_ns_at_stamp + (real'(cycle) - real'(watch_cycle_at_stamp)) * watch_ns_per_cycle;
  endfunction

  // Section Pacer: no grant of a paced class before its departure d, and each grant of length L
  // moves d to max(d, now - allowance) + L x ivl. The bound takes now four cycles before the
  // grant was first shown and ivl 2^-14 short. A grant shown while its class may be unlimited
  // is not checked and restarts the bound.
  task automatic watch_departures();
    int unsigned seen = 0;
    forever begin
      @(posedge vif.clk);
      while (seen < env.tp.grant_log.size()) begin
        vg_grant_rec_t g = env.tp.grant_log[seen];
        real now_shown = stamp_ns(g.shown);
        real allowance = real'(regs.class_params(g.tc).allowance_ns);
        seen++;
        if (!departure_low.exists(g.qpn)) continue;
        if (unlimited_window[g.tc]) begin
          departure_low[g.qpn] = 0.0;
          continue;
        end
        if (departure_low[g.qpn] > 0.0) begin
          real margin = now_shown - departure_low[g.qpn];
          if (departures_checked == 0 || margin < departure_margin_least)
            departure_margin_least = margin;
          departures_checked++;
          if (margin < -watch_ns_per_cycle)
            st.error($sformatf(
                     "QP %0d class %0d granted %0.1f ns before its departure (shown in cycle %0d)",
                     g.qpn,
                     g.tc,
                     -margin,
                     g.shown
                     ));
        end
        begin
          real base = stamp_ns(g.shown - 4) - allowance;
          if (departure_low[g.qpn] > base) base = departure_low[g.qpn];
          departure_low[g.qpn] = base + real'(g.len) * interval_ns[g.qpn];
        end
      end
    end
  endtask
endclass
