// Transmit-path tests with alternating packet lengths and late reports

class vg_tx_corr_tests extends vg_tx_pacing_tests;

  localparam int unsigned WIRE_128 = 226;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "tx_alt_alone": test_alt_alone();
      "tx_alt_class": test_alt_class();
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
  // One QP alone in a static class at 400 Gb/s alternates 162- and 226-byte packets. It is
  // due every 1.1 to 1.5 cycles, well inside the four cycles a new head length needs, so a
  // grant can be charged the length before it and corrected by 64 bytes either way. With
  // +report_delay=N every report leaves N cycles after its grant.
  task automatic test_alt_alone();
    localparam int unsigned TC = 3;
    localparam int unsigned QPN = 900;
    int unsigned delay = 0;
    int unsigned qpns[$];
    int unsigned rate;
    longint unsigned first;
    void'($value$plusargs("report_delay=%d", delay));

    bring_up();
    env.tp.report_delay = delay;
    class_ctrl(TC, vg_pkg::MODE_STATIC);
    env.commit_expect(vg_pkg::ST_OK);
    rate = regs.class_params(TC).static_rate;
    if (rate != 400 * GBPS)
      st.error($sformatf("class %0d static rate %0d, not 400 Gb/s", TC, rate));
    create_range(QPN, 1, TC, qpns);
    keep_backlogged(QPN, '{WIRE_64, WIRE_128}, 6);

    env.wait_cycles(5000);
    first = vif.cycle;
    env.tp.adjusted = 0;
    idle_wait(150_000);
    $display("MEASURED: grants charged a length other than the packet sent: %0d of %0d",
             env.tp.adjusted, count_grants(QPN, first, vif.cycle));
    if (delay != 0 && env.tp.adjusted == 0)
      st.error("every head was reported in time, so adj was never used");
    expect_rate($sformatf("400G_162_226_alternating_after_%0d_cycles", delay), QPN, rate, first,
                vif.cycle, $sformatf("%0d,%0d", WIRE_64, WIRE_128));
    expect_departures($sformatf("400G_162_226_alternating_after_%0d_cycles", delay), QPN, rate);
  endtask

  // ---------------------------------------------------------------------------------------------
  // 32 QPs at 12.5 Gb/s share class 0 in DCQCN mode, each alternating 162- and 4,194-byte
  // packets. The next departure after a short packet is 104 ns away, so with reports 60
  // cycles late the long packet is charged 162 bytes and corrected by +4,032, and the short
  // one after it is charged 4,194 bytes and corrected by -4,032.
  task automatic test_alt_class();
    localparam int unsigned QPS = 32;
    localparam int unsigned RATE = 400_000;
    int unsigned delay = 0;
    int unsigned qpns[$];
    longint unsigned first;
    void'($value$plusargs("report_delay=%d", delay));

    bring_up();
    env.tp.report_delay = delay;
    class_ctrl(0, vg_pkg::MODE_DCQCN, 1'b0);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(1200, QPS, 0, qpns);
    foreach (qpns[i]) set_rate(qpns[i], RATE);
    env.wait_cycles(200);
    foreach (qpns[i]) keep_backlogged(qpns[i], '{WIRE_64, WIRE_4K});

    env.wait_cycles(10_000);
    first = vif.cycle;
    env.tp.adjusted = 0;
    idle_wait(150_000);
    $display("MEASURED: grants charged a length other than the packet sent: %0d", env.tp.adjusted);
    if (env.tp.adjusted == 0) st.error("every head was reported in time, so adj was never used");
    foreach (qpns[i]) begin
      string label = $sformatf("12.5G_162_4194_alternating_after_%0d_cycles", delay);
      expect_rate(label, qpns[i], RATE, first, vif.cycle, $sformatf("%0d,%0d", WIRE_64, WIRE_4K));
      expect_departures(label, qpns[i], RATE);
    end
  endtask
endclass
