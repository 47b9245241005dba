// Testbench environment: the models, reset, commands and statistics helpers

class vg_env;
  vg_tb_state st;
  virtual vg_tb_if vif;
  vg_axil_driver axi;
  vg_reg_model regs;
  vg_transport tp;
  vg_pktbuilder pb;
  vg_mac mac;
  vg_rxpipe rx;
  vg_trace_rec trace;

  // Commit write and completion cycles, for the trace checker
  longint unsigned commit_start[$];
  longint unsigned commit_done[$];

  bit traffic_stop;

  // Cycle at which the last CMD write was accepted
  longint unsigned cmd_start;

  // Last command: the edge that performed its CMD write, the last CMD_STATUS sample that read
  // it busy and the first that read it done
  longint unsigned cmd_performed;
  longint unsigned cmd_busy_sample;
  longint unsigned cmd_done_sample;

  // Destroys held to the completion bound: the last one's trace record, its QP count and
  // bound, and the totals for the summary
  longint unsigned destroy_record;
  int unsigned destroy_backlogged;
  longint unsigned destroy_limit;
  int unsigned destroys_checked;
  longint signed destroy_least_margin;

  function new(virtual vg_tb_if vif, int unsigned num_qp, string wd);
    st = new(vif, num_qp);
    st.wd = wd;
    this.vif = vif;
    axi = new(st);
    regs = new(num_qp);
    tp = new(st);
    pb = new(st);
    mac = new(st);
    rx = new(st);
    trace = new(st);
  endfunction

  function void start();
    axi.idle();
    vif.bl_valid  <= 1'b0;
    vif.cpl_valid <= 1'b0;
    vif.rx_valid  <= 1'b0;
    vif.gnt_ready <= 1'b0;
    vif.cnp_ready <= 1'b0;
    vif.pfc_pause <= '0;
    trace.open("trace.txt");
    tp.open_log("grants.txt", "reports.txt");
    pb.open_log("cnp_requests.txt");
    fork
      tp.run();
      pb.run();
      mac.run();
      rx.run();
      trace.run();
    join_none
  endfunction

  function void clear_counts();
    tp.clear_counts();
    pb.clear_counts();
    mac.clear_counts();
    rx.clear_counts();
  endfunction

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  // Reset: rst_ni falls and rises at random points inside a cycle
  task automatic assert_reset();
    #($urandom_range(2900, 100) * 1ps);
    vif.rst_n = 1'b0;
    st.reset_epoch++;
    axi.idle();
    tp.flush();
    rx.flush();
    st.forget_qps();
    regs.reset_values();
  endtask

  task automatic release_reset();
    #($urandom_range(2900, 100) * 1ps);
    vif.rst_n = 1'b1;
  endtask

  task automatic reset(int unsigned low_cycles = 5);
    assert_reset();
    repeat (low_cycles) @(posedge vif.clk);
    release_reset();
    @(posedge vif.clk);
    while (!vif.blk_rst_n) @(posedge vif.clk);
  endtask

  task automatic wait_init_done();
    logic [31:0] status;
    longint unsigned limit = vif.cycle + 4 * st.num_qp + 2000;
    do begin
      axi.read(regs.STATUS, status);
      if (vif.cycle > limit) begin
        st.error("STATUS.INIT_DONE did not rise");
        return;
      end
    end while (!status[0]);
  endtask

  // Commands
  localparam longint unsigned CREATE_WAIT_CYCLES = 350_000;

  task automatic command(int unsigned op, int unsigned qpn, int unsigned tc,
                         output vg_pkg::vg_status_e status, input bit check_done = 1'b1);
    logic [31:0] value;
    longint unsigned limit;
    int unsigned records = trace.records.size();
    axi.write(regs.CMD_QPN, 32'(qpn));
    if (op == regs.OP_DESTROY) st.destroying[qpn] = 1'b1;
    axi.write(regs.CMD, 32'(op & 4'hf) | (32'(tc & 7) << 8));
    cmd_start = axi.aw_cycle > axi.w_cycle ? axi.aw_cycle : axi.w_cycle;
    cmd_performed = cmd_start + 1;
    cmd_busy_sample = cmd_performed;
    cmd_done_sample = 0;
    limit = vif.cycle + 4 * st.num_qp + 4000;

    // Interface specification, section Destroy time: a create may wait up to 1,048,576 ns for a
    // calendar entry of the QPN's last destroy
    if (op == regs.OP_CREATE) limit += CREATE_WAIT_CYCLES;
    do begin
      axi.read(regs.CMD_STATUS, value);

      // A read samples the registers on the second edge after its AR handshake
      if (value[31]) cmd_busy_sample = axi.ar_cycle + 2;
      else cmd_done_sample = axi.ar_cycle + 2;
      if (vif.cycle > limit) begin
        st.error($sformatf("command %0d for QP %0d still busy", op, qpn));
        break;
      end
    end while (value[31]);
    status = vg_pkg::vg_status_e'(value[3:0]);
    if (value[11:8] != 4'(op))
      st.error($sformatf("CMD_STATUS opcode %0d, expected %0d", value[11:8], op));
    if (op == regs.OP_DESTROY && (value[31] || status == vg_pkg::ST_OK))
      check_destroy_time(qpn, records, value[31]);
    if (status == vg_pkg::ST_OK) begin
      if (op == regs.OP_CREATE) begin
        st.created[qpn] = 1'b1;
        st.qp_tc[qpn]   = tc;
      end
      if (op == regs.OP_DESTROY) begin
        st.created[qpn] = 1'b0;
        tp.forget(qpn);
      end
    end
    if (op == regs.OP_DESTROY) st.destroying[qpn] = 1'b0;
  endtask

  // Interface specification, section Destroy time: CMD_BUSY falls at most 96 cycles after the
  // destroy's trace record, however many QPs are backlogged. The bound is broken only when a
  // CMD_STATUS sample read the command busy that late. The backlog is logged for reference.
  function void check_destroy_time(int unsigned qpn, int unsigned from, bit busy);
    longint signed margin;
    destroy_record = 0;
    for (int i = from; i < trace.records.size(); i++)
    if (trace.records[i].cfg && !trace.records[i].ctx.created && trace.records[i].qpn == qpn) begin
      destroy_record = trace.cycles[i];
      break;
    end
    if (destroy_record == 0) begin
      st.error($sformatf(
               "destroy of QP %0d: no trace record after %0d cycles%s",
               qpn,
               cmd_busy_sample - cmd_performed,
               busy ? " busy" : ""
               ));
      return;
    end
    destroy_backlogged = tp.backlogged_since(cmd_performed);
    destroy_limit = 96;
    margin = longint'(destroy_record + destroy_limit) - longint'(cmd_busy_sample);
    if (destroys_checked == 0 || margin < destroy_least_margin) destroy_least_margin = margin;
    destroys_checked++;
    if (margin <= 0)
      st.error($sformatf(
               "destroy of QP %0d: CMD_BUSY still high %0d cycles after its trace record, the bound is %0d (%0d QPs backlogged)",
               qpn,
               cmd_busy_sample - destroy_record,
               destroy_limit,
               destroy_backlogged
               ));
  endfunction

  task automatic command_expect(int unsigned op, int unsigned qpn, int unsigned tc,
                                vg_pkg::vg_status_e expected);
    vg_pkg::vg_status_e status;
    command(op, qpn, tc, status);
    if (status != expected)
      st.error($sformatf(
               "command %0d QP %0d: status %s, expected %s", op, qpn, status.name(), expected.name()
               ));
  endtask

  task automatic create(int unsigned qpn, int unsigned tc);
    command_expect(regs.OP_CREATE, qpn, tc, vg_pkg::ST_OK);
  endtask

  task automatic destroy(int unsigned qpn);
    command_expect(regs.OP_DESTROY, qpn, 0, vg_pkg::ST_OK);
  endtask

  task automatic snapshot();
    command_expect(regs.OP_SNAPSHOT, 0, 0, vg_pkg::ST_OK);
  endtask

  task automatic ctx_read(int unsigned qpn, output vg_pkg::vg_rp_ctx_t ctx,
                          output vg_pkg::vg_status_e status);
    logic [159:0] data;
    command(regs.OP_CTX_READ, qpn, 0, status);
    for (int i = 0; i < 5; i++) axi.read(regs.CMD_DATA0 + 16'(4 * i), data[32*i+:32]);
    ctx = data[vg_pkg::CTX_W-1:0];
  endtask

  task automatic ctx_write(int unsigned qpn, vg_pkg::vg_rp_ctx_t ctx,
                           output vg_pkg::vg_status_e status);
    logic [159:0] data = 160'(ctx);
    for (int i = 0; i < 5; i++) axi.write(regs.CMD_DATA0 + 16'(4 * i), data[32*i+:32]);
    command(regs.OP_CTX_WRITE, qpn, 0, status);
  endtask

  // Parameters
  task automatic write_shadow(logic [15:0] addr, logic [31:0] value);
    axi.write(addr, value);
    regs.shadow[addr] = value & regs.get(addr).mask;
  endtask

  task automatic commit(output vg_pkg::vg_status_e status);
    logic [31:0] value;
    longint unsigned limit;
    axi.write(regs.COMMIT, 32'h1);
    commit_start.push_back(axi.aw_cycle > axi.w_cycle ? axi.aw_cycle : axi.w_cycle);
    trace.mark("commit written");
    limit = vif.cycle + 20000;
    do begin
      axi.read(regs.COMMIT_STATUS, value);
      if (vif.cycle > limit) begin
        st.error("commit still busy");
        break;
      end
    end while (value[31]);
    commit_done.push_back(vif.cycle);
    trace.mark("commit done");
    status = vg_pkg::vg_status_e'(value[3:0]);
    if (status == vg_pkg::ST_OK) regs.apply_commit();
  endtask

  task automatic commit_expect(vg_pkg::vg_status_e expected);
    vg_pkg::vg_status_e status;
    commit(status);
    if (status != expected)
      st.error($sformatf("commit status %s, expected %s", status.name(), expected.name()));
  endtask

  // Every active register against the expected active copy
  task automatic check_active(string when);
    foreach (regs.regs[i])
      if (regs.regs[i].kind == REG_ACTIVE)
        axi.check(regs.regs[i].addr, regs.active[regs.regs[i].addr], regs.regs[i].mask, {
                  regs.regs[i].name, " ", when});
  endtask

  // Statistics
  task automatic class_stat(int unsigned c, int unsigned i, output logic [63:0] value);
    axi.read64(regs.stat_addr(c, i), value);
  endtask

  task automatic port_drop(int unsigned k, output logic [63:0] value);
    axi.read64(regs.drop_addr(k), value);
  endtask

  task automatic check_class_stat(int unsigned c, int unsigned i, longint unsigned expected);
    logic [63:0] value;
    class_stat(c, i, value);
    if (value != expected)
      st.error(
          $sformatf(
          "class %0d counter %s: %0d, expected %0d", c, vg_pkg::vg_stat_class_e'(i), value, expected
          ));
  endtask

  task automatic check_port_drop(int unsigned k, longint unsigned expected);
    logic [63:0] value;
    port_drop(k, value);
    if (value != expected)
      st.error(
          $sformatf(
          "port drop counter %s: %0d, expected %0d", vg_pkg::vg_port_drop_e'(k), value, expected));
  endtask

  // Traffic over a set of created QPs, one rx record per cycle at most
  task automatic traffic(int unsigned cycles, int unsigned qpns[$], int unsigned packet_pct,
                         int unsigned cnp_pct, int unsigned mark_pct, int unsigned cnp_spacing = 24,
                         int unsigned max_len = 4096);
    repeat (cycles) begin
      @(posedge vif.clk);
      if (traffic_stop) break;
      if (qpns.size() == 0) continue;
      if ($urandom_range(99, 0) < packet_pct) begin
        int unsigned q = qpns[$urandom_range(qpns.size()-1, 0)];
        if (tp.backlog(q) < 6) tp.add_packet(q, $urandom_range(max_len, 64));
      end
      if (rx.queue.size() == 0) begin
        int unsigned q = qpns[$urandom_range(qpns.size()-1, 0)];
        int unsigned roll = $urandom_range(99, 0);
        if (roll < cnp_pct && rx.cnp_age(q) >= cnp_spacing) rx.send(q, st.qp_tc[q], 1'b0, 1'b1);
        else if (roll >= cnp_pct && roll < cnp_pct + mark_pct) rx.send(q, st.qp_tc[q], 1'b1, 1'b0);
      end
    end
  endtask

  // Inputs stop and every output handshake is held off
  task automatic quiesce(int unsigned settle = 300);
    int unsigned guard = 0;
    tp.hold = 1'b1;
    pb.hold = 1'b1;
    mac.toggle_permille = 0;
    mac.pause = '0;
    tp.cpl_enable = 1'b0;
    while ((rx.queue.size() != 0 || tp.reports.size() != 0 || vif.cpl_valid) && guard < 20000) begin
      @(posedge vif.clk);
      guard++;
    end
    if (guard >= 20000) st.error("inputs did not drain");
    wait_cycles(settle);
  endtask

  task automatic resume();
    tp.hold = 1'b0;
    pb.hold = 1'b0;
    tp.cpl_enable = 1'b1;
  endtask

  function void finish();
    if (destroys_checked != 0)
      $display(
          "MEASURED: %0d destroys held to the completion bound of 96 cycles after the trace record, least margin %0d cycles",
          destroys_checked,
          destroy_least_margin
      );
    trace.close();
    tp.close_log();
    pb.close_log();
  endfunction
endclass
