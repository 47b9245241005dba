// Transport: per-QP send queues, backlog reports, grant sink and completions

typedef struct {
  longint unsigned cycle;
  longint unsigned shown;
  int unsigned qpn;
  int unsigned tc;
  int unsigned len;
} vg_grant_rec_t;

class vg_transport;
  vg_tb_state st;
  virtual vg_tb_if vif;

  // Packet lengths waiting in each QP's send queue
  int unsigned sendq[int][$];

  // Reports waiting for bl_ready, oldest first, each held until its cycle is due
  vg_pkg::vg_backlog_t reports[$];
  longint unsigned report_due[$];
  int unsigned report_delay;
  // Each report is also held a random 0 to report_delay_spread cycles more
  int unsigned report_delay_spread;
  bit report_presented;
  int unsigned presented_at;
  // Seed of the transport's own random numbers, taken at its next clock edge when non-zero
  int unsigned reseed;

  // Report contract, off unless a test sets it. With track_owed every report is tagged with
  // the grant it follows (0 for none) and the bl_ready_o low count at that grant, so that its
  // latency leaves out the cycles the block refused reports. With owed_first a due report
  // that follows a grant goes ahead of activations of other QPs.
  bit track_owed;
  bit owed_first;
  // With activations_first a due report that activates an empty QP goes ahead of both
  bit activations_first;
  int unsigned owed_limit = 64;
  longint unsigned report_grant[$];
  longint unsigned report_low[$];
  longint unsigned grant_tag;
  longint unsigned ready_low_cycles;
  longint unsigned owed_reports;
  longint unsigned owed_late;
  int unsigned owed_latency_max;
  longint unsigned owed_latency_at;

  // QPs with a non-zero report accepted since the last reset
  bit reported[int];

  // QPs whose last accepted report had a non-zero length, and when each was last emptied
  bit backlogged[int];
  longint unsigned emptied_at[int];

  // Length reported for every head of a QP in place of the packet's own, corrected by adj
  int unsigned report_len[int];

  // Grant back-pressure: random, a repeating pattern, or held off
  int unsigned ready_pct = 100;
  bit ready_pattern[$];
  int unsigned pattern_index;
  bit hold;

  // Completions
  bit cpl_enable = 1'b1;
  int unsigned cpl_delay_min = 2;
  int unsigned cpl_delay_max = 40;
  vg_pkg::vg_compl_t cpl_q[$];
  longint unsigned cpl_due[$];
  bit cpl_presented;

  // Grant and report logs for the checkers
  vg_grant_rec_t grant_log[$];
  int grant_fd;
  int report_fd;
  int sent_fd;

  // Counts the statistics tests compare against
  longint unsigned grants[8];
  longint unsigned grant_bytes[8];
  longint unsigned cpl_count[8];
  longint unsigned cpl_bytes[8];
  longint unsigned cpl_not_created;
  longint unsigned bl_not_created;
  longint unsigned bl_bad_class;
  longint unsigned dropped_grants;
  longint unsigned adjusted;
  int unsigned deepest_reports;

  // Protocol state
  bit gnt_waiting;
  vg_pkg::vg_grant_t gnt_last;
  longint unsigned gnt_shown;
  logic [vg_pkg::NUM_TC-1:0] pause_seen[2];

  function new(vg_tb_state st);
    this.st = st;
    vif = st.vif;
  endfunction

  // The sent log holds the bytes sent for every grant taken, 0 when the grant found the queue
  // empty. Its comment lines mark reports lost at a reset and the reports still waiting when
  // the log is closed, since the charge check can only balance a QP whose reports all went out.
  function void open_log(string grant_path, string report_path, string sent_path = "sent.txt");
    grant_fd = $fopen(grant_path, "w");
    if (grant_fd == 0) st.error($sformatf("cannot open %s", grant_path));
    else $fdisplay(grant_fd, "# cycle qpn tc len shown");
    report_fd = $fopen(report_path, "w");
    if (report_fd == 0) st.error($sformatf("cannot open %s", report_path));
    else $fdisplay(report_fd, "# cycle qpn tc len adj");
    sent_fd = $fopen(sent_path, "w");
    if (sent_fd == 0) st.error($sformatf("cannot open %s", sent_path));
    else $fdisplay(sent_fd, "# cycle qpn charged sent");
  endfunction

  function void close_log();
    if (sent_fd != 0) begin
      int unsigned waiting[int];
      foreach (reports[i]) waiting[reports[i].qpn]++;
      foreach (waiting[q]) $fdisplay(sent_fd, "# owed %0d %0d", q, waiting[q]);
      $fdisplay(sent_fd, "# end %0d", vif.cycle);
    end
    if (grant_fd != 0) $fclose(grant_fd);
    if (report_fd != 0) $fclose(report_fd);
    if (sent_fd != 0) $fclose(sent_fd);
    grant_fd  = 0;
    report_fd = 0;
    sent_fd   = 0;
  endfunction

  function void clear_counts();
    for (int c = 0; c < 8; c++) begin
      grants[c] = 0;
      grant_bytes[c] = 0;
      cpl_count[c] = 0;
      cpl_bytes[c] = 0;
    end
    cpl_not_created = 0;
    bl_not_created = 0;
    bl_bad_class = 0;
    dropped_grants = 0;
  endfunction

  // Everything in flight is lost at a reset
  function void flush();
    if (sent_fd != 0)
      foreach (reports[i]) $fdisplay(sent_fd, "# lost %0d %0d", vif.cycle, reports[i].qpn);
    sendq.delete();
    reports.delete();
    report_due.delete();
    report_grant.delete();
    report_low.delete();
    reported.delete();
    backlogged.delete();
    emptied_at.delete();
    cpl_q.delete();
    cpl_due.delete();
    report_presented = 1'b0;
    cpl_presented = 1'b0;
    gnt_waiting = 1'b0;
    vif.bl_valid  <= 1'b0;
    vif.cpl_valid <= 1'b0;
  endfunction

  function void report(int unsigned qpn, int unsigned tc, int unsigned len, int adj = 0);
    vg_pkg::vg_backlog_t r;
    if (len != 0 && report_len.exists(qpn)) len = report_len[qpn];
    r.qpn = 13'(qpn);
    r.tc  = 3'(tc);
    r.len = 14'(len);
    r.adj = 15'(adj);
    reports.push_back(r);
    report_due.push_back(vif.cycle + report_delay + (report_delay_spread != 0 ? $urandom_range(
                         report_delay_spread, 0) : 0));
    if (track_owed) begin
      report_grant.push_back(grant_tag);
      report_low.push_back(ready_low_cycles);
    end
    if (reports.size() > deepest_reports) deepest_reports = reports.size();
  endfunction

  function void add_packet(int unsigned qpn, int unsigned len);
    bit was_empty = !sendq.exists(qpn) || sendq[qpn].size() == 0;
    sendq[qpn].push_back(len);
    if (was_empty) report(qpn, st.qp_tc.exists(qpn) ? st.qp_tc[qpn] : 0, len);
  endfunction

  function void inject_completion(int unsigned qpn, int unsigned bytes);
    vg_pkg::vg_compl_t c;
    c.qpn   = 13'(qpn);
    c.bytes = 16'(bytes);
    cpl_q.push_back(c);
    cpl_due.push_back(cpl_due.size() != 0 && cpl_due[$] > vif.cycle ? cpl_due[$] : vif.cycle);
  endfunction

  function int unsigned backlog(int unsigned qpn);
    return sendq.exists(qpn) ? sendq[qpn].size() : 0;
  endfunction

  function int unsigned pending();
    int unsigned n = reports.size() + cpl_q.size();
    foreach (sendq[q]) n += sendq[q].size();
    return n;
  endfunction

  // QPs the block may hold as backlogged in some cycle from `since` on. A report takes a few
  // cycles to reach the pacer, so a QP emptied less than 64 cycles before still counts.
  function int unsigned backlogged_since(longint unsigned since);
    int unsigned n = backlogged.size();
    foreach (emptied_at[q]) if (!backlogged.exists(q) && emptied_at[q] + 64 > since) n++;
    return n;
  endfunction

  function void forget(int unsigned qpn);
    backlogged.delete(qpn);
    emptied_at.delete(qpn);
  endfunction

  function void take_grant(vg_pkg::vg_grant_t g);
    int unsigned   qpn = g.qpn;
    int unsigned   sent;
    vg_grant_rec_t rec;
    rec.cycle = vif.cycle;
    rec.shown = gnt_shown;
    rec.qpn = qpn;
    rec.tc = g.tc;
    rec.len = g.len;
    grant_log.push_back(rec);
    if (grant_fd != 0)
      $fdisplay(grant_fd, "%0d %0d %0d %0d %0d", rec.cycle, qpn, g.tc, g.len, rec.shown);
    grants[g.tc]++;
    grant_bytes[g.tc] += g.len;
    st.progress();

    if (!st.is_created(qpn) && !st.is_destroying(qpn))
      st.error_kind("grant not created", $sformatf("grant for QP %0d, which is not created", qpn));
    else if (st.qp_tc.exists(qpn) && st.qp_tc[qpn] != g.tc)
      st.error_kind("grant class", $sformatf(
                    "grant for QP %0d in class %0d, its class is %0d", qpn, g.tc, st.qp_tc[qpn]));
    if (!reported.exists(qpn))
      st.error_kind("grant unreported", $sformatf(
                    "grant for QP %0d, which has had no backlog report since reset", qpn));
    if (g.len == 0) st.error_kind("grant length", $sformatf("grant for QP %0d with length 0", qpn));
    if (pause_seen[0][g.tc] && pause_seen[1][g.tc] && vif.pfc_pause[g.tc])
      st.error_kind("grant paused", $sformatf("grant accepted in paused class %0d", g.tc));

    // Late grant for an emptied queue: dropped, the block charged it anyway
    if (backlog(qpn) == 0) begin
      dropped_grants++;
      if (sent_fd != 0) $fdisplay(sent_fd, "%0d %0d %0d 0", rec.cycle, qpn, g.len);
      return;
    end

    sent = sendq[qpn].pop_front();
    if (sent_fd != 0) $fdisplay(sent_fd, "%0d %0d %0d %0d", rec.cycle, qpn, g.len, sent);
    if (sent != g.len) adjusted++;
    grant_tag = vif.cycle;
    report(qpn, g.tc, backlog(qpn) ? sendq[qpn][0] : 0, int'(sent) - int'(g.len));
    grant_tag = 0;
    begin
      vg_pkg::vg_compl_t c;
      longint unsigned   due = vif.cycle + $urandom_range(cpl_delay_max, cpl_delay_min);
      if (cpl_due.size() != 0 && cpl_due[$] > due) due = cpl_due[$];
      c.qpn   = 13'(qpn);
      c.bytes = 16'(sent);
      cpl_q.push_back(c);
      cpl_due.push_back(due);
    end
  endfunction

  // The oldest due report that follows a grant, unless an earlier report of its QP still waits
  function int owed_pick();
    for (int i = 0; i < reports.size() && i < report_grant.size(); i++) begin
      bit blocked = 1'b0;
      if (report_grant[i] == 0 || report_due[i] > vif.cycle) continue;
      for (int j = 0; j < i; j++) if (reports[j].qpn == reports[i].qpn) blocked = 1'b1;
      if (!blocked) return i;
    end
    return -1;
  endfunction

  // The oldest due report that activates an empty QP, unless an earlier report of its QP waits
  function int activation_pick();
    for (int i = 0; i < reports.size() && i < report_grant.size(); i++) begin
      bit blocked = 1'b0;
      if (report_grant[i] != 0 || reports[i].len == 0 || report_due[i] > vif.cycle) continue;
      for (int j = 0; j < i; j++) if (reports[j].qpn == reports[i].qpn) blocked = 1'b1;
      if (!blocked) return i;
    end
    return -1;
  endfunction

  function automatic int adj_value(logic [vg_pkg::ADJ_W-1:0] bits);
    int unsigned raw = 0;
    for (int b = 0; b < vg_pkg::ADJ_W; b++) raw[b] = bits[b];
    return bits[vg_pkg::ADJ_W-1] ? int'(raw) - (1 << vg_pkg::ADJ_W) : int'(raw);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (reseed != 0) begin
        process::self().srandom(reseed);
        reseed = 0;
      end

      if (vif.rst_n && !vif.bl_ready) ready_low_cycles++;

      // Backlog report accepted
      if (vif.bl_valid && vif.bl_ready) begin
        vg_pkg::vg_backlog_t r = reports[presented_at];
        reports.delete(presented_at);
        report_due.delete(presented_at);
        if (track_owed && presented_at < report_grant.size()) begin
          if (report_grant[presented_at] != 0) begin
            int unsigned latency = int'(vif.cycle - report_grant[presented_at] -
                                        (ready_low_cycles - report_low[presented_at]));
            owed_reports++;
            if (latency > owed_limit) owed_late++;
            if (latency > owed_latency_max) begin
              owed_latency_max = latency;
              owed_latency_at  = vif.cycle;
            end
          end
          report_grant.delete(presented_at);
          report_low.delete(presented_at);
        end
        if (r !== vif.bl) st.error_kind("report changed", "backlog report changed while presented");
        // The correction is logged from its own bits, sign-extended by hand, because the
        // coverage simulator printed bits above the field for $signed(r.adj)
        if (report_fd != 0)
          $fdisplay(
              report_fd, "%0d %0d %0d %0d %0d", vif.cycle, r.qpn, r.tc, r.len, adj_value(r.adj)
          );
        if (!st.is_created(r.qpn)) bl_not_created++;
        else if (st.qp_tc[r.qpn] != r.tc) bl_bad_class++;
        else if (r.len != 0) begin
          reported[r.qpn]   = 1'b1;
          backlogged[r.qpn] = 1'b1;
        end else begin
          backlogged.delete(r.qpn);
          emptied_at[r.qpn] = vif.cycle;
        end
        report_presented = 1'b0;
        st.progress();
      end

      // Grant accepted, held or withdrawn. A grant is shown anew unless the same one waited.
      if (vif.gnt_valid && (!gnt_waiting || vif.gnt !== gnt_last)) gnt_shown = vif.cycle;
      if (vif.gnt_valid && vif.gnt_ready) take_grant(vif.gnt);
      if (gnt_waiting && vif.rst_n) begin
        if (!vif.gnt_valid) begin
          if (!pause_seen[0][gnt_last.tc] && !pause_seen[1][gnt_last.tc] && !st.is_destroying(
                  gnt_last.qpn
              ))
            st.error_kind("grant withdrawn", $sformatf(
                          "grant for QP %0d withdrawn with its class not paused", gnt_last.qpn));
        end else if (vif.gnt !== gnt_last) begin
          if (!pause_seen[0][gnt_last.tc] && !pause_seen[1][gnt_last.tc] && !st.is_destroying(
                  gnt_last.qpn
              ))
            st.error_kind("grant changed", "grant payload changed while presented");
        end
      end
      gnt_waiting = vif.gnt_valid && !vif.gnt_ready;
      gnt_last = vif.gnt;
      pause_seen[1] = pause_seen[0];
      pause_seen[0] = vif.pfc_pause;

      // Completion accepted
      if (vif.cpl_valid && vif.cpl_ready) begin
        vg_pkg::vg_compl_t c = cpl_q.pop_front();
        void'(cpl_due.pop_front());
        if (st.is_created(c.qpn)) begin
          cpl_count[st.qp_tc[c.qpn]]++;
          cpl_bytes[st.qp_tc[c.qpn]] += c.bytes;
        end else cpl_not_created++;
        cpl_presented = 1'b0;
        st.progress();
      end

      // Drive the next cycle
      if (!report_presented) begin
        int pick = -1;
        if (activations_first && track_owed) pick = activation_pick();
        if (pick < 0 && owed_first && track_owed) pick = owed_pick();
        if (pick < 0 && reports.size() != 0 && report_due[0] <= vif.cycle) pick = 0;
        if (pick >= 0) begin
          presented_at = pick;
          vif.bl <= reports[pick];
          vif.bl_valid <= 1'b1;
          report_presented = 1'b1;
        end else vif.bl_valid <= 1'b0;
      end

      if (cpl_enable && !cpl_presented && cpl_q.size() != 0 && cpl_due[0] <= vif.cycle) begin
        vif.cpl <= cpl_q[0];
        vif.cpl_valid <= 1'b1;
        cpl_presented = 1'b1;
      end else if (!cpl_presented) vif.cpl_valid <= 1'b0;

      if (ready_pattern.size() != 0) begin
        vif.gnt_ready <= !hold && ready_pattern[pattern_index%ready_pattern.size()];
        pattern_index++;
      end else vif.gnt_ready <= !hold && ($urandom_range(99, 0) < ready_pct);
    end
  endtask
endclass
