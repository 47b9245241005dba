// Reaction-point tests of timers across a class leaving DCQCN mode or RP and returning

class vg_rp_return_tests extends vg_rp_overload_tests;

  // Light wheel load, so a timer event comes within 4 us of its deadline, plus the microsecond
  // of the record
  localparam int unsigned RETURN_LATE_US = 4 + 1;

  function new(vg_env env);
    super.new(env);
  endfunction

  task automatic run_return(string name, output bit handled);
    handled = (name == "rp_timer_return");
    if (handled) run(name, handled);
  endtask

  virtual task automatic run_extra(string name);
    case (name)
      "rp_timer_return": test_timer_return();
      default: super.run_extra(name);
    endcase
  endtask

  // K = T = 4 us. A CNP cuts the QP from 12,800,000 to 9,600,000 and arms both timers, then
  // the class leaves DCQCN mode (+leave=mode) or RP (+leave=rp_en), and returns 6 us later
  // (+away_us=N). With +away_timer_us=N the class has K = T = N while away. Then 400 us pass
  // without a CNP.
  task automatic test_timer_return();
    localparam int unsigned QPN = 5;
    localparam int unsigned TIMER_US = 4;
    localparam int unsigned WATCH_US = 400;
    vg_pkg::vg_class_param_t p, away;
    string leave = "mode";
    int unsigned away_us = 6;
    int unsigned away_timer_us = TIMER_US;
    int unsigned qpns[$];
    int unsigned from;
    longint unsigned left_at, back_at, cut_at = 0;
    vg_pkg::vg_rp_ctx_t cut_ctx, last_ctx, read_ctx;
    vg_pkg::vg_status_e status;
    void'($value$plusargs("leave=%s", leave));
    void'($value$plusargs("away_us=%d", away_us));
    void'($value$plusargs("away_timer_us=%d", away_timer_us));

    bring_up();
    p = params(TIMER_US, TIMER_US);
    set_class(0, p);
    commit();
    create_qps(QPN, 1, 0, qpns);
    write_ctx(QPN, 12_800_000, 0, 12_800_000, 0, vg_pkg::ALPHA_ONE / 2);
    env.wait_cycles(100);

    // Cut
    from = env.trace.records.size();
    send_cnp(QPN);
    env.wait_cycles(100);
    for (int i = from; i < env.trace.records.size(); i++)
      if (env.trace.records[i].qpn == QPN && env.trace.records[i].op.cnp) begin
        cut_at  = env.trace.cycles[i];
        cut_ctx = env.trace.records[i].ctx;
      end
    if (cut_at == 0) begin
      st.error("no CNP record for the QP");
      return;
    end
    if (cut_ctx.rc != 24'd9_600_000 || !cut_ctx.k_armed || !cut_ctx.t_armed)
      st.error($sformatf(
               "CNP record: Rc %0d, K armed %0d, T armed %0d, expected 9,600,000 with both armed",
               cut_ctx.rc,
               cut_ctx.k_armed,
               cut_ctx.t_armed
               ));

    // Away and back
    away = p;
    away.k_us = 12'(away_timer_us);
    away.t_us = 12'(away_timer_us);
    if (leave == "rp_en") away.rp_en = 1'b0;
    else away.mode = vg_pkg::MODE_STATIC;
    set_class(0, away);
    commit();
    left_at = env.commit_done[$];
    env.wait_cycles(away_us * US);
    set_class(0, p);
    commit();
    back_at = env.commit_done[$];
    idle(WATCH_US * US);

    // A context read leaves a record, so the replay sees how far the armed deadlines are behind
    env.ctx_read(QPN, read_ctx, status);

    check_return(QPN, left_at, back_at, TIMER_US, away_timer_us);
    last_ctx = last_ctx_of(QPN);
    $display(
        "MEASURED: timer return after leaving %s for %0d us: Rc %0d after the cut, %0d after %0d us",
        leave, away_us, cut_ctx.rc, last_ctx.rc, WATCH_US);
    if (last_ctx.rc <= cut_ctx.rc)
      st.error($sformatf("Rc still %0d %0d us after the return", last_ctx.rc, WATCH_US));
    if (last_ctx.alpha >= cut_ctx.alpha)
      st.error($sformatf(
               "alpha 0x%0h %0d us after the return, 0x%0h after the cut",
               last_ctx.alpha,
               WATCH_US,
               cut_ctx.alpha
               ));
    option($sformatf("late_limit %0d", RETURN_LATE_US));
    option("min_records 20");
  endtask

  function vg_pkg::vg_rp_ctx_t last_ctx_of(int unsigned qpn);
    vg_pkg::vg_rp_ctx_t ctx = '0;
    foreach (env.trace.records[i])
    if (env.trace.records[i].qpn == qpn) ctx = env.trace.records[i].ctx;
    return ctx;
  endfunction

  // Interface specification, section Create, destroy and class modes: a timer armed at the
  // return acts within the largest interval the class held since the deadline was set, plus
  // the lateness bound, and then every interval while it stays armed. K = T throughout.
  function void check_return(int unsigned qpn, longint unsigned left_at, longint unsigned back_at,
                             int unsigned timer_us, int unsigned away_timer_us);
    longint unsigned k_limit = (timer_us + RETURN_LATE_US) * US;
    longint unsigned t_limit = k_limit;
    longint unsigned away_limit = (away_timer_us + RETURN_LATE_US) * US;
    longint unsigned first_limit = away_limit > k_limit ? away_limit : k_limit;
    longint unsigned last_decay = back_at, last_increase = back_at;
    bit k_running = 1'b1, t_running = 1'b1;
    int unsigned decays = 0, increases = 0, away_records = 0;
    longint unsigned worst_decay = 0, worst_increase = 0;

    foreach (env.trace.records[i]) begin
      vg_pkg::vg_trace_t r = env.trace.records[i];
      longint unsigned   at = env.trace.cycles[i];
      if (r.qpn != qpn || r.cfg) continue;
      if (at > left_at && at <= back_at) begin
        away_records++;
        if (r.op != 0)
          st.error($sformatf("cycle %0d: record with op 0x%0h while the class was away", at, r.op));
      end
      if (at <= back_at) continue;
      if (r.op.alpha_decay) begin
        if (k_running && at - last_decay > worst_decay) worst_decay = at - last_decay;
        if (k_running && at - last_decay > (decays == 0 ? first_limit : k_limit))
          st.error($sformatf(
                   "decay at cycle %0d, %0d cycles after the %s at cycle %0d (limit %0d)",
                   at,
                   at - last_decay,
                   decays == 0 ? "return" : "last decay",
                   last_decay,
                   decays == 0 ? first_limit : k_limit
                   ));
        decays++;
        last_decay = at;
      end
      if (r.op.inc_timer) begin
        if (t_running && at - last_increase > worst_increase) worst_increase = at - last_increase;
        if (t_running && at - last_increase > (increases == 0 ? first_limit : t_limit))
          st.error($sformatf(
                   "timer increase at cycle %0d, %0d cycles after the %s at cycle %0d (limit %0d)",
                   at,
                   at - last_increase,
                   increases == 0 ? "return" : "last increase",
                   last_increase,
                   increases == 0 ? first_limit : t_limit
                   ));
        increases++;
        last_increase = at;
      end
      k_running = r.ctx.k_armed;
      t_running = r.ctx.t_armed;
    end

    // Timers that never fired again
    if (k_running && vif.cycle - last_decay > (decays == 0 ? first_limit : k_limit))
      st.error($sformatf(
               "no decay from cycle %0d to the end at %0d (%0d after the return)",
               last_decay,
               vif.cycle,
               decays
               ));
    if (t_running && vif.cycle - last_increase > (increases == 0 ? first_limit : t_limit))
      st.error($sformatf(
               "no timer increase from cycle %0d to the end at %0d (%0d after the return)",
               last_increase,
               vif.cycle,
               increases
               ));
    $display(
        "MEASURED: timer return: %0d records while away, after the return %0d decays and %0d timer increases, longest gaps %0d and %0d cycles (limits %0d, and %0d from the return)",
        away_records, decays, increases, worst_decay, worst_increase, k_limit, first_limit);

    // Timers keep running while the class is away
    if (away_records < (back_at - left_at) / away_limit)
      st.error($sformatf(
               "%0d timer records in the %0d cycles away, expected one at least every %0d cycles",
               away_records,
               back_at - left_at,
               away_limit
               ));
    if (decays == 0) st.error("no decay after the return");
    if (increases == 0) st.error("no timer increase after the return");
  endfunction
endclass
