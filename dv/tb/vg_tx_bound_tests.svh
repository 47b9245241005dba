// Prompt grants, kept debts and the service and byte share bounds at the ports

class vg_tx_bound_tests extends vg_tx_phase_tests;

  localparam int unsigned QUANTUM = 4096;
  localparam int unsigned RATE_400G = 12_800_000;

  // A marker class of weight 1 sends 4,096-byte packets, so each of its visits is one grant
  localparam int unsigned MARK_LEN = 4096;

  // Cycles a prompt grant may come after the latest one seen with the port otherwise idle.
  // This is our margin for the pacer's own jitter under load, not a figure of the
  // specification. A grant that waits for its class's turn misses it by most of a round.
  localparam int unsigned PROMPT_MARGIN = 4;

  // Accepted grants of the measured run, in order
  vg_grant_rec_t run_grants[$];

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_bound(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_bound_share_prompt": test_share_prompt();
      "tx_bound_debt_headless": test_debt_headless();
      "tx_bound_service_prompt": test_service_prompt();
      "tx_bound_prompt_timing": test_prompt_timing();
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

  task automatic mode_class(int unsigned c, int unsigned mode, int unsigned weight);
    logic [31:0] ctrl = regs.CTRL_RESET;
    ctrl[1:0]   = 2'(mode);
    ctrl[31:24] = 8'(weight);
    env.write_shadow(regs.class_addr(c, regs.CTRL), ctrl);
  endtask

  function void take_run(longint unsigned first, longint unsigned last);
    run_grants.delete();
    foreach (env.tp.grant_log[g])
    if (env.tp.grant_log[g].cycle >= first && env.tp.grant_log[g].cycle <= last)
      run_grants.push_back(env.tp.grant_log[g]);
  endfunction

  // Byte share error of class c over every span of whole rounds. starts holds the index in
  // run_grants of the grant that opens each round. With E(k) the bytes of c from the first
  // start to start k less k x quantum, the error of the span from start a to start b is
  // E(b) - E(a), so the worst spans follow from a running minimum and maximum.
  function void span_errors(int unsigned starts[$], int unsigned c, longint quantum,
                            output longint worst_low, output longint worst_high);
    longint bytes = 0, low_seen = 0, high_seen = 0;
    int unsigned k = 1;
    worst_low  = 0;
    worst_high = 0;
    if (starts.size() < 2) return;
    for (int unsigned i = starts[0]; i < starts[starts.size()-1]; i++) begin
      if (run_grants[i].tc == c) bytes += run_grants[i].len;
      if (i + 1 == starts[k]) begin
        longint error_now = bytes - longint'(k) * quantum;
        if (error_now - high_seen < worst_low) worst_low = error_now - high_seen;
        if (error_now - low_seen > worst_high) worst_high = error_now - low_seen;
        if (error_now < low_seen) low_seen = error_now;
        if (error_now > high_seen) high_seen = error_now;
        k++;
      end
    end
  endfunction

  // Grants of a class shown between two grants of one other class. With every class
  // backlogged and no deficit below zero at a visit, the round robin never puts a single grant
  // inside another class's visit. Only a prompt grant, or a visit left without a grant by the
  // debt of prompt grants, lets this happen, so a non-zero count shows that prompt grants were
  // made.
  function void count_interleaved(output longint unsigned interleaved[8]);
    foreach (interleaved[c]) interleaved[c] = 0;
    for (int unsigned i = 1; i + 1 < run_grants.size(); i++)
    if (run_grants[i-1].tc == run_grants[i+1].tc && run_grants[i].tc != run_grants[i-1].tc)
      interleaved[run_grants[i].tc]++;
  endfunction

  // W_c of section Service bound with every other class taken as prompt in the interval and
  // D_c as two quanta, the largest the formula allows, since the ports do not show which
  // grants were prompt
  function longint unsigned prompt_service_bound(int unsigned c, int unsigned weights[8],
                                                 int unsigned shortest[8], int unsigned longest_c,
                                                 bit shows_head[8]);
    longint unsigned quantum = longint'(weights[c]) * QUANTUM;
    longint unsigned debt = prompt_limit(weights[c]);
    longint unsigned visits = (longint'(longest_c) + debt + quantum - 1) / quantum;
    longint unsigned round_cycles = 0, prompt_cycles = 0;
    for (int j = 0; j < 8; j++)
    if (j != c && shows_head[j]) begin
      longint unsigned q = longint'(weights[j]) * QUANTUM;
      round_cycles += (q + shortest[j] - 1) / shortest[j] + 1;
      prompt_cycles += (prompt_limit(weights[j]) + shortest[j] - 1) / shortest[j];
    end
    return visits * round_cycles + (visits + 1) * prompt_cycles;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Classes 0 to 3 (DCQCN, weights 1, 2, 3 and 8) each hold three QPs at 400 Gb/s with
  // 162-byte packets, which are always behind their departures, and paced QPs with 4,194-byte
  // packets that together ask for +paced_pct=N (75) percent of the class's byte share. Class 4
  // (unlimited, weight 1) holds four QPs with 4,096-byte packets and marks the rounds. For
  // +run_cycles=N (300,000) cycles each of classes 0 to 3 must get R x weight x 4,096 bytes
  // within two quanta and 4,193 bytes over every span of R whole rounds (12,385, 20,577,
  // 28,769 and 69,729 bytes), and the marker, which cannot be prompt, within 4,095.
  //
  // A visit of the marker class credits 4,096 to a deficit of zero and takes one packet of
  // 4,096, so it leaves the deficit at zero and is exactly one grant, and the class never
  // waits for a departure, so it is never prompt. Its grants therefore count the rounds even
  // when prompt grants of other classes fall inside its visits. A round starts at a decision,
  // and a prompt grant can still come between the decision that selects the marker and the
  // marker's grant. We cut the spans at the marker's grants all the same, because the share
  // bound rests on the deficits at both ends, and outside its own visit a class's deficit lies
  // in the same range in any cycle.
  task automatic test_share_prompt();
    localparam int unsigned MARK_TC = 4;
    localparam int unsigned BUSY = 3;
    localparam longint unsigned SETTLE = 20_000;
    int unsigned weights[8] = '{1, 2, 3, 8, 1, 1, 1, 1};
    int unsigned paced_pct = 75;
    longint unsigned run_cycles = 300_000;
    int unsigned busy[$], paced[$], marks[$];
    int unsigned rate_of[int];
    longint unsigned first, last, interleaved[8], interleaved_total = 0;
    longint unsigned bytes[8], paced_bytes[8];
    int unsigned starts[$];
    real per_4k_grants, round_ns, unit_rate;
    int unsigned weight_sum = 0;
    logic [7:0] prompt;

    void'($value$plusargs("paced_pct=%d", paced_pct));
    void'($value$plusargs("run_cycles=%d", run_cycles));
    bring_up();
    axi.max_delay = 0;
    for (int c = 0; c < 4; c++) weighted_class(c, weights[c]);
    mode_class(MARK_TC, vg_pkg::MODE_UNLIMITED, weights[MARK_TC]);
    env.commit_expect(vg_pkg::ST_OK);
    prompt = prompt_capable();

    // A round of weight w carries w x 4,096 bytes, of which the paced QPs take paced_pct
    // percent in 4,194-byte packets and the busy QPs the rest in 162-byte packets, and the port
    // carries one grant per cycle. That gives the round's length and each class's byte rate.
    for (int c = 0; c < 4; c++) weight_sum += weights[c];
    per_4k_grants = real'(paced_pct) / 100.0 * real'(QUANTUM) / real'(WIRE_4K) +
        (1.0 - real'(paced_pct) / 100.0) * real'(QUANTUM) / real'(WIRE_64);
    round_ns = (real'(weight_sum) * per_4k_grants + 1.0) * NS_PER_CYCLE;
    unit_rate = real'(QUANTUM) / round_ns * 256_000.0;
    for (int c = 0; c < 4; c++) begin
      real class_rate = unit_rate * real'(weights[c]) * real'(paced_pct) / 100.0;
      int unsigned count = int'($ceil(class_rate / (0.75 * real'(RATE_400G))));
      int unsigned first_paced = paced.size();
      create_range(1000 + 16 * c, BUSY, c, busy);
      create_range(2000 + 16 * c, count, c, paced);
      for (int unsigned i = first_paced; i < paced.size(); i++)
      rate_of[paced[i]] = int'(class_rate / real'(count));
      $display(
          "MEASURED: class %0d weight %0d: byte share about %0.1f Gb/s, %0d paced QPs at %0.1f Gb/s each",
          c, weights[c], unit_rate * real'(weights[c]) / real'(GBPS), count,
          class_rate / real'(count) / real'(GBPS));
    end
    create_range(3000, 4, MARK_TC, marks);
    foreach (busy[i]) set_rate(busy[i], RATE_400G);
    foreach (paced[i]) set_rate(paced[i], rate_of[paced[i]]);
    env.wait_cycles(200);
    foreach (busy[i]) keep_backlogged(busy[i], '{WIRE_64}, 6);
    foreach (paced[i]) keep_backlogged(paced[i], '{WIRE_4K});
    foreach (marks[i]) keep_backlogged(marks[i], '{MARK_LEN});

    idle_wait(SETTLE);
    first = vif.cycle;
    idle_wait(run_cycles);
    last = vif.cycle;
    take_run(first, last);

    // The bound needs every grant within the longest head of its class
    foreach (run_grants[i]) begin
      int unsigned longest = run_grants[i].tc == MARK_TC ? MARK_LEN : WIRE_4K;
      if (run_grants[i].len > longest)
        st.error($sformatf(
                 "class %0d granted %0d bytes at cycle %0d, longer than any head queued (%0d)",
                 run_grants[i].tc,
                 run_grants[i].len,
                 run_grants[i].cycle,
                 longest
                 ));
    end

    foreach (run_grants[i]) if (run_grants[i].tc == MARK_TC) starts.push_back(i);
    if (starts.size() < 101) begin
      st.error($sformatf("only %0d marker grants in the run, 101 needed", starts.size()));
      return;
    end

    foreach (bytes[c]) begin
      bytes[c] = 0;
      paced_bytes[c] = 0;
    end
    for (int unsigned i = starts[0]; i < starts[starts.size()-1]; i++) begin
      bytes[run_grants[i].tc] += run_grants[i].len;
      if (run_grants[i].len == WIRE_4K) paced_bytes[run_grants[i].tc] += run_grants[i].len;
    end
    count_interleaved(interleaved);
    for (int c = 0; c <= MARK_TC; c++) begin
      longint worst_low, worst_high;
      int unsigned longest = c == MARK_TC ? MARK_LEN : WIRE_4K;
      longint slack = share_slack(c, weights[c], longest, prompt);
      span_errors(starts, c, longint'(weights[c]) * QUANTUM, worst_low, worst_high);
      interleaved_total += interleaved[c];
      $display(
          "MEASURED: %0d whole rounds: class %0d weight %0d got %0d bytes (%0d in 4,194-byte grants), %0d grants inside another class's run, over every whole-round span off its quantum by %0d to %0d (bound %0d either way)",
          starts.size() - 1, c, weights[c], bytes[c], paced_bytes[c], interleaved[c], worst_low,
          worst_high, slack);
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
  endtask

  // ---------------------------------------------------------------------------------------------
  // Class 0 (DCQCN, weight 1) holds one QP at 200 Gb/s with 4,194-byte packets. It waits for
  // its departure after every grant, so its class is prompt whenever it is due, and it shows no
  // head in between. Classes 1 to 3 (unlimited, weight 255) each hold four QPs with 162-byte
  // packets. Over every span of R whole rounds in +run_cycles=N (3,000,000) cycles class 0
  // may get at most R x 4,096 + 2 x 4,096 + 4,193 bytes. Its deficit is credited at most once
  // a round and only up to zero while it has no head, lost only when positive, and never below
  // -(2 x 4,096 + 4,193), so the upper half of the byte share bound holds although the class
  // loses its head. An arbiter that clears the debt when the head goes away gives the class a
  // prompt grant at every departure, close to 200 Gb/s. The heavy classes cannot be prompt, so
  // they are held to the bound without prompt grants, 161 bytes either way.
  //
  // A round is counted at each visit of class 1, a grant of class 1 whose last grant of
  // classes 1 to 3 before it is of class 2 or 3. Prompt grants of class 0 inside a visit of
  // class 1 do not split it, and classes 2 and 3 are always granted between two visits.
  task automatic test_debt_headless();
    localparam int unsigned SLOW_TC = 0;
    localparam int unsigned LEAD_TC = 1;
    localparam int unsigned SLOW_QP = 500;
    localparam int unsigned SLOW_RATE = 200 * GBPS;
    localparam longint unsigned SETTLE = 40_000;
    int unsigned weights[8] = '{1, 255, 255, 255, 1, 1, 1, 1};
    longint unsigned run_cycles = 3_000_000;
    int unsigned slow[$], busy[$], starts[$];
    longint unsigned first, last, bytes[8], grants[8];
    int unsigned previous_heavy = 0;
    logic [7:0] prompt;

    void'($value$plusargs("run_cycles=%d", run_cycles));
    bring_up();
    axi.max_delay = 0;
    weighted_class(SLOW_TC, weights[SLOW_TC]);
    for (int c = 1; c < 4; c++) mode_class(c, vg_pkg::MODE_UNLIMITED, weights[c]);
    env.commit_expect(vg_pkg::ST_OK);
    prompt = prompt_capable();
    create_range(SLOW_QP, 1, SLOW_TC, slow);
    for (int c = 1; c < 4; c++) create_range(1000 + 16 * c, 4, c, busy);
    set_rate(SLOW_QP, SLOW_RATE);
    env.wait_cycles(200);
    foreach (busy[i]) keep_backlogged(busy[i], '{WIRE_64}, 6);
    keep_backlogged(SLOW_QP, '{WIRE_4K});

    idle_wait(SETTLE);
    first = vif.cycle;
    idle_wait(run_cycles);
    last = vif.cycle;
    take_run(first, last);

    foreach (run_grants[i]) begin
      int unsigned tc = run_grants[i].tc;
      if (run_grants[i].len > (tc == SLOW_TC ? WIRE_4K : WIRE_64))
        st.error($sformatf(
                 "class %0d granted %0d bytes at cycle %0d, longer than any head queued",
                 tc,
                 run_grants[i].len,
                 run_grants[i].cycle
                 ));
      if (tc == SLOW_TC) continue;
      if (tc == LEAD_TC && previous_heavy != LEAD_TC && previous_heavy != 0) starts.push_back(i);
      previous_heavy = tc;
    end
    if (starts.size() < 130) begin
      st.error($sformatf(
               "only %0d visits of class %0d in the run, 130 needed", starts.size(), LEAD_TC));
      return;
    end

    foreach (bytes[c]) begin
      bytes[c]  = 0;
      grants[c] = 0;
    end
    for (int unsigned i = starts[0]; i < starts[starts.size()-1]; i++) begin
      bytes[run_grants[i].tc] += run_grants[i].len;
      grants[run_grants[i].tc]++;
    end
    for (int c = 0; c < 4; c++) begin
      longint worst_low, worst_high;
      longint slack = share_slack(c, weights[c], c == SLOW_TC ? WIRE_4K : WIRE_64, prompt);
      real cycles = real'(run_grants[starts[starts.size()-1]].cycle - run_grants[starts[0]].cycle);
      span_errors(starts, c, longint'(weights[c]) * QUANTUM, worst_low, worst_high);
      $display(
          "MEASURED: %0d whole rounds: class %0d weight %0d got %0d grants, %0d bytes (%0.3f Gb/s), over every whole-round span off its quantum by %0d to %0d (bound %0d%s)",
          starts.size() - 1, c, weights[c], grants[c], bytes[c],
          real'(bytes[c]) * 8.0 / (cycles * NS_PER_CYCLE), worst_low, worst_high, slack,
          c == SLOW_TC ? " above" : " either way");
      if (worst_high > slack || (c != SLOW_TC && -worst_low > slack))
        st.error($sformatf(
                 "class %0d was off its weight by %0d to %0d bytes over whole rounds, bound %0d%s",
                 c,
                 worst_low,
                 worst_high,
                 slack,
                 c == SLOW_TC ? " above" : ""
                 ));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Eight DCQCN classes of weight 1, each with three QPs at 400 Gb/s and two slow QPs at
  // 1.0 and 1.3 Gb/s, all with 162-byte packets. The slow QPs wait for their departures, so
  // every class is prompt now and then. For +run_cycles=N (300,000) cycles, with gnt_ready_i
  // high in +ready_pct=N (100) percent of cycles, no class may go longer without a grant than
  // W_c = r_c x S_c + (r_c + 1) x P_c, counting cycles with the transport ready and no CNP
  // request presented. Here r_c = ceil((162 + 2 x 4,096) / 4,096) = 3, S_c = 7 x 27 and
  // P_c = 7 x ceil(2 x 4,096 / 162) = 7 x 51, so W_c = 1,995, the example of section Service
  // bound.
  task automatic test_service_prompt();
    localparam int unsigned BUSY = 3;
    localparam longint unsigned SETTLE = 20_000;
    int unsigned weights[8] = '{8{1}};
    int unsigned shortest[8] = '{8{WIRE_64}};
    bit shows_head[8] = '{8{1'b1}};
    int unsigned slow_mbps[2] = '{1000, 1300};
    int unsigned ready_pct = 100;
    longint unsigned run_cycles = 300_000;
    int unsigned busy[$], slow[$];
    longint unsigned bound[8], wait_now[8], wait_worst[8], worst_at[8], grants[8];
    longint unsigned first, last, interleaved[8], interleaved_total = 0;

    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("run_cycles=%d", run_cycles));
    bring_up();
    axi.max_delay = 0;
    for (int c = 0; c < 8; c++) fixed_rate_class(c);
    env.commit_expect(vg_pkg::ST_OK);
    for (int c = 0; c < 8; c++) begin
      create_range(1000 + 16 * c, BUSY, c, busy);
      create_range(2000 + 16 * c, 2, c, slow);
    end
    foreach (busy[i]) set_rate(busy[i], RATE_400G);
    foreach (slow[i]) set_rate(slow[i], slow_mbps[i%2] * GBPS / 1000);
    env.wait_cycles(200);
    foreach (busy[i]) keep_backlogged(busy[i], '{WIRE_64}, 6);
    foreach (slow[i]) keep_backlogged(slow[i], '{WIRE_64});
    env.tp.ready_pct = ready_pct;

    idle_wait(SETTLE);
    for (int c = 0; c < 8; c++) begin
      bound[c] = prompt_service_bound(c, weights, shortest, WIRE_64, shows_head);
      wait_now[c] = 0;
      wait_worst[c] = 0;
      worst_at[c] = 0;
      grants[c] = 0;
    end
    first = vif.cycle;
    for (longint unsigned i = 0; i < run_cycles; i++) begin
      @(posedge vif.clk);
      if (vif.cycle % 10_000 == 0) st.progress();
      for (int c = 0; c < 8; c++)
      if (vif.gnt_valid && vif.gnt_ready && vif.gnt.tc == c) begin
        wait_now[c] = 0;
        grants[c]++;
      end else if (vif.gnt_ready && !vif.cnp_valid) begin
        wait_now[c]++;
        if (wait_now[c] > wait_worst[c]) begin
          wait_worst[c] = wait_now[c];
          worst_at[c]   = vif.cycle;
        end
      end
    end
    last = vif.cycle;
    env.tp.ready_pct = 100;
    take_run(first, last);
    count_interleaved(interleaved);

    for (int c = 0; c < 8; c++) begin
      interleaved_total += interleaved[c];
      $display(
          "MEASURED: class %0d: %0d grants, %0d inside another class's run, longest wait %0d counted cycles ending at cycle %0d (bound %0d)",
          c, grants[c], interleaved[c], wait_worst[c], worst_at[c], bound[c]);
      if (wait_worst[c] > bound[c])
        st.error($sformatf(
                 "class %0d waited %0d counted cycles for a grant up to cycle %0d, bound %0d",
                 c,
                 wait_worst[c],
                 worst_at[c],
                 bound[c]
                 ));
      if (grants[c] == 0) st.error($sformatf("class %0d was never granted", c));
    end
    if (interleaved_total == 0)
      st.error("no grant came inside another class's run, so the load made no prompt grant");
  endtask

  // ---------------------------------------------------------------------------------------------
  // The example of section Arbitration. Class 0 (DCQCN, weight 2) holds one QP at 1 Gb/s with
  // 4,194-byte packets, alone for +alone_cycles=N (250,000) cycles. Classes 1 and 2
  // (unlimited, weight +busy_weight=N, 1) then hold four QPs each with 162-byte packets for
  // +run_cycles=N (800,000) cycles.
  //
  // The pacer's departure d is followed from the grant log as in section Pacer: the first
  // grant is taken to follow an activation that set d to now less the allowance, and every
  // grant moves it to max(d, now - allowance) + L x ivl with the reciprocal's interval. The
  // lateness of a grant is the cycle it was first shown less the first cycle whose timebase has
  // passed the end of the slot holding d. Alone, it is the pacer's own delay. Beside the busy
  // classes every grant must come within PROMPT_MARGIN cycles of the latest lateness seen
  // alone, and no later than allowance_ns after d (section Pacer, for a class whose head the
  // arbiter takes at once, plus one cycle for the registered prompt flag). The phase of each
  // due cycle in the round of classes 1 and 2 is taken between the visits of class 1 around
  // it, and every eighth of the round must be reached.
  task automatic test_prompt_timing();
    localparam int unsigned SLOW_TC = 0;
    localparam int unsigned LEAD_TC = 1;
    localparam int unsigned SLOW_QP = 600;
    localparam int unsigned SLOW_RATE = 1 * GBPS;
    localparam int unsigned BINS = 8;
    localparam longint unsigned SETTLE = 2_000;
    int unsigned busy_weight = 1;
    longint unsigned alone_cycles = 250_000, run_cycles = 800_000;
    int unsigned slow[$], busy[$], starts[$];
    int unsigned bin_count[BINS];
    longint unsigned alone_from, loaded_from, last;
    longint signed alone_low = 1_000_000, alone_high = -1_000_000;
    longint signed loaded_low = 1_000_000, loaded_high = -1_000_000;
    longint unsigned alone_grants = 0, loaded_grants = 0, worst_at = 0, over_allowance = 0;
    real pacer_ivl = reciprocal_ns(SLOW_RATE), allowance, dep = 0.0;
    bit have_dep = 1'b0;
    int unsigned previous_busy = 0;
    logic [31:0] stamp;

    void'($value$plusargs("busy_weight=%d", busy_weight));
    void'($value$plusargs("alone_cycles=%d", alone_cycles));
    void'($value$plusargs("run_cycles=%d", run_cycles));
    bring_up();
    axi.max_delay = 0;
    weighted_class(SLOW_TC, 2);
    for (int c = 1; c < 3; c++) mode_class(c, vg_pkg::MODE_UNLIMITED, busy_weight);
    env.commit_expect(vg_pkg::ST_OK);
    allowance = real'(regs.class_params(SLOW_TC).allowance_ns);
    create_range(SLOW_QP, 1, SLOW_TC, slow);
    for (int c = 1; c < 3; c++) create_range(1000 + 16 * c, 4, c, busy);
    set_rate(SLOW_QP, SLOW_RATE);
    axi.read(regs.TIME_LO, stamp);
    watch_stamp_cycle = axi.ar_cycle + 2;
    watch_stamp_ns = real'(stamp);
    env.wait_cycles(200);

    alone_from = vif.cycle;
    keep_backlogged(SLOW_QP, '{WIRE_4K});
    idle_wait(alone_cycles);
    foreach (busy[i]) keep_backlogged(busy[i], '{WIRE_64}, 6);
    loaded_from = vif.cycle + SETTLE;
    idle_wait(SETTLE + run_cycles);
    last = vif.cycle;
    take_run(loaded_from, last);

    // Visits of class 1 in the loaded run
    foreach (run_grants[i]) begin
      int unsigned tc = run_grants[i].tc;
      if (tc == SLOW_TC) continue;
      if (tc == LEAD_TC && previous_busy != LEAD_TC && previous_busy != 0) starts.push_back(i);
      previous_busy = tc;
    end
    foreach (bin_count[b]) bin_count[b] = 0;

    foreach (env.tp.grant_log[g]) begin
      vg_grant_rec_t rec = env.tp.grant_log[g];
      real t;
      if (rec.qpn != SLOW_QP) continue;
      t = now_ns(rec.cycle);
      if (rec.len != WIRE_4K)
        st.error($sformatf(
                 "QP %0d granted %0d bytes at cycle %0d, its packets are %0d",
                 SLOW_QP,
                 rec.len,
                 rec.cycle,
                 WIRE_4K
                 ));

      if (have_dep) begin
        longint unsigned due = due_cycle(dep);
        longint signed   late = longint'(rec.shown) - longint'(due);
        if (rec.cycle < loaded_from - SETTLE) begin
          alone_grants++;
          if (late < alone_low) alone_low = late;
          if (late > alone_high) alone_high = late;
        end else if (rec.cycle >= loaded_from && rec.cycle <= last) begin
          real limit_ns = dep + allowance;
          real shown_ns = now_ns(rec.shown);
          loaded_grants++;
          if (late < loaded_low) loaded_low = late;
          if (late > loaded_high) begin
            loaded_high = late;
            worst_at = rec.shown;
          end
          if (shown_ns - NS_PER_CYCLE > limit_ns) begin
            over_allowance++;
            st.error($sformatf(
                     "QP %0d first shown at cycle %0d, %0.1f ns after its departure, more than the allowance of %0.0f ns",
                     SLOW_QP,
                     rec.shown,
                     shown_ns - dep,
                     allowance
                     ));
          end

          // Phase of the due cycle in the round of the busy classes
          for (int unsigned k = 0; k + 1 < starts.size(); k++) begin
            longint unsigned from = run_grants[starts[k]].cycle;
            longint unsigned to = run_grants[starts[k+1]].cycle;
            if (due >= from && due < to) begin
              bin_count[(due-from)*BINS/(to-from)]++;
              break;
            end
          end
        end
      end

      if (!have_dep) dep = t - allowance;
      if (dep < t - allowance) dep = t - allowance;
      dep += real'(rec.len) * pacer_ivl;
      have_dep = 1'b1;
    end

    $display(
        "MEASURED: alone, %0d grants of QP %0d first shown %0d to %0d cycles after the end of their departure's slot",
        alone_grants, SLOW_QP, alone_low, alone_high);
    $display(
        "MEASURED: beside classes 1 and 2 of weight %0d, %0d grants first shown %0d to %0d cycles after the end of their slot (worst at cycle %0d), %0d more than the allowance after d, %0d visits of class 1",
        busy_weight, loaded_grants, loaded_low, loaded_high, worst_at, over_allowance,
        starts.size());
    begin
      string text = "";
      foreach (bin_count[b]) text = {text, $sformatf(" %0d", bin_count[b])};
      $display("MEASURED: due cycles per eighth of the round of classes 1 and 2:%s", text);
    end
    if (alone_grants < 10 || loaded_grants < 40)
      st.error($sformatf(
               "%0d grants alone and %0d beside the busy classes, 10 and 40 needed",
               alone_grants,
               loaded_grants
               ));
    else if (loaded_high > alone_high + PROMPT_MARGIN)
      st.error($sformatf(
               "QP %0d first shown %0d cycles after the end of its slot at cycle %0d, %0d alone, so it waited for its class's turn",
               SLOW_QP,
               loaded_high,
               worst_at,
               alone_high
               ));
    foreach (bin_count[b])
      if (bin_count[b] == 0)
        st.error($sformatf(
                 "no due cycle fell in eighth %0d of the round, so that phase was not tried", b));
  endtask

endclass
