// Top-level register, command, statistics, interrupt and reset tests

class vg_top_tests;
  vg_env env;
  vg_tb_state st;
  vg_reg_model regs;
  vg_axil_driver axi;
  virtual vg_tb_if vif;

  function new(vg_env env);
    this.env = env;
    st = env.st;
    regs = env.regs;
    axi = env.axi;
    vif = env.vif;
  endfunction

  task automatic run(string name);
    case (name)
      "reg_reset": test_reg_reset();
      "reg_shadow": test_reg_shadow();
      "reg_commit_traffic": test_reg_commit_traffic();
      "reg_commands": test_reg_commands();
      "reg_bad_qpn": test_reg_bad_qpn();
      "reg_stats": test_reg_stats();
      "reg_irq": test_reg_irq();
      "reset_traffic": test_reset_traffic();
      "cnp_port": test_cnp_port();
      default: st.error($sformatf("unknown test '%s'", name));
    endcase
  endtask

  // Common steps
  task automatic bring_up();
    env.reset($urandom_range(8, 1));
    env.wait_init_done();
  endtask

  // Called right after an AXI access returns: irq_o follows a register write at the edge
  // that performs it, so the value seen at the response handshake must already be final
  task automatic check_irq(bit expected, string when);
    if (vif.irq !== expected)
      st.error($sformatf("irq_o %b, expected %b %s", vif.irq, expected, when));
  endtask

  task automatic check_irq_status(logic [31:0] expected, string when);
    axi.check(regs.IRQ_STATUS, expected, '1, when);
  endtask

  task automatic create_range(int unsigned first, int unsigned count, int unsigned tc,
                              ref int unsigned qpns[$]);
    for (int unsigned q = first; q < first + count; q++) begin
      env.create(q, tc);
      qpns.push_back(q);
    end
  endtask

  // All zeros and all ones are as likely as a random word
  function logic [31:0] random_word();
    int unsigned pick = $urandom_range(3, 0);
    if (pick == 0) return '0;
    if (pick == 1) return '1;
    return $urandom;
  endfunction

  // A random shadow value that passes the commit range checks
  function logic [31:0] legal_class_value(int unsigned offset, logic [31:0] max_rate);
    logic [31:0] v = $urandom;
    case (offset)
      regs.CTRL: begin
        v[1:0]   = 2'($urandom_range(2, 0));
        v[23:16] = 8'($urandom_range(255, 1));
        v[31:24] = 8'($urandom_range(255, 1));
        return v & regs.CTRL_MASK;
      end
      regs.TIMERS: return {4'd0, 12'($urandom_range(4095, 1)), 4'd0, 12'($urandom_range(4095, 1))};
      regs.B_BYTES: return $urandom_range(32'h03FF_FFFF, 64);
      regs.MIN_RATE: return $urandom_range(max_rate, 1);
      regs.MAX_RATE: return max_rate;
      regs.STATIC_RATE: return $urandom_range(regs.RATE_MAX, 1);
      regs.ALLOWANCE_NS: return v & 32'hFFFF;
      default: return v & 32'h00FF_FFFF;
    endcase
  endfunction

  task automatic write_legal_class(int unsigned c);
    logic [31:0] max_rate = $urandom_range(regs.RATE_MAX, 2);
    for (int r = 0; r < regs.CLASS_REGS; r++)
      env.write_shadow(regs.class_addr(c, 16'(4 * r)), legal_class_value(16'(4 * r), max_rate));
  endtask

  task automatic write_reset_class(int unsigned c);
    for (int r = 0; r < regs.CLASS_REGS; r++) begin
      logic [15:0] a = regs.class_addr(c, 16'(4 * r));
      env.write_shadow(a, regs.get(a).reset);
    end
  endtask

  function logic [15:0] random_unmapped();
    logic [15:0] a;
    do a = {$urandom_range(16'h3FFF, 0), 2'b00}; while (regs.mapped(a));
    return a;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reset values and access types
  task automatic test_reg_reset();
    logic [31:0] value, status;
    logic [15:0] unmapped[$] = '{
        16'h0020,
        16'h003C,
        16'h004C,
        16'h0064,
        16'h007C,
        16'h0088,
        16'h00FC,
        16'h010C,
        16'h017C,
        16'h018C,
        16'h0200,
        16'h0FFC,
        16'h1028,
        16'h103C,
        16'h1200,
        16'h1FFC,
        16'h2028,
        16'h2200,
        16'h3000,
        16'h4070,
        16'h407C,
        16'h4400,
        16'h47FC,
        16'h4850,
        16'h8000,
        16'hFFFC
    };
    logic [15:0] strobe_regs[$];
    logic [3:0] strobes[$] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'hE, 4'h8, 4'hC};

    env.reset($urandom_range(8, 1));

    // Reset values, read during the context sweep
    axi.read(regs.STATUS, status);
    if (status !== 32'h0) st.error($sformatf("STATUS 0x%08h just after reset, expected 0", status));
    foreach (regs.regs[i]) begin
      vg_reg_t r = regs.regs[i];
      logic [1:0] resp;
      bit ok;
      case (r.kind)
        REG_LIVE: begin
          axi.read(r.addr, value);
          if ((value & ~r.mask) != 0)
            st.error($sformatf("%s reserved bits set: 0x%08h", r.name, value));
          if (r.addr == regs.TIME_HI && value != 0)
            st.error($sformatf("TIME_HI 0x%08h after reset", value));
        end
        REG_WO:  axi.check(r.addr, 32'h0, '1, {r.name, " reads as zero"});
        default: axi.check(r.addr, r.reset, '1, {r.name, " reset value"});
      endcase
    end

    env.wait_init_done();
    axi.check(regs.STATUS, 32'h1, '1, "after the sweep");

    // Access latency with no delay on the testbench side
    begin
      longint unsigned start;
      axi.max_delay = 0;
      @(posedge vif.clk);
      start = vif.cycle;
      axi.write(regs.CMD_DATA0, 32'h1234_5678);
      $display("MEASURED: AXI write, valid to response, %0d cycles", axi.b_cycle - start);
      if (axi.b_cycle - start != 3)
        st.error($sformatf("write took %0d cycles, expected 3", axi.b_cycle - start));
      @(posedge vif.clk);
      start = vif.cycle;
      axi.check(regs.CMD_DATA0, 32'h1234_5678, '1, "latency read");
      $display("MEASURED: AXI read, valid to data, %0d cycles", axi.r_cycle - start);
      if (axi.r_cycle - start != 5)
        st.error($sformatf("read took %0d cycles, expected 5", axi.r_cycle - start));
      axi.write(regs.CMD_DATA0, 32'h0);
    end

    // The two low address bits are ignored
    for (int b = 1; b < 4; b++)
      axi.check(regs.ID | 16'(b), 32'h5647_4343, '1, "with low address bits set");
    axi.write(regs.CMD_QPN | 16'h3, 32'h0123);
    axi.check(regs.CMD_QPN, 32'h0123, '1, "written with low address bits set");
    axi.write(regs.CMD_QPN, 32'h0);

    // Timebase runs at TB_INC per cycle
    begin
      logic [31:0] t0, t1, hi;
      longint unsigned c0, c1;
      real expected, seen;
      axi.read(regs.TIME_LO, t0);
      c0 = axi.ar_cycle;
      env.wait_cycles($urandom_range(3000, 500));
      axi.read(regs.TIME_LO, t1);
      c1 = axi.ar_cycle;
      axi.read(regs.TIME_HI, hi);
      expected = real'(c1 - c0) * 50_381_707.0 / 16_777_216.0;
      seen = real'(t1 - t0);
      if (seen < expected - 8.0 || seen > expected + 8.0)
        st.error($sformatf(
                 "TIME_LO moved %0.1f ns in %0d cycles, expected %0.1f", seen, c1 - c0, expected));
      if (hi != 0) st.error($sformatf("TIME_HI 0x%08h, expected 0", hi));
      $display("MEASURED: timebase advance %0.1f ns over %0d cycles (%0.6f ns per cycle)", seen,
               c1 - c0, seen / real'(c1 - c0));
    end

    // Writes to read-only registers
    foreach (regs.regs[i]) begin
      vg_reg_t r = regs.regs[i];
      if (r.kind inside {REG_RO, REG_ACTIVE, REG_STAT, REG_LIVE}) begin
        axi.max_delay = $urandom_range(1, 0) ? 0 : 3;
        axi.write(r.addr, ~r.reset, axi.SLVERR);
        if (r.kind != REG_LIVE) axi.check(r.addr, r.reset, '1, {r.name, " after a write"});
      end
    end
    axi.check(regs.STATUS, 32'h1, '1, "after a write");
    axi.check(regs.TIME_HI, 32'h0, '1, "after a write");

    // Unmapped addresses
    repeat (40) unmapped.push_back(random_unmapped());
    foreach (unmapped[i]) begin
      logic [1:0] resp;
      bit ok;
      axi.max_delay = (i % 2) ? 4 : 0;
      axi.write(unmapped[i], $urandom, axi.SLVERR);
      axi.read_raw(unmapped[i], value, resp, ok);
      if (resp !== axi.SLVERR)
        st.error($sformatf("read of unmapped 0x%04h: response %b", unmapped[i], resp));
    end

    // Read-write registers keep exactly their defined bits
    axi.max_delay = 0;
    foreach (regs.regs[i]) begin
      vg_reg_t r = regs.regs[i];
      if (r.kind inside {REG_RW, REG_SHADOW}) begin
        repeat (3) begin
          logic [31:0] v = random_word();
          axi.write(r.addr, v);
          axi.check(r.addr, v & r.mask, '1, {r.name, " written"});
        end
      end
    end
    env.check_active("after shadow writes");

    // Partial strobes change nothing
    strobe_regs = '{
        regs.CMD_QPN,
        regs.CMD_DATA0 + 16'h8,
        regs.IRQ_ENABLE,
        regs.CNP_CAP,
        regs.class_addr(3, regs.TIMERS),
        regs.class_addr(7, regs.N_NS)
    };
    foreach (strobe_regs[i]) begin
      logic [31:0] previous;
      axi.write(strobe_regs[i], 32'h0);
      axi.read(strobe_regs[i], previous);
      foreach (strobes[k]) begin
        axi.write(strobe_regs[i], 32'hFFFF_FFFF, axi.SLVERR, strobes[k]);
        axi.check(strobe_regs[i], previous, '1, $sformatf("after a write with strobe %b", strobes[k]
                  ));
      end
    end
    axi.write(regs.CMD, regs.OP_SNAPSHOT, axi.SLVERR, 4'h1);
    axi.write(regs.COMMIT, 32'h1, axi.SLVERR, 4'h3);
    env.wait_cycles(50);
    axi.check(regs.CMD_STATUS, 32'h0, '1, "after a command with a partial strobe");
    axi.check(regs.COMMIT_STATUS, 32'h0, '1, "after a commit with a partial strobe");
    check_irq_status(32'h0, "after partial-strobe command and commit");

    // Restore legal parameters, then the write-only and W1C registers
    for (int c = 0; c < 8; c++) write_reset_class(c);
    env.write_shadow(regs.CNP_CLASS, 7);
    env.write_shadow(regs.CNP_CAP, 32'h0008_0000);
    env.write_shadow(regs.TB_INC, 32'd50_381_707);
    axi.write(regs.IRQ_ENABLE, 0);

    axi.write(regs.COMMIT, 32'h0);
    env.wait_cycles(50);
    check_irq_status(32'h0, "after writing 0 to COMMIT");

    env.snapshot();
    check_irq_status(32'h1, "after a command");
    env.commit_expect(vg_pkg::ST_OK);
    check_irq_status(32'h3, "after a commit");
    axi.write(regs.IRQ_STATUS, 32'h0);
    check_irq_status(32'h3, "after writing 0 to IRQ_STATUS");
    axi.write(regs.IRQ_STATUS, 32'h2);
    check_irq_status(32'h1, "after clearing COMMIT_DONE");
    axi.write(regs.IRQ_STATUS, 32'h2);
    check_irq_status(32'h1, "after clearing COMMIT_DONE again");
    axi.write(regs.IRQ_STATUS, 32'hFFFF_FFFF);
    check_irq_status(32'h0, "after clearing every bit");
    check_irq(1'b0, "with nothing pending");

    // A read and a write in the same cycle: the write is performed first
    repeat (6) begin
      logic [31:0] old_value = $urandom & 32'h1FFF;
      logic [31:0] new_value = (old_value + 1) & 32'h1FFF;
      logic [31:0] seen;
      axi.max_delay = 0;
      axi.write(regs.CMD_QPN, old_value);
      env.wait_cycles($urandom_range(2, 0));
      fork
        axi.write(regs.CMD_QPN, new_value);
        axi.read(regs.CMD_QPN, seen);
      join
      begin
        longint unsigned write_cycle = axi.aw_cycle > axi.w_cycle ? axi.aw_cycle : axi.w_cycle;
        logic [31:0] expected = (axi.ar_cycle >= write_cycle) ? new_value : old_value;
        if (seen !== expected)
          st.error($sformatf(
                   "read at cycle %0d with a write at %0d returned 0x%04h, expected 0x%04h",
                   axi.ar_cycle,
                   write_cycle,
                   seen,
                   expected
                   ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Shadow and active copies, commit range checks
  task automatic test_reg_shadow();
    string why;
    int unsigned qpns[$];
    typedef struct {
      string name;
      logic [15:0] offset;
      logic [31:0] value;
    } bad_t;
    bad_t bad[$];

    bring_up();
    axi.max_delay = 2;

    // Legal sets stay in the shadow until the commit
    for (int c = 0; c < 8; c++) write_legal_class(c);
    env.write_shadow(regs.CNP_CLASS, 3);
    env.write_shadow(regs.CNP_CAP, $urandom & 32'h00FF_FFFF);
    env.write_shadow(regs.TB_INC, 32'd50_381_707);
    if (!regs.commit_valid(why)) st.error({"test set not legal: ", why});
    env.wait_cycles(200);
    env.check_active("before the commit");
    env.commit_expect(vg_pkg::ST_OK);
    env.check_active("after the commit");
    check_irq_status(32'h2, "after the commit");
    foreach (regs.shadow[a]) axi.check(16'(a), regs.shadow[a], '1, "shadow after the commit");

    // Range limits that are legal
    write_reset_class(2);
    env.write_shadow(regs.class_addr(2, regs.TIMERS), {4'd0, 12'd4095, 4'd0, 12'd1});
    env.write_shadow(regs.class_addr(2, regs.B_BYTES), 64);
    env.write_shadow(regs.class_addr(2, regs.MIN_RATE), 5000);
    env.write_shadow(regs.class_addr(2, regs.MAX_RATE), 5000);
    env.write_shadow(regs.class_addr(2, regs.STATIC_RATE), regs.RATE_MAX);
    env.commit_expect(vg_pkg::ST_OK);
    env.check_active("after a commit at the range limits");

    // Each out-of-range value alone fails the whole commit
    bad.push_back('{"mode 3", regs.CTRL, 32'h0105_08F3});
    bad.push_back('{"f_rounds 0", regs.CTRL, 32'h0100_08F0});
    bad.push_back('{"weight 0", regs.CTRL, 32'h0005_08F0});
    bad.push_back('{"k_us 0", regs.TIMERS, 32'h0037_0000});
    bad.push_back('{"t_us 0", regs.TIMERS, 32'h0000_0037});
    bad.push_back('{"b_bytes 63", regs.B_BYTES, 32'd63});
    bad.push_back('{"min_rate 0", regs.MIN_RATE, 32'd0});
    bad.push_back('{"min_rate above max_rate", regs.MIN_RATE, 32'd12_800_000 + 1});
    bad.push_back('{"max_rate above 400G", regs.MAX_RATE, 32'd12_800_001});
    bad.push_back('{"static_rate 0", regs.STATIC_RATE, 32'd0});
    bad.push_back('{"static_rate above 400G", regs.STATIC_RATE, 32'd12_800_001});
    foreach (bad[i]) begin
      int unsigned c = $urandom_range(7, 0);
      int unsigned other = (c + 1 + $urandom_range(6, 0)) % 8;
      logic [15:0] a = regs.class_addr(c, bad[i].offset);
      logic [31:0] good;
      vg_pkg::vg_status_e status;
      for (int k = 0; k < 8; k++) write_reset_class(k);
      env.commit_expect(vg_pkg::ST_OK);
      write_legal_class(other);
      env.write_shadow(regs.CNP_CLASS, $urandom_range(7, 0));
      good = regs.shadow[a];
      env.write_shadow(a, bad[i].value);
      if (bad[i].name == "min_rate above max_rate")
        env.write_shadow(regs.class_addr(c, regs.MAX_RATE), 32'd12_800_000);
      if (regs.commit_valid(why))
        st.error($sformatf("case %s is legal in the register model", bad[i].name));
      env.commit_expect(vg_pkg::ST_BAD_PARAM);
      env.check_active($sformatf("after a commit with %s in class %0d", bad[i].name, c));
      env.write_shadow(a, good);
      env.commit_expect(vg_pkg::ST_OK);
      env.check_active($sformatf("after %s was corrected", bad[i].name));
    end

    // The CNP class takes effect at the commit, not at the shadow write
    for (int k = 0; k < 8; k++) write_reset_class(k);
    env.write_shadow(regs.CNP_CLASS, 7);
    env.commit_expect(vg_pkg::ST_OK);
    create_range(100, 2, 0, qpns);
    env.write_shadow(regs.CNP_CLASS, 2);
    env.rx.send(100, 0, 1'b1, 1'b0);
    env.wait_cycles(300);
    env.commit_expect(vg_pkg::ST_OK);
    env.rx.send(101, 0, 1'b1, 1'b0);
    env.wait_cycles(300);
    if (env.pb.log.size() != 2)
      st.error($sformatf("%0d CNP requests, expected 2", env.pb.log.size()));
    else begin
      if (env.pb.log[0].qpn != 100 || env.pb.log[0].tc != 7)
        st.error($sformatf(
                 "first CNP request QP %0d class %0d, expected QP 100 class 7",
                 env.pb.log[0].qpn,
                 env.pb.log[0].tc
                 ));
      if (env.pb.log[1].qpn != 101 || env.pb.log[1].tc != 2)
        st.error($sformatf(
                 "second CNP request QP %0d class %0d, expected QP 101 class 2",
                 env.pb.log[1].qpn,
                 env.pb.log[1].tc
                 ));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Commits under traffic: the trace is checked offline against the set in force
  function void write_phase(int fd, int unsigned phase, int unsigned c, vg_pkg::vg_class_param_t p);
    $fdisplay(fd, "phase %0d class %0d mode %0d rp_en %0d np_en %0d hai_en %0d tgt_clamp %0d",
              phase, c, p.mode, p.rp_en, p.np_en, p.hai_en, p.tgt_clamp,
              " g_shift %0d f_rounds %0d k_us %0d t_us %0d b_bytes %0d r_ai %0d r_hai %0d",
              p.g_shift, p.f_rounds, p.k_us, p.t_us, p.b_bytes, p.r_ai, p.r_hai,
              " min_rate %0d max_rate %0d", p.min_rate, p.max_rate);
  endfunction

  task automatic write_class_params(int unsigned c, vg_pkg::vg_class_param_t p);
    env.write_shadow(
        regs.class_addr(c, regs.CTRL), {
        p.weight, p.f_rounds, 4'd0, p.g_shift, p.tgt_clamp, p.hai_en, p.np_en, p.rp_en, 2'd0, p.mode
        });
    env.write_shadow(regs.class_addr(c, regs.TIMERS), {4'd0, p.t_us, 4'd0, p.k_us});
    env.write_shadow(regs.class_addr(c, regs.B_BYTES), 32'(p.b_bytes));
    env.write_shadow(regs.class_addr(c, regs.R_AI), 32'(p.r_ai));
    env.write_shadow(regs.class_addr(c, regs.R_HAI), 32'(p.r_hai));
    env.write_shadow(regs.class_addr(c, regs.MIN_RATE), 32'(p.min_rate));
    env.write_shadow(regs.class_addr(c, regs.MAX_RATE), 32'(p.max_rate));
  endtask

  task automatic test_reg_commit_traffic();
    vg_pkg::vg_class_param_t sets[2][2];
    int unsigned qpns[$], quiet[$], all[$];
    int fd;
    bit traffic_done;
    int unsigned phases = 20;

    bring_up();
    fd = $fopen("params.txt", "w");

    // Two sets per class that give different results for most events
    sets[0][0] = vg_pkg::CLASS_PARAM_RESET;
    sets[0][0].b_bytes = 65536;
    sets[0][1] = sets[0][0];
    sets[0][1].g_shift = 3;
    sets[0][1].min_rate = 150_000;
    sets[0][1].k_us = 20;
    sets[0][1].t_us = 30;
    sets[0][1].f_rounds = 2;
    sets[0][1].r_ai = 20_000;
    sets[0][1].tgt_clamp = 1'b0;
    sets[1][0] = sets[0][0];
    sets[1][0].g_shift = 6;
    sets[1][0].min_rate = 10_000;
    sets[1][0].k_us = 40;
    sets[1][0].t_us = 45;
    sets[1][1] = sets[1][0];
    sets[1][1].g_shift = 1;
    sets[1][1].min_rate = 120_000;
    sets[1][1].k_us = 25;
    sets[1][1].t_us = 35;
    sets[1][1].hai_en = 1'b0;
    sets[1][1].f_rounds = 1;

    for (int c = 0; c < 2; c++) begin
      write_class_params(c, sets[c][0]);
      write_phase(fd, 0, c, sets[c][0]);
    end
    env.commit_expect(vg_pkg::ST_OK);

    // QPs start part way down, with alpha below 1.0 so that the gain shows. Busy QPs get a CNP
    // every hundred cycles or so, quiet ones one every few tens of microseconds so that their
    // timers expire in between.
    create_range(0, 32, 0, qpns);
    create_range(1000, 8, 1, qpns);
    create_range(100, 16, 0, quiet);
    create_range(1100, 8, 1, quiet);
    foreach (quiet[i]) all.push_back(quiet[i]);
    foreach (qpns[i]) all.push_back(qpns[i]);
    foreach (all[i]) begin
      vg_pkg::vg_rp_ctx_t ctx = '0;
      vg_pkg::vg_status_e status;
      ctx.rc = 24'($urandom_range(300_000, 100_000));
      ctx.rt = 24'($urandom_range(800_000, 300_000));
      ctx.rc_frac = 8'($urandom);
      ctx.rt_frac = 8'($urandom);
      ctx.alpha = 25'($urandom_range(1 << 24, 1 << 22));
      env.ctx_write(all[i], ctx, status);
      if (status != vg_pkg::ST_OK)
        st.error($sformatf("context write of QP %0d: %s", all[i], status.name()));
    end

    env.tp.ready_pct = 80;
    env.pb.ready_pct = 70;
    traffic_done = 1'b0;
    fork
      begin
        env.traffic(phases * 3000 + 2000, qpns, 30, 60, 10, 20, 2048);
        traffic_done = 1'b1;
      end
      while (!traffic_done) begin
        int unsigned q = quiet[$urandom_range(quiet.size()-1, 0)];
        @(posedge vif.clk);
        if ($urandom_range(99, 0) < 15 && env.tp.backlog(q) < 6)
          env.tp.add_packet(q, $urandom_range(2048, 64));
        if ($urandom_range(999, 0) < 3 && env.rx.cnp_age(q) > 8000)
          env.rx.send(q, st.qp_tc[q], 1'b0, 1'b1);
      end
    join_none

    for (int unsigned p = 1; p <= phases; p++) begin
      env.wait_cycles($urandom_range(3200, 1800));
      for (int c = 0; c < 2; c++) write_class_params(c, sets[c][p%2]);
      env.commit_expect(vg_pkg::ST_OK);
      $fdisplay(fd, "commit %0d start %0d done %0d", p, env.commit_start[$], env.commit_done[$]);
      for (int c = 0; c < 2; c++) write_phase(fd, p, c, sets[c][p%2]);
    end
    while (!traffic_done) @(posedge vif.clk);
    env.quiesce();
    $fclose(fd);

    begin
      int unsigned cnps = 0, timers = 0;
      foreach (env.trace.records[i]) begin
        if (env.trace.records[i].op.cnp) cnps++;
        if (env.trace.records[i].op.alpha_decay || env.trace.records[i].op.inc_timer) timers++;
      end
      st.note($sformatf(
              "%0d trace records, %0d of them CNPs, %0d timer events, %0d commits",
              env.trace.records.size(),
              cnps,
              timers,
              phases
              ));
      if (cnps < 1000) st.error($sformatf("only %0d CNP records in the trace", cnps));
      if (timers < 50) st.error($sformatf("only %0d timer records in the trace", timers));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Commands, their error statuses, busy and CMD_DONE
  task automatic test_reg_commands();
    logic [31:0] value;
    vg_pkg::vg_rp_ctx_t ctx, first, written;
    vg_pkg::vg_status_e status;
    int unsigned last_qpn = st.num_qp - 1;
    int unsigned qpns[$];

    // A create above the sweep pointer waits, so CMD_BUSY can be seen for a long time
    env.reset($urandom_range(8, 1));
    axi.max_delay = 0;
    axi.write(regs.CMD_QPN, 32'hFFFF_FFFF);
    axi.check(regs.CMD_QPN, 32'h1FFF, '1, "after writing all ones");
    axi.write(regs.CMD_QPN, last_qpn);
    axi.write(regs.CMD, regs.OP_CREATE | (2 << 8));
    axi.read(regs.STATUS, value);
    if (value[1] !== 1'b1 || value[0] !== 1'b0)
      st.error($sformatf("STATUS 0x%08h while a create waits on the sweep", value));
    axi.read(regs.CMD_STATUS, value);
    if (value !== 32'h8000_0000)
      st.error($sformatf("CMD_STATUS 0x%08h while the first command waits", value));
    axi.write(regs.CMD, regs.OP_SNAPSHOT, axi.SLVERR);
    axi.write(regs.CMD, regs.OP_DESTROY, axi.SLVERR);
    axi.write(regs.CMD_QPN, 32'h0005, axi.SLVERR);
    axi.check(regs.CMD_QPN, last_qpn, '1, "after a write while busy");
    for (int i = 0; i < 5; i++) begin
      axi.write(regs.CMD_DATA0 + 16'(4 * i), 32'hA5A5_0000 + i, axi.SLVERR);
      axi.check(regs.CMD_DATA0 + 16'(4 * i), 32'h0, '1, "after a write while busy");
    end
    env.commit_expect(vg_pkg::ST_OK);
    check_irq_status(32'h2, "with a command running");
    axi.write(regs.IRQ_STATUS, 32'h2);
    axi.read(regs.CMD_STATUS, value);
    if (value[31] !== 1'b1) st.error("create finished before the sweep could have reached its QP");
    do axi.read(regs.CMD_STATUS, value); while (value[31] && vif.cycle < 40 * st.num_qp);
    if (value !== 32'h0000_0100)
      st.error($sformatf("CMD_STATUS 0x%08h after the create, expected 0x100", value));
    st.created[last_qpn] = 1'b1;
    st.qp_tc[last_qpn]   = 2;
    check_irq_status(32'h1, "after the create");
    check_irq(1'b0, "with CMD_DONE disabled");
    axi.write(regs.IRQ_ENABLE, 32'h1);
    check_irq(1'b1, "with CMD_DONE enabled");
    axi.write(regs.IRQ_STATUS, 32'h1);
    check_irq(1'b0, "after CMD_DONE was cleared");
    env.wait_init_done();

    // Create state
    env.ctx_read(last_qpn, first, status);
    if (status != vg_pkg::ST_OK) st.error($sformatf("context read: %s", status.name()));
    check_irq(1'b1, "after a context read with CMD_DONE enabled");
    axi.write(regs.IRQ_ENABLE, 32'h0);
    axi.write(regs.IRQ_STATUS, 32'h1);
    if (first.rc != regs.RATE_MAX || first.rt != regs.RATE_MAX || first.rc_frac != 0 ||
        first.rt_frac != 0 || first.alpha != vg_pkg::ALPHA_ONE ||
        first.tstage != 0 || first.bstage != 0 || !first.inc_flag || first.k_armed ||
        first.t_armed || first.tc != 2 || !first.created)
      st.error($sformatf("context after create %p", first));

    // Errors change nothing
    env.command_expect(regs.OP_CREATE, last_qpn, 5, vg_pkg::ST_EXISTS);
    env.ctx_read(last_qpn, ctx, status);
    if (ctx !== first) st.error($sformatf("context changed by a failed create: %p", ctx));
    env.command_expect(regs.OP_DESTROY, 17, 0, vg_pkg::ST_MISSING);
    env.command_expect(regs.OP_CTX_READ, 17, 0, vg_pkg::ST_MISSING);
    env.command_expect(regs.OP_CTX_WRITE, 17, 0, vg_pkg::ST_MISSING);
    env.command_expect(regs.OP_CTX_READ, 17, 0, vg_pkg::ST_MISSING);
    env.command_expect(regs.OP_TB_LOAD, 0, 0, vg_pkg::ST_QPS_EXIST);
    for (int op = 0; op < 16; op++)
      if (op == 0 || op > 6) env.command_expect(op, last_qpn, 0, vg_pkg::ST_BAD_OP);
    env.ctx_read(last_qpn, ctx, status);
    if (ctx !== first) st.error($sformatf("context changed by failed commands: %p", ctx));

    // A failed command leaves CMD_DATA alone, a context read clears the bits above the context
    for (int i = 0; i < 5; i++) axi.write(regs.CMD_DATA0 + 16'(4 * i), 32'hFFFF_FFF0 + i);
    env.command_expect(regs.OP_CTX_READ, 17, 0, vg_pkg::ST_MISSING);
    for (int i = 0; i < 5; i++)
      axi.check(regs.CMD_DATA0 + 16'(4 * i), 32'hFFFF_FFF0 + i, '1, "after a failed context read");
    env.ctx_read(last_qpn, ctx, status);
    axi.check(regs.CMD_DATA0 + 16'h10, 32'h0, 32'hFFFF_FFFF << (vg_pkg::CTX_W - 128),
              "above the context after a context read");

    // Destroy, re-create: generation and epoch step by one
    env.destroy(last_qpn);
    env.command_expect(regs.OP_DESTROY, last_qpn, 0, vg_pkg::ST_MISSING);
    env.command_expect(regs.OP_CTX_READ, last_qpn, 0, vg_pkg::ST_MISSING);
    env.command_expect(regs.OP_CTX_WRITE, last_qpn, 0, vg_pkg::ST_MISSING);
    env.create(last_qpn, 6);
    env.ctx_read(last_qpn, ctx, status);
    if (ctx.gen != first.gen + 4'd1 || ctx.epoch != first.epoch + 4'd1 || ctx.tc != 6 ||
        !ctx.created)
      st.error($sformatf("context after re-create %p, first create %p", ctx, first));
    first = ctx;

    // Context write sets only the rate and stage fields
    written = ctx;
    written.rc = 24'd1_234_567;
    written.rt = 24'd2_345_678;
    written.rc_frac = 8'h5A;
    written.rt_frac = 8'hC3;
    written.alpha = 25'h0AB_CDEF;
    written.tstage = 8'd3;
    written.bstage = 8'd200;
    written.inc_flag = !ctx.inc_flag;
    written.k_armed = 1'b1;
    written.k_deadline = 18'h2_5555;
    written.tc = 3'd1;
    written.created = 1'b0;
    written.gen = ~ctx.gen;
    written.epoch = ~ctx.epoch;
    env.ctx_write(last_qpn, written, status);
    if (status != vg_pkg::ST_OK) st.error($sformatf("context write: %s", status.name()));
    env.ctx_read(last_qpn, ctx, status);
    begin
      vg_pkg::vg_rp_ctx_t expected = first;
      expected.rc = written.rc;
      expected.rt = written.rt;
      expected.rc_frac = written.rc_frac;
      expected.rt_frac = written.rt_frac;
      expected.alpha = written.alpha;
      expected.tstage = written.tstage;
      expected.bstage = written.bstage;
      if (ctx !== expected)
        st.error($sformatf("context after a write %p, expected %p", ctx, expected));
    end

    // Timebase load once every QP is gone
    create_range(40, 3, 4, qpns);
    env.command_expect(regs.OP_TB_LOAD, 0, 0, vg_pkg::ST_QPS_EXIST);
    env.destroy(last_qpn);
    foreach (qpns[i]) env.destroy(qpns[i]);
    begin
      logic [47:0] loaded = 48'h1234_FFFF_F000;
      logic [31:0] low, high;
      longint unsigned start;
      real elapsed;
      axi.write(regs.CMD_DATA0, loaded[31:0]);
      axi.write(regs.CMD_DATA0 + 16'h4, 32'(loaded[47:32]));
      start = vif.cycle;
      env.command_expect(regs.OP_TB_LOAD, 0, 0, vg_pkg::ST_OK);
      axi.read(regs.TIME_LO, low);
      axi.read(regs.TIME_HI, high);
      elapsed = real'({high[15:0], low} - loaded);
      if ({high[15:0], low} < loaded || elapsed > real'(vif.cycle - start) * 3.01 + 4.0)
        st.error($sformatf(
                 "timebase 0x%04h_%08h after loading 0x%012h %0d cycles earlier",
                 high,
                 low,
                 loaded,
                 vif.cycle - start
                 ));
    end

    // Snapshot has no error status
    env.command_expect(regs.OP_SNAPSHOT, 8191, 7, vg_pkg::ST_OK);

    // A commit written while one runs gets SLVERR
    commit_while_busy();
  endtask

  // The commit is kept busy by events in flight, and irq_o marks its end. Writes a few cycles
  // either side of that edge are not judged.
  task automatic commit_while_busy();
    int unsigned qpns[$];
    int unsigned caught = 0, shadow_caught = 0;
    logic [15:0] shadow = regs.class_addr(7, regs.N_NS);
    create_range(200, 32, 0, qpns);
    axi.write(regs.IRQ_ENABLE, 32'h2);
    for (int attempt = 0; attempt < 10; attempt++) begin
      logic [1:0] commit_resp, shadow_resp;
      logic [31:0] value, old_value;
      logic [31:0] new_value = 32'($urandom_range(1000, 1)) + 32'd50_000;
      bit ok;
      longint unsigned commit_cycle, shadow_cycle, done_cycle;
      bit stop = 1'b0;
      axi.write(regs.IRQ_STATUS, 32'h2);
      axi.read(shadow, old_value);
      fork
        while (!stop) begin
          @(posedge vif.clk);
          foreach (qpns[i])
          if (env.rx.cnp_age(qpns[i]) >= 34 && env.rx.queue.size() == 0)
            env.rx.send(qpns[i], 0, 1'b0, 1'b1);
        end
      join_none
      env.wait_cycles(100);
      axi.max_delay = 0;
      done_cycle = 0;
      fork
        begin
          axi.write(regs.COMMIT, 32'h1);
          axi.write_raw(regs.COMMIT, 32'h1, 4'hf, commit_resp, ok);
          commit_cycle = axi.aw_cycle > axi.w_cycle ? axi.aw_cycle : axi.w_cycle;
          axi.write_raw(shadow, new_value, 4'hf, shadow_resp, ok);
          shadow_cycle = axi.aw_cycle > axi.w_cycle ? axi.aw_cycle : axi.w_cycle;
        end
        begin
          longint unsigned limit = vif.cycle + 5000;
          while (!vif.irq && vif.cycle < limit) @(posedge vif.clk);
          done_cycle = vif.cycle;
        end
      join
      stop = 1'b1;
      env.wait_cycles(200);
      do axi.read(regs.COMMIT_STATUS, value); while (value[31]);
      if (value[3:0] != 0) st.error($sformatf("COMMIT_STATUS 0x%08h", value));

      if (commit_cycle + 2 < done_cycle) begin
        caught++;
        if (commit_resp !== axi.SLVERR)
          st.error($sformatf(
                   "COMMIT written at cycle %0d, busy until %0d: response %b",
                   commit_cycle,
                   done_cycle,
                   commit_resp
                   ));
      end else if (commit_cycle > done_cycle + 2 && commit_resp !== axi.OKAY)
        st.error($sformatf(
                 "COMMIT written at cycle %0d after the commit ended at %0d: response %b",
                 commit_cycle,
                 done_cycle,
                 commit_resp
                 ));

      axi.read(shadow, value);
      if (shadow_cycle + 2 < done_cycle) begin
        shadow_caught++;
        if (shadow_resp !== axi.SLVERR || value != old_value)
          st.error($sformatf(
                   "shadow write at cycle %0d, commit busy until %0d: response %b, value %0d",
                   shadow_cycle,
                   done_cycle,
                   shadow_resp,
                   value
                   ));
      end else if (shadow_cycle > done_cycle + 2) begin
        if (shadow_resp !== axi.OKAY || value != new_value)
          st.error($sformatf(
                   "shadow write at cycle %0d after the commit: response %b, value %0d",
                   shadow_cycle,
                   shadow_resp,
                   value
                   ));
      end
      if (value == new_value) regs.shadow[shadow] = new_value;
    end
    axi.write(regs.IRQ_ENABLE, 32'h0);
    st.note($sformatf(
            "COMMIT landed in a busy commit in %0d of 10 attempts, a shadow write in %0d",
            caught,
            shadow_caught
            ));
    if (caught == 0) st.error("no COMMIT write landed while a commit was busy");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Out-of-range QPNs, reachable only in a build with fewer QPs than QPN values
  task automatic test_reg_bad_qpn();
    int unsigned bad [$] = '{st.num_qp, st.num_qp + 1, 4095, 8191};
    int unsigned qpns[$];
    if (st.num_qp >= 8192) begin
      st.error("this test needs a configuration with fewer than 8,192 QPs");
      return;
    end
    bring_up();
    axi.check(regs.NUM_QP, st.num_qp, '1, "configured QPs");
    foreach (bad[i]) begin
      env.command_expect(regs.OP_CREATE, bad[i], 0, vg_pkg::ST_BAD_QPN);
      env.command_expect(regs.OP_DESTROY, bad[i], 0, vg_pkg::ST_BAD_QPN);
      env.command_expect(regs.OP_CTX_READ, bad[i], 0, vg_pkg::ST_BAD_QPN);
      env.command_expect(regs.OP_CTX_WRITE, bad[i], 0, vg_pkg::ST_BAD_QPN);
    end
    env.command_expect(regs.OP_SNAPSHOT, bad[0], 0, vg_pkg::ST_OK);
    env.command_expect(9, bad[0], 0, vg_pkg::ST_BAD_OP);
    for (int unsigned q = 0; q < st.num_qp; q++) env.create(q, q % 2);
    axi.write(regs.IRQ_STATUS, 32'hFF);
    check_irq_status(32'h0, "before the port checks");

    // Each port alone sets BAD_QPN and its own counter
    for (int port = 0; port < 4; port++) begin
      int unsigned q = bad[$urandom_range(bad.size()-1, 0)];
      case (port)
        0: env.rx.send(q, 0, 1'b0, 1'b1);
        1: env.rx.send(q, 0, 1'b1, 1'b0);
        2: env.tp.report(q, 0, 100);
        default: begin
          env.tp.inject_completion(q, 64);
        end
      endcase
      env.wait_cycles(200);
      check_irq_status(32'h40, $sformatf("after a bad QPN on port %0d", port));
      axi.write(regs.IRQ_ENABLE, 32'h40);
      check_irq(1'b1, "with BAD_QPN enabled");
      axi.write(regs.IRQ_STATUS, 32'h40);
      check_irq(1'b0, "after BAD_QPN was cleared");
      axi.write(regs.IRQ_ENABLE, 32'h0);
    end
    env.snapshot();
    env.check_port_drop(vg_pkg::PD_RX_CNP_BAD_QPN, 1);
    env.check_port_drop(vg_pkg::PD_RX_CE_BAD_QPN, 1);
    env.check_port_drop(vg_pkg::PD_BL_BAD_QPN, 1);
    env.check_port_drop(vg_pkg::PD_CPL_BAD_QPN, 1);
    for (int k = 0; k < vg_pkg::NUM_PORT_DROPS; k++)
      if (!(k inside {vg_pkg::PD_RX_CNP_BAD_QPN, vg_pkg::PD_RX_CE_BAD_QPN, vg_pkg::PD_BL_BAD_QPN,
                      vg_pkg::PD_CPL_BAD_QPN}))
        env.check_port_drop(k, 0);
    env.check_class_stat(0, vg_pkg::SC_CNP_RX, 0);
    env.check_class_stat(0, vg_pkg::SC_CE_MARKED, 0);
    env.check_class_stat(0, vg_pkg::SC_COMPLETIONS, 0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Statistics snapshot against the testbench's own counts
  longint unsigned drops_expected[vg_pkg::NUM_PORT_DROPS];
  longint unsigned cnp_ignored[8];
  longint unsigned ce_ignored[8];
  longint unsigned rate_cuts[8];

  // Traffic to missing QPs or with the wrong class; rx records use class 6, which has no QP
  task automatic foreign_traffic(int unsigned created_qpn);
    int unsigned q = 5000 + $urandom_range(999, 0);
    case ($urandom_range(
        4, 0
    ))
      0: begin
        env.rx.send(q, 6, 1'b0, 1'b1);
        drops_expected[vg_pkg::PD_RX_CNP_NOT_CREATED]++;
      end
      1: begin
        env.rx.send(q, 6, 1'b1, 1'b0);
        drops_expected[vg_pkg::PD_RX_CE_NOT_CREATED]++;
      end
      2: env.tp.report(q, 0, 200);
      3: env.tp.report(created_qpn, (st.qp_tc[created_qpn] + 1) % 8, 200);
      default: begin
        env.tp.inject_completion(q, $urandom_range(4000, 1));
      end
    endcase
  endtask

  task automatic stats_traffic(int unsigned cycles, int unsigned qpns[$]);
    env.mac.toggle_permille = 4;
    env.mac.toggle_mask = 8'h7F;
    env.tp.ready_pct = 70;
    env.pb.ready_pct = 60;
    repeat (cycles) begin
      @(posedge vif.clk);
      if ($urandom_range(99, 0) < 40) begin
        int unsigned q = qpns[$urandom_range(qpns.size()-1, 0)];
        if (env.tp.backlog(q) < 4) env.tp.add_packet(q, $urandom_range(2048, 64));
      end
      if (env.rx.queue.size() == 0) begin
        int unsigned q = qpns[$urandom_range(qpns.size()-1, 0)];
        int unsigned c = st.qp_tc[q];
        int unsigned roll = $urandom_range(99, 0);
        vg_pkg::vg_class_param_t p = regs.class_params(c);
        bit dcqcn = (p.mode == vg_pkg::MODE_DCQCN);
        if (roll < 15 && env.rx.cnp_age(q) >= (c == 1 ? 3000 : 40)) begin
          env.rx.send(q, c, 1'b0, 1'b1);
          if (dcqcn && p.rp_en) rate_cuts[c]++;
          else cnp_ignored[c]++;
        end else if (roll >= 15 && roll < 25) begin
          env.rx.send(q, c, 1'b1, 1'b0);
          if (!(dcqcn && p.np_en)) ce_ignored[c]++;
        end else if (roll == 99) foreign_traffic(q);
      end
    end
  endtask

  task automatic check_stats(string when);
    logic [63:0] value;
    longint unsigned rx_cnps[8], rx_marks[8];
    for (int c = 0; c < 8; c++) begin
      rx_cnps[c]  = env.rx.cnps[c];
      rx_marks[c] = env.rx.marks[c];
    end
    drops_expected[vg_pkg::PD_BL_NOT_CREATED] = env.tp.bl_not_created;
    drops_expected[vg_pkg::PD_BL_BAD_CLASS] = env.tp.bl_bad_class;
    drops_expected[vg_pkg::PD_CPL_NOT_CREATED] = env.tp.cpl_not_created;
    st.note({"checking statistics ", when});
    for (int c = 0; c < 8; c++) begin
      env.check_class_stat(c, vg_pkg::SC_GRANTS, env.tp.grants[c]);
      env.check_class_stat(c, vg_pkg::SC_GRANT_BYTES, env.tp.grant_bytes[c]);
      env.check_class_stat(c, vg_pkg::SC_CNP_SENT, env.pb.sent[c]);
      env.check_class_stat(c, vg_pkg::SC_CNP_DROPPED, 0);
      env.check_class_stat(c, vg_pkg::SC_CNP_IGNORED, cnp_ignored[c]);
      env.check_class_stat(c, vg_pkg::SC_CE_IGNORED, ce_ignored[c]);
      env.check_class_stat(c, vg_pkg::SC_COMPLETIONS, env.tp.cpl_count[c]);
      env.check_class_stat(c, vg_pkg::SC_COMPL_BYTES, env.tp.cpl_bytes[c]);
      env.check_class_stat(c, vg_pkg::SC_RATE_CUTS, rate_cuts[c]);
      env.check_class_stat(c, vg_pkg::SC_PAUSED_CYCLES, env.mac.paused_cycles[c]);

      // CNP_RX counts every QPN in range, CE_MARKED only created QPs
      env.check_class_stat(c, vg_pkg::SC_CNP_RX, rx_cnps[c]);
      env.check_class_stat(c, vg_pkg::SC_CE_MARKED, c == 6 ? 0 : rx_marks[c]);

      // Timer and byte events are bounded by the trace records around the snapshot edge. A
      // stale byte event is counted with no record, so byte events get a lower bound only.
      begin
        longint unsigned timer_low = 0, timer_high = 0, byte_low = 0;
        vg_pkg::vg_class_param_t p = regs.class_params(c);
        bit applies = (p.mode == vg_pkg::MODE_DCQCN) && p.rp_en;
        foreach (env.trace.records[i]) begin
          vg_pkg::vg_trace_t r = env.trace.records[i];
          bit timer_op = r.op.alpha_decay || r.op.inc_timer;
          if (r.ctx.tc != c || r.cfg) continue;
          if (env.trace.cycles[i] + 20 < env.cmd_start) begin
            if (timer_op) timer_low++;
            if (r.op.inc_byte) byte_low++;
          end
          if (env.trace.cycles[i] < env.cmd_start + 20 && (timer_op || r.op == 0)) timer_high++;
        end
        env.class_stat(c, vg_pkg::SC_TIMER_EVENTS, value);
        if (value < timer_low || (applies && value > timer_high))
          st.error($sformatf(
                   "class %0d TIMER_EVENTS %0d, trace records give %0d to %0d",
                   c,
                   value,
                   timer_low,
                   timer_high
                   ));
        env.class_stat(c, vg_pkg::SC_BYTE_EVENTS, value);
        if (value < byte_low)
          st.error($sformatf(
                   "class %0d BYTE_EVENTS %0d, below the %0d byte records", c, value, byte_low));
      end
    end
    for (int k = 0; k < vg_pkg::NUM_PORT_DROPS; k++) env.check_port_drop(k, drops_expected[k]);
  endtask

  task automatic read_bank(ref logic [63:0] bank[$]);
    logic [63:0] value;
    bank.delete();
    for (int c = 0; c < 8; c++)
      for (int i = 0; i < vg_pkg::NUM_CLASS_STATS; i++) begin
        env.class_stat(c, i, value);
        bank.push_back(value);
      end
    for (int k = 0; k < vg_pkg::NUM_PORT_DROPS; k++) begin
      env.port_drop(k, value);
      bank.push_back(value);
    end
  endtask

  task automatic test_reg_stats();
    int unsigned qpns[$];
    logic [63:0] first[$], again[$];
    longint unsigned grants_before;

    bring_up();
    axi.max_delay = 1;

    // Classes 0 and 1 DCQCN, 2 without RP, 3 without NP, 4 static, 5 unlimited. Class 1 has
    // short timers and few CNPs, so that its timers expire.
    env.write_shadow(regs.class_addr(1, regs.TIMERS), {4'd0, 12'd4, 4'd0, 12'd3});
    env.write_shadow(regs.class_addr(2, regs.CTRL), regs.CTRL_RESET & ~32'h10);
    env.write_shadow(regs.class_addr(3, regs.CTRL), regs.CTRL_RESET & ~32'h20);
    env.write_shadow(regs.class_addr(4, regs.CTRL), regs.CTRL_RESET | 32'h1);
    env.write_shadow(regs.class_addr(4, regs.STATIC_RATE), 32'd3_200_000);
    env.write_shadow(regs.class_addr(5, regs.CTRL), regs.CTRL_RESET | 32'h2);
    for (int c = 0; c < 6; c++) env.write_shadow(regs.class_addr(c, regs.B_BYTES), 32'd100_000);
    env.commit_expect(vg_pkg::ST_OK);
    for (int c = 0; c < 6; c++) create_range(300 * c + 1, 8, c, qpns);
    env.clear_counts();

    stats_traffic(30000, qpns);
    env.quiesce();
    env.snapshot();
    check_stats("at the first quiet point");
    read_bank(first);

    // The bank holds still while the live counters move, here with patterned back-pressure
    env.resume();
    env.tp.ready_pattern = '{1, 0, 1, 1, 0, 0, 0, 1};
    env.pb.ready_pattern = '{0, 0, 1, 0, 1};
    grants_before = env.tp.grants.sum();
    fork
      stats_traffic(20000, qpns);
      begin
        env.wait_cycles(2000);
        read_bank(again);
        foreach (first[i])
        if (again[i] != first[i])
          st.error(
              $sformatf(
              "snapshot word %0d moved from %0d to %0d without a snapshot", i, first[i], again[i]));
      end
    join
    if (env.tp.grants.sum() == grants_before) st.error("no grant during the second traffic phase");
    env.quiesce();
    read_bank(again);
    foreach (first[i])
      if (again[i] != first[i])
        st.error($sformatf("snapshot word %0d moved without a snapshot", i));
    env.snapshot();
    check_stats("at the second quiet point");
    st.note($sformatf(
            "%0d grants, %0d charged a different length, %0d dropped, %0d reports queued at most",
            env.tp.grant_log.size(),
            env.tp.adjusted,
            env.tp.dropped_grants,
            env.tp.deepest_reports
            ));
    begin
      longint unsigned per_class[8];
      foreach (env.tp.grant_log[i]) per_class[env.tp.grant_log[i].tc]++;
      st.note($sformatf("grants by class %p", per_class));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Interrupt: every sticky bit, its enable and W1C
  task automatic not_created_input(int unsigned port, int unsigned qpn);
    case (port)
      0: env.rx.send(qpn, 0, 1'b0, 1'b1);
      1: env.rx.send(qpn, 0, 1'b1, 1'b0);
      2: env.tp.report(qpn, 0, 300);
      default: env.tp.inject_completion(qpn, 300);
    endcase
  endtask

  task automatic test_reg_irq();
    int unsigned qpns[$];
    logic [63:0] value;
    logic [31:0] status;
    longint unsigned sent, dropped, cuts, overflow;

    bring_up();
    axi.max_delay = 2;
    check_irq(1'b0, "after reset");

    // Command and commit done
    env.snapshot();
    check_irq_status(32'h1, "after a command");
    check_irq(1'b0, "with every enable clear");
    axi.write(regs.IRQ_ENABLE, 32'h1);
    check_irq(1'b1, "with CMD_DONE enabled");
    axi.write(regs.IRQ_ENABLE, 32'h2);
    check_irq(1'b0, "with only COMMIT_DONE enabled");
    env.commit_expect(vg_pkg::ST_OK);
    check_irq_status(32'h3, "after a commit");
    check_irq(1'b1, "with COMMIT_DONE enabled and set");
    axi.write(regs.IRQ_STATUS, 32'h2);
    check_irq(1'b0, "after COMMIT_DONE was cleared");
    check_irq_status(32'h1, "after COMMIT_DONE was cleared");
    axi.write(regs.IRQ_STATUS, 32'h1);
    axi.write(regs.IRQ_ENABLE, 32'h0);

    // NOT_CREATED from each port alone
    for (int port = 0; port < 4; port++) begin
      not_created_input(port, 77 + port);
      env.wait_cycles(200);
      check_irq_status(32'h80, $sformatf("after input %0d for a missing QP", port));
      check_irq(1'b0, "with NOT_CREATED disabled");
      axi.write(regs.IRQ_ENABLE, 32'h80);
      check_irq(1'b1, "with NOT_CREATED enabled");
      axi.write(regs.IRQ_STATUS, 32'h7F);
      check_irq(1'b1, "after clearing the other bits");
      axi.write(regs.IRQ_STATUS, 32'h80);
      check_irq(1'b0, "after NOT_CREATED was cleared");
      axi.write(regs.IRQ_ENABLE, 32'h0);
      check_irq_status(32'h0, "after the clear");
    end
    env.snapshot();
    env.check_port_drop(vg_pkg::PD_RX_CNP_NOT_CREATED, 1);
    env.check_port_drop(vg_pkg::PD_RX_CE_NOT_CREATED, 1);
    env.check_port_drop(vg_pkg::PD_BL_NOT_CREATED, 1);
    env.check_port_drop(vg_pkg::PD_CPL_NOT_CREATED, 1);

    // CNP_QUEUE_FULL: marks for 200 QPs while the packet builder holds off
    create_range(1000, 200, 0, qpns);
    axi.write(regs.IRQ_STATUS, 32'hFF);
    env.pb.hold = 1'b1;
    foreach (qpns[i]) env.rx.send(qpns[i], 0, 1'b1, 1'b0);
    env.wait_cycles(qpns.size() + 300);
    check_irq_status(32'h20, "after marks for 200 QPs with the packet builder stalled");
    axi.write(regs.IRQ_ENABLE, 32'h20);
    check_irq(1'b1, "with CNP_QUEUE_FULL enabled");
    axi.write(regs.IRQ_STATUS, 32'h20);
    check_irq(1'b0, "after CNP_QUEUE_FULL was cleared");
    axi.write(regs.IRQ_ENABLE, 32'h0);
    env.pb.hold = 1'b0;
    env.wait_cycles(2000);
    env.snapshot();
    sent = env.pb.log.size();
    env.check_class_stat(7, vg_pkg::SC_CNP_SENT, sent);
    env.check_class_stat(0, vg_pkg::SC_CE_MARKED, qpns.size());
    env.class_stat(0, vg_pkg::SC_CNP_DROPPED, value);
    dropped = value;
    if (sent + dropped != qpns.size() || dropped == 0)
      st.error(
          $sformatf(
          "%0d CNP requests sent and %0d dropped for %0d marked QPs", sent, dropped, qpns.size()));
    begin
      bit seen[int];
      foreach (env.pb.log[i]) begin
        if (seen.exists(env.pb.log[i].qpn))
          st.error($sformatf("two CNP requests for QP %0d", env.pb.log[i].qpn));
        seen[env.pb.log[i].qpn] = 1'b1;
      end
    end
    $display("MEASURED: CNP requests that fit with the packet builder stalled: %0d", sent);

    // CNP_OVERFLOW: CNPs for one QP in every cycle
    axi.write(regs.IRQ_STATUS, 32'hFF);
    repeat (400) env.rx.send(1000, 0, 1'b0, 1'b1);
    env.wait_cycles(3000);
    check_irq_status(32'h10, "after a CNP in every cycle for one QP");
    axi.write(regs.IRQ_ENABLE, 32'h10);
    check_irq(1'b1, "with CNP_OVERFLOW enabled");
    axi.write(regs.IRQ_STATUS, 32'h10);
    check_irq(1'b0, "after CNP_OVERFLOW was cleared");
    axi.write(regs.IRQ_ENABLE, 32'h0);
    env.snapshot();
    // The CNP for a missing QP earlier in the test counts too: CNP_RX takes every QPN in range
    env.check_class_stat(0, vg_pkg::SC_CNP_RX, 401);
    env.class_stat(0, vg_pkg::SC_RATE_CUTS, value);
    cuts = value;
    env.port_drop(vg_pkg::PD_RX_CNP_OVERFLOW, value);
    overflow = value;
    if (cuts + overflow != 400 || overflow == 0)
      st.error($sformatf("%0d CNPs applied and %0d overflowed of 400", cuts, overflow));
    if (env.trace.count_op(1000, 4'b1000) != cuts)
      st.error($sformatf(
               "%0d CNP trace records for QP 1000, RATE_CUTS %0d",
               env.trace.count_op(
                   1000, 4'b1000
               ),
               cuts
               ));
    $display("MEASURED: CNPs for one QP applied out of 400 sent in consecutive cycles: %0d", cuts);

    // irq_o is the OR of status AND enable
    env.snapshot();
    env.commit_expect(vg_pkg::ST_OK);
    not_created_input(2, 90);
    env.wait_cycles(100);
    axi.read(regs.IRQ_STATUS, status);
    if (status != 32'h83) st.error($sformatf("IRQ_STATUS 0x%08h, expected 0x83", status));
    repeat (24) begin
      logic [31:0] enable = $urandom & regs.IRQ_MASK;
      axi.write(regs.IRQ_ENABLE, enable);
      check_irq(|(status & enable), $sformatf("with IRQ_ENABLE 0x%02h", enable));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reset in mid-traffic, then an access on every input in the first cycle out of reset
  bit reads_stop;

  task automatic background_reads();
    while (!reads_stop) begin
      logic [31:0] value;
      logic [1:0] resp;
      bit ok;
      axi.read_raw(regs.ID, value, resp, ok);
      if (ok && (resp !== axi.OKAY || value !== 32'h5647_4343))
        st.error($sformatf("ID read during traffic: 0x%08h response %b", value, resp));
      env.wait_cycles($urandom_range(20, 0));
    end
  endtask

  task automatic test_reset_traffic();
    env.reset($urandom_range(8, 1));
    env.wait_init_done();

    for (int iteration = 0; iteration < 4; iteration++) begin
      int unsigned qpns[$];
      int unsigned base = 20 + 1000 * iteration;
      int unsigned low_cycles = (iteration == 3) ? 0 : $urandom_range(12, 1);
      int unsigned records_at_reset;
      longint unsigned e3;
      logic [31:0] read_data;
      logic [1:0] write_resp, read_resp;
      bit write_ok, read_ok;
      vg_pkg::vg_rp_ctx_t ctx;
      vg_pkg::vg_status_e status;

      // Non-default settings and traffic that reset must clear
      axi.max_delay = 2;
      env.write_shadow(regs.CNP_CLASS, 5);
      env.write_shadow(regs.class_addr(0, regs.MIN_RATE), 32'd6_400);
      axi.write(regs.IRQ_ENABLE, 32'h80);
      if (iteration != 1) begin
        env.commit_expect(vg_pkg::ST_OK);
        create_range(base, 8, 0, qpns);
        create_range(base + 500, 8, 1, qpns);
      end else begin
        // Reset while a create waits on the sweep
        env.reset($urandom_range(4, 1));
        axi.write(regs.CMD_QPN, st.num_qp - 1);
        axi.write(regs.CMD, regs.OP_CREATE);
        axi.write(regs.IRQ_ENABLE, 32'h80);
      end
      env.mac.toggle_permille = 3;
      env.mac.toggle_mask = 8'h0F;
      env.tp.ready_pct = 70;
      reads_stop = 1'b0;
      env.traffic_stop = 1'b0;
      fork
        env.traffic(1_000_000, qpns, 40, 20, 20);
        background_reads();
      join_none
      env.wait_cycles(iteration == 1 ? $urandom_range(1500, 300) : $urandom_range(5000, 1500));

      // Reset at a random point inside a cycle
      reads_stop = 1'b1;
      env.traffic_stop = 1'b1;
      env.mac.toggle_permille = 0;
      env.mac.pause = '0;
      st.note($sformatf("reset %0d, rst_ni low for %0d cycles", iteration, low_cycles));
      env.assert_reset();
      records_at_reset = env.trace.records.size();
      env.tp.clear_counts();
      env.rx.clear_counts();
      env.mac.clear_counts();
      env.pb.clear_counts();
      repeat (low_cycles) @(posedge vif.clk);
      env.release_reset();

      // First cycle out of reset: rst_ni rose before E1, the block leaves reset at E2
      @(posedge vif.clk);
      @(negedge vif.clk);
      if (vif.blk_rst_n) st.error("testbench reset model left reset early");
      env.tp.report(17, 0, 100);
      env.tp.inject_completion(44, 64);
      env.rx.send(33, 0, 1'b1, 1'b0);
      @(posedge vif.clk);
      e3 = vif.cycle + 1;
      axi.max_delay = 0;
      fork
        axi.write_raw(regs.CMD_QPN, 32'h0ABC, 4'hf, write_resp, write_ok);
        axi.read_raw(regs.ID, read_data, read_resp, read_ok);
        begin
          @(posedge vif.clk);
          if (!(vif.bl_valid && vif.cpl_valid && vif.rx_valid))
            st.error("testbench did not present its inputs in the first cycle out of reset");
          if (!(vif.awready && vif.wready && vif.arready && vif.bl_ready && vif.cpl_ready)) begin
            int unsigned wait_bl = 0;
            st.error($sformatf(
                     "readies aw %b w %b ar %b bl %b cpl %b in the first cycle out of reset",
                     vif.awready,
                     vif.wready,
                     vif.arready,
                     vif.bl_ready,
                     vif.cpl_ready
                     ));
            if (!vif.bl_ready) begin
              while (!vif.bl_ready && wait_bl < 20000) begin
                @(posedge vif.clk);
                wait_bl++;
              end
              st.note($sformatf("bl_ready_o rose %0d cycles later", wait_bl));
            end
          end
        end
      join
      if (axi.aw_cycle != e3 || axi.w_cycle != e3 || axi.ar_cycle != e3)
        st.error($sformatf(
                 "AXI accepted at cycles %0d %0d %0d, expected %0d",
                 axi.aw_cycle,
                 axi.w_cycle,
                 axi.ar_cycle,
                 e3
                 ));
      if (write_resp !== axi.OKAY || read_resp !== axi.OKAY || read_data !== 32'h5647_4343)
        st.error($sformatf(
                 "first-cycle write response %b, read response %b data 0x%08h",
                 write_resp,
                 read_resp,
                 read_data
                 ));

      // Outcomes
      axi.max_delay = 1;
      axi.check(regs.CMD_QPN, 32'h0ABC, '1, "written in the first cycle");
      axi.check(regs.CMD_STATUS, 32'h0, '1, "after reset");
      axi.check(regs.COMMIT_STATUS, 32'h0, '1, "after reset");
      axi.check(regs.IRQ_ENABLE, 32'h0, '1, "after reset");
      axi.read(regs.STATUS, read_data);
      if (read_data[2:1] != 0) st.error($sformatf("STATUS 0x%08h after reset", read_data));
      env.wait_init_done();
      check_irq_status(32'h80, "after inputs for missing QPs in the first cycle");
      check_irq(1'b0, "with the enables reset");
      foreach (regs.shadow[a]) axi.check(16'(a), regs.shadow[a], '1, "shadow after reset");
      env.check_active("after reset");
      env.command_expect(regs.OP_CTX_READ, base, 0, vg_pkg::ST_MISSING);
      env.command_expect(regs.OP_CTX_READ, st.num_qp - 1, 0, vg_pkg::ST_MISSING);
      env.snapshot();
      for (int k = 0; k < vg_pkg::NUM_PORT_DROPS; k++)
      env.check_port_drop(k,
                          k inside {vg_pkg::PD_BL_NOT_CREATED, vg_pkg::PD_CPL_NOT_CREATED,
                                         vg_pkg::PD_RX_CE_NOT_CREATED});
      for (int c = 0; c < 8; c++)
      for (int i = 0; i < vg_pkg::NUM_CLASS_STATS; i++) env.check_class_stat(c, i, 0);
      if (env.trace.records.size() != records_at_reset)
        st.error($sformatf(
                 "%0d trace records after reset with no QP created",
                 env.trace.records.size() - records_at_reset
                 ));
      axi.write(regs.IRQ_STATUS, 32'hFF);

      // The block works again
      qpns.delete();
      create_range(base + 200, 4, 0, qpns);
      env.traffic_stop = 1'b0;
      env.tp.ready_pct = 100;
      env.traffic(3000, qpns, 50, 5, 5);
      if (env.tp.grants[0] == 0) st.error("no grant after reset");
    end
  endtask
  // ---------------------------------------------------------------------------------------------
  // CNP request port: latency, a stalled builder, and random builder back-pressure
  task automatic test_cnp_port();
    int unsigned qpns[$];
    longint unsigned sent_cycle, limit;
    bit seen[int];
    bring_up();
    create_range(5, 40, 0, qpns);

    // Latency with the builder ready
    env.rx.send(6, 0, 1'b1, 1'b0);
    sent_cycle = vif.cycle + 1;
    limit = vif.cycle + 500;
    while (env.pb.log.size() == 0 && vif.cycle < limit) @(posedge vif.clk);
    if (env.pb.log.size() != 1 || env.pb.log[0].qpn != 6)
      st.error("no CNP request for the marked QP");
    else begin
      longint unsigned latency = env.pb.log[0].cycle - sent_cycle;
      $display("MEASURED: CE mark at rx_i to CNP request accepted: %0d cycles (limit 64)", latency);
      if (latency > 64) st.error($sformatf("CNP request %0d cycles after the mark", latency));
    end

    // A stalled builder sees nothing presented, and the request is kept for it
    env.pb.hold = 1'b1;
    env.wait_cycles(4);
    env.rx.send(5, 0, 1'b1, 1'b0);
    repeat (200) begin
      @(posedge vif.clk);
      if (vif.cnp_valid)
        st.error_kind("cnp stalled", "CNP request presented to a stalled packet builder");
    end
    env.pb.hold = 1'b0;
    env.wait_cycles(50);
    if (env.pb.log.size() != 2 || env.pb.log[1].qpn != 5 || env.pb.log[1].tc != 7)
      st.error($sformatf(
               "%0d CNP requests accepted, expected one each for QPs 6 and 5", env.pb.log.size()));

    // Random back-pressure and pause of the CNP class: every marked QP is sent exactly once
    env.pb.ready_pct = 30;
    env.mac.toggle_permille = 20;
    env.mac.toggle_mask = 8'h80;
    for (int i = 2; i < qpns.size(); i++) env.rx.send(qpns[i], 0, 1'b1, 1'b0);
    env.wait_cycles(3000);
    env.mac.toggle_permille = 0;
    env.mac.pause = '0;
    env.pb.ready_pct = 100;
    env.wait_cycles(500);
    foreach (env.pb.log[i]) begin
      if (seen.exists(env.pb.log[i].qpn))
        st.error($sformatf("two CNP requests for QP %0d", env.pb.log[i].qpn));
      seen[env.pb.log[i].qpn] = 1'b1;
    end
    foreach (qpns[i])
      if (!seen.exists(qpns[i])) st.error($sformatf("no CNP request for QP %0d", qpns[i]));
  endtask
endclass
