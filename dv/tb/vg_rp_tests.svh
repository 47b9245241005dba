// Reaction-point tests, checked afterwards by replaying the event trace through the model

class vg_rp_tests;
  vg_env env;
  vg_tb_state st;
  vg_reg_model regs;
  vg_axil_driver axi;
  virtual vg_tb_if vif;

  // Timebase microseconds and the spacings used below, in cycles
  localparam int unsigned US = 333;
  localparam int unsigned LOAD_SPACING = 18_648;
  localparam int unsigned BYTE_SPACING = 16_650;

  int trace_fd;
  int stim_fd;
  int setup_fd;
  int unsigned phase;

  // Monitor
  bit log_cpl;
  bit count_cpl_ready;
  longint unsigned cnps_driven;
  longint unsigned cnp_records;
  longint unsigned event_records;
  longint unsigned op_records;
  longint unsigned cpl_accepted;
  longint unsigned cpl_low_cycles;
  longint unsigned cpl_wait_cycles;
  longint unsigned ready_cycles;
  vg_pkg::vg_rp_ctx_t last_ctx[int];

  // QPs the random traffic leaves alone while a command works on them
  bit busy[int];

  function new(vg_env env);
    this.env = env;
    st = env.st;
    regs = env.regs;
    axi = env.axi;
    vif = env.vif;
  endfunction

  task automatic run(string name, output bit handled);
    handled = name.len() > 3 && name.substr(0, 2) == "rp_";
    if (!handled) return;
    trace_fd = $fopen("rp_trace.txt", "w");
    stim_fd  = $fopen("rp_stim.txt", "w");
    setup_fd = $fopen("rp_setup.txt", "w");
    if (trace_fd == 0 || stim_fd == 0 || setup_fd == 0) begin
      st.error("cannot open the trace files");
      return;
    end
    fork
      monitor();
    join_none

    case (name)
      "rp_directed": test_directed();
      "rp_random": test_random();
      "rp_accuracy": test_accuracy();
      "rp_same_qp": test_same_qp();
      "rp_min_rate": test_min_rate();
      "rp_param_change": test_param_change();
      "rp_timebase_wrap": test_timebase_wrap();
      "rp_load": test_load();
      "rp_storm": test_storm();
      "rp_cnp_commit": test_cnp_commit();
      "rp_bytes": test_bytes();
      default: run_extra(name);
    endcase

    env.wait_cycles(50);
    $fdisplay(setup_fd, "expect done 1");
    $fclose(trace_fd);
    $fclose(stim_fd);
    $fclose(setup_fd);
    trace_fd = 0;
    stim_fd  = 0;
    setup_fd = 0;
  endtask

  virtual task automatic run_extra(string name);
    st.error($sformatf("unknown reaction-point test '%s'", name));
  endtask

  task automatic monitor();
    forever begin
      @(posedge vif.clk);
      if (vif.blk_rst_n !== 1'b1) continue;
      if (vif.trace_valid) begin
        vg_pkg::vg_trace_t t = vif.trace;
        if (trace_fd != 0) $fdisplay(trace_fd, "%0d %h", vif.cycle, t);
        if (!t.cfg) begin
          event_records++;
          if (t.op != 0) op_records++;
          if (t.op.cnp) cnp_records++;
        end
        last_ctx[t.qpn] = t.ctx;
      end
      if (vif.rx_valid && vif.rx.cnp) begin
        cnps_driven++;
        if (stim_fd != 0) $fdisplay(stim_fd, "cnp %0d %0d", vif.cycle, vif.rx.qpn);
      end
      if (vif.cpl_valid && vif.cpl_ready) begin
        cpl_accepted++;
        if (log_cpl && stim_fd != 0)
          $fdisplay(stim_fd, "cpl %0d %0d %0d", vif.cycle, vif.cpl.qpn, vif.cpl.bytes);
      end
      if (count_cpl_ready) begin
        ready_cycles++;
        if (!vif.cpl_ready) cpl_low_cycles++;
        if (vif.cpl_valid && !vif.cpl_ready) cpl_wait_cycles++;
      end
    end
  endtask

  // Setup file for the trace replay
  function void option(string text);
    $fdisplay(setup_fd, "option %s", text);
  endfunction

  function void expect_value(string name, longint value);
    $fdisplay(setup_fd, "expect %s %0d", name, value);
  endfunction

  function void write_phase();
    for (int c = 0; c < 8; c++) begin
      vg_pkg::vg_class_param_t p = regs.class_params(c);
      $fwrite(setup_fd, "phase %0d class %0d mode=%0d rp_en=%0d np_en=%0d hai_en=%0d ", phase, c,
              p.mode, p.rp_en, p.np_en, p.hai_en);
      $fwrite(setup_fd, "tgt_clamp=%0d g_shift=%0d f_rounds=%0d k_us=%0d t_us=%0d b_bytes=%0d ",
              p.tgt_clamp, p.g_shift, p.f_rounds, p.k_us, p.t_us, p.b_bytes);
      $fwrite(setup_fd, "r_ai=%0d r_hai=%0d min_rate=%0d max_rate=%0d static_rate=%0d ", p.r_ai,
              p.r_hai, p.min_rate, p.max_rate, p.static_rate);
      $fdisplay(setup_fd, "n_ns=%0d allowance_ns=%0d weight=%0d", p.n_ns, p.allowance_ns, p.weight);
    end
  endfunction

  // Bring-up, parameters and commands
  task automatic bring_up();
    // The first clock edge can come before env.reset() lowers rst_ni, and the random initial
    // state then trips the RTL's assertions, so we lower it 50 ps in, ahead of that edge.
    if ($time == 0) begin
      #0.05;
      vif.rst_n = 1'b0;
    end
    env.reset($urandom_range(8, 1));
    env.wait_init_done();
    phase = 0;
    write_phase();
  endtask

  task automatic set_class(int unsigned c, vg_pkg::vg_class_param_t p);
    logic [31:0] ctrl = {
      p.weight,
      p.f_rounds,
      4'd0,
      p.g_shift,
      p.tgt_clamp,
      p.hai_en,
      p.np_en,
      p.rp_en,
      2'd0,
      2'(p.mode)
    };
    env.write_shadow(regs.class_addr(c, regs.CTRL), ctrl);
    env.write_shadow(regs.class_addr(c, regs.TIMERS), {4'd0, p.t_us, 4'd0, p.k_us});
    env.write_shadow(regs.class_addr(c, regs.B_BYTES), 32'(p.b_bytes));
    env.write_shadow(regs.class_addr(c, regs.R_AI), 32'(p.r_ai));
    env.write_shadow(regs.class_addr(c, regs.R_HAI), 32'(p.r_hai));
    env.write_shadow(regs.class_addr(c, regs.MIN_RATE), 32'(p.min_rate));
    env.write_shadow(regs.class_addr(c, regs.MAX_RATE), 32'(p.max_rate));
    env.write_shadow(regs.class_addr(c, regs.STATIC_RATE), 32'(p.static_rate));
    env.write_shadow(regs.class_addr(c, regs.N_NS), 32'(p.n_ns));
    env.write_shadow(regs.class_addr(c, regs.ALLOWANCE_NS), 32'(p.allowance_ns));
  endtask

  task automatic commit();
    env.commit_expect(vg_pkg::ST_OK);
    phase++;
    $fdisplay(setup_fd, "commit %0d %0d %0d", phase, env.commit_start[$], env.commit_done[$]);
    write_phase();
  endtask

  task automatic create_qps(int unsigned first, int unsigned count, int unsigned tc,
                            ref int unsigned qpns[$]);
    for (int unsigned q = first; q < first + count; q++) begin
      env.create(q, tc);
      qpns.push_back(q);
    end
  endtask

  task automatic write_ctx(int unsigned qpn, int unsigned rc, int unsigned rc_frac, int unsigned rt,
                           int unsigned rt_frac, int unsigned alpha, int unsigned tstage = 0,
                           int unsigned bstage = 0);
    vg_pkg::vg_rp_ctx_t ctx;
    vg_pkg::vg_status_e status;
    ctx = '0;
    ctx.rc = 24'(rc);
    ctx.rc_frac = 8'(rc_frac);
    ctx.rt = 24'(rt);
    ctx.rt_frac = 8'(rt_frac);
    ctx.alpha = 25'(alpha);
    ctx.tstage = 8'(tstage);
    ctx.bstage = 8'(bstage);

    // Fields a context write keeps are set to ones, so a design that writes them shows it
    ctx.inc_flag = 1'b1;
    ctx.k_armed = 1'b1;
    ctx.t_armed = 1'b1;
    ctx.k_deadline = '1;
    ctx.t_deadline = '1;
    ctx.tc = '1;
    ctx.created = 1'b0;
    ctx.gen = '1;
    ctx.epoch = '1;
    env.ctx_write(qpn, ctx, status);
    if (status != vg_pkg::ST_OK)
      st.error($sformatf("context write of QP %0d: %s", qpn, status.name()));
  endtask

  task automatic send_cnp(int unsigned qpn);
    env.rx.send(qpn, st.qp_tc[qpn], 1'b0, 1'b1);
  endtask

  task automatic send_completion(int unsigned qpn, int unsigned bytes);
    env.tp.inject_completion(qpn, bytes);
  endtask

  // Waits with a register read every 20,000 cycles, so the idle watchdog sees a transfer
  task automatic idle(longint unsigned cycles);
    longint unsigned stop_cycle = vif.cycle + cycles;
    logic [31:0] value;
    while (vif.cycle < stop_cycle) begin
      if (stop_cycle - vif.cycle > 20_000) begin
        env.wait_cycles(20_000);
        axi.read(regs.STATUS, value);
      end else env.wait_cycles(int'(stop_cycle - vif.cycle));
    end
  endtask

  task automatic wait_rx_drained();
    while (env.rx.queue.size() != 0 || env.tp.cpl_q.size() != 0) @(posedge vif.clk);
  endtask

  task automatic read_drop(int unsigned k, output longint unsigned value);
    logic [63:0] v;
    env.snapshot();
    env.port_drop(k, v);
    value = v;
  endtask

  task automatic check_no_overflow();
    longint unsigned overflow;
    logic [31:0] irq;
    read_drop(vg_pkg::PD_RX_CNP_OVERFLOW, overflow);
    axi.read(regs.IRQ_STATUS, irq);
    $display("MEASURED: RX_CNP_OVERFLOW %0d, IRQ_STATUS 0x%02h", overflow, irq);
    if (overflow != 0) st.error($sformatf("RX_CNP_OVERFLOW counted %0d", overflow));
    if (irq[regs.IRQ_CNP_OVERFLOW]) st.error("CNP_OVERFLOW set in IRQ_STATUS");
  endtask

  function vg_pkg::vg_class_param_t params(int unsigned k_us, int unsigned t_us,
                                           int unsigned b_bytes = 4_194_304);
    vg_pkg::vg_class_param_t p = vg_pkg::CLASS_PARAM_RESET;
    p.k_us = 12'(k_us);
    p.t_us = 12'(t_us);
    p.b_bytes = 26'(b_bytes);
    return p;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Directed sequences over every rule and option
  task automatic test_directed();
    vg_pkg::vg_class_param_t p;
    vg_pkg::vg_rp_ctx_t ctx;
    vg_pkg::vg_status_e status;
    int unsigned qpns[$];
    int unsigned ignored = 0;
    bring_up();

    // Short timers, small B, no target clamping
    p = params(3, 5, 1024);
    p.g_shift = 4;
    p.f_rounds = 2;
    p.tgt_clamp = 1'b0;
    set_class(1, p);

    // No hyper increase, 1 LSB minimum, 200 Gb/s maximum
    p = params(7, 7, 4096);
    p.g_shift = 6;
    p.f_rounds = 1;
    p.hai_en = 1'b0;
    p.min_rate = 24'd1;
    p.max_rate = 24'd6_400_000;
    set_class(2, p);

    // Static mode: CNPs ignored, timer and byte events disarm
    p = params(2, 2, 64);
    p.mode = vg_pkg::MODE_STATIC;
    set_class(3, p);
    commit();

    create_qps(1, 2, 0, qpns);
    create_qps(3, 3, 1, qpns);
    create_qps(6, 2, 2, qpns);
    create_qps(8, 1, 3, qpns);

    // Target clamping on: a burst of CNPs keeps cutting Rt
    send_cnp(1);
    for (int i = 0; i < 5; i++) begin
      send_cnp(2);
      env.wait_cycles(20);
    end

    // Timers and byte events after a CNP, fast recovery into additive increase
    send_cnp(3);
    env.wait_cycles(30);
    for (int i = 0; i < 12; i++) begin
      send_completion(3, 600);
      env.wait_cycles(100);
    end

    // Clamping off: the first CNP after an increase records Rt, the next does not
    send_cnp(4);
    env.wait_cycles(40);
    repeat (4) send_completion(4, 700);
    env.wait_cycles(200);
    send_cnp(4);
    env.wait_cycles(20);
    send_cnp(4);

    // Hyper increase from written stage counters, with fractions
    write_ctx(5, 1_000_000, 77, 2_000_000, 200, 1 << 23, 3, 3);
    repeat (6) send_completion(5, 1000);
    env.wait_cycles(300);
    send_cnp(5);

    // 1.5 LSB kept in the fraction, and a cut at the 1 LSB floor
    write_ctx(6, 3, 1, 9, 0, 1 << 24);
    send_cnp(6);
    env.wait_cycles(20);
    send_cnp(6);
    env.wait_cycles(20);
    send_cnp(6);

    // The increase that reaches the maximum rate disarms T
    send_cnp(7);
    env.wait_cycles(30);
    write_ctx(7, 6_399_999, 255, 6_400_000, 0, 1 << 24, 0, 0);

    // Static class
    send_cnp(8);
    ignored++;
    repeat (3) send_completion(8, 64);

    idle(40 * US);

    // A context read gives a record; a destroy with timers running leaves no stale event
    env.ctx_read(3, ctx, status);
    if (status != vg_pkg::ST_OK) st.error($sformatf("context read of QP 3: %s", status.name()));
    send_cnp(4);
    env.wait_cycles(2 * US);
    env.destroy(4);
    env.create(4, 1);
    idle(20 * US);
    send_cnp(4);
    idle(30 * US);
    wait_rx_drained();
    env.wait_cycles(200);

    env.snapshot();
    env.check_class_stat(3, vg_pkg::SC_CNP_IGNORED, ignored);
    expect_value("cnp_records", cnps_driven - ignored);
    option("late_limit 5");
    option("min_records 80");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random parameters, commits, context writes and re-creates under CNPs and completions
  function vg_pkg::vg_class_param_t random_params();
    vg_pkg::vg_class_param_t p = vg_pkg::CLASS_PARAM_RESET;
    p.hai_en = 1'($urandom);
    p.tgt_clamp = 1'($urandom);
    p.g_shift = 4'($urandom);
    p.f_rounds = 8'($urandom_range(10, 1));
    p.k_us = 12'($urandom_range(30, 1));
    p.t_us = 12'($urandom_range(30, 1));
    p.b_bytes = 26'($urandom_range(16_384, 64));
    p.r_ai = 24'($urandom_range(200_000, 1));
    p.r_hai = 24'($urandom_range(2_000_000, 1));
    p.max_rate = 24'($urandom_range(12_800_000, 100_000));
    p.min_rate = 24'($urandom_range(20_000, 1));
    return p;
  endfunction

  task automatic test_random();
    int unsigned qpns[$];
    bit stop;
    int unsigned commits = 0;
    bring_up();
    for (int c = 0; c < 4; c++) set_class(c, random_params());
    commit();
    for (int c = 0; c < 4; c++) create_qps(12 * c, 12, c, qpns);

    fork
      begin
        while (!stop) begin
          @(posedge vif.clk);
          if ($urandom_range(99, 0) < 3) begin
            int unsigned q = qpns[$urandom_range(qpns.size()-1, 0)];
            if (!busy.exists(q) && env.rx.cnp_age(q) >= 16 && env.rx.queue.size() == 0) send_cnp(q);
          end
          if ($urandom_range(99, 0) < 25 && env.tp.cpl_q.size() < 4) begin
            int unsigned q = qpns[$urandom_range(qpns.size()-1, 0)];
            if (!busy.exists(q)) send_completion(q, $urandom_range(4096, 64));
          end
        end
      end
      begin
        repeat (24) begin
          idle($urandom_range(12_000, 4_000));
          case ($urandom_range(
              4, 0
          ))
            0, 4: begin
              set_class($urandom_range(3, 0), random_params());
              commit();
              commits++;
            end
            1: begin
              int unsigned q = qpns[$urandom_range(qpns.size()-1, 0)];
              write_ctx(q, $urandom_range(12_800_000, 1), $urandom_range(255, 0), $urandom_range(
                        12_800_000, 1), $urandom_range(255, 0), $urandom_range(1 << 24, 0),
                        $urandom_range(12, 0), $urandom_range(12, 0));
            end
            2: begin
              int unsigned q = qpns[$urandom_range(qpns.size()-1, 0)];
              busy[q] = 1'b1;
              env.wait_cycles(100);
              env.destroy(q);
              env.create(q, $urandom_range(3, 0));
              busy.delete(q);
            end
            default: begin
              vg_pkg::vg_rp_ctx_t ctx;
              vg_pkg::vg_status_e status;
              env.ctx_read(qpns[$urandom_range(qpns.size()-1, 0)], ctx, status);
            end
          endcase
        end
        stop = 1'b1;
      end
    join
    wait_rx_drained();
    idle(40 * US);
    check_no_overflow();
    $display("MEASURED: %0d random commits, %0d event records, %0d CNPs", commits, event_records,
             cnps_driven);
    expect_value("cnp_records", cnps_driven);
    option("late_limit 5");
    option("min_records 5000");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Rc against float64 over 100,000 events, bottlenecks from 100 Mb/s to 400 Gb/s
  task automatic test_accuracy();
    localparam int unsigned QPS = 1024;
    int unsigned qpns[$];
    int unsigned capacity[int];
    longint unsigned limit;
    longint unsigned target;
    vg_pkg::vg_class_param_t p;
    int unsigned r_ai[4] = '{6_400, 640, 64, 6_400};
    bring_up();
    for (int c = 0; c < 4; c++) begin
      p = params(2 + c % 2, 3 - c % 2, 8192);
      p.g_shift = 4'(4 + 2 * c);
      p.f_rounds = 8'(1 + 2 * c);
      p.hai_en = 1'(c != 1);
      p.tgt_clamp = 1'(c % 2);
      p.r_ai = 24'(r_ai[c]);
      p.r_hai = 24'(10 * r_ai[c]);
      set_class(c, p);
    end
    commit();

    // 128 QPs near 100 Mb/s, 256 from 120 Mb/s to 1 Gb/s, the rest up to 400 Gb/s
    for (int unsigned q = 0; q < QPS; q++) begin
      real rate;
      if (q < 128) rate = 3_200.0 + 2.0 * q;
      else if (q < 384) rate = 3_840.0 * (32_000.0 / 3_840.0) ** (real'(q - 128) / 255.0);
      else rate = 32_000.0 * (12_800_000.0 / 32_000.0) ** (real'(q - 384) / real'(QPS - 385));
      capacity[q] = int'(rate);
    end
    for (int unsigned q = 0; q < QPS; q++) begin
      env.create(q, q % 4);
      qpns.push_back(q);
    end

    target = op_records + 100_000;
    limit  = vif.cycle + 2_000_000;
    while (op_records < target && vif.cycle < limit) begin
      int unsigned q = $urandom_range(QPS - 1, 0);
      @(posedge vif.clk);
      if (last_ctx.exists(
              q
          ) && last_ctx[q].rc > capacity[q] && env.rx.cnp_age(
              q
          ) >= US && $urandom_range(
              99, 0
          ) < 40 && env.rx.queue.size() == 0)
        send_cnp(q);
      if ($urandom_range(99, 0) < 50 && env.tp.cpl_q.size() < 4)
        send_completion($urandom_range(QPS - 1, 0), $urandom_range(4096, 64));
    end
    if (op_records < target)
      st.error($sformatf("%0d events applied by cycle %0d, expected 100,000", op_records, limit));
    wait_rx_drained();
    env.wait_cycles(200);
    expect_value("cnp_records", cnps_driven);
    option("accuracy 100000");
    option("min_records 100000");
  endtask

  // ---------------------------------------------------------------------------------------------
  // CNP, timer and byte events of one QP in consecutive cycles
  task automatic test_same_qp();
    localparam int unsigned SWEEP = 2 * US + 3;
    int unsigned qpns[$];
    vg_pkg::vg_class_param_t p = params(1, 1, 64);
    int unsigned seen, aims = 0;
    longint unsigned aim_at = 0;
    bit aim_next = 1'b0;
    p.g_shift   = 4;
    p.f_rounds  = 2;
    p.tgt_clamp = 1'b0;
    bring_up();
    set_class(1, p);
    commit();
    create_qps(100, 2, 1, qpns);

    // Each completion gives a byte event, for QP 100 in about one cycle of four. More would
    // keep the byte input ahead of the timer input for this QP all the time. Pairs of CNPs at
    // the 16-cycle spacing come every 2 us and 3 cycles, so over the run they sweep every
    // phase of the microsecond in which the 1 us timers fire.
    //
    // A CNP is applied right behind a timer event of its QP only if it reaches rx_i within a
    // few cycles of one point, and the 3-cycle steps of the sweep can miss that point for a
    // whole run. So after every other timer event of QP 100 we aim one more CNP at the next
    // microsecond, 2 to 16 cycles ahead of the expected timer record, one cycle earlier each
    // time.
    seen = env.trace.records.size();
    for (int i = 0; i < 80_000; i++) begin
      @(posedge vif.clk);
      if (i % SWEEP == 0 || i % SWEEP == 16) send_cnp(100);
      if (i % 97 == 40) send_cnp(101);
      if (env.tp.cpl_q.size() < 2)
        send_completion($urandom_range(3, 0) == 0 ? 100 : 101, $urandom_range(200, 64));

      // Aimed CNPs, kept 16 cycles clear of the sweep's
      for (; seen < env.trace.records.size(); seen++)
      if (env.trace.records[seen].qpn == 100 && !env.trace.records[seen].cfg &&
          !env.trace.records[seen].op.cnp && !env.trace.records[seen].op.inc_byte) begin
        if (aim_next && aim_at == 0) aim_at = env.trace.cycles[seen] + US - 2 - (2 + aims % 15);
        aim_next = !aim_next;
      end
      if (aim_at != 0 && vif.cycle >= aim_at) begin
        if (i % SWEEP > 32 && i % SWEEP < SWEEP - 16) begin
          send_cnp(100);
          aims++;
        end
        aim_at = 0;
      end
    end
    wait_rx_drained();
    idle(10 * US);
    check_no_overflow();
    expect_value("cnp_records", cnps_driven);
    option("spacing 200");
    option("min_records 5000");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Decreases at the minimum rate
  task automatic test_min_rate();
    int unsigned qpns[$];
    vg_pkg::vg_class_param_t p = params(5, 5);
    p.g_shift  = 0;
    p.f_rounds = 1;
    bring_up();
    set_class(1, p);
    p.min_rate = 24'd1;
    p.g_shift  = 1;
    set_class(2, p);
    p = params(3, 3);
    p.min_rate = 24'd3_200;
    p.max_rate = 24'd3_200;
    set_class(4, p);
    commit();
    create_qps(20, 3, 1, qpns);
    create_qps(23, 2, 2, qpns);
    create_qps(25, 1, 4, qpns);

    write_ctx(20, 3_200, 0, 3_200, 0, 1 << 24);
    write_ctx(21, 3_200, 255, 4_000, 3, 1 << 24);
    write_ctx(22, 3_201, 0, 3_201, 0, 1 << 24);
    write_ctx(23, 1, 0, 1, 0, 1 << 24);
    write_ctx(24, 0, 5, 0, 0, 1 << 24);
    repeat (6) begin
      foreach (qpns[i]) send_cnp(qpns[i]);
      env.wait_cycles(40);
    end
    idle(12 * US);
    foreach (qpns[i]) send_cnp(qpns[i]);
    idle(20 * US);
    wait_rx_drained();
    foreach (qpns[i])
      if (last_ctx.exists(
              qpns[i]
          ) && last_ctx[qpns[i]].rc < regs.class_params(
              st.qp_tc[qpns[i]]
          ).min_rate)
        st.error($sformatf("QP %0d below its minimum rate: %0d", qpns[i], last_ctx[qpns[i]].rc));
    expect_value("cnp_records", cnps_driven);
    option("late_limit 5");
    option("min_records 60");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Parameter changes between a CNP and its timers
  task automatic test_param_change();
    int unsigned qpns[$];
    vg_pkg::vg_class_param_t p1 = params(100, 100);
    vg_pkg::vg_class_param_t p2 = params(400, 400, 1024);
    bring_up();
    set_class(1, p1);
    set_class(2, p2);
    commit();
    create_qps(10, 2, 1, qpns);
    create_qps(12, 2, 2, qpns);

    // Gain, F and increase step changed while the alpha timer runs
    send_cnp(10);
    send_cnp(12);
    send_cnp(13);
    idle(20 * US);
    p1.g_shift = 3;
    p1.f_rounds = 1;
    p1.r_ai = 24'd64_000;
    p1.hai_en = 1'b0;
    set_class(1, p1);

    // K and T shortened while the 400 us timers run; they keep their deadlines
    p2.k_us = 12'd20;
    p2.t_us = 12'd30;
    set_class(2, p2);
    commit();
    idle(60 * US);

    // The next CNP arms the earlier deadlines at once, a byte event arms nothing
    send_cnp(12);
    repeat (2) send_completion(13, 700);
    idle(100 * US);

    // K and T lengthened while a 20 us timer runs
    p1.k_us = 12'd20;
    p1.t_us = 12'd20;
    set_class(1, p1);
    commit();
    send_cnp(11);
    idle(5 * US);
    p1.k_us = 12'd500;
    p1.t_us = 12'd500;
    set_class(1, p1);
    commit();

    // QP 13 still waits for its 400 us deadline, QP 12 keeps firing at 20 and 30 us
    idle(300 * US);
    wait_rx_drained();
    expect_value("cnp_records", cnps_driven);
    option("late_limit 5");
    option("min_records 30");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Timebase loaded near the deadline wrap (2^18 us) and near the 2^48 ns wrap
  task automatic tb_load(longint unsigned ns, vg_pkg::vg_status_e expected);
    vg_pkg::vg_status_e status;
    axi.write(regs.CMD_DATA0, ns[31:0]);
    axi.write(regs.CMD_DATA0 + 16'd4, {16'd0, ns[47:32]});
    env.command(regs.OP_TB_LOAD, 0, 0, status);
    if (status != expected)
      st.error($sformatf("timebase load: %s, expected %s", status.name(), expected.name()));
    if (status == vg_pkg::ST_OK) $fdisplay(setup_fd, "tbload %0d %0d", env.cmd_start, ns);
  endtask

  task automatic check_time(longint unsigned load_cycle, longint unsigned ns);
    logic [31:0] low, high;
    longint unsigned seen, expected;
    axi.read(regs.TIME_LO, low);
    expected = (ns + longint'(real'(axi.ar_cycle - load_cycle) * 3.003003)) % (64'd1 << 48);
    axi.read(regs.TIME_HI, high);
    seen = {high[15:0], low};
    $display("MEASURED: timebase %0d ns, %0d ns after the load", seen, (seen - ns) % (64'd1 << 48));
    if (((seen - expected) % (64'd1 << 48)) > 400 && ((expected - seen) % (64'd1 << 48)) > 400)
      st.error($sformatf("timebase %0d ns, expected about %0d", seen, expected));
  endtask

  task automatic wrap_traffic(int unsigned qpns[$], int unsigned us);
    for (int unsigned i = 0; i < us * US; i++) begin
      @(posedge vif.clk);
      if ($urandom_range(999, 0) < 3) send_cnp(qpns[$urandom_range(qpns.size()-1, 0)]);
      if ($urandom_range(99, 0) < 2) send_completion(qpns[$urandom_range(qpns.size()-1, 0)], 1500);
    end
  endtask

  task automatic test_timebase_wrap();
    int unsigned qpns[$];
    longint unsigned ns;
    longint unsigned load_cycle;
    bring_up();
    set_class(1, params(10, 12, 4096));
    commit();

    // Refused while a QP exists
    env.create(1, 1);
    tb_load(64'd1_000_000, vg_pkg::ST_QPS_EXIST);
    env.destroy(1);

    // now_us reaches a multiple of the deadline range about 40 us after the load
    ns = ((64'd1 << vg_pkg::DL_W) * 1000 - 40) * 1000;
    tb_load(ns, vg_pkg::ST_OK);
    load_cycle = env.cmd_start;
    env.wait_cycles(100);
    create_qps(0, 16, 1, qpns);
    foreach (qpns[i]) send_cnp(qpns[i]);
    wrap_traffic(qpns, 120);
    check_time(load_cycle, ns);
    wait_rx_drained();
    idle(30 * US);
    foreach (qpns[i]) env.destroy(qpns[i]);

    // The nanoseconds wrap at 2^48 about 60 us after the load
    ns = (64'd1 << 48) - 60_000;
    tb_load(ns, vg_pkg::ST_OK);
    load_cycle = env.cmd_start;
    env.wait_cycles(100);
    check_time(load_cycle, ns);
    foreach (qpns[i]) env.create(qpns[i], 1);
    foreach (qpns[i]) send_cnp(qpns[i]);
    wrap_traffic(qpns, 120);
    check_time(load_cycle, ns);
    wait_rx_drained();
    idle(30 * US);
    expect_value("cnp_records", cnps_driven);
    option("late_limit 5");
    option("min_records 300");
  endtask

  // ---------------------------------------------------------------------------------------------
  // 8,192 rate-limited QPs, CNPs for each at 56 us spacing
  task automatic periodic_cnps(int unsigned num_qp, int unsigned spacing, int unsigned periods);
    int slot_qp[] = new[spacing];
    foreach (slot_qp[i]) slot_qp[i] = -1;
    for (int unsigned q = 0; q < num_qp; q++) begin
      longint unsigned at = longint'(q) * spacing / num_qp;
      slot_qp[at] = int'(q);
    end
    for (int unsigned k = 0; k < periods; k++)
      for (int unsigned i = 0; i < spacing; i++) begin
        @(posedge vif.clk);
        if (slot_qp[i] >= 0) send_cnp(slot_qp[i]);
      end
  endtask

  task automatic test_load();
    int unsigned qpns[$];
    longint unsigned start;
    bring_up();
    create_qps(0, st.num_qp, 0, qpns);
    start = vif.cycle + 1;
    periodic_cnps(st.num_qp, LOAD_SPACING, 6);
    wait_rx_drained();
    env.wait_cycles(2 * US);
    check_no_overflow();
    expect_value("cnp_records", cnps_driven);
    option($sformatf(
           "load %0d 56 %0d %0d", st.num_qp, start + 2 * LOAD_SPACING, start + 5 * LOAD_SPACING));
    option("late_limit 5");
    option($sformatf("min_records %0d", 10 * st.num_qp));
  endtask

  // ---------------------------------------------------------------------------------------------
  // CNP storm over every QP while timers expire at full load
  task automatic test_storm();
    int unsigned qpns[$];
    longint unsigned storm_start;
    bring_up();

    // K = T = 5 us over 8,192 QPs asks for about five timer events per cycle, and the storm
    // reaches each QP only every 24.6 us, so timers keep expiring under it.
    set_class(0, params(5, 5));
    commit();
    create_qps(0, st.num_qp, 0, qpns);
    foreach (qpns[i]) begin
      @(posedge vif.clk);
      send_cnp(qpns[i]);
    end
    idle(30 * US);

    storm_start = vif.cycle;
    for (int unsigned i = 0; i < 2 * st.num_qp; i++) begin
      @(posedge vif.clk);
      send_cnp(qpns[i%st.num_qp]);
    end
    wait_rx_drained();
    $display("MEASURED: CNP storm of %0d CNPs in %0d cycles, %0d event records since",
             2 * st.num_qp, vif.cycle - storm_start, event_records);

    // Longer timers bring the load below capacity; lateness is bounded again from then on
    set_class(0, params(400, 400));
    commit();
    idle(120 * US);
    option($sformatf("settle %0d", vif.cycle));
    idle(60 * US);
    check_no_overflow();
    expect_value("cnp_records", cnps_driven);
    option("late_limit 5");
    option($sformatf("min_records %0d", 4 * st.num_qp));
  endtask

  // ---------------------------------------------------------------------------------------------
  // CNPs every cycle with repeated commits, then same-QP CNPs closer than the stated spacing
  task automatic request_commit(output longint unsigned start);
    axi.write(regs.COMMIT, 32'h1);
    start = axi.aw_cycle > axi.w_cycle ? axi.aw_cycle : axi.w_cycle;
  endtask

  task automatic commit_finished(longint unsigned start, output bit done);
    logic [31:0] value;
    axi.read(regs.COMMIT_STATUS, value);
    done = !value[31];
    if (!done) return;
    if (value[3:0] != vg_pkg::ST_OK) st.error($sformatf("commit status %0d", value[3:0]));
    regs.apply_commit();
    phase++;
    $fdisplay(setup_fd, "commit %0d %0d %0d", phase, start, vif.cycle);
    write_phase();
  endtask

  task automatic test_cnp_commit();
    localparam int unsigned QPS = 1024;
    localparam int unsigned STREAM = 40_000;
    int unsigned qpns[$];
    int unsigned commits = 0;
    longint unsigned longest = 0;
    longint unsigned start, stream_end;
    longint unsigned overflow, driven, applied;
    bit done;
    logic [31:0] irq;
    vg_pkg::vg_class_param_t p = params(55, 55);
    bring_up();
    create_qps(0, QPS, 0, qpns);

    // The figure does not depend on the QP count beyond the 16-cycle spacing, so 1,024 QPs.
    // Each commit is written as soon as the one before is done, while the CNPs keep coming.
    fork
      for (int unsigned i = 0; i < STREAM; i++) begin
        @(posedge vif.clk);
        send_cnp(qpns[i%QPS]);
      end
      begin
        longint unsigned last = vif.cycle + STREAM;
        while (vif.cycle < last) begin
          p.g_shift = 4'(commits % 2 ? 8 : 6);
          p.r_ai = 24'(6_400 + commits);
          set_class(0, p);
          request_commit(start);
          do commit_finished(start, done); while (!done && vif.cycle < last);
          if (!done) break;
          commits++;
          if (vif.cycle - start > longest) longest = vif.cycle - start;
        end
      end
    join
    stream_end = vif.cycle;

    // A commit still waiting when the stream ends must finish once the CNP FIFO drains
    while (!done && vif.cycle < stream_end + 2_000) commit_finished(start, done);
    if (!done) st.error("the commit written under the CNP stream did not finish after it stopped");
    $display(
        "MEASURED: %0d commits done under a CNP in every cycle, longest %0d cycles; the last, written at cycle %0d, done %0d cycles after the stream stopped",
        commits, longest, start, vif.cycle - stream_end);
    wait_rx_drained();
    env.wait_cycles(200);
    check_no_overflow();

    // One QP with a CNP in every cycle: arrivals outrun the three-cycle event spacing
    axi.write(regs.IRQ_ENABLE, 32'h1 << regs.IRQ_CNP_OVERFLOW);
    driven  = cnps_driven;
    applied = cnp_records;
    repeat (300) begin
      @(posedge vif.clk);
      send_cnp(5);
    end
    wait_rx_drained();
    env.wait_cycles(500);
    driven  = cnps_driven - driven;
    applied = cnp_records - applied;
    read_drop(vg_pkg::PD_RX_CNP_OVERFLOW, overflow);
    axi.read(regs.IRQ_STATUS, irq);
    $display("MEASURED: same-QP CNPs in every cycle: %0d driven, %0d applied, RX_CNP_OVERFLOW %0d",
             driven, applied, overflow);
    if (overflow == 0) st.error("no CNP counted as an overflow");
    if (overflow != driven - applied)
      st.error($sformatf(
               "RX_CNP_OVERFLOW %0d, but %0d of %0d CNPs were not applied",
               overflow,
               driven - applied,
               driven
               ));
    if (!irq[regs.IRQ_CNP_OVERFLOW]) st.error("CNP_OVERFLOW not set in IRQ_STATUS");
    env.wait_cycles(3);
    if (vif.irq !== 1'b1) st.error("irq_o low with CNP_OVERFLOW set and enabled");
    axi.write(regs.IRQ_STATUS, 32'h1 << regs.IRQ_CNP_OVERFLOW);
    env.wait_cycles(3);
    if (vif.irq !== 1'b0) st.error("irq_o high after CNP_OVERFLOW was cleared");
    expect_value("cnp_records", cnps_driven - overflow);
    option("min_records 30000");
  endtask

  // ---------------------------------------------------------------------------------------------
  // 8,192 QPs cut once per 50 us under line-rate completions
  task automatic test_bytes();
    localparam int unsigned GUARD = 64;
    int unsigned qpns[$];
    int slot[int];
    longint unsigned byte_events = 0;
    logic [63:0] value;
    vg_pkg::vg_class_param_t p = params(55, 55, 2048);
    bring_up();
    set_class(0, p);
    commit();
    create_qps(0, st.num_qp, 0, qpns);
    for (int unsigned q = 0; q < st.num_qp; q++) begin
      longint unsigned at = longint'(q) * BYTE_SPACING / st.num_qp;
      slot[q] = int'(at);
    end

    // 308.6 M completions per second (0.926 per cycle), none near the QP's own CNP
    log_cpl = 1'b1;
    count_cpl_ready = 1'b1;
    fork
      periodic_cnps(st.num_qp, BYTE_SPACING, 4);
      begin
        for (int unsigned i = 0; i < 4 * BYTE_SPACING; i++) begin
          @(posedge vif.clk);
          if ($urandom_range(999, 0) < 926) begin
            for (int attempt = 0; attempt < 8; attempt++) begin
              int unsigned q = $urandom_range(st.num_qp - 1, 0);
              int distance = (int'(i % BYTE_SPACING) - slot[q] + BYTE_SPACING) % BYTE_SPACING;
              if (distance > GUARD && distance < BYTE_SPACING - GUARD) begin
                send_completion(q, $urandom_range(2000, 64));
                break;
              end
            end
          end
        end
      end
    join
    wait_rx_drained();
    count_cpl_ready = 1'b0;
    env.wait_cycles(500);
    $display(
        "MEASURED: %0d completions accepted, cpl_ready_o low in %0d of %0d cycles (%0d with a completion waiting)",
        cpl_accepted, cpl_low_cycles, ready_cycles, cpl_wait_cycles);
    if (cpl_low_cycles != 0) st.error($sformatf("cpl_ready_o low in %0d cycles", cpl_low_cycles));
    env.snapshot();
    for (int c = 0; c < 8; c++) begin
      env.class_stat(c, vg_pkg::SC_BYTE_EVENTS, value);
      byte_events += value;
    end
    check_no_overflow();
    expect_value("byte_events", byte_events);
    expect_value("cnp_records", cnps_driven);
    option($sformatf("bytes %0d", GUARD));
    option($sformatf("min_records %0d", 4 * st.num_qp));
  endtask
endclass
