// Reaction-point tests for byte epochs over many CNPs and for timers under same-QP and
// single-bank streams and under a CNP stream that holds them back for milliseconds

class vg_rp_defect_tests extends vg_rp_tests;

  // Timer events reach the event pipeline at most this long after their deadline while no
  // wheel bank has more than one operation per cycle
  localparam int unsigned TIMER_LATE_US = 4;

  // Under any load a timer event is applied at most 4 us plus a number of cycles per QP
  // (2,080, or 48 while the CNP event FIFO stays less than half full) and 12 cycles per QP
  // of one bank after its deadline (four banks at full size)
  localparam int unsigned LATE_CYCLES_PER_QP = 2080;
  localparam int unsigned LATE_CYCLES_PER_QP_LOW = 48;
  localparam int unsigned WHEEL_BANKS = 4;

  // The trace's now_us can move on by one microsecond inside the pipeline
  localparam int unsigned RECORD_SLACK_US = 1;

  // Completions stay this far from their QP's CNPs, so the epoch they count under is known
  localparam int unsigned GUARD = 64;

  function new(vg_env env);
    super.new(env);
  endfunction

  function int unsigned timer_late_max_us(int unsigned per_qp = LATE_CYCLES_PER_QP);
    longint unsigned cycles = longint'(per_qp) * st.num_qp + 12 * longint'(st.num_qp) / WHEEL_BANKS;
    return TIMER_LATE_US + int'($ceil(real'(cycles) * 50_381_707.0 / 16_777_216.0 / 1000.0));
  endfunction

  task automatic run_extra(string name);
    case (name)
      "rp_epoch_alias": test_epoch_alias();
      "rp_timer_same_qp": test_timer_same_qp();
      "rp_timer_bank_arms": test_timer_bank_arms();
      "rp_timer_bank_relinks": test_timer_bank_relinks();
      "rp_timer_backlog": test_timer_backlog();
      default: super.run_extra(name);
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // Bursts of CNPs with no completion in between, each after a count left just short of B.
  // Every burst must restart the count, so the short completion after it gives no byte event.
  task automatic test_epoch_alias();
    localparam int unsigned B = 4096;
    localparam int unsigned SETTLE = 200;
    int unsigned bursts[7] = '{20, 100, 16, 32, 64, 128, 256};
    int unsigned qpns[$];
    vg_pkg::vg_class_param_t p = params(4095, 4095, B);
    bring_up();
    set_class(1, p);
    commit();
    create_qps(60, 1, 1, qpns);
    env.wait_cycles(SETTLE);
    log_cpl = 1'b1;

    foreach (bursts[k]) begin
      send_cnp(60);
      env.wait_cycles(SETTLE);
      send_completion(60, 2000);
      send_completion(60, B - 100 - 2000);
      env.wait_cycles(SETTLE);
      repeat (bursts[k]) begin
        send_cnp(60);
        env.wait_cycles(20);
      end
      env.wait_cycles(SETTLE);
      send_completion(60, 200);
      env.wait_cycles(SETTLE);
      send_completion(60, B);
      env.wait_cycles(SETTLE);
      st.progress();
    end
    wait_rx_drained();
    env.wait_cycles(SETTLE);
    check_no_overflow();
    expect_value("cnp_records", cnps_driven);
    option($sformatf("bytes %0d", GUARD));
    option("min_records 600");
  endtask

  // ---------------------------------------------------------------------------------------------
  // One QP with a byte event every third cycle for 200 us while its 3 us K and 5 us T timers
  // keep falling due
  task automatic test_timer_same_qp();
    int unsigned qpns[$];
    vg_pkg::vg_class_param_t p = params(3, 5, 64);
    p.g_shift = 4;
    bring_up();
    set_class(1, p);
    commit();
    create_qps(40, 2, 1, qpns);
    env.wait_cycles(200);
    log_cpl = 1'b1;

    // QP 41 has no byte stream and shows the timers on time beside it
    send_cnp(40);
    send_cnp(41);
    env.wait_cycles(2 * GUARD);
    for (int unsigned i = 0; i < 200 * US; i++) begin
      @(posedge vif.clk);
      if (i % 3 == 0) send_completion(40, 64);
    end
    wait_rx_drained();
    idle(20 * US);
    check_no_overflow();
    expect_value("cnp_records", cnps_driven);
    option($sformatf("late_limit %0d", TIMER_LATE_US + RECORD_SLACK_US));
    option($sformatf("bytes %0d", GUARD));
    option("min_records 20000");
  endtask

  // ---------------------------------------------------------------------------------------------
  // A CNP in every cycle for 200 us, all for QPs of wheel bank 0, so that bank takes an arm in
  // every cycle and the event pipeline has no cycle left over. Probe QPs in banks 0 and 1 have
  // 3 and 5 us timers running throughout. The CNP event FIFO can then fill, so only the
  // bound for any load holds, and CNPs may be dropped, though not in the stream's first
  // 32,000 cycles.
  localparam int unsigned NO_DROP_CYCLES = 32_000;

  task automatic test_timer_bank_arms();
    localparam int unsigned STREAM_QPS = 64;
    int unsigned stream[$], probes[$];
    longint unsigned early_overflow, overflow, snapshot_at, stream_start;
    int unsigned late_max = timer_late_max_us();
    vg_pkg::vg_class_param_t p = params(100, 100);
    bring_up();
    set_class(1, p);
    p = params(3, 5);
    p.g_shift = 4;
    set_class(2, p);
    commit();
    for (int unsigned k = 0; k < STREAM_QPS; k++) begin
      env.create(4 * k, 1);
      stream.push_back(4 * k);
    end
    for (int unsigned k = 0; k < 8; k++) begin
      env.create(1000 + 4 * k, 2);
      env.create(1001 + 4 * k, 2);
      probes.push_back(1000 + 4 * k);
      probes.push_back(1001 + 4 * k);
    end
    env.wait_cycles(200);

    foreach (probes[i]) send_cnp(probes[i]);
    wait_rx_drained();
    env.wait_cycles(10 * US);
    stream_start = vif.cycle + 1;
    fork
      for (int unsigned i = 0; i < 200 * US; i++) begin
        @(posedge vif.clk);
        send_cnp(stream[i%STREAM_QPS]);
      end
      begin
        env.wait_cycles(NO_DROP_CYCLES - 2000);
        read_drop(vg_pkg::PD_RX_CNP_OVERFLOW, early_overflow);
        snapshot_at = env.cmd_start;
      end
    join
    wait_rx_drained();
    idle(30 * US);
    read_drop(vg_pkg::PD_RX_CNP_OVERFLOW, overflow);
    $display(
        "MEASURED: RX_CNP_OVERFLOW %0d of %0d CNPs, %0d by the snapshot %0d cycles into the stream, lateness bound %0d us",
        overflow, cnps_driven, early_overflow, snapshot_at + 2 - stream_start, late_max);
    if (early_overflow != 0)
      st.error($sformatf(
               "%0d CNPs dropped in the stream's first %0d cycles", early_overflow, NO_DROP_CYCLES
               ));
    expect_value("cnp_records", cnps_driven - overflow);
    option($sformatf("late_limit %0d", late_max + RECORD_SLACK_US));
    option("min_records 60000");
  endtask

  // ---------------------------------------------------------------------------------------------
  // 2,040 QPs of wheel bank 0 take a CNP every other cycle. Whenever their class switches from
  // 2,000 us timers to 50 us timers, each CNP moves its QP's timer earlier, which costs the bank
  // an arm and a relink, so for one pass of the stream the bank has work in every cycle. The
  // bank is then busier than the 4 us bound allows for, but the CNP event FIFO stays nearly
  // empty, so probe QPs in banks 0 and 1 with 3 and 5 us timers are held to the lower of
  // the bounds for any load.
  task automatic test_timer_bank_relinks();
    localparam int unsigned STREAM_QPS = 2040;
    localparam int unsigned PASS_CYCLES = 2 * STREAM_QPS;
    int unsigned stream[$], probes[$];
    bit stop = 1'b0;
    vg_pkg::vg_class_param_t long_timers = params(2000, 2000);
    vg_pkg::vg_class_param_t short_timers = params(50, 50);
    vg_pkg::vg_class_param_t p = params(3, 5);
    p.g_shift = 4;
    bring_up();
    set_class(1, long_timers);
    set_class(2, p);
    commit();
    for (int unsigned k = 0; k < STREAM_QPS; k++) begin
      env.create(4 * k, 1);
      stream.push_back(4 * k);
      if (k % 256 == 0) st.progress();
    end
    for (int unsigned k = 0; k < 8; k++) begin
      env.create(4 * STREAM_QPS + 4 * k, 2);
      env.create(4 * STREAM_QPS + 4 * k + 1, 2);
      probes.push_back(4 * STREAM_QPS + 4 * k);
      probes.push_back(4 * STREAM_QPS + 4 * k + 1);
    end
    env.wait_cycles(200);
    foreach (probes[i]) send_cnp(probes[i]);
    wait_rx_drained();

    fork
      begin
        int unsigned i = 0;
        while (!stop) begin
          @(posedge vif.clk);
          if (i % 2 == 0) send_cnp(stream[(i/2)%STREAM_QPS]);
          i++;
        end
      end
      begin
        // A pass at 2,000 us links every stream QP far ahead, then each switch to 50 us
        // timers is followed by one pass of earlier arms and 60 us at 2,000 us again
        env.wait_cycles(PASS_CYCLES + 200);
        repeat (3) begin
          set_class(1, short_timers);
          commit();
          env.wait_cycles(PASS_CYCLES + 200);
          set_class(1, long_timers);
          commit();
          env.wait_cycles(60 * US);
        end
        stop = 1'b1;
      end
    join
    wait_rx_drained();
    idle(20 * US);
    check_no_overflow();
    expect_value("cnp_records", cnps_driven);
    option($sformatf("late_limit %0d", timer_late_max_us(LATE_CYCLES_PER_QP_LOW) + RECORD_SLACK_US
           ));
    option("min_records 30000");
  endtask

  // ---------------------------------------------------------------------------------------------
  // The timebase at its largest increment (about 256 ns per cycle) and 24 QPs whose 20 us K
  // and T timers fall due together, while a CNP in every cycle for QPs of a class with RP off
  // keeps the CNP event FIFO half full. Timer events then issue once per 1,025 cycles, so each
  // waits behind the other QPs' events and the later ones are applied more than 4,096 us after
  // their deadline. Each must still apply its decay and its increase, once.
  task automatic test_timer_backlog();
    localparam logic [31:0] FAST_TB_INC = 32'hFFFF_FFFF;
    localparam int unsigned TIMER_QPS = 24;
    localparam int unsigned FLOOD_QPS = 32;
    localparam int unsigned FLOOD_CYCLES = 26_000;
    localparam int unsigned LATE_US = 4096;
    localparam int unsigned LATE_EVENTS = 4;
    int unsigned timers[$], flood[$];
    real ns_per_cycle = real'(FAST_TB_INC) / 16_777_216.0;
    longint unsigned bound_cycles = longint'(LATE_CYCLES_PER_QP + 12) * TIMER_QPS;
    int unsigned late_max = TIMER_LATE_US + int'($ceil(real'(bound_cycles) * ns_per_cycle / 1000.0));
    vg_pkg::vg_class_param_t p = params(20, 20);
    p.g_shift = 4;
    bring_up();
    env.write_shadow(regs.TB_INC, FAST_TB_INC);
    set_class(1, p);
    p = params(20, 20);
    p.rp_en = 1'b0;
    set_class(2, p);
    commit();
    create_qps(100, TIMER_QPS, 1, timers);
    create_qps(200, FLOOD_QPS, 2, flood);
    env.wait_cycles(200);

    foreach (timers[i]) send_cnp(timers[i]);
    wait_rx_drained();
    for (int unsigned i = 0; i < FLOOD_CYCLES; i++) begin
      @(posedge vif.clk);
      send_cnp(flood[i%FLOOD_QPS]);
    end
    wait_rx_drained();

    // The timers run on until alpha reaches zero and Rc its maximum, and any timer left
    // overdue at the end was lost
    idle(2 * bound_cycles);
    check_no_overflow();
    expect_value("cnp_records", TIMER_QPS);
    option($sformatf("late_limit %0d", late_max + RECORD_SLACK_US));
    option($sformatf("late_over %0d %0d", LATE_US, LATE_EVENTS));
    option("min_records 2000");
  endtask
endclass
