// Timebase and timing wheel
module tb_twheel;
  import vg_pkg::*;

  timeunit 1ns; timeprecision 100ps;

`ifdef VG_TB_PROOF
  localparam vg_cfg_t CFG = VG_CFG_PROOF;
`else
  localparam vg_cfg_t CFG = VG_CFG_FULL;
`endif
  localparam int NUM_QP = int'(CFG.num_qp);
  localparam int DL_MOD = 1 << DL_W;
  localparam int LATE_LIMIT_NS = 4000;
  localparam int LOST_LIMIT_NS = 400_000;
  localparam int LOAD_SETTLE = 80;
  localparam int ARM_STALL_LIMIT = 8;
  localparam int SAFE_AHEAD_US = 2;
  localparam int SCAN = 32;
  localparam int MAX_REPORTS = 40;
  localparam logic [TB_INC_W-1:0] INC_FAST = 32'd50 << 24;

  typedef struct packed {
    logic disarm;
    logic [QPN_W-1:0] qpn;
    logic [GEN_W-1:0] gen;
    logic [DL_W-1:0] deadline;
  } request_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  vg_glob_param_t glob;
  logic tb_load;
  logic [TS_W-1:0] tb_value;
  logic [TS_W-1:0] now_ns;
  logic [TS_FRAC_W-1:0] now_frac;
  logic [US_W-1:0] now_us;
  logic arm_valid;
  logic arm_ready;
  vg_arm_t arm;
  logic timer_valid;
  logic timer_ready;
  vg_timer_ev_t timer_ev;

  vg_twheel #(
      .CFG       (CFG),
      .arm_t     (vg_arm_t),
      .timer_ev_t(vg_timer_ev_t)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .glob_i       (glob),
      .tb_load_i    (tb_load),
      .tb_value_i   (tb_value),
      .now_ns_o     (now_ns),
      .now_frac_o   (now_frac),
      .now_us_o     (now_us),
      .arm_valid_i  (arm_valid),
      .arm_ready_o  (arm_ready),
      .arm_i        (arm),
      .timer_valid_o(timer_valid),
      .timer_ready_i(timer_ready),
      .timer_o      (timer_ev)
  );

  function automatic int unsigned below(input int unsigned n);
    return (n == 0) ? 0 : $urandom % n;
  endfunction

  function automatic bit chance(input int percent);
    return below(100) < percent;
  endfunction

  function automatic bit passed(input logic [US_W-1:0] now, input logic [DL_W-1:0] deadline);
    /*verilator no_inline_task*/
    return DL_W'(DL_W'(now) - deadline) < DL_W'(DL_MOD / 2);
  endfunction

  function automatic int ahead(input logic [US_W-1:0] now, input logic [DL_W-1:0] deadline);
    /*verilator no_inline_task*/
    return int'(DL_W'(deadline - DL_W'(now)));
  endfunction

  int errors = 0;
  int cycle = 0;
  int cycle_limit = 100000;
  string phase;
  string label;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: cycle %0d: %s", cycle, msg);
  endtask

  // Timebase model: nanoseconds and fraction, and the same without the 2^48 wrap
  logic [TS_W+TS_FRAC_W-1:0] acc;
  longint unsigned whole_ns;
  logic [TS_FRAC_W-1:0] whole_frac;
  bit tb_synced = 0;
  int load_cycle = -1000;
  logic [US_W-1:0] us_before_load;
  int us_exact_after = -1;
  int worst_us_settle = -1;
  longint tb_checks = 0;

  // Wheel model
  bit armed[NUM_QP];
  logic [DL_W-1:0] deadline[NUM_QP];
  logic [GEN_W-1:0] gen[NUM_QP];
  logic [GEN_W-1:0] next_gen[NUM_QP];
  int due_cycle[NUM_QP];
  int arm_id[NUM_QP];
  int requests_waiting[NUM_QP];
  longint bucket[DL_MOD][$];
  longint due_order[$];
  logic [US_W-1:0] last_us;

  // Arm requests, the front presented
  request_t requests[$];
  request_t presented;
  bit presenting = 0;
  bit arm_taken = 0;

  // Measurements
  longint arms = 0, disarms = 0, events = 0, late_sum = 0, late_count = 0;
  longint bound_checked = 0;
  int worst_late_cycles = -1;
  int worst_late_cycles_bp = -1;
  int arm_low_run = 0;
  int worst_arm_low = 0;
  bit sweep_done = 0;
  int last_ready_low = -1;
  int present_cycle = -1;
  longint arms_in_pause = 0;
  bit pause = 0;
  bit measure = 0;
  int hold_ready_pct = 100;
  real ns_per_cycle = 3.003003;
  int late_limit_ns = LATE_LIMIT_NS;

  // Arm again while the QP's event waits at the output
  int rearm_qpn = -1;
  logic [GEN_W-1:0] waiting_gen[$];
  bit rearm_first_seen = 0;
  bit rearm_second_seen = 0;

  // Load pattern: CNP-like arms every 56 us, re-arm after each event
  bit load_mode = 0;
  int cnp_us[NUM_QP];
  int load_queue[$];
  int cnp_spacing = 56;
  int k_us = 55;

  task automatic take_arm(input vg_arm_t a);
    int qpn;
    qpn = int'(a.qpn);
    if (armed[qpn] && due_cycle[qpn] >= 0) begin
      if (qpn == rearm_qpn) waiting_gen.push_back(gen[qpn]);
      else fail($sformatf("testbench armed QP %0d while its event was due", qpn));
    end
    if (pause) arms_in_pause++;
    if (a.disarm) begin
      disarms++;
      armed[qpn] = 1'b0;
      arm_id[qpn]++;
      return;
    end
    arms++;
    armed[qpn] = 1'b1;
    deadline[qpn] = a.deadline;
    gen[qpn] = a.gen;
    arm_id[qpn]++;
    if (passed(now_us, a.deadline)) begin
      due_cycle[qpn] = cycle;
      due_order.push_back({32'(qpn), 32'(arm_id[qpn])});
    end else begin
      due_cycle[qpn] = -1;
      bucket[a.deadline].push_back({32'(qpn), 32'(arm_id[qpn])});
    end
  endtask

  task automatic reach_us(input logic [US_W-1:0] us);
    longint entry;
    int qpn;
    while (bucket[DL_W'(us)].size() > 0) begin
      entry = bucket[DL_W'(us)].pop_front();
      qpn   = int'(entry[63:32]);
      if (armed[qpn] && arm_id[qpn] == int'(entry[31:0]) && due_cycle[qpn] < 0) begin
        due_cycle[qpn] = cycle;
        due_order.push_back(entry);
      end
    end
  endtask

  task automatic take_event(input vg_timer_ev_t ev);
    int qpn;
    int late;
    qpn = int'(ev.qpn);
    events++;
    if (qpn >= NUM_QP) begin
      fail($sformatf("timer event for QP %0d out of range", qpn));
      return;
    end
    if (qpn == rearm_qpn && waiting_gen.size() > 0) begin
      if (ev.gen != waiting_gen[0])
        fail($sformatf(
             "waiting timer event of QP %0d with generation %0d, armed with %0d",
             qpn,
             ev.gen,
             waiting_gen[0]
             ));
      void'(waiting_gen.pop_front());
      rearm_first_seen = 1'b1;
      return;
    end
    if (qpn == rearm_qpn && rearm_first_seen) rearm_second_seen = 1'b1;
    if (!armed[qpn]) begin
      fail($sformatf("timer event for QP %0d, which is not armed", qpn));
      return;
    end
    if (due_cycle[qpn] < 0) begin
      fail(
          $sformatf(
          "timer event for QP %0d at now_us %0d before its deadline %0d", qpn, now_us, deadline[qpn]
          ));
      return;
    end
    if (ev.gen != gen[qpn])
      fail($sformatf(
           "timer event for QP %0d with generation %0d, armed with %0d", qpn, ev.gen, gen[qpn]));
    late = present_cycle - due_cycle[qpn];
    if (measure) begin
      late_sum += late;
      late_count++;
      if (last_ready_low < due_cycle[qpn]) begin
        bound_checked++;
        if (late > worst_late_cycles) worst_late_cycles = late;
        if (real'(late) * ns_per_cycle > real'(late_limit_ns))
          fail($sformatf("timer event for QP %0d came %0d cycles after its deadline", qpn, late));
      end else if (late > worst_late_cycles_bp) worst_late_cycles_bp = late;
    end
    armed[qpn] = 1'b0;
    arm_id[qpn]++;
    if (load_mode) push_request(qpn, 1'b0, DL_W'(now_us + US_W'(k_us)));
  endtask

  // Due nodes with no event past the bound, while the output was open
  task automatic check_overdue();
    longint entry;
    int qpn;
    while (due_order.size() > 0) begin
      entry = due_order[0];
      qpn   = int'(entry[63:32]);
      if (!armed[qpn] || arm_id[qpn] != int'(entry[31:0])) begin
        void'(due_order.pop_front());
        continue;
      end
      if (last_ready_low < due_cycle[qpn] &&
          real'(cycle - due_cycle[qpn]) * ns_per_cycle > real'(late_limit_ns + 1000)) begin
        fail($sformatf(
             "no timer event for QP %0d %0d cycles after its deadline %0d",
             qpn,
             cycle - due_cycle[qpn],
             deadline[qpn]
             ));
        void'(due_order.pop_front());
        continue;
      end
      break;
    end
  endtask

  task automatic push_request(input int qpn, input bit disarm, input logic [DL_W-1:0] at);
    request_t r;
    r.disarm = disarm;
    r.qpn = QPN_W'(qpn);
    r.gen = next_gen[qpn];
    r.deadline = at;
    requests.push_back(r);
    requests_waiting[qpn]++;
  endtask

  // A node that is due, or nearly so, is left alone until its event is out, so that every
  // event belongs to exactly one arm
  function automatic bit safe(input int qpn);
    if (qpn == rearm_qpn) return 1'b1;
    if (!armed[qpn]) return 1'b1;
    if (due_cycle[qpn] >= 0) return 1'b0;
    return ahead(now_us, deadline[qpn]) >= SAFE_AHEAD_US;
  endfunction

  // Monitor
  bit timer_wait = 0;
  vg_timer_ev_t timer_prev;

  always @(posedge clk) begin
    logic [TS_W+TS_FRAC_W-1:0] seen;
    longint unsigned want_us;
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d in phase %s", cycle, phase);
      $finish;
    end
    if (rst_n) begin
      // Timebase
      seen = {now_ns, now_frac};
      if (!tb_synced) begin
        acc = seen;
        whole_ns = 64'(now_ns);
        whole_frac = now_frac;
        tb_synced = 1'b1;
        if (seen !== '0) fail($sformatf("timebase starts at %0d ns after reset", now_ns));
      end else if (seen !== acc) begin
        fail($sformatf(
             "timebase %0d ns + %0d, expected %0d ns + %0d",
             now_ns,
             now_frac,
             acc[TS_FRAC_W+:TS_W],
             acc[TS_FRAC_W-1:0]
             ));
        acc = seen;
      end
      want_us = whole_ns / 1000;
      tb_checks++;
      if (cycle - load_cycle > LOAD_SETTLE) begin
        if (now_us !== US_W'(want_us))
          fail($sformatf("now_us %0d, expected %0d at %0d ns", now_us, want_us, whole_ns));
      end else if (now_us !== us_before_load && 64'(now_us) > want_us)
        fail($sformatf("now_us %0d ahead of %0d after a load", now_us, want_us));
      else if (now_us === US_W'(want_us) && us_exact_after < 0) begin
        us_exact_after = cycle - load_cycle;
        if (us_exact_after > worst_us_settle) worst_us_settle = us_exact_after;
      end

      // Wheel time, one microsecond at a time outside loads
      if (now_us != last_us) begin
        if (cycle - load_cycle > LOAD_SETTLE && now_us != last_us + 1)
          fail($sformatf("now_us went from %0d to %0d", last_us, now_us));
        if (now_us - last_us <= US_W'(DL_MOD))
          for (logic [US_W-1:0] u = last_us + 1; u != now_us + 1; u++) reach_us(u);
        last_us = now_us;
      end

      // Arms
      if (arm_ready) begin
        if (!sweep_done) $display("arm_ready_o first high at cycle %0d", cycle);
        sweep_done  = 1'b1;
        arm_low_run = 0;
      end else if (sweep_done) begin
        arm_low_run++;
        if (arm_low_run > worst_arm_low) worst_arm_low = arm_low_run;
        if (arm_low_run == ARM_STALL_LIMIT + 1)
          fail($sformatf("arm_ready_o low for more than %0d cycles", ARM_STALL_LIMIT));
      end
      if (arm_valid && arm_ready) begin
        take_arm(arm);
        arm_taken = 1'b1;
      end

      // Timer events, held until taken
      if (timer_wait && (!timer_valid || timer_ev !== timer_prev))
        fail("timer_o changed before it was taken");
      if (timer_valid && !timer_wait) present_cycle = cycle;
      if (!timer_ready) last_ready_low = cycle;
      if (timer_valid && timer_ready) take_event(timer_ev);
      timer_wait = timer_valid && !timer_ready;
      timer_prev = timer_ev;
      if (cycle % 16 == 0) check_overdue();

      // Timebase model moves with this edge
      if (tb_load) begin
        acc = {tb_value, TS_FRAC_W'(0)};
        whole_ns = 64'(tb_value);
        whole_frac = '0;
        load_cycle = cycle;
        us_before_load = now_us;
        us_exact_after = -1;
      end else begin
        acc = acc + (TS_W + TS_FRAC_W)'(glob.tb_inc);
        {whole_ns, whole_frac} = {whole_ns, whole_frac} + (64 + TS_FRAC_W)'(glob.tb_inc);
      end
    end
  end

  // Stimulus: arms from the request queue, load pattern, output readiness
  always @(negedge clk) begin
    int found;
    int qpn;
    bit blocked[int];
    if (rst_n) begin
      if (load_mode) load_arms();
      if (presenting && !arm_taken) begin
        arm_valid <= 1'b1;
      end else begin
        presenting = 0;
        found = -1;
        blocked.delete();
        for (int i = 0; i < SCAN && i < requests.size(); i++) begin
          qpn = int'(requests[i].qpn);
          if (!blocked.exists(qpn) && safe(qpn)) begin
            found = i;
            break;
          end
          blocked[qpn] = 1'b1;
        end
        if (found >= 0) begin
          presented = requests[found];
          requests.delete(found);
          requests_waiting[presented.qpn]--;
          presenting = 1;
          arm_valid <= 1'b1;
          arm <= vg_arm_t'({presented.disarm, presented.qpn, presented.gen, presented.deadline});
        end else begin
          arm_valid <= 1'b0;
          arm <= vg_arm_t'($urandom);
        end
      end
      arm_taken = 1'b0;
      timer_ready <= chance(hold_ready_pct);
    end
  end

  task automatic load_arms();
    int qpn;
    for (int i = 0; i < 4; i++) begin
      if (load_queue.size() == 0) return;
      qpn = load_queue[0];
      if (cnp_us[qpn] > int'(now_us)) return;
      void'(load_queue.pop_front());
      push_request(qpn, 1'b0, DL_W'(now_us + US_W'(k_us)));
      cnp_us[qpn] += cnp_spacing;
      load_queue.push_back(qpn);
    end
  endtask

  task automatic step();
    @(negedge clk);
    #1;
  endtask

  task automatic steps(input int n);
    repeat (n) step();
  endtask

  task automatic wait_us(input int us);
    logic [US_W-1:0] start;
    start = now_us;
    while (now_us - start < US_W'(us)) step();
  endtask

  // Let every due node fire, then disarm the rest and watch that nothing follows
  task automatic finish_wheel();
    int start;
    load_mode = 0;
    hold_ready_pct = 100;
    start = cycle;
    while (requests.size() > 0 && cycle - start < 200000) step();
    wait_us(8);
    for (int qpn = 0; qpn < NUM_QP; qpn++) if (armed[qpn]) push_request(qpn, 1'b1, '0);
    while (requests.size() > 0 && cycle - start < 400000) step();
    if (requests.size() > 0) fail($sformatf("%0d arms never became safe to send", requests.size()));
    wait_us(12);
    for (int qpn = 0; qpn < NUM_QP; qpn++)
      if (armed[qpn])
        fail($sformatf("QP %0d still armed at deadline %0d, now_us %0d", qpn, deadline[qpn], now_us
             ));
  endtask

  // Random arms, later and earlier re-arms and disarms over every QP. Time runs at 50 ns a
  // cycle to reach far deadlines, so a burst can exceed one operation per cycle in a
  // microsecond and only loss is bounded here.
  task automatic run_random();
    int qpn;
    int span;
    logic [DL_W-1:0] at;
    glob.tb_inc <= INC_FAST;
    ns_per_cycle  = 50.0;
    late_limit_ns = LOST_LIMIT_NS;
    steps(4);

    // A QP armed again while its event waits gets a second event at the new deadline
    rearm_qpn = 5 % NUM_QP;
    hold_ready_pct = 0;
    push_request(rearm_qpn, 1'b0, DL_W'(now_us));
    while (!(timer_valid && int'(timer_ev.qpn) == rearm_qpn)) step();
    steps(20);
    push_request(rearm_qpn, 1'b0, DL_W'(now_us + 5));
    steps(20);
    hold_ready_pct = 100;
    wait_us(12);
    if (!rearm_first_seen || !rearm_second_seen)
      fail($sformatf(
           "QP armed again while its event waited: first event %0d, second event %0d",
           rearm_first_seen,
           rearm_second_seen
           ));
    rearm_qpn = -1;

    measure   = 1;
    for (int i = 0; i < 150000; i++) begin
      if (i == 60000) begin
        pause = 1;
        hold_ready_pct = 0;
      end
      if (i == 64000) begin
        pause = 0;
        hold_ready_pct = 100;
      end
      if (i >= 90000 && i < 110000) hold_ready_pct = 70;
      if (i == 110000) hold_ready_pct = 100;
      if (requests.size() < 16 && chance(60)) begin
        qpn = below(NUM_QP);
        if (requests_waiting[qpn] == 0) begin
          if (chance(3)) next_gen[qpn] = next_gen[qpn] + 1'b1;
          if (!armed[qpn]) begin
            span = chance(75) ? 1 + below(100) : chance(70) ? 100 + below(3996) : 0;
            at   = DL_W'(now_us + US_W'(span));
            if (span == 0 && chance(50)) at = DL_W'(now_us - US_W'(below(50)));
            push_request(qpn, 1'b0, at);
          end else if (chance(40)) begin
            span = ahead(now_us, deadline[qpn]) + 1 + below(300);
            if (span > DL_MOD / 2 - 1) span = DL_MOD / 2 - 1;
            push_request(qpn, 1'b0, DL_W'(now_us + US_W'(span)));
          end else if (chance(50)) begin
            span = below(ahead(now_us, deadline[qpn]));
            push_request(qpn, 1'b0, DL_W'(now_us + US_W'(span)));
          end else push_request(qpn, 1'b1, '0);
        end
      end
      step();
    end
    measure = 0;
    finish_wheel();
  endtask

  // The specification's timer load: every QP, K = T = 55 us, a CNP every 56 us
  task automatic run_load();
    int order[$];
    glob.tb_inc <= TB_INC_333MHZ;
    ns_per_cycle = 3.003003;
    steps(4);
    for (int qpn = 0; qpn < NUM_QP; qpn++) begin
      cnp_us[qpn] = int'(now_us) + 1 + int'(below(cnp_spacing));
      order.push_back(qpn);
    end
    order.sort() with (cnp_us[item]);
    foreach (order[i]) load_queue.push_back(order[i]);
    load_mode = 1;
    wait_us(2 * cnp_spacing);
    measure = 1;
    wait_us(400);
    measure = 0;
    $display(
        "MEASURED: twheel %s, timer_ready_i high: worst lateness %.2f us, mean %.2f us over %0d events",
        label, real'(worst_late_cycles) * ns_per_cycle / 1000.0,
        real'(late_sum) * ns_per_cycle / 1000.0 / real'(late_count), late_count);
    late_sum = 0;
    late_count = 0;
    hold_ready_pct = 90;
    measure = 1;
    wait_us(200);
    measure = 0;
    $display(
        "MEASURED: twheel %s, timer_ready_i high 9 cycles in 10: worst lateness %.2f us, mean %.2f us over %0d events",
        label, real'(worst_late_cycles_bp) * ns_per_cycle / 1000.0,
        real'(late_sum) * ns_per_cycle / 1000.0 / real'(late_count), late_count);
    finish_wheel();
  endtask

  // Arms at one per cycle into bank 0 while a few QPs of the same bank fall due. The flooding
  // QPs are moved later before they fall due, so their nodes surface and are linked again. In
  // the second half half of the moves are earlier, which unlinks the node and relinks it.
  task automatic run_flood();
    int flood_qps;
    int flood_next;
    int victims[$];
    int qpn;
    int start_cycle;
    int start_arms;
    int flood_cycles;
    longint flood_arms;
    glob.tb_inc <= TB_INC_333MHZ;
    ns_per_cycle = 3.003003;
    // Above one operation per cycle in a bank the specification's bound is the walk share's
    late_limit_ns = LATE_LIMIT_NS + int'(real'(12 * NUM_QP / int'(CFG.wheel_banks) + 2 * NUM_QP) *
                                         ns_per_cycle);
    steps(4);
    flood_qps = NUM_QP / int'(CFG.wheel_banks) - 16;
    if (flood_qps > 512) flood_qps = 512;
    if (flood_qps < 16) begin
      fail("the flood needs at least 32 QPs in a bank");
      return;
    end
    for (int i = 0; i < 8 && flood_qps + i < NUM_QP / int'(CFG.wheel_banks); i++)
      victims.push_back((flood_qps + i) * int'(CFG.wheel_banks));
    flood_next = 0;
    measure = 1;
    start_cycle = cycle;
    start_arms = int'(arms);
    while (cycle - start_cycle < 200 * 333) begin
      while (requests.size() < 8) begin
        qpn = flood_next * int'(CFG.wheel_banks);
        flood_next = (flood_next + 1) % flood_qps;
        if (cycle - start_cycle < 100 * 333 || chance(50))
          push_request(qpn, 1'b0, DL_W'(now_us + US_W'(30)));
        else push_request(qpn, 1'b0, DL_W'(now_us + US_W'(5 + below(20))));
      end
      if ((cycle - start_cycle) % 1000 == 0)
        foreach (victims[i])
        if (!armed[victims[i]] && requests_waiting[victims[i]] == 0)
          push_request(victims[i], 1'b0, DL_W'(now_us + US_W'(3)));
      step();
    end
    measure = 0;
    flood_cycles = cycle - start_cycle;
    flood_arms = arms - longint'(start_arms);
    $display(
        "MEASURED: twheel %s, arms into one bank: %0d arms in %0d cycles (%.3f per cycle), worst lateness %.2f us over %0d events (limit %.1f us)",
        label, flood_arms, flood_cycles, real'(flood_arms) / real'(flood_cycles),
        real'(worst_late_cycles) * ns_per_cycle / 1000.0, late_count,
        real'(late_limit_ns) / 1000.0);
    if (late_count == 0) fail("no timer event while arms flooded the bank");
    finish_wheel();
  endtask

  // Increments and loads, near the wrap and near microsecond edges
  task automatic run_timebase();
    logic [TB_INC_W-1:0] incs[5];
    logic [TS_W-1:0] values[5];
    incs   = '{TB_INC_333MHZ, 32'd1 << 24, 32'h6480_0000, 32'hFFFF_FFFF, 32'h0080_0001};
    values = '{48'hFFFF_FFFF_F000, 48'd999, 48'd123_456_789_999, 48'h8000_0000_0000, 48'd0};
    steps(3000);
    for (int i = 0; i < 5; i++) begin
      glob.tb_inc <= incs[i];
      steps(1000 + below(1000));
      tb_load  <= 1'b1;
      tb_value <= values[i];
      step();
      tb_load  <= 1'b0;
      tb_value <= 48'(longint'({$urandom, $urandom}));
      steps(3000);
    end
    for (int i = 0; i < 10; i++) begin
      glob.tb_inc <= 32'(1 + below(32'hFFFF_FFFE));
      tb_load <= 1'b1;
      tb_value <= 48'(longint'({$urandom, $urandom}));
      step();
      tb_load <= 1'b0;
      steps(200 + below(2000));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("phase=%s", phase)) phase = "random";
    void'($urandom(seed));
    label = $sformatf("%s, %0d QPs", phase, NUM_QP);

    glob = GLOB_PARAM_RESET;
    tb_load = 1'b0;
    tb_value = '0;
    arm_valid = 1'b0;
    arm = '0;
    timer_ready = 1'b1;
    last_us = '0;
    us_before_load = '0;
    for (int qpn = 0; qpn < NUM_QP; qpn++) begin
      armed[qpn] = 1'b0;
      gen[qpn] = '0;
      next_gen[qpn] = GEN_W'(qpn);
      due_cycle[qpn] = -1;
      arm_id[qpn] = 0;
      requests_waiting[qpn] = 0;
    end

    repeat (5) begin
      @(negedge clk);
      if (timer_valid !== 1'b0) fail("timer_valid_o not low in reset");
      if (arm_ready !== 1'b0) fail("arm_ready_o not low in reset");
    end
    rst_n = 1'b1;
    $display("phase %s, %0d QPs, %0d banks", phase, NUM_QP, CFG.wheel_banks);

    case (phase)
      "timebase": begin
        cycle_limit = 200_000;
        run_timebase();
      end
      "load": begin
        cycle_limit = 600_000;
        while (!sweep_done) step();
        run_load();
      end
      "flood": begin
        cycle_limit = 600_000;
        while (!sweep_done) step();
        run_flood();
      end
      default: begin
        cycle_limit = 900_000;
        while (!sweep_done) step();
        run_random();
      end
    endcase

    $display("%0d arms, %0d disarms, %0d timer events, %0d timebase cycles checked", arms, disarms,
             events, tb_checks);
    if (phase != "timebase" && events == 0) fail("no timer event checked");
    if (worst_us_settle >= 0)
      $display(
          "MEASURED: twheel %s now_us exact %0d cycles after a load (limit %0d)",
          label,
          worst_us_settle,
          LOAD_SETTLE
      );
    if (phase == "random") begin
      $display(
          "MEASURED: twheel %s at 50 ns a cycle, timer_ready_i high: worst lateness %0d cycles (%.2f us) over %0d events",
          label, worst_late_cycles, real'(worst_late_cycles) * ns_per_cycle / 1000.0,
          bound_checked);
      $display("MEASURED: twheel %s, %0d arms accepted while timer_o was held for 4,000 cycles",
               label, arms_in_pause);
      if (arms_in_pause == 0) fail("no arm accepted while timer_o was held");
    end
    if (phase != "timebase")
      $display(
          "MEASURED: twheel %s longest arm_ready_o low %0d cycles (limit %0d)",
          label,
          worst_arm_low,
          ARM_STALL_LIMIT
      );
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
