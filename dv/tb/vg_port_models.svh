// Packet builder, MAC, receive pipeline and event-trace recorder

typedef struct {
  longint unsigned cycle;
  int unsigned qpn;
  int unsigned tc;
} vg_cnp_rec_t;

class vg_pktbuilder;
  vg_tb_state st;
  virtual vg_tb_if vif;

  int unsigned ready_pct = 100;
  bit ready_pattern[$];
  int unsigned pattern_index;
  bit hold;

  vg_cnp_rec_t log[$];
  longint unsigned sent[8];
  int fd;

  // The previous cycle as the arbiter sees it
  bit last_valid;
  bit last_ready;
  bit last_grant_waiting;
  logic [vg_pkg::NUM_TC-1:0] last_pause;

  // A request presented and not yet taken must come back unchanged
  bit held;
  vg_pkg::vg_cnpreq_t held_request;

  function new(vg_tb_state st);
    this.st = st;
    vif = st.vif;
  endfunction

  function void clear_counts();
    for (int c = 0; c < 8; c++) sent[c] = 0;
    log.delete();
  endfunction

  function void open_log(string path);
    fd = $fopen(path, "w");
    if (fd == 0) st.error($sformatf("cannot open %s", path));
    else $fdisplay(fd, "# cycle qpn tc");
  endfunction

  function void close_log();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction

  function void check_presented();
    vg_pkg::vg_cnpreq_t r = vif.cnp;
    if (last_valid) st.error_kind("cnp spacing", "CNP request presented in two consecutive cycles");
    if (!last_ready)
      st.error_kind(
          "cnp ready", $sformatf(
          "CNP request for QP %0d presented after a cycle with the builder not ready", r.qpn));
    if (last_pause[r.tc])
      st.error_kind("cnp paused", $sformatf(
                    "CNP request presented after a cycle with class %0d paused", r.tc));
    if (last_grant_waiting)
      st.error_kind("cnp behind grant",
                    "CNP request presented after a cycle with a grant left waiting");
    if (held && r !== held_request)
      st.error_kind("cnp changed", $sformatf(
                    "CNP request QP %0d class %0d came back as QP %0d class %0d",
                    held_request.qpn,
                    held_request.tc,
                    r.qpn,
                    r.tc
                    ));
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.blk_rst_n) held = 1'b0;
      else if (vif.cnp_valid) begin
        check_presented();
        if (vif.cnp_ready) begin
          vg_cnp_rec_t r;
          r.cycle = vif.cycle;
          r.qpn = vif.cnp.qpn;
          r.tc = vif.cnp.tc;
          log.push_back(r);
          sent[r.tc]++;
          if (fd != 0) $fdisplay(fd, "%0d %0d %0d", r.cycle, r.qpn, r.tc);
          held = 1'b0;
          st.progress();
        end else begin
          held = 1'b1;
          held_request = vif.cnp;
        end
      end
      last_valid = vif.cnp_valid && vif.blk_rst_n;
      last_ready = vif.cnp_ready;
      last_grant_waiting = vif.gnt_valid && !vif.gnt_ready;
      last_pause = vif.pfc_pause;

      if (ready_pattern.size() != 0) begin
        vif.cnp_ready <= !hold && ready_pattern[pattern_index%ready_pattern.size()];
        pattern_index++;
      end else vif.cnp_ready <= !hold && ($urandom_range(99, 0) < ready_pct);
    end
  endtask
endclass

class vg_mac;
  vg_tb_state st;
  virtual vg_tb_if vif;

  logic [vg_pkg::NUM_TC-1:0] pause;

  // Per-cycle toggle chance for each class, in 1/1000
  int unsigned toggle_permille;
  logic [vg_pkg::NUM_TC-1:0] toggle_mask = '1;

  longint unsigned paused_cycles[8];

  function new(vg_tb_state st);
    this.st = st;
    vif = st.vif;
    pause = '0;
  endfunction

  function void clear_counts();
    for (int c = 0; c < 8; c++) paused_cycles[c] = 0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.blk_rst_n) for (int c = 0; c < 8; c++) if (vif.pfc_pause[c]) paused_cycles[c]++;
      if (toggle_permille != 0)
        for (int c = 0; c < 8; c++)
        if (toggle_mask[c] && $urandom_range(999, 0) < toggle_permille) pause[c] = !pause[c];
      vif.pfc_pause <= pause;
    end
  endtask
endclass

class vg_rxpipe;
  vg_tb_state st;
  virtual vg_tb_if vif;

  vg_pkg::vg_rxmeta_t queue[$];

  // Cycle of the last CNP driven for each QP
  longint unsigned last_cnp[int];

  longint unsigned cnps[8];
  longint unsigned marks[8];
  longint unsigned driven;

  function new(vg_tb_state st);
    this.st = st;
    vif = st.vif;
  endfunction

  function void clear_counts();
    for (int c = 0; c < 8; c++) begin
      cnps[c]  = 0;
      marks[c] = 0;
    end
  endfunction

  function void flush();
    queue.delete();
    last_cnp.delete();
    vif.rx_valid <= 1'b0;
  endfunction

  function void send(int unsigned qpn, int unsigned tc, bit ce, bit cnp);
    vg_pkg::vg_rxmeta_t m;
    m.qpn = 13'(qpn);
    m.tc  = 3'(tc);
    m.ce  = ce;
    m.cnp = cnp;
    queue.push_back(m);
  endfunction

  // Cycles since the last CNP driven for qpn, including queued ones
  function longint unsigned cnp_age(int unsigned qpn);
    if (!last_cnp.exists(qpn)) return 64'hFFFF_FFFF;
    return vif.cycle - last_cnp[qpn];
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (queue.size() != 0) begin
        vg_pkg::vg_rxmeta_t m = queue.pop_front();
        vif.rx <= m;
        vif.rx_valid <= 1'b1;
        driven++;
        if (m.cnp) begin
          cnps[m.tc]++;
          last_cnp[m.qpn] = vif.cycle;
        end else if (m.ce) marks[m.tc]++;
        st.progress();
      end else begin
        vif.rx_valid <= 1'b0;
        vif.rx <= vg_pkg::vg_rxmeta_t'($urandom);
      end
    end
  endtask
endclass

// One text line per trace record: the cycle in decimal, then the vg_trace_t fields in hex
class vg_trace_rec;
  vg_tb_state st;
  virtual vg_tb_if vif;

  int fd;
  vg_pkg::vg_trace_t records[$];
  longint unsigned cycles[$];

  function new(vg_tb_state st);
    this.st = st;
    vif = st.vif;
  endfunction

  function void open(string path);
    fd = $fopen(path, "w");
    if (fd == 0) st.error($sformatf("cannot open %s", path));
    else
      $fdisplay(
          fd,
          "# cycle op cfg qpn now_us rc rt rc_frac rt_frac alpha tstage bstage inc_flag",
          " k_armed t_armed k_deadline t_deadline tc created gen epoch"
      );
  endfunction

  function void mark(string text);
    if (fd != 0) $fdisplay(fd, "# %0d %s", vif.cycle, text);
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction

  function int unsigned count_op(int unsigned qpn, vg_pkg::vg_rp_op_t op);
    int unsigned n = 0;
    foreach (records[i]) if (records[i].qpn == qpn && (records[i].op & op) != 0) n++;
    return n;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);

      // Records in reset are the reset test's concern and would only confuse the checkers
      if (vif.trace_valid && vif.blk_rst_n) begin
        vg_pkg::vg_trace_t t = vif.trace;
        records.push_back(t);
        cycles.push_back(vif.cycle);
        st.progress();
        if (fd != 0)
          $fdisplay(
              fd,
              "%0d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              vif.cycle,
              t.op,
              t.cfg,
              t.qpn,
              t.now_us,
              t.ctx.rc,
              t.ctx.rt,
              t.ctx.rc_frac,
              t.ctx.rt_frac,
              t.ctx.alpha,
              t.ctx.tstage,
              t.ctx.bstage,
              t.ctx.inc_flag,
              t.ctx.k_armed,
              t.ctx.t_armed,
              t.ctx.k_deadline,
              t.ctx.t_deadline,
              t.ctx.tc,
              t.ctx.created,
              t.ctx.gen,
              t.ctx.epoch
          );
      end
    end
  endtask
endclass
