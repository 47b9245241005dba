// Randomized soak with every feature at once, checked by the trace replay and at quiet points

class vg_soak_tests extends vg_rp_tests;

  // Block time of the traffic phase, 2 ms at 333 MHz unless +soak_cycles gives another
  longint unsigned soak_cycles = 666_000;

  // QPNs in play, spread over the wheel banks, and QPNs that are never created. Only the
  // first MARKED of the pool get CE marks, fewer than the CNP queue holds, so no request is
  // ever dropped on a full queue.
  localparam int unsigned POOL = 480;
  localparam int unsigned MAX_CREATED = 400;
  localparam int unsigned FIRST_CREATED = 300;
  localparam int unsigned MARKED = 60;
  localparam int unsigned FOREIGN = 8;

  // Completions stay this far from their QP's CNPs, so the byte epoch they count under is
  // known. Completions return at least COMPLETION_DELAY cycles after their grant for that.
  localparam int unsigned GUARD = 64;
  localparam int unsigned COMPLETION_DELAY = 80;

  // Cycles a report, commit or command needs before the grant check counts on it
  localparam int unsigned SETTLE = 64;

  // A class switched to unlimited releases QPs already placed at their old departures, up
  // to 16,383 bytes at 1 Gb/s later
  localparam int unsigned UNLIMITED_SETTLE = 45_000;

  // A report that activates, empties or corrects a QP reaches the schedule pipeline about
  // eight cycles after it is accepted, and a QP it delays there reaches its head register
  // about 18 cycles later
  localparam int unsigned SCHEDULE_SETTLE = 40;

  // A QP granted from its head register is back about 18 cycles later (return, schedule,
  // insert and pop), so a class is counted as loaded with more QPs backlogged than that
  localparam int unsigned LOADED_QPS = 24;

  localparam int unsigned N_NS = 50_000;

  int unsigned pool[$];
  int unsigned foreign[$];
  bit in_foreign[int];
  longint unsigned last_cpl[int];
  longint unsigned destroyed_at[int];
  bit stop_traffic;
  int marks_fd;
  bit hold_traffic;
  bit cpl_block;
  bit cpl_pressure = 1'b1;

  // Fixed per class for the whole run, so the byte check knows B
  int unsigned b_bytes[8];

  // Commit and command windows
  bit commit_active;
  longint unsigned commit_end;
  bit cmd_active;
  longint unsigned cmd_end;
  vg_pkg::vg_class_param_t previous_params[8];
  longint unsigned unlimited_since[8];

  // The block's view of each QP's backlog, from the accepted reports
  bit view_backlog[int];
  int unsigned view_count[8];
  longint unsigned loaded_since[8];
  longint unsigned light_since[8];
  logic [7:0] pause_history[4];
  longint unsigned grant_checked;
  longint unsigned grant_missed;
  longint unsigned grant_missed_twice;
  longint unsigned light_checked;
  longint unsigned light_missed;
  longint unsigned last_counted;
  bit last_missed;
  int unsigned arrival_permille = 450;

  // Deep phases keep most queues full with one length per QP, so that reports rarely
  // activate, empty or correct a QP
  bit deep_phase;
  int unsigned deep_len[int];
  longint unsigned deep_phases;
  longint unsigned schedule_cycle;
  longint unsigned shared_checked;
  longint unsigned shared_missed;
  longint unsigned shared_missed_twice;
  longint unsigned shared_last;
  longint unsigned shared_deep;
  bit shared_last_missed;

  // Grant gap rule of the interface specification (section Grants). A QP of a DCQCN or static
  // class is due once the timebase has passed the end of the 16 ns slot that holds its reference
  // departure D, and a QP of an unlimited class from its activating report and again from each of
  // its grants. It is waiting once DUE_CYCLES + WAIT_PER_QP x k cycles outside command windows
  // have passed since it became due, until its next grant, with k the other backlogged QPs whose
  // D was below its own D + A + 16 ns then (every other backlogged QP for an unlimited class). A
  // cycle counts when the transport is ready, no CNP request is presented and a class that takes
  // part, unpaused for four sampled cycles, holds a waiting QP. No more than GAP_LIMIT counted
  // cycles in a row pass without a grant.
  localparam int unsigned DUE_CYCLES = 64;
  localparam int unsigned WAIT_PER_QP = 4;
  localparam int unsigned GAP_LIMIT = 8;

  // +gap_due=N and +gap_limit=N override DUE_CYCLES and GAP_LIMIT while the figures are read
  int unsigned gap_due_cycles = DUE_CYCLES;
  int unsigned gap_limit = GAP_LIMIT;
  bit gap_verbose;

  localparam real SLOT_NS = 16.0;

  // A replaced rate counts this long after its successor is in force, which covers the
  // reciprocal, and a class sits out this long after a report that holds its head, a commit
  // or a QP command
  localparam int unsigned RATE_TAIL = 16;
  localparam int unsigned GAP_QUIET = 64;
  localparam longint unsigned NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  // Per QP: D in ns of the cycle count, the largest interval since the previous grant, the
  // mode whose rule D follows, the activating report and the head length in force
  real gap_reference[int];
  real gap_interval_max[int];
  vg_pkg::vg_mode_e gap_mode[int];
  longint unsigned gap_active_from[int];
  int unsigned view_len[int];

  // Rc at the reaction point, from the trace, and the one it replaced. A change outside DCQCN
  // mode does not reach the pacer, which the failure messages count apart.
  int unsigned traced_rc[int];
  bit rc_unsent[int];
  bit unsent_at_grant[int];
  int unsigned rc_before[int];
  longint unsigned rc_before_until[int];

  // Rc as the pacer last received it. A change while the class is in DCQCN mode reaches the
  // pacer, one outside it does not (Commands, context write), and one around a commit may do
  // either, so the slower of the two candidates stays in the reference until the next change
  // that surely reaches the pacer.
  int unsigned pacer_rc[int];
  int unsigned pacer_rc_alt[int];

  // Per class: sitting out after a report, and the parameters before the last commit
  longint unsigned class_quiet_until[8];
  longint unsigned class_tail_until[8];

  // Per QP: the cycle it becomes due, and once it is due, the QPs ahead of it and the count of
  // cycles outside command windows at which its wait starts. Due cycles to look at are kept by
  // cycle.
  longint unsigned open_cycles;
  longint unsigned gap_due_at[int];
  int unsigned gap_ahead[int];
  longint unsigned gap_wait_from[int];
  int unsigned due_events[longint unsigned][$];
  longint unsigned gap_waits;
  int unsigned gap_most_ahead;

  // Backlogged QPs, per class and in all, the earliest wait start in each class, and the QP
  // that holds it
  bit backlogged_qps[int];
  bit class_members[8][int];
  longint unsigned class_wait[8];
  int unsigned class_wait_qp[8];
  bit class_dirty[8];

  // Runs of counted cycles without a grant, per class mode and over all classes (the last)
  localparam int unsigned GAP_KINDS = 4;
  longint unsigned gap_run[GAP_KINDS];
  longint unsigned gap_run_start[GAP_KINDS];
  longint unsigned gap_hist[GAP_KINDS][longint unsigned];
  longint unsigned gap_counted[GAP_KINDS];
  longint unsigned gap_missed[GAP_KINDS];
  longint unsigned gap_longest[GAP_KINDS];
  longint unsigned gap_longest_at[GAP_KINDS];
  longint unsigned gap_over;
  longint unsigned gap_over_old_rule;
  longint unsigned gap_over_unsent;
  longint unsigned gap_grants[3];
  longint unsigned gap_quiet_reports;

  // Lower bound of each static QP's departure time, in nanoseconds of the cycle count, and
  // the cycle its pending grant was first presented
  real departure_low[int];
  real adj_pending[int];
  longint unsigned adj_since[int];
  longint unsigned presented_at[int];
  longint unsigned departure_checked;
  longint unsigned departure_early;
  real departure_margin_min = 1.0e30;

  // Expected counts
  longint unsigned cnps_to_created[8];
  longint unsigned cnp_rec_class[8];
  longint unsigned ce_marked[8];
  longint unsigned ce_ignored_low[8];
  longint unsigned ce_ignored_high[8];
  longint unsigned foreign_cnps;
  longint unsigned foreign_marks;
  longint unsigned foreign_reports;
  longint unsigned foreign_cpls;
  longint unsigned bl_drop_low;
  longint unsigned bl_drop_high;
  longint unsigned timer_cycles[8][$];
  longint unsigned timer_loose_cycles[8][$];
  longint unsigned byte_cycles[8][$];

  // Port counts of the last RING cycles, for snapshots taken under traffic: grants, grant
  // bytes, CNP requests, CNPs at rx_i, completions, completion bytes and paused cycles
  localparam int unsigned RING = 256;
  localparam int unsigned RING_COUNTS = 7;
  localparam int unsigned SNAPSHOT_LAG = 32;
  localparam int unsigned RING_STATS[RING_COUNTS] = '{
      vg_pkg::SC_GRANTS,
      vg_pkg::SC_GRANT_BYTES,
      vg_pkg::SC_CNP_SENT,
      vg_pkg::SC_CNP_RX,
      vg_pkg::SC_COMPLETIONS,
      vg_pkg::SC_COMPL_BYTES,
      vg_pkg::SC_PAUSED_CYCLES
  };
  longint unsigned ring[RING][RING_COUNTS][8];
  longint unsigned pause_rises;
  longint unsigned cpl_held;

  // Activity counts for the report
  longint unsigned n_creates;
  longint unsigned n_destroys;
  longint unsigned n_commits;
  longint unsigned n_cap_changes;
  longint unsigned n_mode_changes;
  longint unsigned n_snapshots;
  longint unsigned n_quiet_checks;
  longint unsigned n_traffic_checks;
  longint unsigned n_ctx_writes;
  longint unsigned n_ctx_reads;
  longint unsigned n_marks;
  longint unsigned n_packets;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_soak(string name, output bit handled);
    handled = (name == "soak");
    if (handled) run("rp_soak", handled);
  endtask

  task automatic run_extra(string name);
    if (name == "rp_soak") test_soak();
    else super.run_extra(name);
  endtask

  function bit usable(int unsigned q);
    return st.is_created(q) && !busy.exists(q);
  endfunction

  function int unsigned pick_usable();
    for (int attempt = 0; attempt < 16; attempt++) begin
      int unsigned q = pool[$urandom_range(pool.size()-1, 0)];
      if (usable(q)) return q;
    end
    return '1;
  endfunction

  // Random class set. B and N stay as set at the start.
  function vg_pkg::vg_class_param_t soak_params(int unsigned c);
    vg_pkg::vg_class_param_t p = vg_pkg::CLASS_PARAM_RESET;
    int unsigned roll = $urandom_range(99, 0);
    p.mode = roll < 55 ? vg_pkg::MODE_DCQCN : roll < 75 ? vg_pkg::MODE_STATIC :
        vg_pkg::MODE_UNLIMITED;
    p.rp_en = $urandom_range(9, 0) != 0;
    p.np_en = $urandom_range(9, 0) != 0;
    p.hai_en = 1'($urandom);
    p.tgt_clamp = 1'($urandom);
    p.g_shift = 4'($urandom_range(10, 1));
    p.f_rounds = 8'($urandom_range(8, 1));
    p.k_us = 12'($urandom_range(60, 4));
    p.t_us = 12'($urandom_range(60, 4));
    p.b_bytes = 26'(b_bytes[c]);
    p.r_ai = 24'($urandom_range(200_000, 1_000));
    p.r_hai = 24'($urandom_range(2_000_000, 10_000));
    p.min_rate = 24'($urandom_range(200_000, 32_000));
    p.max_rate = 24'($urandom_range(12_800_000, 1_000_000));
    p.static_rate = 24'($urandom_range(12_800_000, 32_000));
    p.n_ns = 24'(N_NS);
    p.allowance_ns = 16'($urandom_range(1024, 0));
    p.weight = 8'($urandom_range(3, 0) == 0 ? $urandom_range(255, 1) : $urandom_range(8, 1));
    return p;
  endfunction

  function bit ce_ignored_by(vg_pkg::vg_class_param_t p);
    return !(p.mode == vg_pkg::MODE_DCQCN && p.np_en);
  endfunction

  // Transport state of a destroyed QP is dropped: its queue, reports not yet presented and
  // completions not yet presented. The corrections it still owed go with it, so the sent log
  // marks the QP as the charge check's lost one.
  function void purge(int unsigned q);
    if (env.tp.sent_fd != 0) $fdisplay(env.tp.sent_fd, "# lost %0d %0d", vif.cycle, q);
    env.tp.sendq.delete(q);
    env.tp.report_len.delete(q);
    for (int i = env.tp.reports.size() - 1; i >= (env.tp.report_presented ? 1 : 0); i--)
    if (env.tp.reports[i].qpn == q) begin
      env.tp.reports.delete(i);
      env.tp.report_due.delete(i);
    end
    for (int i = env.tp.cpl_q.size() - 1; i >= (env.tp.cpl_presented ? 1 : 0); i--)
    if (env.tp.cpl_q[i].qpn == q) begin
      env.tp.cpl_q.delete(i);
      env.tp.cpl_due.delete(i);
    end
  endfunction

  // A completion presented at this edge counts from the port as well. The transport may
  // already have taken it off its queue while the monitor has not yet recorded it, and
  // which process runs first at the edge differs between simulators.
  function bit cpl_pending(int unsigned q);
    if (vif.cpl_valid && vif.cpl.qpn == q) return 1'b1;
    foreach (env.tp.cpl_q[i]) if (env.tp.cpl_q[i].qpn == q) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Port monitor for the soak's own counts and the grant check
  task automatic soak_monitor();
    forever begin
      @(posedge vif.clk);
      if (vif.blk_rst_n !== 1'b1) continue;

      // Trace records by class
      if (vif.trace_valid) gap_trace(vif.trace);
      if (vif.trace_valid && !vif.trace.cfg) begin
        vg_pkg::vg_trace_t t = vif.trace;
        if (t.op.cnp) cnp_rec_class[t.ctx.tc]++;
        if (t.op.alpha_decay || t.op.inc_timer) timer_cycles[t.ctx.tc].push_back(vif.cycle);
        else if (t.op == 0) timer_loose_cycles[t.ctx.tc].push_back(vif.cycle);
        if (t.op.inc_byte) byte_cycles[t.ctx.tc].push_back(vif.cycle);
      end

      // Receive records as they are driven
      if (vif.rx_valid) begin
        vg_pkg::vg_rxmeta_t m = vif.rx;
        if (m.cnp) begin
          if (in_foreign.exists(m.qpn)) foreign_cnps++;
          else if (st.is_created(m.qpn)) cnps_to_created[st.qp_tc[m.qpn]]++;
          else st.error($sformatf("soak drove a CNP for QP %0d, which is not created", m.qpn));
        end else if (m.ce) begin
          if (marks_fd != 0) $fdisplay(marks_fd, "%0d %0d %0d", vif.cycle, m.qpn, m.tc);
          if (in_foreign.exists(m.qpn)) foreign_marks++;
          else if (st.is_created(m.qpn)) begin
            // While a commit runs the mark can see either set
            bit ignored = ce_ignored_by(regs.class_params(m.tc));
            bit other = commit_active ? ce_ignored_by(regs.class_params(m.tc, 1'b1)) : ignored;
            ce_marked[m.tc]++;
            n_marks++;
            if (ignored && other) ce_ignored_low[m.tc]++;
            if (ignored || other) ce_ignored_high[m.tc]++;
          end else st.error($sformatf("soak drove a mark for QP %0d, which is not created", m.qpn));
        end
      end

      // Completions accepted or held by the block
      if (vif.cpl_valid && !vif.cpl_ready) cpl_held++;
      if (vif.cpl_valid && vif.cpl_ready) begin
        last_cpl[vif.cpl.qpn] = vif.cycle;
        if (in_foreign.exists(vif.cpl.qpn)) foreign_cpls++;
      end

      // Reports accepted, and the block's view of backlog
      if (vif.bl_valid && vif.bl_ready) begin
        vg_pkg::vg_backlog_t r = vif.bl;
        if (in_foreign.exists(r.qpn)) begin
          foreign_reports++;
          bl_drop_low++;
          bl_drop_high++;
        end else if (!st.is_created(r.qpn) || st.is_destroying(r.qpn)) begin
          bit long_gone = destroyed_at.exists(r.qpn) && vif.cycle > destroyed_at[r.qpn] + SETTLE;
          bl_drop_high++;
          if (!st.is_destroying(r.qpn) && long_gone) bl_drop_low++;
        end else begin
          if (r.adj != 0 || (r.len != 0) != (view_backlog.exists(r.qpn) && view_backlog[r.qpn]))
            schedule_cycle = vif.cycle;
          gap_report(r.qpn, r.len, $signed(r.adj));
          set_view(r.qpn, r.len != 0);
        end
      end

      check_grant_cycle();
      check_gap_cycle();
      if (vif.gnt_valid && vif.gnt_ready && st.is_created(vif.gnt.qpn))
        gap_grant(vif.gnt.qpn, vif.gnt.len);
      check_departure();
      for (int c = 0; c < 8; c++) begin
        ring[vif.cycle%RING][0][c] = env.tp.grants[c];
        ring[vif.cycle%RING][1][c] = env.tp.grant_bytes[c];
        ring[vif.cycle%RING][2][c] = env.pb.sent[c];
        ring[vif.cycle%RING][3][c] = env.rx.cnps[c];
        ring[vif.cycle%RING][4][c] = env.tp.cpl_count[c];
        ring[vif.cycle%RING][5][c] = env.tp.cpl_bytes[c];
        ring[vif.cycle%RING][6][c] = env.mac.paused_cycles[c];
        if (vif.pfc_pause[c] && !pause_history[0][c]) pause_rises++;
      end
      pause_history[3] = pause_history[2];
      pause_history[2] = pause_history[1];
      pause_history[1] = pause_history[0];
      pause_history[0] = vif.pfc_pause;
    end
  endtask

  function void set_view(int unsigned q, bit backlogged);
    bit was = view_backlog.exists(q) && view_backlog[q];
    int unsigned c = st.qp_tc.exists(q) ? st.qp_tc[q] : 0;
    if (was && !backlogged) view_count[c]--;
    if (!was && backlogged) view_count[c]++;
    view_backlog[q] = backlogged;
    if (backlogged) begin
      class_members[c][q] = 1'b1;
      backlogged_qps[q]   = 1'b1;
    end else begin
      class_members[c].delete(q);
      backlogged_qps.delete(q);
      gap_wait_from.delete(q);
    end
    class_dirty[c] = 1'b1;
  endfunction

  // A grant must be presented in a cycle in which the transport is ready, no CNP request is
  // presented, no commit or command is near, and an unlimited class, unpaused for four
  // sampled cycles, has had more than LOADED_QPS QPs backlogged (as the accepted reports
  // show) for SETTLE cycles. The ports do not show when a paced QP's departure has passed,
  // so DCQCN and static classes are not counted. The arbiter may lose one cycle when its
  // selected class loses its head, so a single cycle without a grant is counted and only two
  // in a row fail. Two kinds of cycles are counted apart and not checked: those with fewer
  // QPs backlogged, because the specification promises a grant in every cycle only with
  // every QP backlogged or for a single due QP, and those within SCHEDULE_SETTLE cycles of a
  // report that activates, empties or corrects a QP, because the pacer's schedule pipeline
  // then gives returning QPs only three issue slots in four.
  function void check_grant_cycle();
    bit loaded = 1'b0;
    bit light = 1'b0;
    bit missed_before = last_missed && last_counted == vif.cycle - 1;
    logic [7:0] rising = (pause_history[0] & ~pause_history[1]) | (pause_history[1] &
        ~pause_history[2]) | (pause_history[2] & ~pause_history[3]);
    for (int c = 0; c < 8; c++) begin
      if (view_count[c] < LOADED_QPS) loaded_since[c] = vif.cycle + 1;
      if (view_count[c] == 0) light_since[c] = vif.cycle + 1;
    end
    if (commit_active || cmd_active || vif.cycle < commit_end + SETTLE ||
        vif.cycle < cmd_end + SETTLE || stop_traffic || hold_traffic || vif.cnp_valid ||
        !vif.gnt_ready || rising != 0)
      return;
    for (int c = 0; c < 8; c++) begin
      if (regs.class_params(c).mode != vg_pkg::MODE_UNLIMITED) continue;
      if (vif.cycle < unlimited_since[c] + UNLIMITED_SETTLE) continue;
      if (vif.pfc_pause[c] || pause_history[0][c] || pause_history[1][c] || pause_history[2][c])
        continue;
      if (vif.cycle >= loaded_since[c] + SETTLE) loaded = 1'b1;
      if (vif.cycle >= light_since[c] + SETTLE) light = 1'b1;
    end
    if (!loaded) begin
      if (light) begin
        light_checked++;
        if (!vif.gnt_valid) light_missed++;
      end
      return;
    end
    if (vif.cycle < schedule_cycle + SCHEDULE_SETTLE) begin
      shared_checked++;
      if (deep_phase) shared_deep++;
      if (!vif.gnt_valid) begin
        shared_missed++;
        if (shared_last_missed && shared_last == vif.cycle - 1) shared_missed_twice++;
      end
      shared_last = vif.cycle;
      shared_last_missed = !vif.gnt_valid;
      return;
    end
    grant_checked++;
    last_counted = vif.cycle;
    last_missed  = !vif.gnt_valid;
    if (!vif.gnt_valid) begin
      grant_missed++;
      if (missed_before) begin
        grant_missed_twice++;
        st.error_kind("soak grant missing", $sformatf(
                      "no grant in two cycles while an unpaused unlimited class is loaded"));
      end
    end
  endfunction

  // A QP of a static class is eligible only once the timebase has passed its departure d,
  // which each grant of length L moves to max(d, now - allowance) + L x ivl. We keep a lower
  // bound of d for every such QP and require each grant to be first presented at or after it.
  // The bound takes now as four cycles before the grant's first presentation, an interval
  // 2^-14 short of 256,000 / static_rate, and a positive adj never. A negative adj gives the
  // lowest d when it lands after every max, so it is held apart and taken off at each check
  // until the QP's first grant SCHEDULE_SETTLE cycles after the report, which folds it in.
  // Corrections reported before a commit or create are held the same way.
  // The bound starts again at a create and after every commit, and grants first presented
  // while a commit's parameters may still be on their way are not counted.
  localparam real NS_PER_CYCLE = 50_381_707.0 / 16_777_216.0;
  localparam int unsigned NOW_LAG = 4;

  // No rate the soak sets (minimum, static or written Rc) is below this
  localparam int unsigned SLOWEST_RATE = 32_000;

  function real static_interval(int unsigned c, real shortfall);
    vg_pkg::vg_class_param_t p = regs.class_params(c);
    return 256_000.0 / real'(p.static_rate) * (1.0 - shortfall);
  endfunction

  // Negative corrections pull the departure in, also one reported before the bound starts
  // again. Outside a settled static class the interval is taken at the slowest rate.
  function void hold_correction(int unsigned q, int adj, bit settled);
    real interval = 256_000.0 / real'(SLOWEST_RATE);
    if (adj >= 0) return;
    if (settled && regs.class_params(st.qp_tc[q]).mode == vg_pkg::MODE_STATIC)
      interval = static_interval(st.qp_tc[q], -1.0 / 16384.0);
    if (!adj_pending.exists(q)) adj_pending[q] = 0.0;
    adj_pending[q] += real'(adj) * interval;
    adj_since[q] = vif.cycle;
  endfunction

  function void check_departure();
    bit settled = !commit_active && vif.cycle >= commit_end + SETTLE;
    if (!settled) departure_low.delete();

    if (vif.bl_valid && vif.bl_ready && st.qp_tc.exists(vif.bl.qpn))
      hold_correction(vif.bl.qpn, $signed(vif.bl.adj), settled);

    if (!vif.gnt_valid) return;
    if (!presented_at.exists(vif.gnt.qpn)) presented_at[vif.gnt.qpn] = vif.cycle;
    if (!vif.gnt_ready) return;
    begin
      int unsigned q = vif.gnt.qpn;
      int unsigned c = vif.gnt.tc;
      longint unsigned first = presented_at[q];
      vg_pkg::vg_class_param_t p = regs.class_params(c);
      real shown = real'(first) * NS_PER_CYCLE;
      real now_low = real'(first - NOW_LAG) * NS_PER_CYCLE - real'(p.allowance_ns);
      presented_at.delete(q);
      if (!settled || first < commit_end + SETTLE || p.mode != vg_pkg::MODE_STATIC) begin
        departure_low.delete(q);
        if (adj_pending.exists(q) && first >= adj_since[q] + SCHEDULE_SETTLE) adj_pending.delete(q);
        return;
      end
      if (departure_low.exists(q)) begin
        real low = departure_low[q] + (adj_pending.exists(q) ? adj_pending[q] : 0.0);
        departure_checked++;
        if (shown - low < departure_margin_min) departure_margin_min = shown - low;
        if (shown < low) begin
          departure_early++;
          st.error_kind("soak early grant", $sformatf(
                        "QP %0d of static class %0d first presented at cycle %0d, %0.1f ns before its departure's lower bound",
                        q,
                        c,
                        first,
                        low - shown
                        ));
        end
      end else departure_low[q] = now_low;
      if (departure_low[q] < now_low) departure_low[q] = now_low;
      departure_low[q] += real'(vif.gnt.len) * static_interval(c, 1.0 / 16384.0);
      if (adj_pending.exists(q) && first >= adj_since[q] + SCHEDULE_SETTLE) begin
        departure_low[q] += adj_pending[q];
        adj_pending.delete(q);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Grant gaps in every class mode. D starts at now at a create, moves to max(D, now) when a
  // report activates the QP and to max(D, now) + L x I at each grant, and a positive adj adds
  // adj x I. I is the largest interval the QP had since its previous grant, 256,000 / rate ns
  // times (1 + 2^-15). Negative corrections are left out. A QP whose class changes mode keeps
  // the rule of its old mode until its first grant after the commit.
  function real interval_of(int unsigned rate);
    if (rate == 0) rate = 1;
    return 256_000.0 / real'(rate) * (1.0 + 1.0 / 32768.0);
  endfunction

  function real larger(real a, real b);
    return a > b ? a : b;
  endfunction

  function real mode_interval(int unsigned q, vg_pkg::vg_class_param_t p);
    if (p.mode == vg_pkg::MODE_STATIC) return interval_of(p.static_rate);
    if (p.mode != vg_pkg::MODE_DCQCN) return 0.0;
    if (!pacer_rc.exists(q)) return interval_of(SLOWEST_RATE);
    if (pacer_rc_alt.exists(q))
      return larger(interval_of(pacer_rc[q]), interval_of(pacer_rc_alt[q]));
    return interval_of(pacer_rc[q]);
  endfunction

  // Every interval that may be in force now: both parameter sets while a commit runs, the
  // old set and the replaced Rc for RATE_TAIL cycles after they go
  function real interval_now(int unsigned q);
    int unsigned c = st.qp_tc[q];
    real ivl = mode_interval(q, regs.class_params(c));
    if (commit_active) ivl = larger(ivl, mode_interval(q, regs.class_params(c, 1'b1)));
    if (vif.cycle < class_tail_until[c]) ivl = larger(ivl, mode_interval(q, previous_params[c]));
    if (rc_before.exists(q) && vif.cycle < rc_before_until[q] && ivl != 0.0)
      ivl = larger(ivl, interval_of(rc_before[q]));
    return ivl;
  endfunction

  function void gap_raise(int unsigned q);
    if (!gap_interval_max.exists(q) || !st.is_created(q)) return;
    gap_interval_max[q] = larger(gap_interval_max[q], interval_now(q));
  endfunction

  function void gap_forget(int unsigned q);
    gap_due_at.delete(q);
    gap_wait_from.delete(q);
    gap_reference.delete(q);
    gap_interval_max.delete(q);
    gap_mode.delete(q);
    gap_active_from.delete(q);
    view_len.delete(q);
  endfunction

  function void gap_created(int unsigned q);
    gap_forget(q);
    gap_reference[q] = real'(vif.cycle) * NS_PER_CYCLE;
    gap_mode[q] = regs.class_params(st.qp_tc[q]).mode;
    gap_interval_max[q] = interval_now(q);
    unsent_at_grant[q] = 1'b0;
    gap_schedule(q);
  endfunction

  function void gap_trace(vg_pkg::vg_trace_t t);
    int unsigned q = t.qpn;
    if (t.cfg && !t.ctx.created) begin
      traced_rc.delete(q);
      rc_before.delete(q);
      rc_unsent.delete(q);
      pacer_rc.delete(q);
      pacer_rc_alt.delete(q);
      return;
    end
    if (!traced_rc.exists(q)) begin
      pacer_rc[q] = t.ctx.rc;
    end else if (traced_rc[q] != t.ctx.rc) begin
      bit settled = !commit_active && vif.cycle >= commit_end + SETTLE;
      bit dcqcn = regs.class_params(t.ctx.tc).mode == vg_pkg::MODE_DCQCN;
      rc_unsent[q] = !(dcqcn && settled);
      if (dcqcn || !settled) begin
        rc_before[q] = pacer_rc[q];
        rc_before_until[q] = vif.cycle + RATE_TAIL;
      end
      if (dcqcn && settled) begin
        pacer_rc[q] = t.ctx.rc;
        pacer_rc_alt.delete(q);
      end else if (!settled) begin
        if (!pacer_rc_alt.exists(q) || pacer_rc[q] < pacer_rc_alt[q]) pacer_rc_alt[q] = pacer_rc[q];
        pacer_rc[q] = t.ctx.rc;
      end
    end
    traced_rc[q] = t.ctx.rc;
    gap_raise(q);
  endfunction

  // A report that changes the length of a backlogged QP, empties it or carries a positive adj
  // takes its class out of the count for GAP_QUIET cycles. An activation does not.
  function void gap_report(int unsigned q, int unsigned len, int adj);
    int unsigned c = st.qp_tc[q];
    bit was = view_backlog.exists(q) && view_backlog[q];
    bit quiet = (was && len == 0) || (was && len != 0 && view_len.exists(q) && view_len[q] != len);
    real now_ns = real'(vif.cycle) * NS_PER_CYCLE;
    if (len != 0 && !was) begin
      gap_active_from[q] = vif.cycle;
      if (gap_reference.exists(q)) gap_reference[q] = larger(gap_reference[q], now_ns);
    end
    if (adj > 0) begin
      quiet = 1'b1;
      if (gap_reference.exists(q) && gap_interval_max.exists(q))
        gap_reference[q] += real'(adj) * gap_interval_max[q];
    end
    if (len != 0) view_len[q] = len;
    if (quiet) begin
      gap_quiet_reports++;
      if (class_quiet_until[c] < vif.cycle + GAP_QUIET)
        class_quiet_until[c] = vif.cycle + GAP_QUIET;
    end
    if (len != 0 && !was || adj > 0) gap_schedule(q);
  endfunction

  function bit rc_kept_from_pacer(int unsigned q);
    return rc_unsent.exists(q) && rc_unsent[q] || unsent_at_grant.exists(q) && unsent_at_grant[q];
  endfunction

  // A grant while a commit runs may come after the switch. It takes the new mode's rule unless
  // that mode is unlimited, which would make the QP due at once.
  function void gap_grant(int unsigned q, int unsigned len);
    int unsigned c = st.qp_tc[q];
    real now_ns = real'(vif.cycle) * NS_PER_CYCLE;
    if (!gap_reference.exists(q)) return;
    gap_reference[q] = larger(gap_reference[q], now_ns) + real'(len) * gap_interval_max[q];
    if (!commit_active) gap_mode[q] = regs.class_params(c).mode;
    else if (regs.class_params(c, 1'b1).mode != vg_pkg::MODE_UNLIMITED)
      gap_mode[q] = regs.class_params(c, 1'b1).mode;
    gap_grants[int'(gap_mode[q])]++;
    unsent_at_grant[q]  = rc_unsent.exists(q) && rc_unsent[q];
    gap_interval_max[q] = interval_now(q);
    gap_schedule(q);
  endfunction

  function void gap_commit_started();
    foreach (gap_interval_max[q]) gap_raise(q);
  endfunction

  function void gap_commit_done();
    for (int c = 0; c < 8; c++) class_tail_until[c] = vif.cycle + RATE_TAIL;
  endfunction

  function longint unsigned gap_due(int unsigned q);
    if (!gap_mode.exists(q)) return NEVER;
    if (gap_mode[q] == vg_pkg::MODE_UNLIMITED)
      return gap_active_from.exists(q) ? gap_active_from[q] : NEVER;
    if (!gap_reference.exists(q)) return NEVER;
    return longint'($floor((gap_reference[q] + SLOT_NS) / NS_PER_CYCLE)) + 1;
  endfunction

  // A new D ends the wait, and the QP is looked at again in the cycle it becomes due
  function void gap_schedule(int unsigned q);
    longint unsigned due = gap_due(q);
    gap_wait_from.delete(q);
    class_dirty[st.qp_tc[q]] = 1'b1;
    if (due == NEVER) begin
      gap_due_at.delete(q);
      return;
    end
    if (due <= vif.cycle) due = vif.cycle + 1;
    gap_due_at[q] = due;
    due_events[due].push_back(q);
  endfunction

  function int unsigned largest_allowance();
    int unsigned most = 0;
    for (int c = 0; c < 8; c++) begin
      if (regs.class_params(c).allowance_ns > most) most = regs.class_params(c).allowance_ns;
      if (regs.class_params(c, 1'b1).allowance_ns > most)
        most = regs.class_params(c, 1'b1).allowance_ns;
    end
    return most;
  endfunction

  // QPs that became due by this cycle start their wait, counted from the QPs ahead of them
  function void gap_start_waits();
    longint unsigned cycle;
    while (due_events.num() != 0) begin
      int unsigned ready[$];
      void'(due_events.first(cycle));
      if (cycle > vif.cycle) break;
      ready = due_events[cycle];
      due_events.delete(cycle);
      foreach (ready[i]) begin
        int unsigned q = ready[i];
        int unsigned ahead = 0;
        bit every = gap_mode[q] == vg_pkg::MODE_UNLIMITED;
        real limit;
        if (!gap_due_at.exists(q) || gap_due_at[q] != cycle || !backlogged_qps.exists(q)) continue;
        limit = gap_reference[q] + real'(largest_allowance()) + SLOT_NS;
        foreach (backlogged_qps[p])
        if (p != q && (every || !gap_reference.exists(p) || gap_reference[p] < limit)) ahead++;
        gap_ahead[q] = ahead;
        gap_wait_from[q] = open_cycles + gap_due_cycles + WAIT_PER_QP * ahead;
        gap_waits++;
        if (ahead > gap_most_ahead) gap_most_ahead = ahead;
        class_dirty[st.qp_tc[q]] = 1'b1;
      end
    end
  endfunction

  function void gap_refresh(int unsigned c);
    bit members[int] = class_members[c];
    class_wait[c] = NEVER;
    foreach (members[q])
    if (gap_wait_from.exists(q) && gap_wait_from[q] < class_wait[c]) begin
      class_wait[c] = gap_wait_from[q];
      class_wait_qp[c] = q;
    end
    class_dirty[c] = 1'b0;
  endfunction

  function bit gap_waiting(int unsigned q);
    return gap_wait_from.exists(q) && open_cycles >= gap_wait_from[q];
  endfunction

  function bit gap_unpaused(int unsigned c);
    return !vif.pfc_pause[c] && !pause_history[0][c] && !pause_history[1][c] &&
        !pause_history[2][c];
  endfunction

  function void gap_end_run(int unsigned k);
    if (gap_run[k] == 0) return;
    if (!gap_hist[k].exists(gap_run[k])) gap_hist[k][gap_run[k]] = 0;
    gap_hist[k][gap_run[k]]++;
    if (gap_run[k] > gap_longest[k]) begin
      gap_longest[k] = gap_run[k];
      gap_longest_at[k] = gap_run_start[k];
    end
    gap_run[k] = 0;
  endfunction

  // Only a grant ends a run. Cycles that are not counted neither count nor end one.
  function void check_gap_cycle();
    bit due_kind[GAP_KINDS];
    bit granted = vif.gnt_valid && vif.gnt_ready;
    bit quiet = commit_active || cmd_active || vif.cycle < commit_end + GAP_QUIET ||
        vif.cycle < cmd_end + GAP_QUIET;
    int unsigned oldest_class = 0;
    longint unsigned oldest = NEVER;

    gap_start_waits();
    if (!quiet) open_cycles++;
    if (vif.gnt_ready && !vif.cnp_valid && !quiet)
      for (int c = 0; c < 8; c++) begin
        if (!gap_unpaused(c) || vif.cycle < class_quiet_until[c]) continue;
        if (class_dirty[c]) gap_refresh(c);
        if (class_wait[c] == NEVER || open_cycles < class_wait[c]) continue;
        due_kind[int'(regs.class_params(c).mode)] = 1'b1;
        due_kind[GAP_KINDS-1] = 1'b1;
        if (gap_due_at[class_wait_qp[c]] < oldest) begin
          oldest = gap_due_at[class_wait_qp[c]];
          oldest_class = c;
        end
      end

    for (int k = 0; k < GAP_KINDS; k++) begin
      if (due_kind[k]) gap_counted[k]++;
      if (granted) gap_end_run(k);
      else if (due_kind[k]) begin
        gap_missed[k]++;
        if (gap_run[k] == 0) gap_run_start[k] = vif.cycle;
        gap_run[k]++;
      end
    end

    if (due_kind[GAP_KINDS-1] && gap_run[GAP_KINDS-1] == gap_limit + 1) begin
      int unsigned due_qps = 0;
      int unsigned old_rule = 0;
      int unsigned unsent = 0;
      string kind = "soak grant gap";
      logic [7:0] due_classes = '0;
      for (int c = 0; c < 8; c++) begin
        bit members[int] = class_members[c];
        if (!gap_unpaused(c) || vif.cycle < class_quiet_until[c]) continue;
        foreach (members[q])
        if (gap_waiting(q)) begin
          due_qps++;
          due_classes[c] = 1'b1;
          if (gap_mode[q] != regs.class_params(c).mode) old_rule++;
          else if (gap_mode[q] == vg_pkg::MODE_DCQCN && rc_kept_from_pacer(q)) unsent++;
          if (gap_verbose)
            $display(
                "gap at cycle %0d: QP %0d class %0d due since %0d with %0d QPs ahead, under the %s rule, D %0.1f ns, I %0.5f ns, Rc %0d%s",
                vif.cycle,
                q,
                c,
                gap_due_at[q],
                gap_ahead[q],
                gap_mode[q].name(),
                gap_reference[q],
                gap_interval_max[q],
                traced_rc.exists(
                    q
                ) ? traced_rc[q] : 0,
                rc_kept_from_pacer(
                    q
                ) ? " (changed outside DCQCN)" : ""
            );
        end
      end
      gap_over++;
      if (old_rule == due_qps) begin
        gap_over_old_rule++;
        kind = "soak grant gap, old mode";
      end else if (unsent == due_qps) begin
        gap_over_unsent++;
        kind = "soak grant gap, Rc outside DCQCN";
      end
      st.error_kind(kind, $sformatf(
                    "%0d counted cycles without a grant from cycle %0d, QP %0d of class %0d (%s) due since cycle %0d, %0d QPs waiting in classes 0b%08b, %0d of them under the rule of their class's old mode, %0d with D from an Rc changed outside DCQCN mode",
                    gap_limit + 1,
                    gap_run_start[GAP_KINDS-1],
                    class_wait_qp[oldest_class],
                    oldest_class,
                    regs.class_params(
                        oldest_class
                    ).mode.name(),
                    oldest,
                    due_qps,
                    due_classes,
                    old_rule,
                    unsent
                    ));
    end
  endfunction

  function string gap_histogram(int unsigned k);
    longint unsigned runs[longint unsigned] = gap_hist[k];
    string text = "";
    foreach (runs[length]) text = {text, $sformatf(" %0d:%0d", length, runs[length])};
    return text == "" ? " none" : text;
  endfunction

  function void gap_summary();
    string names[GAP_KINDS] = '{"DCQCN", "static", "unlimited", "any mode"};
    for (int k = 0; k < GAP_KINDS; k++) gap_end_run(k);
    $display(
        "MEASURED: soak gap check, wait from %0d + %0d k cycles after due, B = %0d: grants under the DCQCN, static and unlimited rules %0d, %0d, %0d, reports that took a class out %0d, %0d waits with at most %0d QPs ahead, runs over B %0d, of them with every waiting QP under the rule of its class's old mode %0d, with every waiting QP in DCQCN mode and its D from an Rc changed outside it %0d",
        gap_due_cycles, WAIT_PER_QP, gap_limit, gap_grants[0], gap_grants[1], gap_grants[2],
        gap_quiet_reports, gap_waits, gap_most_ahead, gap_over, gap_over_old_rule, gap_over_unsent);
    for (int k = 0; k < GAP_KINDS; k++)
    $display(
        "MEASURED: soak gap check %s: %0d counted cycles, %0d without a grant, longest run %0d from cycle %0d, runs by length (cycles:runs)%s",
        names[k],
        gap_counted[k],
        gap_missed[k],
        gap_longest[k],
        gap_longest_at[k],
        gap_histogram(
            k
        )
    );
    if (gap_counted[GAP_KINDS-1] == 0) st.error("the grant gap check counted no cycle");
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus, one receive record and one packet at most per cycle
  task automatic soak_traffic();
    while (!stop_traffic) begin
      @(posedge vif.clk);
      if (hold_traffic) continue;

      for (int k = 0; k < 2; k++)
      if (deep_phase && $urandom_range(999, 0) < arrival_permille / 2) begin
        int unsigned q = pick_usable();
        if (q != '1 && !env.tp.report_len.exists(q) && env.tp.backlog(q) < 24) begin
          // Unlimited classes can take a grant in every cycle, so they get bursts
          int unsigned burst = regs.class_params(
              st.qp_tc[q]
          ).mode == vg_pkg::MODE_UNLIMITED ? 4 : 1;
          if (!deep_len.exists(q)) deep_len[q] = $urandom_range(4_200, 64);
          repeat (burst) env.tp.add_packet(q, deep_len[q]);
          n_packets += burst;
        end
      end else if ($urandom_range(999, 0) < arrival_permille / 2) begin
        int unsigned q = pick_usable();
        if (q != '1 && env.tp.backlog(q) < 5) begin
          int unsigned roll = $urandom_range(99, 0);
          int unsigned len = roll < 40 ? $urandom_range(
              300, 64
          ) : roll < 90 ? $urandom_range(
              4_200, 301
          ) : $urandom_range(
              16_383, 4_201
          );
          env.tp.add_packet(q, len);
          n_packets++;
        end
      end

      if (env.rx.queue.size() == 0) begin
        int unsigned roll = $urandom_range(999, 0);
        int unsigned q = pick_usable();
        if (q == '1) continue;
        if (roll < 100) begin
          // CNPs keep their QP's completions outside the guard
          bit clear = !last_cpl.exists(q) || vif.cycle > last_cpl[q] + GUARD + 8;
          if (env.rx.cnp_age(q) >= 40 && !cpl_pending(q) && clear)
            env.rx.send(q, st.qp_tc[q], 1'b0, 1'b1);
        end else if (roll < 180) begin
          int unsigned m = pool[$urandom_range(MARKED-1, 0)];
          if (usable(m)) env.rx.send(m, st.qp_tc[m], 1'b1, 1'b0);
        end else if (roll < 185) begin
          int unsigned f = foreign[$urandom_range(FOREIGN-1, 0)];
          case ($urandom_range(
              3, 0
          ))
            0: if (env.rx.cnp_age(f) >= 40) env.rx.send(f, $urandom_range(7, 0), 1'b0, 1'b1);
            1: env.rx.send(f, $urandom_range(7, 0), 1'b1, 1'b0);
            2: env.tp.report(f, $urandom_range(7, 0), $urandom_range(2000, 64));
            default: env.tp.inject_completion(f, $urandom_range(2000, 64));
          endcase
        end
      end
    end
  endtask

  // Back-pressure and pause, changed every few thousand cycles
  task automatic soak_pressure();
    while (!stop_traffic) begin
      if (!hold_traffic) begin
        env.tp.ready_pct = $urandom_range(3, 0) == 0 ? 100 : $urandom_range(100, 40);
        env.pb.ready_pct = $urandom_range(100, 30);
        env.mac.toggle_mask = 8'($urandom);
        env.mac.toggle_permille = $urandom_range(3, 0);
        if (env.mac.toggle_permille == 0) env.mac.pause = '0;
        cpl_pressure = $urandom_range(4, 0) != 0;
        arrival_permille = $urandom_range(2, 0) == 0 ? 1800 : $urandom_range(700, 100);
        deep_phase = $urandom_range(1, 0) == 0;
        if (deep_phase) begin
          deep_phases++;
          deep_len.delete();
          arrival_permille = 1800;
          if ($urandom_range(1, 0)) env.tp.ready_pct = 100;
        end
        if (!cpl_block) env.tp.cpl_enable = cpl_pressure;
      end
      repeat ($urandom_range(
          6000, 1000
      )) begin
        @(posedge vif.clk);
        if (stop_traffic) break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Control actions
  task automatic soak_commit();
    int unsigned classes = $urandom_range(3, 1);
    for (int c = 0; c < 8; c++) previous_params[c] = regs.class_params(c);
    repeat (classes) begin
      int unsigned c = $urandom_range(7, 0);
      vg_pkg::vg_class_param_t p = soak_params(c);
      set_class(c, p);
    end

    // CNP class and rate cap, without a cap half the time
    if ($urandom_range(2, 0) == 0) begin
      logic [15:0] interval = $urandom_range(1, 0) ? 16'($urandom_range(400, 20)) : 16'd0;
      env.write_shadow(regs.CNP_CLASS, 32'($urandom_range(7, 0)));
      env.write_shadow(regs.CNP_CAP, {8'd0, 8'($urandom_range(16, 1)), interval});
      n_cap_changes++;
    end
    commit_active = 1'b1;
    gap_commit_started();
    commit();
    commit_active = 1'b0;
    commit_end = vif.cycle;
    gap_commit_done();
    n_commits++;
    for (int c = 0; c < 8; c++)
      if (regs.class_params(c).mode != previous_params[c].mode) begin
        n_mode_changes++;
        if (regs.class_params(c).mode == vg_pkg::MODE_UNLIMITED) unlimited_since[c] = vif.cycle;
      end
  endtask

  task automatic soak_create();
    int unsigned candidates[$];
    int created = 0;
    foreach (pool[i]) begin
      int unsigned q = pool[i];
      if (st.is_created(q)) created++;
      else if (!destroyed_at.exists(q) || vif.cycle > destroyed_at[q] + 2000)
        candidates.push_back(q);
    end
    if (created >= MAX_CREATED || candidates.size() == 0) return;
    begin
      int unsigned q = candidates[$urandom_range(candidates.size()-1, 0)];
      cmd_active = 1'b1;
      env.create(q, $urandom_range(7, 0));
      departure_low.delete(q);
      adj_pending.delete(q);
      presented_at.delete(q);
      gap_created(q);
      cmd_active = 1'b0;
      cmd_end = vif.cycle;
      set_view(q, 1'b0);
      if ($urandom_range(7, 0) == 0) env.tp.report_len[q] = $urandom_range(4_200, 64);
      n_creates++;
    end
  endtask

  // A QP is destroyed with its packets still queued in the block. Completions wait while the
  // command runs, and the transport then drops everything of the QP.
  task automatic soak_destroy();
    int unsigned q = pick_usable();
    if (q == '1) return;
    busy[q] = 1'b1;
    env.wait_cycles($urandom_range(160, 100));
    cpl_block = 1'b1;
    env.tp.cpl_enable = 1'b0;
    while (env.tp.cpl_presented && env.tp.cpl_q.size() != 0 && env.tp.cpl_q[0].qpn == q)
      @(posedge vif.clk);
    cmd_active = 1'b1;
    env.destroy(q);
    destroyed_at[q] = vif.cycle;
    purge(q);
    gap_forget(q);
    cmd_active = 1'b0;
    cmd_end = vif.cycle;
    set_view(q, 1'b0);
    cpl_block = 1'b0;
    env.tp.cpl_enable = cpl_pressure;
    busy.delete(q);
    n_destroys++;
  endtask

  task automatic soak_ctx();
    int unsigned q = pick_usable();
    if (q == '1) return;
    cmd_active = 1'b1;
    if ($urandom_range(1, 0)) begin
      write_ctx(q, $urandom_range(12_800_000, 32_000), $urandom_range(255, 0), $urandom_range(
                12_800_000, 32_000), $urandom_range(255, 0), $urandom_range(1 << 24, 0),
                $urandom_range(12, 0), $urandom_range(12, 0));
      n_ctx_writes++;
    end else begin
      vg_pkg::vg_rp_ctx_t ctx;
      vg_pkg::vg_status_e status;
      env.ctx_read(q, ctx, status);
      if (status != vg_pkg::ST_OK)
        st.error($sformatf("context read of QP %0d: %s", q, status.name()));
      n_ctx_reads++;
    end
    cmd_active = 1'b0;
    cmd_end = vif.cycle;
  endtask

  // A snapshot under traffic: every port count lies between the testbench's counts
  // SNAPSHOT_LAG cycles before the snapshot snap_edge and at it. The snap_edge is two cycles after the
  // CMD write is performed, which is one cycle after its last handshake.
  task automatic traffic_snapshot();
    longint unsigned low[RING_COUNTS][8];
    longint unsigned high[RING_COUNTS][8];
    longint unsigned snap_edge;
    logic [63:0] value;
    env.snapshot();
    n_snapshots++;
    snap_edge = env.cmd_start + 3;
    if (vif.cycle > snap_edge + RING - SNAPSHOT_LAG - 8) begin
      st.error("snapshot under traffic took too long to check its counts");
      return;
    end
    low  = ring[(snap_edge-SNAPSHOT_LAG)%RING];
    high = ring[(snap_edge+1)%RING];
    for (int k = 0; k < RING_COUNTS; k++)
      for (int c = 0; c < 8; c++) begin
        vg_pkg::vg_stat_class_e name = vg_pkg::vg_stat_class_e'(RING_STATS[k]);
        env.class_stat(c, RING_STATS[k], value);
        if (value < low[k][c] || value > high[k][c])
          st.error($sformatf(
                   "snapshot under traffic: class %0d %s %0d, expected %0d to %0d",
                   c,
                   name.name(),
                   value,
                   low[k][c],
                   high[k][c]
                   ));
      end
    n_traffic_checks++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Statistics at a quiet point: inputs held, every CNP applied, then a snapshot
  task automatic quiet_check(string when);
    bit saved_cpl = env.tp.cpl_enable;
    logic [7:0] saved_mask = env.mac.toggle_mask;
    int unsigned saved_permille = env.mac.toggle_permille;
    int unsigned saved_tp = env.tp.ready_pct;
    int unsigned saved_pb = env.pb.ready_pct;
    hold_traffic = 1'b1;
    cmd_active   = 1'b1;
    env.quiesce(300);
    env.snapshot();
    n_snapshots++;
    n_quiet_checks++;
    check_soak_stats(when);
    env.resume();
    env.tp.cpl_enable = saved_cpl;
    env.mac.toggle_mask = saved_mask;
    env.mac.toggle_permille = saved_permille;
    env.tp.ready_pct = saved_tp;
    env.pb.ready_pct = saved_pb;
    hold_traffic = 1'b0;
    cmd_active = 1'b0;
    cmd_end = vif.cycle;
  endtask

  // Records of one kind (0 timer, 1 no operation, 2 byte) of class c before a cycle
  function longint unsigned count_before(int unsigned kind, int unsigned c, longint unsigned limit);
    longint unsigned n = 0;
    case (kind)
      0: for (int i = 0; i < timer_cycles[c].size(); i++) n += timer_cycles[c][i] < limit;
      1:
      for (int i = 0; i < timer_loose_cycles[c].size(); i++) n += timer_loose_cycles[c][i] < limit;
      default: for (int i = 0; i < byte_cycles[c].size(); i++) n += byte_cycles[c][i] < limit;
    endcase
    return n;
  endfunction

  task automatic check_range(string name, int unsigned c, logic [63:0] value, longint unsigned low,
                             longint unsigned high);
    if (value < low || value > high)
      st.error($sformatf("class %0d %s %0d, expected %0d to %0d", c, name, value, low, high));
  endtask

  task automatic check_soak_stats(string when);
    logic [63:0] value;
    longint unsigned at = env.cmd_start;
    st.note({"soak statistics ", when});
    for (int c = 0; c < 8; c++) begin
      env.check_class_stat(c, vg_pkg::SC_GRANTS, env.tp.grants[c]);
      env.check_class_stat(c, vg_pkg::SC_GRANT_BYTES, env.tp.grant_bytes[c]);
      env.check_class_stat(c, vg_pkg::SC_CNP_SENT, env.pb.sent[c]);
      env.check_class_stat(c, vg_pkg::SC_CNP_DROPPED, 0);
      env.check_class_stat(c, vg_pkg::SC_CNP_RX, env.rx.cnps[c]);
      env.check_class_stat(c, vg_pkg::SC_CNP_IGNORED, cnps_to_created[c] - cnp_rec_class[c]);
      env.check_class_stat(c, vg_pkg::SC_CE_MARKED, ce_marked[c]);
      env.class_stat(c, vg_pkg::SC_CE_IGNORED, value);
      check_range("CE_IGNORED", c, value, ce_ignored_low[c], ce_ignored_high[c]);
      env.check_class_stat(c, vg_pkg::SC_COMPLETIONS, env.tp.cpl_count[c]);
      env.check_class_stat(c, vg_pkg::SC_COMPL_BYTES, env.tp.cpl_bytes[c]);
      env.check_class_stat(c, vg_pkg::SC_RATE_CUTS, cnp_rec_class[c]);
      env.check_class_stat(c, vg_pkg::SC_PAUSED_CYCLES, env.mac.paused_cycles[c]);

      // Timer events are bounded by the records around the snapshot snap_edge, and a stale byte
      // event is counted with no record
      env.class_stat(c, vg_pkg::SC_TIMER_EVENTS, value);
      check_range("TIMER_EVENTS", c, value, count_before(0, c, at - 20), count_before(0, c, at + 20
                  ) + count_before(1, c, at + 20));
      env.class_stat(c, vg_pkg::SC_BYTE_EVENTS, value);
      check_range("BYTE_EVENTS", c, value, count_before(2, c, at - 20), 64'hFFFF_FFFF);
    end
    env.check_port_drop(vg_pkg::PD_RX_CNP_BAD_QPN, 0);
    env.check_port_drop(vg_pkg::PD_RX_CNP_NOT_CREATED, foreign_cnps);
    env.check_port_drop(vg_pkg::PD_RX_CNP_OVERFLOW, 0);
    env.check_port_drop(vg_pkg::PD_RX_CE_BAD_QPN, 0);
    env.check_port_drop(vg_pkg::PD_RX_CE_NOT_CREATED, foreign_marks);
    env.check_port_drop(vg_pkg::PD_BL_BAD_QPN, 0);
    env.port_drop(vg_pkg::PD_BL_NOT_CREATED, value);
    if (value < bl_drop_low || value > bl_drop_high)
      st.error($sformatf(
               "port drop BL_NOT_CREATED %0d, expected %0d to %0d", value, bl_drop_low, bl_drop_high
               ));
    env.check_port_drop(vg_pkg::PD_BL_BAD_CLASS, 0);
    env.check_port_drop(vg_pkg::PD_CPL_BAD_QPN, 0);
    env.check_port_drop(vg_pkg::PD_CPL_NOT_CREATED, foreign_cpls);
  endtask

  // ---------------------------------------------------------------------------------------------
  task automatic test_soak();
    longint unsigned start;
    longint unsigned drain_limit;
    logic [63:0] first[$], again[$];
    logic [31:0] irq;
    int fd;

    // Pool QPNs step through the banks; the foreign QPNs are never created
    for (int i = 0; i < POOL; i++) pool.push_back((i * 113 + 5) % st.num_qp);
    for (int i = 0; i < FOREIGN; i++) begin
      foreign.push_back(st.num_qp - 1 - 3 * i);
      in_foreign[st.num_qp-1-3*i] = 1'b1;
    end

    void'($value$plusargs("soak_cycles=%d", soak_cycles));
    void'($value$plusargs("gap_due=%d", gap_due_cycles));
    void'($value$plusargs("gap_limit=%d", gap_limit));
    gap_verbose = $test$plusargs("gap_verbose");
    marks_fd = $fopen("tx_marks.txt", "w");
    if (marks_fd == 0) st.error("cannot open tx_marks.txt");
    else $fdisplay(marks_fd, "# cycle qpn tc");
    bring_up();
    log_cpl = 1'b1;
    env.tp.cpl_delay_min = COMPLETION_DELAY;
    env.tp.cpl_delay_max = 300;
    for (int c = 0; c < 8; c++) b_bytes[c] = $urandom_range(262_144, 16_384);
    for (int c = 0; c < 8; c++) set_class(c, soak_params(c));
    commit_active = 1'b1;
    commit();
    commit_active = 1'b0;
    commit_end = vif.cycle;
    for (int c = 0; c < 8; c++) unlimited_since[c] = vif.cycle;
    repeat (FIRST_CREATED) soak_create();
    env.clear_counts();

    fork
      soak_monitor();
    join_none
    start = vif.cycle;
    fork
      soak_traffic();
      soak_pressure();
      begin
        while (vif.cycle < start + soak_cycles) begin
          env.wait_cycles($urandom_range(4000, 500));
          case ($urandom_range(
              11, 0
          ))
            0, 1, 2: soak_commit();
            3, 4: soak_create();
            5, 6: soak_destroy();
            7, 8: soak_ctx();
            9, 10: traffic_snapshot();
            default: quiet_check($sformatf("at cycle %0d", vif.cycle));
          endcase
        end
        stop_traffic = 1'b1;
      end
    join

    // Drain: no pause, no back-pressure, no CNP rate cap, every queue must empty
    st.note("soak traffic stopped, draining");
    env.write_shadow(regs.CNP_CAP, 32'h0008_0000);

    // The probes after the drain need a notifying class
    begin
      bit notifying = 1'b0;
      for (int c = 0; c < 8; c++) if (!ce_ignored_by(regs.class_params(c))) notifying = 1'b1;
      if (!notifying) begin
        vg_pkg::vg_class_param_t p = regs.class_params(0);
        p.mode  = vg_pkg::MODE_DCQCN;
        p.np_en = 1'b1;
        set_class(0, p);
        st.note("no class notified at the drain, class 0 set to DCQCN with CNPs enabled");
      end
    end
    commit_active = 1'b1;
    gap_commit_started();
    commit();
    commit_active = 1'b0;
    commit_end = vif.cycle;
    gap_commit_done();
    env.mac.toggle_permille = 0;
    env.mac.pause = '0;
    env.tp.ready_pct = 100;
    env.tp.ready_pattern.delete();
    env.pb.ready_pct = 100;
    env.tp.cpl_enable = 1'b1;
    drain_limit = vif.cycle + 300_000;
    while ((env.tp.pending() != 0 || env.rx.queue.size() != 0) && vif.cycle < drain_limit)
      @(posedge vif.clk);
    if (env.tp.pending() != 0) begin
      st.error($sformatf(
               "%0d packets, reports or completions left after the drain", env.tp.pending()));
      foreach (env.tp.sendq[q])
      if (env.tp.sendq[q].size() != 0)
        st.error($sformatf(
                 "QP %0d class %0d left with %0d packets",
                 q,
                 st.qp_tc.exists(
                     q
                 ) ? st.qp_tc[q] : -1,
                 env.tp.sendq[q].size()
                 ));
    end
    idle(N_NS / 3 + 2000);
    foreach (view_backlog[q])
      if (view_backlog[q] && st.is_created(q))
        st.error($sformatf("QP %0d still backlogged in its last report after the drain", q));
    if (vif.gnt_valid) st.error("a grant is still presented after the drain");
    if (vif.cnp_valid) st.error("a CNP request is still presented after the drain");

    // N has passed for every QP, so a mark on each marked QP of a notifying class must give
    // exactly one request. A request left stuck in the queue or a pending mark never cleared
    // would show here.
    begin
      int unsigned probes[$];
      int unsigned got[int];
      int unsigned first = env.pb.log.size();
      for (int i = 0; i < MARKED; i++)
      if (usable(pool[i]) && !ce_ignored_by(regs.class_params(st.qp_tc[pool[i]]))) begin
        probes.push_back(pool[i]);
        env.rx.send(pool[i], st.qp_tc[pool[i]], 1'b1, 1'b0);
      end
      env.wait_cycles(MARKED + 2000);
      for (int i = first; i < env.pb.log.size(); i++) got[env.pb.log[i].qpn]++;
      foreach (probes[i])
      if (!got.exists(probes[i]) || got[probes[i]] != 1)
        st.error($sformatf(
                 "probe mark on QP %0d gave %0d CNP requests, expected 1",
                 probes[i],
                 got.exists(
                     probes[i]
                 ) ? got[probes[i]] : 0
                 ));
      if (env.pb.log.size() - first != probes.size())
        st.error($sformatf(
                 "%0d CNP requests after %0d probe marks", env.pb.log.size() - first, probes.size()
                 ));
      $display("MEASURED: soak %0d probe marks after the drain, %0d CNP requests", probes.size(),
               env.pb.log.size() - first);
      if (probes.size() == 0) st.error("no QP to probe after the drain");
    end

    // Statistics settle: two snapshots apart must agree on everything but timer events
    quiet_check("after the drain");
    read_bank(first);
    idle(3000);
    env.snapshot();
    n_snapshots++;
    read_bank(again);
    foreach (first[i])
      if (i % vg_pkg::NUM_CLASS_STATS != vg_pkg::SC_TIMER_EVENTS || i >= 8 * vg_pkg::NUM_CLASS_STATS)
        if (again[i] != first[i])
          st.error($sformatf(
                   "statistic word %0d moved from %0d to %0d after the drain", i, first[i], again[i]
                   ));
    axi.read(regs.IRQ_STATUS, irq);
    if (irq[regs.IRQ_CNP_OVERFLOW] || irq[regs.IRQ_CNP_QUEUE_FULL])
      st.error($sformatf("IRQ_STATUS 0x%02h shows a CNP overflow or a full CNP queue", irq));

    // The N rule over every accepted request, checked afterwards
    if (marks_fd != 0) $fclose(marks_fd);
    marks_fd = 0;
    fd = $fopen("tx_expect.txt", "w");
    if (fd == 0) st.error("cannot open tx_expect.txt");
    else begin
      for (int c = 0; c < 8; c++) $fdisplay(fd, "np_class %0d %0d", c, N_NS);
      foreach (pool[i]) $fdisplay(fd, "np_qp %0d 0", pool[i]);
      $fdisplay(fd, "np_spacing");
      $fclose(fd);
    end

    $display("MEASURED: soak %0d cycles of traffic, %0d cycles in all", soak_cycles,
             vif.cycle - start);
    $display("MEASURED: soak %0d event records, %0d CNPs driven, %0d CE marks, %0d packets",
             event_records, cnps_driven, n_marks, n_packets);
    $display(
        "MEASURED: soak %0d grants (%0d dropped by the transport, %0d with adj), %0d CNP requests",
        env.tp.grant_log.size(), env.tp.dropped_grants, env.tp.adjusted, env.pb.log.size());
    $display(
        "MEASURED: soak %0d creates, %0d destroys, %0d commits (%0d mode changes, %0d CNP class and cap changes), %0d context writes, %0d reads",
        n_creates, n_destroys, n_commits, n_mode_changes, n_cap_changes, n_ctx_writes, n_ctx_reads);
    $display("MEASURED: soak %0d completions accepted, %0d cycles with one held by cpl_ready_o",
             cpl_accepted, cpl_held);
    $display("MEASURED: soak %0d snapshots, %0d checked at quiet points, %0d under traffic",
             n_snapshots, n_quiet_checks, n_traffic_checks);
    $display("MEASURED: soak %0d deep phases", deep_phases);
    $display("MEASURED: soak %0d pauses, %0d paused cycles over all classes", pause_rises,
             env.mac.paused_cycles.sum());
    $display(
        "MEASURED: soak grant check %0d loaded cycles counted, %0d without a grant, %0d of them after another",
        grant_checked, grant_missed, grant_missed_twice);
    $display(
        "MEASURED: soak %0d cycles with fewer than %0d QPs backlogged in unlimited classes, %0d without a grant (not checked)",
        light_checked, LOADED_QPS, light_missed);
    $display(
        "MEASURED: soak %0d loaded cycles near an activation or correction, %0d without a grant, %0d of them after another (not checked)",
        shared_checked, shared_missed, shared_missed_twice);
    $display("MEASURED: soak %0d of them in deep phases", shared_deep);
    $display(
        "MEASURED: soak departure check %0d grants of static classes, %0d before the bound, least margin %0.1f ns",
        departure_checked, departure_early, departure_margin_min);
    gap_summary();
    if (grant_checked == 0) st.error("the grant check counted no cycle");
    if (departure_checked == 0) st.error("the departure check counted no grant");
    if (n_commits == 0 || n_destroys == 0 || n_quiet_checks == 0)
      st.error("the soak missed a control action");
    option("late_limit 5");
    option($sformatf("bytes %0d", GUARD));
    option("bytes_modes 1");
    option("min_records 10000");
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
endclass
