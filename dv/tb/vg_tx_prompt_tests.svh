// Window-rate tests of paced QPs served as prompt classes beside busy classes

class vg_tx_prompt_tests extends vg_tx_phase_tests;

  localparam int unsigned BUSY_RATE = 80 * GBPS;

  // One load: per class a weight and a number of busy QPs, and a list of paced QPs
  int unsigned weight_of[8];
  int unsigned busy_count[8];
  int unsigned busy_min;
  int unsigned busy_max;
  int unsigned paced_qpn[$];
  int unsigned paced_class[$];
  int unsigned paced_mbps[$];
  int unsigned paced_len[$];
  longint unsigned run_cycles;
  int unsigned stagger_max;
  bit unlimited[8];
  string load_name;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_prompt(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_prompt_slow_busy": test_prompt_slow_busy();
      "tx_prompt_heavy": test_prompt_heavy();
      "tx_prompt_weights": test_prompt_weights();
      default: handled = 1'b0;
    endcase
    if (!handled) return;
    if (expect_fd != 0) $fclose(expect_fd);
    if (marks_fd != 0) $fclose(marks_fd);
    expect_fd = 0;
    marks_fd  = 0;
    finish_transport();
  endtask

  function void clear_load();
    foreach (weight_of[c]) begin
      weight_of[c]  = 0;
      busy_count[c] = 0;
      unlimited[c]  = 1'b0;
    end
    paced_qpn.delete();
    paced_class.delete();
    paced_mbps.delete();
    paced_len.delete();
    busy_min    = WIRE_64;
    busy_max    = WIRE_64 + 40;
    run_cycles  = 600_000;
    stagger_max = 500;
    void'($value$plusargs("run_cycles=%d", run_cycles));
  endfunction

  function void add_paced(int unsigned q, int unsigned c, int unsigned mbps, int unsigned len);
    paced_qpn.push_back(q);
    paced_class.push_back(c);
    paced_mbps.push_back(mbps);
    paced_len.push_back(len);
  endfunction

  task automatic unlimited_class(int unsigned c, int unsigned weight);
    logic [31:0] ctrl = regs.CTRL_RESET;
    ctrl[1:0]   = 2'(vg_pkg::MODE_UNLIMITED);
    ctrl[31:24] = 8'(weight);
    env.write_shadow(regs.class_addr(c, regs.CTRL), ctrl);
  endtask

  // Bytes granted to one class from first to last, in Gb/s
  function real class_gbps(int unsigned c, longint unsigned first, longint unsigned last);
    longint unsigned bytes = 0;
    foreach (env.tp.grant_log[g])
    if (st.qp_tc[env.tp.grant_log[g].qpn] == c && env.tp.grant_log[g].cycle >= first &&
          env.tp.grant_log[g].cycle <= last)
      bytes += env.tp.grant_log[g].len;
    return real'(bytes) * 8.0 / (real'(last - first) * NS_PER_CYCLE);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Runs the load set up by the caller. Busy QPs are numbered from 3000 + 16 x class, run at
  // 80 Gb/s unless their class is unlimited, and send random lengths from busy_min to busy_max. The paced QPs are activated one by one, a random
  // 0 to stagger_max cycles apart, once the busy classes run. Every 100 us window of every
  // paced QP is then held to 0.5% of its Rc over run_cycles.
  task automatic run_load(int unsigned delay_min, int unsigned delay_max);
    localparam int unsigned PATTERN = 4_096;
    localparam longint unsigned SETTLE = 25_000;
    localparam longint unsigned PACED_SETTLE = 15_000;
    int unsigned busy[$], all[$], rate_of[int];
    longint unsigned released, activated, first, last;
    int unsigned longest;
    bit used[8];
    string text;

    late_reports(delay_min, delay_max);
    axi.max_delay = 0;
    foreach (used[c]) used[c] = busy_count[c] != 0;
    foreach (paced_class[i]) used[paced_class[i]] = 1'b1;
    foreach (used[c]) if (used[c]) weighted_class(c, weight_of[c]);
    foreach (used[c]) if (used[c] && unlimited[c]) unlimited_class(c, weight_of[c]);
    env.commit_expect(vg_pkg::ST_OK);

    // QPs and their rates
    foreach (busy_count[c])
      if (busy_count[c] != 0) create_range(3000 + 16 * c, busy_count[c], c, busy);
    foreach (paced_qpn[i]) begin
      int unsigned one[$];
      create_range(paced_qpn[i], 1, paced_class[i], one);
    end
    foreach (busy[i]) begin
      set_rate(busy[i], BUSY_RATE);
      rate_of[busy[i]] = BUSY_RATE;
    end
    foreach (paced_qpn[i]) begin
      if (paced_mbps[i] < 1000 || paced_mbps[i] > 400_000)
        st.error($sformatf(
                 "paced QP %0d at %0d Mb/s is outside the window rule", paced_qpn[i], paced_mbps[i]
                 ));
      set_rate(paced_qpn[i], paced_mbps[i] * GBPS / 1000);
      rate_of[paced_qpn[i]] = paced_mbps[i] * GBPS / 1000;
    end
    all = {busy, paced_qpn};
    for (int c = 0; c < 8; c++) begin
      string mode = unlimited[c] ? "unlimited" : "DCQCN";
      if (!used[c]) continue;
      $display("MEASURED: load %s: class %0d %s of weight %0d, %0d busy and %0d paced QPs",
               load_name, c, mode, weight_of[c], busy_count[c], count_paced(c));
    end
    env.wait_cycles(200);

    // Busy classes first, released together once their activations have left
    env.tp.hold = 1'b1;
    foreach (busy[i]) begin
      int unsigned pattern[$];
      for (int k = 0; k < PATTERN; k++) pattern.push_back($urandom_range(busy_max, busy_min));
      keep_backlogged(busy[i], pattern, 6);
    end
    env.wait_cycles(2_000);
    env.tp.hold = 1'b0;
    released = vif.cycle;
    refusals_on = 1'b1;
    fork
      watch_refusals();
    join_none

    // Paced QPs at random phases. Their activations go ahead of the reports owed for grants,
    // which at one grant per cycle would hold them back indefinitely.
    env.tp.activations_first = 1'b1;
    foreach (paced_qpn[i]) begin
      env.wait_cycles($urandom_range(stagger_max, 0) + 1);
      keep_backlogged(paced_qpn[i], '{paced_len[i]});
    end
    activated = vif.cycle;
    wait_until(activated + 200);
    foreach (paced_qpn[i])
      if (!env.tp.reported.exists(paced_qpn[i]))
        st.error($sformatf(
                 "paced QP %0d not activated 200 cycles after its report was queued", paced_qpn[i]
                 ));
    env.tp.activations_first = 1'b0;
    $display("MEASURED: grants released at cycle %0d, paced QPs activated by cycle %0d", released,
             activated);

    // Measured run
    wait_until(
        released + SETTLE > activated + PACED_SETTLE ? released + SETTLE :
                   activated + PACED_SETTLE);
    start_watch(all, rate_of);
    first = vif.cycle;
    idle_wait(run_cycles);
    last = vif.cycle;
    watching = 1'b0;
    refusals_on = 1'b0;
    @(posedge vif.clk);

    text = port_summary(first, last, longest);
    $display("MEASURED: load %s, %0d busy and %0d paced QPs: %s", load_name, busy.size(),
             paced_qpn.size(), text);
    $display(
        "MEASURED: %0d cycles with a report refused from the release to the end of the run, %0d reports that empty a QP",
        refused_cycles, emptied);
    $display(
        "MEASURED: grant-gap rule: %0d QPs became waiting, %0d cycles counted, longest counted run without a grant %0d cycles from cycle %0d",
        waiting_seen, counted_cycles, counted_longest, counted_longest_at);
    if (counted_longest > 8)
      st.error($sformatf(
               "%0d counted cycles in a row without a grant from cycle %0d, the grant-gap rule allows 8",
               counted_longest,
               counted_longest_at
               ));

    // Class shares, so that a window below its rate can be told from a class that gets less
    for (int c = 0; c < 8; c++) begin
      real paced_sum = 0.0;
      if (!used[c]) continue;
      foreach (paced_class[i]) if (paced_class[i] == c) paced_sum += real'(paced_mbps[i]) / 1000.0;
      $display("MEASURED: class %0d granted %0.2f Gb/s over the run, its paced QPs ask %0.2f Gb/s",
               c, class_gbps(c, first, last), paced_sum);
    end

    // Window rate
    foreach (paced_qpn[i])
      expect_rate_sent(
          $sformatf("%0dM_%0dB_class_%0d_%s", paced_mbps[i], paced_len[i], paced_class[i], load_name
          ), paced_qpn[i], rate_of[paced_qpn[i]], first, last);
    $display(
        "MEASURED: %0d reports after grants, longest %0d cycles after the grant not counting cycles with bl_ready_o low, %0d over %0d",
        env.tp.owed_reports, env.tp.owed_latency_max, env.tp.owed_late, env.tp.owed_limit);

    foreach (all[i]) check_rc(all[i], rate_of[all[i]]);
  endtask

  function int unsigned count_paced(int unsigned c);
    int unsigned n = 0;
    foreach (paced_class[i]) if (paced_class[i] == c) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Eight classes of weight 1, each with two busy QPs at 80 Gb/s and two paced QPs at 1.00,
  // 1.01 or 1.02 Gb/s with 4,194-byte packets. Reports leave 40 cycles after the grant.
  task automatic test_prompt_slow_busy();
    clear_load();
    load_name = "eight_classes_weight_1";
    for (int c = 0; c < 8; c++) begin
      weight_of[c]  = 1;
      busy_count[c] = 2;
      for (int i = 0; i < 2; i++)
      add_paced(100 * c + 190 + i, c, 1000 + 10 * ((2 * c + i) % 3), WIRE_4K);
    end
    run_load(40, 40);
  endtask

  // Class 0 of weight 1 holds one 1 Gb/s QP with 4,194-byte packets. Classes 6 and 7 are
  // unlimited, of weight 255, and hold one QP each with 162- to 546-byte packets, so each of
  // their visits lasts about 2,950 cycles. We use unlimited classes because busy DCQCN classes
  // of three QPs were seen to end most visits within a few tens of grants. A round is then
  // about 5,900 cycles, and class 0 is credited 4,096 bytes in it, about 1.8 Gb/s. With
  // +fast_paced a 10 Gb/s QP with 4,194-byte packets and a 100 Gb/s QP with 1,122-byte packets
  // are added alone in classes 1 (weight 16) and 2 (weight 128).
  task automatic test_prompt_heavy();
    clear_load();
    load_name = "beside_weight_255";
    busy_max = WIRE_64 + 384;
    weight_of[0] = 1;
    add_paced(190, 0, 1000, WIRE_4K);
    if ($test$plusargs("fast_paced")) begin
      load_name = "fast_paced_beside_weight_255";
      weight_of[1] = 16;
      weight_of[2] = 128;
      add_paced(290, 1, 10_000, WIRE_4K);
      add_paced(390, 2, 100_000, WIRE_1K);
    end
    for (int c = 6; c < 8; c++) begin
      weight_of[c]  = 255;
      busy_count[c] = 1;
      unlimited[c]  = 1'b1;
    end
    run_load(40, 40);
  endtask

  // Eight classes with the weights 1 to 8 in a random order, each with two busy QPs at
  // 80 Gb/s and two paced QPs at random rates from 1 to 5 Gb/s with 4,194-byte packets.
  // Reports leave 0 to 60 cycles after the grant, at random.
  task automatic test_prompt_weights();
    int unsigned order[$];
    clear_load();
    load_name = "weights_1_to_8";
    for (int c = 0; c < 8; c++) order.push_back(c + 1);
    order.shuffle();
    for (int c = 0; c < 8; c++) begin
      weight_of[c]  = order[c];
      busy_count[c] = 2;
      for (int i = 0; i < 2; i++)
      add_paced(100 * c + 190 + i, c, $urandom_range(5000, 1000), WIRE_4K);
    end
    run_load(0, 60);
  endtask

endclass
