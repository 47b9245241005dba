// Window rate of slow QPs beside busy classes over drawn phases, with the byte share bound

class vg_tx_slow_sweep_tests extends vg_tx_bound_tests;

  localparam int unsigned MARK_TC = 7;
  localparam int unsigned BUSY_MIN = WIRE_64;
  localparam int unsigned BUSY_MAX = WIRE_64 + 40;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_slow_sweep(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_slow_sweep": test_slow_sweep();
      default: handled = 1'b0;
    endcase
    if (!handled) return;
    if (expect_fd != 0) $fclose(expect_fd);
    if (marks_fd != 0) $fclose(marks_fd);
    expect_fd = 0;
    marks_fd  = 0;
    finish_transport();
  endtask

  function real class_gbps(int unsigned c, longint unsigned first, longint unsigned last);
    longint unsigned bytes = 0;
    foreach (run_grants[i]) if (run_grants[i].tc == c) bytes += run_grants[i].len;
    return real'(bytes) * 8.0 / (real'(last - first) * NS_PER_CYCLE);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Classes 0 to 6 are busy DCQCN classes, each with +busy=N (2) QPs at +busy_gbps=N (80) Gb/s
  // that keep one packet length drawn from 162 to 202 bytes, and up to +slow=N (2) slow QPs
  // with +slow_len=N (4,194) byte packets. Slow QP i runs at entry i mod n of
  // +slow_mbps=list (1000). Class 7 is the unlimited marker of weight 1 with 4,096-byte packets,
  // so each round holds exactly one marker grant. The busy classes take weight 1, the weights
  // of +weights=list, or with +random_weights weights drawn from 1 to 255. The seed draws the
  // busy lengths, the offset of the first slow activation within one slow period of the
  // release and the gaps of up to +stagger_max=N (500) cycles between activations.
  //
  // A busy QP keeps its length because a report that changes the head's length holds the
  // class head for a few cycles (Pacer unit document, section Runs without a grant), and a
  // class that loses its head loses its positive deficit outside the byte share bound. With a
  // new length at every packet the busy classes got about 59% of their quanta per round.
  //
  // With +busy_mix the load is close to that of the phase tests instead: all eight classes are
  // busy, every busy packet draws its length, and there is no marker. Only the windows are held then,
  // since the busy classes lose their heads.
  //
  // A class gets slow QPs only while they ask for at most half of its byte share at the busy
  // lengths, since no round robin by weight can meet the window rate of a QP that asks for
  // more than its class is credited. Reports leave 40 cycles after their grants.
  task automatic test_slow_sweep();
    localparam int unsigned PATTERN = 4_096;
    localparam longint unsigned SETTLE = 25_000;
    localparam longint unsigned SLOW_SETTLE = 15_000;
    localparam int unsigned MIN_ROUNDS = 20;
    int unsigned busy_per_class = 2, slow_per_class = 2, slow_len = WIRE_4K, busy_gbps = 80;
    int unsigned stagger_max = 500, longest_of[8], len_of[int];
    longint unsigned run_cycles = 600_000;
    int unsigned slow_mbps[$], weight_list[$], weights[8];
    int unsigned busy[$], slow[$], marks[$], all[$], rate_of[int], starts[$];
    longint unsigned released, activated, first, last, offset, period;
    longint unsigned interleaved[8], interleaved_total = 0, bytes[8];
    real mean_len, unit_gbps;
    int unsigned weight_sum = 0, longest;
    bit busy_mix = $test$plusargs("busy_mix");
    int unsigned busy_classes = busy_mix ? 8 : 7;
    logic [7:0] prompt;
    string list, text;

    void'($value$plusargs("busy=%d", busy_per_class));
    void'($value$plusargs("slow=%d", slow_per_class));
    void'($value$plusargs("slow_len=%d", slow_len));
    void'($value$plusargs("busy_gbps=%d", busy_gbps));
    void'($value$plusargs("stagger_max=%d", stagger_max));
    void'($value$plusargs("run_cycles=%d", run_cycles));
    if ($value$plusargs("slow_mbps=%s", list)) parse_list(list, slow_mbps);
    else slow_mbps.push_back(1000);
    foreach (slow_mbps[i])
      if (slow_mbps[i] < 1000 || slow_mbps[i] > 400_000)
        st.error($sformatf(
                 "slow rate %0d Mb/s is outside the 1 to 400 Gb/s of the window rule", slow_mbps[i]
                 ));
    if (slow_len < WIRE_64 || slow_len > WIRE_4K)
      st.error($sformatf("slow length %0d is outside the payloads of the window rule", slow_len));

    // Weights
    for (int c = 0; c < 8; c++) weights[c] = 1;
    if ($value$plusargs("weights=%s", list)) begin
      parse_list(list, weight_list);
      if (weight_list.size() != busy_classes)
        st.error($sformatf(
                 "%0d weights given for %0d busy classes", weight_list.size(), busy_classes));
      if ($test$plusargs("shuffle_weights")) weight_list.shuffle();
      foreach (weight_list[c]) if (c < busy_classes) weights[c] = weight_list[c];
    end else if ($test$plusargs("random_weights"))
      for (int c = 0; c < busy_classes; c++) weights[c] = $urandom_range(255, 1);
    for (int c = 0; c < busy_classes; c++) weight_sum += weights[c];

    // Byte share per unit of weight: a round carries the quanta at the busy lengths and one
    // marker grant, at one grant per cycle
    mean_len  = real'(BUSY_MIN + BUSY_MAX) / 2.0;
    unit_gbps = 4096.0 * 8.0 / ((real'(weight_sum) * 4096.0 / mean_len + 1.0) * NS_PER_CYCLE);

    // Classes and QPs
    late_reports(40, 40);
    axi.max_delay = 0;
    for (int c = 0; c < busy_classes; c++) weighted_class(c, weights[c]);
    if (!busy_mix) mode_class(MARK_TC, vg_pkg::MODE_UNLIMITED, weights[MARK_TC]);
    env.commit_expect(vg_pkg::ST_OK);
    prompt = prompt_capable();

    for (int c = 0; c < busy_classes; c++) begin
      real ask = 0.0, share = unit_gbps * real'(weights[c]);
      int unsigned placed = 0;
      int unsigned first_busy = busy.size();
      create_range(3000 + 16 * c, busy_per_class, c, busy);
      longest_of[c] = 0;
      text = busy_mix ? " drawn per packet" : "";
      for (int unsigned i = first_busy; i < busy.size(); i++) begin
        len_of[busy[i]] = busy_mix ? BUSY_MAX : $urandom_range(BUSY_MAX, BUSY_MIN);
        if (len_of[busy[i]] > longest_of[c]) longest_of[c] = len_of[busy[i]];
        if (!busy_mix) text = {text, $sformatf(" %0d", len_of[busy[i]])};
      end
      for (int unsigned i = 0; i < slow_per_class; i++) begin
        int unsigned mbps = slow_mbps[slow.size()%slow_mbps.size()];
        int unsigned one[$];
        if (ask + real'(mbps) / 1000.0 > share / 2.0) break;
        create_range(4100 + 4 * c + i, 1, c, one);
        slow.push_back(one[0]);
        rate_of[one[0]] = mbps * GBPS / 1000;
        ask += real'(mbps) / 1000.0;
        placed++;
      end
      if (placed != 0 && slow_len > longest_of[c]) longest_of[c] = slow_len;
      $display(
          "MEASURED: class %0d weight %0d: busy lengths%s, byte share about %0.2f Gb/s, %0d slow QPs asking %0.2f Gb/s",
          c, weights[c], text, share, placed, ask);
    end
    if (!busy_mix) begin
      create_range(3000 + 16 * MARK_TC, 4, MARK_TC, marks);
      longest_of[MARK_TC] = MARK_LEN;
    end
    if (slow.size() == 0) begin
      st.error("no class has room for a slow QP");
      return;
    end
    foreach (busy[i]) rate_of[busy[i]] = busy_gbps * GBPS;
    foreach (marks[i]) rate_of[marks[i]] = RATE_400G;
    all = {busy, marks, slow};
    foreach (all[i]) set_rate(all[i], rate_of[all[i]]);
    env.wait_cycles(200);

    // Busy classes and the marker first, released together once their activations have left
    env.tp.hold = 1'b1;
    foreach (busy[i]) begin
      int unsigned pattern[$];
      if (busy_mix)
        for (int k = 0; k < PATTERN; k++) pattern.push_back($urandom_range(BUSY_MAX, BUSY_MIN));
      else pattern.push_back(len_of[busy[i]]);
      keep_backlogged(busy[i], pattern, 6);
    end
    foreach (marks[i]) keep_backlogged(marks[i], '{MARK_LEN});
    env.wait_cycles(2_000);
    env.tp.hold = 1'b0;
    released = vif.cycle;
    refusals_on = 1'b1;
    fork
      watch_refusals();
    join_none

    // Slow QPs from a drawn offset within one period of the first. Their activations go ahead
    // of the reports owed for grants, which at one grant per cycle would hold them back.
    period = longint'(real'(slow_len) * 8.0 * 1000.0 / real'(slow_mbps[0]) / NS_PER_CYCLE);
    offset = $urandom_range(int'(period) - 1, 0);
    env.tp.activations_first = 1'b1;
    wait_until(released + offset);
    foreach (slow[i]) begin
      if (i != 0) env.wait_cycles($urandom_range(stagger_max, 0) + 1);
      keep_backlogged(slow[i], '{slow_len});
    end
    activated = vif.cycle;
    wait_until(activated + 200);
    foreach (slow[i])
      if (!env.tp.reported.exists(slow[i]))
        st.error($sformatf(
                 "slow QP %0d not activated 200 cycles after its report was queued", slow[i]));
    env.tp.activations_first = 1'b0;
    $display(
        "MEASURED: grants released at cycle %0d, slow QPs activated from cycle %0d (offset %0d of a %0d-cycle period) to %0d",
        released, released + offset, offset, period, activated);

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
    $display("MEASURED: %0d busy, %0d marker and %0d slow QPs: %s", busy.size(), marks.size(),
             slow.size(), text);
    $display(
        "MEASURED: grant-gap rule: %0d QPs became waiting, %0d cycles counted, longest counted run without a grant %0d cycles from cycle %0d",
        waiting_seen, counted_cycles, counted_longest, counted_longest_at);
    if (counted_longest > 8)
      st.error($sformatf(
               "%0d counted cycles in a row without a grant from cycle %0d, the grant-gap rule allows 8",
               counted_longest,
               counted_longest_at
               ));
    write_lateness(slow, rate_of, first, last);

    // Byte share bound over every span of whole rounds, cut at the marker's grants
    take_run(first, last);
    foreach (run_grants[i]) begin
      int unsigned tc = run_grants[i].tc;
      if (run_grants[i].len > longest_of[tc])
        st.error($sformatf(
                 "class %0d granted %0d bytes at cycle %0d, longer than any head queued (%0d)",
                 tc,
                 run_grants[i].len,
                 run_grants[i].cycle,
                 longest_of[tc]
                 ));
      if (tc == MARK_TC) starts.push_back(i);
    end
    if (busy_mix)
      for (int c = 0; c < 8; c++)
        $display(
            "MEASURED: class %0d weight %0d granted %0.2f Gb/s over the run",
            c,
            weights[c],
            class_gbps(
                c, first, last
            )
        );
    else if (starts.size() < MIN_ROUNDS + 1)
      st.error($sformatf(
               "only %0d marker grants in the run, %0d needed", starts.size(), MIN_ROUNDS + 1));
    else begin
      foreach (bytes[c]) bytes[c] = 0;
      for (int unsigned i = starts[0]; i < starts[starts.size()-1]; i++)
      bytes[run_grants[i].tc] += run_grants[i].len;
      count_interleaved(interleaved);
      for (int c = 0; c < 8; c++) begin
        longint worst_low, worst_high;
        longint slack = share_slack(c, weights[c], longest_of[c], prompt);
        span_errors(starts, c, longint'(weights[c]) * QUANTUM, worst_low, worst_high);
        interleaved_total += interleaved[c];
        $display(
            "MEASURED: share over %0d whole rounds: class %0d weight %0d got %0d bytes, %0d grants inside another class's run, off its quantum by %0d to %0d over every span (bound %0d either way)",
            starts.size() - 1, c, weights[c], bytes[c], interleaved[c], worst_low, worst_high,
            slack);
        if (-worst_low > slack || worst_high > slack)
          st.error($sformatf(
                   "class %0d was off its weight by %0d to %0d bytes over whole rounds, bound %0d",
                   c,
                   worst_low,
                   worst_high,
                   slack
                   ));
      end
      if (interleaved_total == 0)
        st.error("no grant came inside another class's run, so the load made no prompt grant");
    end

    // Window rate
    foreach (slow[i])
      expect_rate_sent($sformatf(
                       "%0dM_%0dB_slow_class_%0d_weight_%0d",
                       rate_of[slow[i]] / 32,
                       slow_len,
                       st.qp_tc[slow[i]],
                       weights[st.qp_tc[slow[i]]]
                       ), slow[i], rate_of[slow[i]], first, last);
    $display(
        "MEASURED: %0d reports after grants, longest %0d cycles after the grant not counting cycles with bl_ready_o low, %0d over %0d",
        env.tp.owed_reports, env.tp.owed_latency_max, env.tp.owed_late, env.tp.owed_limit);

    foreach (busy[i]) check_rc(busy[i], rate_of[busy[i]]);
    foreach (slow[i]) check_rc(slow[i], rate_of[slow[i]]);
  endtask

endclass
