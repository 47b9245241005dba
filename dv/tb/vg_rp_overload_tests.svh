// Reaction-point tests above the event pipeline's capacity: timer events held back for more
// than 4,096 us, and byte events held back while their QP takes CNPs

class vg_rp_overload_tests extends vg_rp_defect_tests;

  // The lateness the test must exceed, half the range of the earlier 13-bit deadline
  localparam int unsigned DEADLINE_HALF_US = 4096;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_extra(string name);
    case (name)
      "rp_timer_late": test_timer_late();
      "rp_byte_alias_overload": test_byte_alias_overload();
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
    late_max = TIMER_LATE_US +
        int'($ceil(real'(late_cycles) * real'(LATE_TB_INC) / 16_777_216.0 / 1000.0));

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
    $display(
        "MEASURED: RX_CNP_OVERFLOW %0d of %0d CNPs, lateness bound %0d us at %0.3f ns per cycle",
        overflow, cnps_driven, late_max, real'(LATE_TB_INC) / 16_777_216.0);
    expect_value("cnp_records", cnps_driven - overflow);
    option($sformatf("late_limit %0d", late_max + RECORD_SLACK_US));
    option($sformatf("late_over %0d %0d", DEADLINE_HALF_US, LATE_EVENTS_NEEDED));
    option("min_records 25000");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Byte events held back while their QP takes CNPs, in the two cases where the specification
  // still allows a 16-CNP wait. B is 64 and 32 filler QPs send a 64-byte completion whenever
  // the port has taken the last, so the byte counter's queue stays full. Commits are written
  // back to back throughout. Each round fills the CNP FIFO with a CNP in nearly every cycle,
  // then thins the stream to 35% so that the FIFO drains while byte heads still wait behind
  // CNPs. The stream goes to half of the fillers, so urgent byte events meet CNPs of their
  // own QP at the FIFO's head. A target QP takes a CNP every 16 cycles from 320 cycles
  // before the end of the fill to 320 after, and sends one completion at a moving point near
  // that end. Every byte event must be discarded if a CNP of its QP is applied while it
  // waits, and the 16th such CNP is the epoch alias.
  localparam int unsigned ALIAS_SPACING = 16;
  localparam int unsigned ALIAS_FILL = 700;
  localparam int unsigned ALIAS_THIN = 300;
  localparam int unsigned ALIAS_QUIET = 500;
  localparam int unsigned ALIAS_THIN_PCT = 35;
  localparam int unsigned ALIAS_LEAD = 320;

  task automatic test_byte_alias_overload();
    localparam int unsigned FILLERS = 32;
    int unsigned fillers[$], stream[$], targets[$];
    int unsigned rounds = 48;
    int unsigned commits = 0, refused = 0;
    int unsigned next_stream = 0, next_filler = 0;
    longint unsigned overflow;
    bit stop = 1'b0;
    void'($value$plusargs("rounds=%d", rounds));
    bring_up();
    set_class(1, params(4095, 4095, 64));
    commit();
    create_qps(100, FILLERS, 1, fillers);
    create_qps(200, rounds, 1, targets);
    for (int unsigned f = 0; f < FILLERS / 2; f++) stream.push_back(fillers[f]);
    env.wait_cycles(200);
    log_cpl = 1'b1;
    count_cpl_ready = 1'b1;

    fork
      // The next commit goes in as soon as the last one is done
      while (!stop) begin
        logic [1:0] resp;
        bit ok;
        axi.write_raw(regs.COMMIT, 32'h1, 4'hf, resp, ok);
        if (ok && resp == 2'b00) commits++;
        else refused++;
      end

      while (!stop) begin
        @(posedge vif.clk);
        if (env.tp.cpl_q.size() < 2) begin
          send_completion(fillers[next_filler], 64);
          next_filler = (next_filler + 1) % FILLERS;
        end
      end

      // The stream leaves the two cycles before each target CNP free, so that the target's
      // CNP finds room in a full FIFO
      begin
        for (int unsigned k = 0; k < rounds; k++) begin
          int unsigned completion_at = ALIAS_FILL + (k * 5) % 120;
          int unsigned train_at = ALIAS_FILL - ALIAS_LEAD;
          for (int unsigned i = 0; i < ALIAS_FILL + ALIAS_THIN + ALIAS_QUIET; i++) begin
            int unsigned pct = i < completion_at ? 100 : i < completion_at + ALIAS_THIN ?
                ALIAS_THIN_PCT : 0;
            @(posedge vif.clk);
            if (i >= train_at && i < train_at + 2 * ALIAS_LEAD && i % ALIAS_SPACING == 0)
              send_cnp(targets[k]);
            else if (i % ALIAS_SPACING < ALIAS_SPACING - 2 && $urandom_range(99, 0) < pct) begin
              send_cnp(stream[next_stream]);
              next_stream = (next_stream + 1) % stream.size();
            end
            if (i == completion_at) send_completion(targets[k], 64);
          end
          st.progress();
        end
        stop = 1'b1;
      end
    join
    wait_rx_drained();
    count_cpl_ready = 1'b0;
    env.wait_cycles(2000);
    read_drop(vg_pkg::PD_RX_CNP_OVERFLOW, overflow);
    $display(
        "MEASURED: %0d commits done back to back (%0d writes refused while busy), RX_CNP_OVERFLOW %0d of %0d CNPs",
        commits, refused, overflow, cnps_driven);
    $display("MEASURED: %0d completions accepted, cpl_ready_o low in %0d of %0d cycles",
             cpl_accepted, cpl_low_cycles, ready_cycles);
    if (overflow == 0) st.error("no CNP dropped, so the CNP FIFO never filled");
    expect_value("cnp_records", cnps_driven - overflow);
    option($sformatf("byte_stale %0d", ALIAS_SPACING));
    option($sformatf("min_records %0d", rounds * 2 * ALIAS_LEAD / ALIAS_SPACING));
  endtask
endclass
