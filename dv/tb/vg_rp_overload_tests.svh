// Reaction-point tests above the event pipeline's capacity

class vg_rp_overload_tests extends vg_rp_defect_tests;

  // Deadlines compare modulo 8,192 us, so this is the oldest deadline the compare still sees
  localparam int unsigned DEADLINE_HALF_US = 4096;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_extra(string name);
    case (name)
      "rp_timer_late": test_timer_late();
      default: super.run_extra(name);
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // The timebase runs at 255 ns per cycle, so 4,096 us pass in about 16,000 cycles. A CNP in
  // every cycle, spread over 64 QPs, keeps the CNP FIFO at least half full, so a due timer
  // event is issued only once in 1,025 cycles. Twenty probe QPs with 20 us timers then wait
  // about 20,000 cycles (5.2 ms) for each timer event, and every event that comes more than
  // 4,096 us after its deadline must still apply its decay and its increase.
  localparam logic [31:0] LATE_TB_INC = 32'hFF00_0000;
  localparam int unsigned LATE_STREAM_CYCLES = 30_000;
  localparam int unsigned LATE_EVENTS_NEEDED = 5;

  task automatic test_timer_late();
    localparam int unsigned STREAM_QPS = 64;
    localparam int unsigned PROBES = 20;
    int unsigned stream[$], probes[$];
    longint unsigned overflow, late_cycles;
    int unsigned late_max;
    bring_up();
    env.write_shadow(regs.TB_INC, LATE_TB_INC);
    set_class(1, params(4095, 4095));
    set_class(2, params(20, 20));
    commit();
    create_qps(0, STREAM_QPS, 1, stream);
    create_qps(1000, PROBES, 2, probes);
    env.wait_cycles(200);

    // L_max of the specification at this timebase
    late_cycles = 2080 * longint'(st.num_qp) + 12 * longint'(st.num_qp) / WHEEL_BANKS;
    late_max = TIMER_LATE_US + int'($ceil(real'(late_cycles) * real'(LATE_TB_INC) / 16_777_216.0
                                          / 1000.0));

    // Probes fall due about 80 cycles into the stream and keep falling due behind it
    foreach (probes[i]) send_cnp(probes[i]);
    for (int unsigned i = 0; i < LATE_STREAM_CYCLES; i++) begin
      @(posedge vif.clk);
      send_cnp(stream[i%STREAM_QPS]);
      if (i % 20_000 == 0) st.progress();
    end
    wait_rx_drained();
    idle(20_000);
    read_drop(vg_pkg::PD_RX_CNP_OVERFLOW, overflow);
    $display("MEASURED: RX_CNP_OVERFLOW %0d of %0d CNPs, lateness bound %0d us at %0.3f ns per cycle",
             overflow, cnps_driven, late_max, real'(LATE_TB_INC) / 16_777_216.0);
    expect_value("cnp_records", cnps_driven - overflow);
    option($sformatf("late_limit %0d", late_max + RECORD_SLACK_US));
    option($sformatf("late_over %0d %0d", DEADLINE_HALF_US, LATE_EVENTS_NEEDED));
    option("min_records 25000");
  endtask
endclass
