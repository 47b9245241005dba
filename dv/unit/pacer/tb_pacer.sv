// Pacer against an independent departure model, with a simple arbiter and transport
module tb_pacer;
  timeunit 1ns; timeprecision 100ps;

  import vg_pkg::*;

`ifdef VG_TB_PROOF
  localparam vg_cfg_t CFG = VG_CFG_PROOF;
`else
  localparam vg_cfg_t CFG = VG_CFG_FULL;
`endif
  localparam int NUM_QP = int'(CFG.num_qp);
  localparam int MAX_REPORTS = 30;
  localparam int LEN_HISTORY = 8;

  // Latencies the specification leaves open. IVL_WINDOW is the 32-cycle CNP budget less the
  // event pipeline (10 cycles) and the reciprocal (8), so a new interval must be in use by then.
  localparam int IVL_WINDOW = 14;
  localparam int LEN_WINDOW = 16;
  localparam int CREATE_SETTLE = 4;

  // A create waits while the calendar still holds an entry of the QPN's last destroy. The
  // interface specification allows 1,048,576 ns from the destroy, about 350,000 cycles.
  localparam int CREATE_CYCLES = 350_000;

  // Create right after the sweep under load
  localparam int SWEEP_CREATE_CYCLES = 32;

  // A destroy ends within this many cycles of reaching the pacer, whatever the backlog: the
  // interface specification's 96 cycles from the trace record, less the 10 cycles of its way
  // to the pacer and 4 from qp_done_o to the fall of CMD_BUSY
  localparam int DESTROY_CYCLES = 82;

  // No latency is given for the first offer of an activated QP, so this bound is loose. It still
  // catches an activation that returning QPs starve.
  localparam int SHARE_OFFER_CYCLES = 256;

  // A QP counts as surely eligible this long after its slot has passed
  localparam longint SURE_NS = 96;

  // Wire lengths of 64-byte and 4 KB payloads
  localparam int LEN_SMALL = 162;
  localparam int LEN_LARGE = 4194;

  // Rates in LSB of 31.25 kb/s
  localparam int RATE_1G = 32_000;
  localparam int RATE_400G = 12_800_000;

  typedef logic [63:0] stamp_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  vg_class_param_t [NUM_TC-1:0] prm;
  logic [TS_W-1:0] now_ns;
  logic [TS_FRAC_W-1:0] now_frac;
  logic bl_valid = 1'b0;
  logic bl_ready;
  vg_backlog_t bl = '0;
  logic ivl_valid = 1'b0;
  vg_ivl_upd_t ivl_upd = '0;
  logic [NUM_TC-1:0] head_valid;
  vg_head_t [NUM_TC-1:0] head;
  logic [NUM_TC-1:0] head_prompt;
  logic offer;
  logic take;
  logic [TC_W-1:0] take_tc;
  logic qp_done;
  logic [QPN_W-1:0] qp_done_qpn;
  logic drop_bad_qpn;
  logic drop_not_created;
  logic drop_bad_class;

  vg_pacer #(
      .CFG      (CFG),
      .backlog_t(vg_backlog_t),
      .ivl_upd_t(vg_ivl_upd_t),
      .head_t   (vg_head_t)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .prm_i             (prm),
      .now_ns_i          (now_ns),
      .now_frac_i        (now_frac),
      .bl_valid_i        (bl_valid),
      .bl_ready_o        (bl_ready),
      .bl_i              (bl),
      .ivl_valid_i       (ivl_valid),
      .ivl_i             (ivl_upd),
      .head_valid_o      (head_valid),
      .head_o            (head),
      .head_prompt_o     (head_prompt),
      .offer_i           (offer),
      .take_i            (take),
      .take_tc_i         (take_tc),
      .qp_done_o         (qp_done),
      .qp_done_qpn_o     (qp_done_qpn),
      .drop_bad_qpn_o    (drop_bad_qpn),
      .drop_not_created_o(drop_not_created),
      .drop_bad_class_o  (drop_bad_class)
  );

  // Timebase, 3.003 ns per cycle
  logic [TS_W+TS_FRAC_W-1:0] timebase = '0;
  assign now_ns   = timebase[TS_W+TS_FRAC_W-1:TS_FRAC_W];
  assign now_frac = timebase[TS_FRAC_W-1:0];

  // Arbiter: a held selection, taken when the transport is ready
  logic arb_ready = 1'b0;
  logic arb_sel_valid = 1'b0;
  logic [TC_W-1:0] arb_sel = '0;
  assign offer = rst_n && arb_sel_valid && head_valid[arb_sel];
  assign take = offer && arb_ready;
  assign take_tc = arb_sel;

  // Knobs set by each phase
  string phase;
  string wd;
  int take_pct = 100;
  int report_gap_pct = 0;
  int adj_noise = 0;
  bit refill = 1'b0;
  int refill_limit = NUM_QP;
  bit quiet_grants = 1'b0;
  int priority_class = -1;
  bit fixed_len = 1'b0;
  int refill_len[NUM_QP];
  bit late_on = 1'b0;
  int late_class = -1;
  bit lost_on = 1'b0;
  longint lost_ns = 20_000;
  bit head_rule_on = 1'b0;
  bit dump_takes = 1'b0;
  bit measure_on = 1'b0;
  int measure_class = -1;
  int report_delay = 0;
  int claim_len = 0;
  bit destroy_bound_on = 1'b0;
  bit wait_rule_on = 1'b0;
  vg_mode_e class_mode[NUM_TC];
  int allowance[NUM_TC];
  longint cycle_limit = 400_000;

  // Cycle count and errors
  int cycle = 0;
  int errors = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: cycle %0d: %s", cycle, msg);
  endfunction

  // Model state per QP
  bit created[NUM_QP];
  bit destroying[NUM_QP];
  bit create_waiting[NUM_QP];
  int done_cycle[NUM_QP];
  int create_cycle[NUM_QP];
  logic [TC_W-1:0] qp_tc[NUM_QP];
  logic [GEN_W-1:0] qp_gen[NUM_QP];
  vg_ivl_t ivl_new[NUM_QP];
  vg_ivl_t ivl_low[NUM_QP];
  vg_ivl_t ivl_high[NUM_QP];
  int ivl_cycle[NUM_QP];
  int qp_rate[NUM_QP];
  int len_force[NUM_QP];
  int len_cycle[NUM_QP];
  int len_hist[NUM_QP][LEN_HISTORY];
  int len_end[NUM_QP][LEN_HISTORY];
  int len_ptr[NUM_QP];
  bit d_set[NUM_QP];
  stamp_t d_low[NUM_QP];
  stamp_t d_ref[NUM_QP];
  stamp_t d_up[NUM_QP];
  stamp_t neg_floor[NUM_QP];
  stamp_t pos_pending[NUM_QP];
  stamp_t pos_due[NUM_QP];
  int pos_cycle[NUM_QP];
  int neg_cycle[NUM_QP];
  int neg_takes[NUM_QP];
  int last_take_cycle[NUM_QP];
  int qp_takes[NUM_QP];
  bit steady[NUM_QP];
  bit lost_flag[NUM_QP];
  int class_qps[NUM_TC][$];

  // Model state per class
  vg_ivl_t static_new[NUM_TC];
  vg_ivl_t static_low[NUM_TC];
  vg_ivl_t static_high[NUM_TC];
  int static_cycle[NUM_TC];
  int static_rate[NUM_TC];

  // Transport
  int pkts[NUM_QP][$];
  int adj_acc[NUM_QP];
  int rep_pending[NUM_QP];
  vg_backlog_t rep_q[$];
  int rep_at[$];
  vg_ivl_upd_t ivl_q[$];
  logic [GEN_W-1:0] next_gen[NUM_QP];

  // Counters and measurements
  int exp_bad_qpn = 0, exp_not_created = 0, exp_bad_class = 0, maybe_drop = 0;
  int seen_bad_qpn = 0, seen_not_created = 0, seen_bad_class = 0;
  int takes_total = 0, empty_grants = 0, reports_applied = 0;
  int class_takes[NUM_TC];
  int activations = 0, corrections = 0;
  int activate_cycle[NUM_QP];
  longint late_max = 0;
  int late_qp = -1;
  int late_count = 0;
  int destroy_outstanding = -1;
  int destroy_sent_cycle = 0;
  int destroy_latency_max = 0;
  int destroy_backlog = 0;
  int destroys_done = 0;
  int creates_done = 0;
  int destroy_state[5];
  int measure_cycles = 0, measure_takes = 0;
  int ready_low_cycles = 0;
  int ready_idle_low = 0;
  int last_accept = 0;
  int reset_release = 0;
  int last_qp_op = -100;
  int head_rule_checks = 0;
  int takes_fd = 0;
  int trace_qp = -1;
  int recreates_pending = 0;

  // Head history for stability
  bit prev_shown[NUM_TC];
  int prev_q[NUM_TC];
  bit prev_took[NUM_TC];
  int offer_start[NUM_TC];
  int last_take_q[NUM_TC];
  int last_take_at[NUM_TC];
  stamp_t last_take_now[NUM_TC];

  // Departure arithmetic in ns with a 16-bit fraction

  function automatic stamp_t now_stamp();
    return {now_ns, now_frac[TS_FRAC_W-1-:DEP_FRAC_W]};
  endfunction

  function automatic longint diff(input stamp_t a, input stamp_t b);
    return longint'(a - b);
  endfunction

  function automatic stamp_t later(input stamp_t a, input stamp_t b);
    return diff(a, b) >= 0 ? a : b;
  endfunction

  function automatic stamp_t ns_stamp(input longint ns);
    return stamp_t'(ns) << DEP_FRAC_W;
  endfunction

  function automatic stamp_t slot_end(input stamp_t d);
    return ((d >> (DEP_FRAC_W + 4)) + 1) << (DEP_FRAC_W + 4);
  endfunction

  function automatic real to_ns(input longint v);
    return real'(v) / 65536.0;
  endfunction

  // Interval of a rate by the rule of the specification, computed here with a divide
  function automatic vg_ivl_t rate_ivl(input int unsigned rate);
    longint unsigned r, m, num, mant;
    int lz, p, e;
    vg_ivl_t v;
    r  = (rate == 0) ? 1 : rate;
    lz = 0;
    while (((r << lz) & 64'h80_0000) == 0) lz++;
    m = r << lz;
    p = (m > 16_384_000) ? 22 : 21;
    num = 64'd256_000 << p;
    mant = (2 * num + m) / (2 * m);
    e = 40 + lz - p;
    if (mant == 65536) begin
      mant = 32768;
      e++;
    end
    v.mant = 16'(mant);
    v.exp  = 6'(e);
    return v;
  endfunction

  function automatic longint unsigned ivl_value(input vg_ivl_t v);
    return 64'(v.mant) << v.exp;
  endfunction

  function automatic stamp_t gap(input longint bytes, input vg_ivl_t v);
    longint unsigned product;
    product = 64'(bytes) * 64'(v.mant);
    return (v.exp >= 24) ? product << (v.exp - 24) : product >> (24 - v.exp);
  endfunction

  // Interval in use for q; inside the window after an update any recent value is allowed
  function automatic vg_ivl_t ivl_pick(input int q, input bit smaller);
    int c;
    c = int'(qp_tc[q]);
    if (class_mode[c] == MODE_STATIC) begin
      if (cycle - static_cycle[c] >= IVL_WINDOW) return static_new[c];
      return smaller ? static_low[c] : static_high[c];
    end
    if (cycle - ivl_cycle[q] >= IVL_WINDOW) return ivl_new[q];
    return smaller ? ivl_low[q] : ivl_high[q];
  endfunction

  // Candidates after an update: the new value and every value in use inside the window
  function automatic void ivl_update(input vg_ivl_t value, inout vg_ivl_t current,
                                     inout vg_ivl_t low, inout vg_ivl_t high, inout int since,
                                     input bit first);
    if (first) begin
      low  = value;
      high = value;
    end else if (cycle - since >= IVL_WINDOW) begin
      low  = current;
      high = current;
    end
    if (ivl_value(value) < ivl_value(low)) low = value;
    if (ivl_value(value) > ivl_value(high)) high = value;
    current = value;
    since   = cycle;
  endfunction

  // Head length in force, or in force shortly before the offer began, because an offer is held
  function automatic bit len_ok(input int q, input int len, input int since);
    if (len == len_force[q]) return 1'b1;
    for (int k = 0; k < LEN_HISTORY; k++)
    if (len_hist[q][k] == len && len_end[q][k] >= since - LEN_WINDOW && len_end[q][k] > 0)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic void set_len(input int q, input int len);
    if (len == len_force[q]) return;
    len_hist[q][len_ptr[q]] = len_force[q];
    len_end[q][len_ptr[q]] = cycle;
    len_ptr[q] = (len_ptr[q] + 1) % LEN_HISTORY;
    len_force[q] = len;
    len_cycle[q] = cycle;
  endfunction

  function automatic bit offered(input int q);
    for (int c = 0; c < NUM_TC; c++) if (head_valid[c] && int'(head[c].qpn) == q) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void class_remove(input int q, input int c);
    for (int k = 0; k < class_qps[c].size(); k++)
    if (class_qps[c][k] == q) begin
      class_qps[c].delete(k);
      return;
    end
  endfunction

  // A late charge reaches the head register a few cycles after its report, and may then be left
  // out of one more departure. pos_pending holds the part that the next take may leave out,
  // pos_due the part that the next take must include.
  function automatic void fold_due(input int q);
    d_low[q] += pos_due[q];
    pos_due[q] = '0;
  endfunction

  function automatic void raise_to(input int q, input stamp_t floor);
    stamp_t raised;
    if (diff(floor, d_low[q]) <= 0) return;
    raised = d_low[q] + pos_pending[q];
    d_low[q] = floor;
    pos_pending[q] = (diff(raised, floor) > 0) ? raised - floor : '0;
  endfunction

  // Transport side

  // Head length the transport reports, which with claim_len set is larger than it sends
  function automatic int claimed(input int len);
    return (claim_len > 0 && len > 0) ? claim_len : len;
  endfunction

  function automatic void push_report(input int q, input int tc, input int len, input int adj);
    vg_backlog_t r;
    if (adj > 16_383) adj = 16_383;
    if (adj < -16_383) adj = -16_383;
    r.qpn = QPN_W'(q);
    r.tc  = TC_W'(tc);
    r.len = LEN_W'(len);
    r.adj = ADJ_W'(adj);
    rep_q.push_back(r);
    rep_at.push_back(cycle + report_delay);
    if (q < NUM_QP) rep_pending[q]++;
  endfunction

  function automatic int noise();
    if (adj_noise == 0 || $urandom_range(1, 0) == 0) return 0;
    return int'($urandom_range(2 * adj_noise, 0)) - adj_noise;
  endfunction

  function automatic void arrive(input int q, input int len);
    if (fixed_len) len = refill_len[q];
    if (q == trace_qp)
      $display("trace %0d: arrival len %0d, queue %0d", cycle, len, pkts[q].size());
    pkts[q].push_back(len);
    if (pkts[q].size() == 1) begin
      push_report(q, qp_tc[q], claimed(len), adj_acc[q] + noise());
      adj_acc[q] = 0;
    end
  endfunction

  function automatic void transport_grant(input int q, input int len);
    int sent;
    if (pkts[q].size() == 0) begin
      empty_grants++;
      if (rep_pending[q] == 0 && len_force[q] != 0) push_report(q, qp_tc[q], 0, 0);
      return;
    end
    sent = pkts[q].pop_front();
    adj_acc[q] += sent - len;
    if (refill && q < refill_limit && pkts[q].size() < 3) pkts[q].push_back(refill_len[q]);

    // A transport may skip the report when the next head has the length in force
    if (quiet_grants && pkts[q].size() != 0 && pkts[q][0] == len_force[q] && adj_acc[q] == 0 &&
        rep_pending[q] == 0)
      return;
    push_report(q, qp_tc[q], claimed(pkts[q].size() ? pkts[q][0] : 0), adj_acc[q] + noise());
    adj_acc[q] = 0;
  endfunction

  // Model updates at the clock edge

  function automatic void apply_ivl(input vg_ivl_upd_t u);
    int q;
    q = int'(u.qpn);
    case (u.op)
      RU_STATIC:
      ivl_update(u.ivl, static_new[u.tc], static_low[u.tc], static_high[u.tc], static_cycle[u.tc],
                 static_cycle[u.tc] == -1_000_000);
      RU_CREATE: begin
        if (created[q]) fail($sformatf("testbench created QP %0d twice", q));
        created[q] = 1'b1;
        create_waiting[q] = 1'b1;
        destroying[q] = 1'b0;
        qp_tc[q] = u.tc;
        qp_gen[q] = u.gen;
        ivl_new[q] = u.ivl;
        ivl_low[q] = u.ivl;
        ivl_high[q] = u.ivl;
        ivl_cycle[q] = cycle - IVL_WINDOW;
        len_force[q] = 0;
        len_cycle[q] = cycle;
        for (int k = 0; k < LEN_HISTORY; k++) len_end[q][k] = 0;
        d_set[q] = 1'b0;
        neg_floor[q] = '0;
        neg_cycle[q] = cycle;
        neg_takes[q] = 0;
        pos_pending[q] = '0;
        pos_due[q] = '0;
        pos_cycle[q] = cycle;
        create_cycle[q] = cycle;
        last_take_cycle[q] = cycle;
        class_qps[u.tc].push_back(q);
      end
      RU_RATE: begin
        if (q == trace_qp)
          $display(
              "trace %0d: rate update gen %0d, mant %0d exp %0d",
              cycle,
              u.gen,
              u.ivl.mant,
              u.ivl.exp
          );
        if (created[q] && !destroying[q] && u.gen == qp_gen[q]) begin
          ivl_update(u.ivl, ivl_new[q], ivl_low[q], ivl_high[q], ivl_cycle[q], 1'b0);
          if (class_mode[qp_tc[q]] == MODE_DCQCN) steady[q] = 1'b0;
        end
      end
      RU_DESTROY: begin
        if (!created[q] || destroying[q]) fail($sformatf("testbench destroy of QP %0d", q));
        destroying[q] = 1'b1;
        create_waiting[q] = 1'b0;
        destroy_sent_cycle = cycle;
        destroy_backlog = 0;
        for (int k = 0; k < NUM_QP; k++) destroy_backlog += int'(created[k] && len_force[k] != 0);
        if (trace_qp >= 0) $display("trace %0d: destroy QP %0d", cycle, q);
        if (offered(q)) destroy_state[0]++;
        else if (len_force[q] == 0) destroy_state[3]++;
        else if (cycle - last_take_cycle[q] < 4) destroy_state[4]++;
        else if (d_set[q] && diff(now_stamp(), slot_end(d_low[q]) + ns_stamp(SURE_NS)) > 0)
          destroy_state[1]++;
        else if (d_set[q] && diff(d_low[q], now_stamp()) > 0) destroy_state[2]++;
      end
      default: ;
    endcase
  endfunction

  function automatic void apply_report(input vg_backlog_t r);
    int q, len, adj, old;
    stamp_t now, floor, up_floor;
    vg_ivl_t v;
    q   = int'(r.qpn);
    len = int'(r.len);
    adj = int'(r.adj);
    now = now_stamp();
    if (q < NUM_QP && rep_pending[q] > 0) rep_pending[q]--;
    if (trace_qp >= 0 && q < NUM_QP && (destroying[q] || !created[q]))
      $display(
          "trace %0d: report for QP %0d (created %0d, destroying %0d) len %0d",
          cycle,
          q,
          created[q],
          destroying[q],
          len
      );
    if (q >= NUM_QP) begin
      exp_bad_qpn++;
      return;
    end
    if (!created[q]) begin
      exp_not_created++;
      return;
    end
    // Until the destroy completes the report may still set the length of the offered head
    if (destroying[q]) maybe_drop++;
    if (r.tc != qp_tc[q]) begin
      exp_bad_class++;
      return;
    end
    reports_applied++;
    if (q == trace_qp)
      $display(
          "trace %0d: report len %0d adj %0d, len in force %0d, d %.3f now %.3f",
          cycle,
          len,
          adj,
          len_force[q],
          to_ns(
              longint'(d_low[q])
          ),
          to_ns(
              longint'(now)
          )
      );
    old = len_force[q];
    set_len(q, len);
    if (len == 0 && measure_on) steady[q] = 1'b0;

    // A QP that becomes backlogged departs no earlier than now - allowance
    if (old == 0 && len != 0) begin
      activations++;
      activate_cycle[q] = cycle;
      floor = now - ns_stamp(allowance[qp_tc[q]]) - neg_floor[q];
      up_floor = now + ns_stamp(3 * LEN_WINDOW) - ns_stamp(allowance[qp_tc[q]]);
      if (!d_set[q] || diff(up_floor, d_up[q]) > 0) d_up[q] = up_floor;
      if (!d_set[q]) begin
        d_low[q] = floor;
        pos_pending[q] = '0;
        pos_due[q] = '0;
      end else begin
        fold_due(q);
        raise_to(q, floor);
      end
      d_set[q] = 1'b1;
      d_ref[q] = now;
    end

    // An early charge may be applied after a later max, so it lowers the floor of every max
    // until it has surely been folded in
    if (adj != 0) corrections++;
    if (adj != 0 && d_set[q]) begin
      if (adj > 0) begin
        pos_pending[q] += gap(adj, ivl_pick(q, 1'b1));
        d_up[q] += gap(adj, ivl_pick(q, 1'b0));
        pos_cycle[q] = cycle;
      end else begin
        v = ivl_pick(q, 1'b0);
        d_low[q] -= gap(-adj, v) + 1;
        neg_floor[q] += gap(-adj, v) + 1;
        neg_cycle[q] = cycle;
        neg_takes[q] = 0;
        d_ref[q] = now;
      end
      steady[q] = 1'b0;
    end
  endfunction

  // qp_done_o ends a destroy, and may also end a create
  function automatic void apply_done(input int q);
    if (q < NUM_QP && create_waiting[q]) begin
      create_waiting[q] = 1'b0;
      creates_done++;
      return;
    end
    if (q >= NUM_QP || !destroying[q]) begin
      fail($sformatf("QP %0d done, with no create or destroy of it under way", q));
      return;
    end
    if (cycle - destroy_sent_cycle > destroy_latency_max)
      destroy_latency_max = cycle - destroy_sent_cycle;
    if (destroy_bound_on && cycle - destroy_sent_cycle > DESTROY_CYCLES)
      fail($sformatf(
           "destroy of QP %0d took %0d cycles with %0d QPs backlogged, bound %0d",
           q,
           cycle - destroy_sent_cycle,
           destroy_backlog,
           DESTROY_CYCLES
           ));
    destroying[q] = 1'b0;
    created[q] = 1'b0;
    done_cycle[q] = cycle;
    set_len(q, 0);
    d_set[q] = 1'b0;
    pkts[q].delete();
    adj_acc[q] = 0;
    class_remove(q, int'(qp_tc[q]));
    next_gen[q] = qp_gen[q] + 1'b1;
    destroy_outstanding = -1;
    destroys_done++;
    for (int k = rep_q.size() - 1; k >= 0; k--)
    if (int'(rep_q[k].qpn) == q) begin
      rep_q.delete(k);
      rep_at.delete(k);
      rep_pending[q]--;
    end
  endfunction

  // Another QP of the class due well before `at` and backlogged since, not taken after `since`
  function automatic int other_eligible(input int c, input int q, input int since,
                                        input stamp_t at);
    for (int k = 0; k < class_qps[c].size(); k++) begin
      int r;
      r = class_qps[c][k];
      if (r == q || !created[r] || destroying[r] || !d_set[r]) continue;
      if (len_force[r] == 0 || len_cycle[r] > since - 64 || create_cycle[r] > since - 64) continue;
      if (last_take_cycle[r] >= since - 64) continue;
      if (class_mode[c] == MODE_UNLIMITED) return r;
      if (diff(at, slot_end(d_low[r] + pos_pending[r] + pos_due[r]) + ns_stamp(SURE_NS)) >= 0)
        return r;
    end
    return -1;
  endfunction

  function automatic void apply_take(input int c);
    int q, len, other;
    stamp_t now, base, floor;
    longint early, late;
    q   = int'(head[c].qpn);
    len = int'(head[c].len);
    now = now_stamp();
    takes_total++;
    class_takes[c]++;
    if (q >= NUM_QP) begin
      fail($sformatf("class %0d head QPN %0d out of range taken", c, q));
      return;
    end
    if (!created[q]) begin
      fail($sformatf(
           "QP %0d taken after its destroy completed (cycle %0d) or before create", q, done_cycle[q]
           ));
      return;
    end
    if (int'(qp_tc[q]) != c)
      fail($sformatf("QP %0d of class %0d taken in class %0d", q, qp_tc[q], c));
    if (len == 0) fail($sformatf("QP %0d taken with length 0", q));
    else if (!len_ok(q, len, offer_start[c]))
      fail($sformatf("QP %0d taken with length %0d, head length in force %0d", q, len, len_force[q]
           ));
    if (!d_set[q]) fail($sformatf("QP %0d taken with no report since its create", q));

    if (q == trace_qp)
      $display(
          "trace %0d: take class %0d len %0d, len in force %0d, d %.3f now %.3f",
          cycle,
          c,
          len,
          len_force[q],
          to_ns(
              longint'(d_low[q])
          ),
          to_ns(
              longint'(now)
          )
      );

    // Never early, against the model's earliest departure
    if (class_mode[c] != MODE_UNLIMITED && d_set[q]) begin
      fold_due(q);
      early = diff(d_low[q], now);
      if (early > 0)
        fail($sformatf(
             "QP %0d taken %.3f ns before its departure (now %.3f, d %.3f)",
             q,
             to_ns(
                 early
             ),
             to_ns(
                 longint'(now)
             ),
             to_ns(
                 longint'(d_low[q])
             )
             ));
      else if (late_on && (late_class < 0 || c == late_class)) begin
        late = diff(now, later(d_up[q], d_ref[q]));
        late_count++;
        if (late > late_max) begin
          late_max = late;
          late_qp  = q;
        end
      end
      floor = now - ns_stamp(allowance[c]);
      if (diff(floor, d_up[q]) > 0) d_up[q] = floor;
      d_up[q] += gap(len, ivl_pick(q, 1'b0));
      floor -= neg_floor[q];
      raise_to(q, floor);
      d_low[q] += gap(len, ivl_pick(q, 1'b1));
      if (cycle - pos_cycle[q] >= LEN_WINDOW) begin
        pos_due[q] = pos_pending[q];
        pos_pending[q] = '0;
      end
      d_ref[q] = now;
      if (cycle - neg_cycle[q] >= LEN_WINDOW && ++neg_takes[q] >= 2) neg_floor[q] = '0;
    end

    // Head register rule: another QP waiting since the last take of the class goes first
    if (head_rule_on && last_take_q[c] >= 0) begin
      other = other_eligible(c, last_take_q[c], last_take_at[c], last_take_now[c]);
      if (other >= 0) begin
        head_rule_checks++;
        if (q == last_take_q[c])
          fail($sformatf("QP %0d of class %0d taken again while QP %0d was eligible", q, c, other));
      end
    end
    last_take_q[c] = q;
    last_take_at[c] = cycle;
    last_take_now[c] = now;

    last_take_cycle[q] = cycle;
    qp_takes[q]++;
    if (dump_takes && takes_fd != 0) $fdisplay(takes_fd, "%0d %0d %0d", cycle, q, len);
    transport_grant(q, len);
  endfunction

  // Every offered head belongs to a live, backlogged QP of its class, and a head shown by the
  // arbiter holds until taken
  function automatic void check_heads();
    int q, pq;
    bit fresh;
    int seen  [int];
    for (int c = 0; c < NUM_TC; c++) begin
      if (prev_shown[c] && !prev_took[c] && (!head_valid[c] || int'(head[c].qpn) != prev_q[c])) begin
        pq = prev_q[c];
        if (pq < NUM_QP && created[pq] && !destroying[pq] && len_force[pq] != 0)
          fail($sformatf("class %0d head QP %0d withdrawn without a take", c, pq));
      end
      if (!head_valid[c]) continue;
      q = int'(head[c].qpn);
      fresh = !prev_shown[c] || prev_took[c] || prev_q[c] != q;
      if (fresh) offer_start[c] = cycle;
      if (q >= NUM_QP) begin
        fail($sformatf("class %0d offers QPN %0d", c, q));
        continue;
      end
      if (seen.exists(q)) fail($sformatf("QP %0d offered in classes %0d and %0d", q, seen[q], c));
      seen[q] = c;
      if (!created[q]) begin
        if (done_cycle[q] < cycle)
          fail($sformatf(
               "QP %0d offered while not created (last destroy done in cycle %0d)", q, done_cycle[q]
               ));
        continue;
      end
      if (int'(qp_tc[q]) != c)
        fail($sformatf("QP %0d of class %0d offered in class %0d", q, qp_tc[q], c));
      if (head[c].len == 0) fail($sformatf("QP %0d offered with length 0", q));
      if (fresh && !d_set[q]) fail($sformatf("QP %0d offered with no report since its create", q));
      if (fresh && len_force[q] == 0 && cycle - len_cycle[q] > LEN_WINDOW)
        fail($sformatf(
             "QP %0d offered %0d cycles after its length 0 report", q, cycle - len_cycle[q]));
    end
  endfunction

  // Every backlogged QP keeps being taken when the arbiter takes every head
  function automatic void check_lost();
    stamp_t now;
    now = now_stamp();
    for (int q = 0; q < NUM_QP; q++) begin
      if (!created[q] || destroying[q] || !d_set[q] || len_force[q] == 0 || lost_flag[q]) continue;
      if (cycle - len_cycle[q] < 1000 || cycle - create_cycle[q] < 1000) continue;
      if (class_mode[qp_tc[q]] == MODE_UNLIMITED) begin
        if (longint'(cycle - last_take_cycle[q]) * 3 > lost_ns) begin
          fail($sformatf("unlimited QP %0d not taken for %0d cycles", q, cycle - last_take_cycle[q]
               ));
          lost_flag[q] = 1'b1;
        end
      end else if (diff(now, later(d_up[q], d_ref[q]) + ns_stamp(lost_ns)) > 0) begin
        fail($sformatf(
             "QP %0d due %.1f ns ago and not taken", q, to_ns(diff(now, later(d_up[q], d_ref[q])))
             ));
        lost_flag[q] = 1'b1;
      end
    end
  endfunction

  function automatic bit roll(input int pct);
    return int'($urandom_range(99, 0)) < pct;
  endfunction

  // Arbiter choice for the next cycle from this cycle's heads
  task automatic arbitrate();
    int choices  [$];
    int fallback;
    if (arb_sel_valid && head_valid[arb_sel] && !take) begin
      arb_ready <= roll(take_pct);
      return;
    end
    if (measure_class >= 0) begin
      arb_sel_valid <= 1'b1;
      arb_sel <= TC_W'(measure_class);
      if (priority_class >= 0 && head_valid[priority_class] &&
          !(take && int'(take_tc) == priority_class))
        arb_sel <= TC_W'(priority_class);
      arb_ready <= roll(take_pct);
      return;
    end
    fallback = -1;
    for (int c = 0; c < NUM_TC; c++)
      if (head_valid[c]) begin
        if (take && c == int'(take_tc)) fallback = c;
        else choices.push_back(c);
      end
    if (choices.size() != 0) begin
      arb_sel_valid <= 1'b1;
      arb_sel <= TC_W'(choices[$urandom_range(choices.size()-1, 0)]);
    end else if (fallback >= 0) begin
      arb_sel_valid <= 1'b1;
      arb_sel <= TC_W'(fallback);
    end else arb_sel_valid <= 1'b0;
    arb_ready <= roll(take_pct);
  endtask

  // Prompt flags
  // A QP whose departure after its take lies far enough ahead will wait for it, in its head,
  // its ring or the calendar, and its next take must find its class prompt once its head has
  // been shown for three cycles (the flag follows the QP's due cycle by three). A class whose QPs
  // are all behind their rate must never be prompt. The margin covers the way back through the
  // return path for a QP whose gap keeps it off the ring.
  localparam longint PROMPT_RING_NS = 16;
  localparam longint PROMPT_BACK_NS = 256;

  bit prompt_watch = 1'b0;
  int prompt_overdue_class = -1;
  int prompt_lone_class = -1;
  bit prompt_waits[NUM_QP];
  int prompt_checked[NUM_TC];
  int prompt_missed[NUM_TC];
  int prompt_high[NUM_TC];
  int prompt_overdue_high = 0;
  int prompt_lone_stuck = 0;
  int shown_since[NUM_TC];
  bit shown_last[NUM_TC];
  int shown_qpn[NUM_TC];

  function automatic void prompt_take(input int c, input int q, input stamp_t now);
    longint margin;
    if (q >= NUM_QP) return;
    if (prompt_waits[q] && cycle - shown_since[c] >= 3) begin
      prompt_checked[c]++;
      if (!head_prompt[c]) begin
        prompt_missed[c]++;
        fail($sformatf(
             "QP %0d of class %0d waited for its departure and was taken with its class not prompt",
             q,
             c
             ));
      end
    end
    margin = (gap(head[c].len, ivl_pick(q, 1'b0)) < ns_stamp(32)) ? PROMPT_RING_NS : PROMPT_BACK_NS;
    prompt_waits[q] = class_mode[c] != MODE_UNLIMITED &&
        diff(d_low[q], now) >= longint'(ns_stamp(margin));
  endfunction

  function automatic void prompt_cycle();
    for (int c = 0; c < NUM_TC; c++) begin
      if (head_valid[c] && !(shown_last[c] && shown_qpn[c] == int'(head[c].qpn) && !prev_took[c]))
        shown_since[c] = cycle;
      shown_last[c] = head_valid[c];
      shown_qpn[c]  = int'(head[c].qpn);
      if (!prompt_watch) continue;
      if (head_prompt[c]) prompt_high[c]++;
      if (c == prompt_overdue_class && head_prompt[c]) begin
        prompt_overdue_high++;
        if (prompt_overdue_high == 1)
          fail($sformatf("class %0d prompt although every QP of it is behind its rate", c));
      end
      if (c == prompt_lone_class && prev_took[c] && head_prompt[c]) begin
        prompt_lone_stuck++;
        fail($sformatf("class %0d still prompt after the take of its only QP", c));
      end
    end
  endfunction

  // Clock edge: monitor, model and drivers
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > cycle_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d in phase %s", cycle, phase);
      $finish;
    end

    if (rst_n) begin
      if (ivl_valid) apply_ivl(ivl_upd);
      if (ivl_valid && ivl_upd.op inside {RU_CREATE, RU_DESTROY}) last_qp_op = cycle;
      if (bl_valid && bl_ready) apply_report(bl);
      if (!bl_ready) begin
        ready_low_cycles++;

        // The report path can only be full shortly after it took reports. Creates and
        // destroys share its table port, so a dip next to one is let through.
        if (cycle - last_accept > 16 && cycle - last_qp_op > 4 && cycle - reset_release > 1) begin
          if (ready_idle_low == 0)
            fail($sformatf("bl_ready_o low with no report taken since cycle %0d", last_accept));
          ready_idle_low++;
        end
      end
      if (bl_valid && bl_ready) last_accept = cycle;
      seen_bad_qpn += int'(drop_bad_qpn);
      seen_not_created += int'(drop_not_created);
      seen_bad_class += int'(drop_bad_class);
      if (qp_done) apply_done(int'(qp_done_qpn));
      check_heads();
      prompt_cycle();
      if (take) begin
        apply_take(int'(take_tc));
        if (prompt_watch) prompt_take(int'(take_tc), int'(head[take_tc].qpn), now_stamp());
      end
      if (measure_on) begin
        measure_cycles++;
        if (take) measure_takes++;
      end
      if (lost_on && cycle % 256 == 0) check_lost();
      for (int c = 0; c < NUM_TC; c++) begin
        prev_shown[c] = offer && int'(arb_sel) == c;
        prev_q[c] = int'(head[c].qpn);
        prev_took[c] = take && int'(take_tc) == c;
      end
    end

    // Drivers
    timebase <= timebase + (TS_W + TS_FRAC_W)'(TB_INC_333MHZ);
    if (ivl_q.size() != 0 && rst_n) begin
      ivl_valid <= 1'b1;
      ivl_upd   <= ivl_q.pop_front();
    end else ivl_valid <= 1'b0;
    if (!bl_valid || bl_ready) begin
      if (rep_q.size() != 0 && rst_n && rep_at[0] <= cycle && !roll(report_gap_pct)) begin
        bl_valid <= 1'b1;
        bl <= rep_q.pop_front();
        void'(rep_at.pop_front());
      end else bl_valid <= 1'b0;
    end
    if (rst_n) arbitrate();
    else begin
      arb_ready <= 1'b0;
      arb_sel_valid <= 1'b0;
    end
  end

  // While the walk_lag_ring phase runs, the calendar must release no QP toward the eligible
  // lists before the slot it was placed in has fully passed. The head would hold back a QP
  // released early, so a take alone does not show it. The phase also counts the ring QPs
  // placed 2,048 or more slots past the walk's claim pointer while the walk lags 48 slots or
  // more, which a ring measured from now would take.
  localparam int LAG_SLOTS = 48;
  localparam int SLOT_BITS = vg_pacer_pkg::SLOT_W;

  bit lag_watch = 1'b0;
  int lag_inserts = 0;
  int early_releases = 0;
  longint lag_worst = 0;
  logic [SLOT_BITS-1:0] placed_slot[NUM_QP];
  bit placed[NUM_QP];

  always @(posedge clk) begin
    logic [SLOT_BITS-1:0] lag, ahead, wait_slots;
    int q;
    if (lag_watch) begin
      lag   = u_dut.u_fine.now_slot_i - u_dut.u_fine.claim_slot;
      ahead = u_dut.u_fine.ins_i.slot - u_dut.u_fine.claim_slot;
      if (!lag[SLOT_BITS-1] && longint'(lag) > lag_worst) lag_worst = longint'(lag);
      if (u_dut.u_fine.elig_valid_o && u_dut.u_fine.elig_ready_i) begin
        q = int'(u_dut.u_fine.elig_qpn_o);
        wait_slots = placed_slot[q] - u_dut.u_fine.now_slot_i;
        if (placed[q] && !wait_slots[SLOT_BITS-1]) begin
          early_releases++;
          fail($sformatf(
               "QP %0d released by the calendar %0d slots before its slot has passed",
               q,
               longint'(wait_slots) + 1
               ));
        end
      end
      if (u_dut.u_fine.ins_valid_i && u_dut.u_fine.ins_ready_o) begin
        q = int'(u_dut.u_fine.ins_i.qpn);
        placed_slot[q] = u_dut.u_fine.ins_i.slot;
        placed[q] = 1'b1;
        if (u_dut.u_fine.ins_i.cls == 1 && !lag[SLOT_BITS-1] && lag >= SLOT_BITS'(LAG_SLOTS) &&
            !ahead[SLOT_BITS-1] && ahead >= SLOT_BITS'(CFG.cal_fine_slots))
          lag_inserts++;
      end
    end
  end

  // Report wait rule. A QP that waits in the return path's buffer for the report of its
  // grant is timed from the take. A report accepted no more than 95 cycles after the take must
  // be folded if it reaches the check by 96 cycles after the take, or, when it was accepted
  // once the QP had reached the buffer, within 64 cycles of its acceptance, unless the wait
  // has reached its deadline after the QP's departure first. Reports are matched to the check
  // in acceptance order per QP, so the phases that use this send no report that the pacer
  // drops, and destroyed QPs are left out.
  bit rule_skip[NUM_QP];
  bit rule_waited[NUM_QP];
  bit rule_done[NUM_QP];
  int rule_take[NUM_QP];
  int rule_store[NUM_QP];
  int rule_acc[NUM_QP][$];
  int rule_cycle = 0;
  int rule_checked = 0;
  int rule_folded = 0;
  int rule_missed = 0;
  int rule_queued_max = 0;

  always @(posedge clk) begin
    int q, a, c;
    bit due;
    rule_cycle++;
    if (wait_rule_on && rst_n) begin
      if (ivl_valid && ivl_upd.op == RU_DESTROY) rule_skip[int'(ivl_upd.qpn)] = 1'b1;
      if (u_dut.fold_valid) begin
        q = int'(u_dut.fold_qpn);
        if (q < NUM_QP && rule_acc[q].size() != 0 && !rule_skip[q]) begin
          a = rule_acc[q].pop_front();
          c = rule_cycle;
          if (c - a > rule_queued_max) rule_queued_max = c - a;
          if (rule_waited[q] && !rule_done[q] && a >= rule_take[q] && a - rule_take[q] <= 95) begin
            due = (c - rule_take[q] <= 96) || (a >= rule_store[q] && c - a <= 64);
            if (due) begin
              rule_checked++;
              if (u_dut.fold_hit) rule_folded++;
              else begin
                rule_missed++;
                fail($sformatf(
                     "report of QP %0d accepted %0d cycles after its take and checked %0d cycles after acceptance was not folded into its wait",
                     q,
                     a - rule_take[q],
                     c - a
                     ));
              end
            end
          end
          if (u_dut.fold_hit) rule_done[q] = 1'b1;
        end
      end
      if (bl_valid && bl_ready && int'(bl.qpn) < NUM_QP)
        rule_acc[int'(bl.qpn)].push_back(rule_cycle);
      for (int index = 0; index < $size(u_dut.u_head.u_wait.waiting); index++) begin
        if (u_dut.u_head.u_wait.waiting[index] && u_dut.u_head.u_wait.overdue[index]) begin
          q = int'(u_dut.u_head.u_wait.entry[index].rel.qpn);
          if (q < NUM_QP) rule_waited[q] = 1'b0;
        end
      end
      if (u_dut.u_head.u_wait.store && u_dut.u_head.u_wait.arrival_waits) begin
        q = int'(u_dut.u_head.u_wait.arrival.qpn);
        if (q < NUM_QP) begin
          rule_waited[q] = 1'b1;
          rule_store[q]  = rule_cycle;
        end
      end
      if (take) begin
        q = int'(head[take_tc].qpn);
        if (q < NUM_QP) begin
          rule_take[q]   = rule_cycle;
          rule_waited[q] = 1'b0;
          rule_done[q]   = 1'b0;
          rule_store[q]  = rule_cycle;
        end
      end
    end
  end

  // Scenario helpers, run at the falling edge

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic send_ivl(input vg_ru_op_e op, input int q, input int tc, input int rate);
    vg_ivl_upd_t u;
    u.op  = op;
    u.qpn = QPN_W'(q);
    u.tc  = TC_W'(tc);
    u.gen = (op == RU_STATIC) ? '0 : (op == RU_CREATE) ? next_gen[q] : qp_gen[q];
    u.ivl = rate_ivl(rate);
    ivl_q.push_back(u);
  endtask

  task automatic send_static(input int tc, input int rate);
    static_rate[tc] = rate;
    send_ivl(RU_STATIC, 0, tc, rate);
  endtask

  task automatic send_rate(input int q, input int rate);
    qp_rate[q] = rate;
    send_ivl(RU_RATE, q, qp_tc[q], rate);
  endtask

  task automatic create_many(input int first, input int count, input int tc_spread, input int rate);
    for (int q = first; q < first + count; q++) begin
      qp_rate[q] = rate;
      send_ivl(RU_CREATE, q, (tc_spread > 1) ? q % tc_spread : 0, rate);
    end
    while (ivl_q.size() != 0) @(negedge clk);
    wait_cycles(CREATE_SETTLE + 2);
  endtask

  // A create ends at qp_done_o, and the transport reports for the QP only from then on
  task automatic create_one(input int q, input int tc, input int rate);
    int start;
    qp_rate[q] = rate;
    if (fixed_len) refill_len[q] = random_len();
    send_ivl(RU_CREATE, q, tc, rate);
    while (ivl_q.size() != 0 || !created[q]) @(negedge clk);
    start = cycle;
    wait_cycles(CREATE_SETTLE);
    while (create_waiting[q] && cycle - start < CREATE_CYCLES) @(negedge clk);
    if (create_waiting[q])
      fail($sformatf("create of QP %0d not complete after %0d cycles", q, CREATE_CYCLES));
  endtask

  function automatic int random_rate(input int low, input int high);
    real lo, hi;
    lo = $ln(real'(low));
    hi = $ln(real'(high));
    return int'($exp(lo + (hi - lo) * real'($urandom_range(1_000_000, 0)) / 1.0e6));
  endfunction

  function automatic int random_len();
    case ($urandom_range(
        3, 0
    ))
      0: return LEN_SMALL;
      1: return LEN_LARGE;
      2: return int'($urandom_range(LEN_LARGE, 64));
      default: return int'($urandom_range(1500, 100));
    endcase
  endfunction

  task automatic set_modes(input vg_mode_e m0, input vg_mode_e m1, input vg_mode_e m2,
                           input vg_mode_e m3, input int allow);
    for (int c = 0; c < NUM_TC; c++) begin
      class_mode[c] = (c == 0) ? m0 : (c == 1) ? m1 : (c == 2) ? m2 : (c == 3) ? m3 : MODE_DCQCN;
      allowance[c] = allow;
      prm[c] = CLASS_PARAM_RESET;
      prm[c].mode = class_mode[c];
      prm[c].allowance_ns = 16'(allow);
    end
  endtask

  // Timebase loads, allowed while no QP exists. A far value is reached in forward steps of
  // 2^46 ns unless +direct_load asks for one load, which may move the time backward.
  task automatic load_timebase(input logic [TS_W-1:0] value);
    logic [TS_W-1:0] step;
    step = now_ns;
    while (!$test$plusargs(
        "direct_load"
    ) && TS_W'(value - step) >= (TS_W'(1) << 46)) begin
      step = step + (TS_W'(1) << 46);
      timebase <= {step, 24'd0};
      wait_cycles(200);
    end
    timebase <= {value, 24'd0};
    wait_cycles(200);
  endtask

  // Stop new work and let the arbiter take every head until every queue is empty
  task automatic drain(input int limit);
    int left, start;
    refill = 1'b0;
    take_pct = 100;
    measure_on = 1'b0;
    lost_on = 1'b0;
    start = cycle;
    do begin
      wait_cycles(64);
      left = 0;
      for (int q = 0; q < NUM_QP; q++)
      if (created[q] && !destroying[q] && (pkts[q].size() != 0 || len_force[q] != 0 ||
                                             rep_pending[q] != 0))
        left++;
      if (rep_q.size() != 0 || ivl_q.size() != 0 || destroy_outstanding >= 0 ||
          recreates_pending != 0)
        left++;
    end while (left != 0 && cycle - start < limit);
    if (destroy_outstanding >= 0)
      fail($sformatf("the destroy of QP %0d never completed", destroy_outstanding));
    if (rep_q.size() != 0) fail($sformatf("%0d backlog reports never accepted", rep_q.size()));
    if (left != 0) begin
      for (int q = 0; q < NUM_QP && left > 0; q++)
      if (created[q] && (pkts[q].size() != 0 || len_force[q] != 0)) begin
        fail($sformatf(
             "QP %0d left with %0d packets and head length %0d after the drain",
             q,
             pkts[q].size(),
             len_force[q]
             ));
        left--;
        if (errors > MAX_REPORTS) break;
      end
    end
    wait_cycles(LEN_WINDOW + 8);
  endtask

  // Phases

  // Mixed modes, random take patterns, rate changes, mismatched lengths
  task automatic phase_random(input int cycles);
    int nq;
    nq = (NUM_QP < 16) ? NUM_QP : 16;
    set_modes(MODE_DCQCN, MODE_STATIC, MODE_DCQCN, MODE_UNLIMITED, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, random_rate(RATE_1G, RATE_400G));
    for (int q = 0; q < nq; q++)
      create_one(q, int'($urandom_range(3, 0)), random_rate(RATE_1G, RATE_400G));
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (n % 4000 == 0) begin
        case ($urandom_range(
            3, 0
        ))
          0: take_pct = 100;
          1: take_pct = 70;
          2: take_pct = 30;
          default: take_pct = 5;
        endcase
        report_gap_pct = int'($urandom_range(2, 0)) * 30;
      end
      if (roll(3)) begin
        int q;
        q = int'($urandom_range(nq - 1, 0));
        if (pkts[q].size() < 4) arrive(q, random_len());
      end
      if (roll(1) && $urandom_range(3, 0) == 0) begin
        int q;
        q = int'($urandom_range(nq - 1, 0));
        send_rate(q, random_rate(RATE_1G, RATE_400G));
      end
      // Reports the pacer must drop
      if (roll(1) && $urandom_range(9, 0) == 0) begin
        int q;
        q = int'($urandom_range(nq - 1, 0));
        if (NUM_QP < 8192 && $urandom_range(1, 0) == 0)
          push_report(int'($urandom_range(8191, NUM_QP)), 0, 100, 0);
        else if (rep_pending[q] == 0) push_report(q, int'(qp_tc[q]) ^ 4, 100, 0);
      end
    end
    drain(200_000);
  endtask

  // Destroys in every state among creates, reports and rate updates. +rate_low and +rate_high
  // set the range of QP rates, so slow QPs can be kept in the coarse calendar.
  int unlink_rate_low = RATE_1G;
  int unlink_rate_high = 3_200_000;

  task automatic phase_unlink(input int cycles);
    int nq;
    nq = (NUM_QP < 32) ? NUM_QP : 32;
    void'($value$plusargs("rate_low=%d", unlink_rate_low));
    void'($value$plusargs("rate_high=%d", unlink_rate_high));
    set_modes(MODE_DCQCN, MODE_STATIC, MODE_UNLIMITED, MODE_DCQCN, 256);
    fixed_len = !$test$plusargs("mixed_len");
    for (int k = 0; k < NUM_TC; k++) send_static(k, 320_000);
    for (int q = 0; q < nq; q++)
      create_one(q, int'($urandom_range(3, 0)), random_rate(unlink_rate_low, unlink_rate_high));
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (n % 3000 == 0) begin
        case ($urandom_range(
            3, 0
        ))
          0: take_pct = 100;
          1: take_pct = 60;
          2: take_pct = 20;
          default: take_pct = 0;
        endcase
      end
      if (roll(6)) begin
        int q;
        q = int'($urandom_range(nq - 1, 0));
        if (created[q] && !destroying[q] && !create_waiting[q] && pkts[q].size() < 6)
          arrive(q, random_len());
      end
      if (roll(1) && $urandom_range(3, 0) == 0) begin
        int q;
        q = int'($urandom_range(nq - 1, 0));
        if (created[q] && !destroying[q])
          send_rate(q, random_rate(unlink_rate_low, unlink_rate_high));
      end

      // Pick a victim: an offered QP, a backlogged one or any
      // Commands go one at a time, as through the command register
      if (destroy_outstanding < 0 && recreates_pending == 0 && roll(1)) begin
        int victim, pick;
        victim = -1;
        pick   = int'($urandom_range(2, 0));
        for (int k = 0; k < 4 * nq && victim < 0; k++) begin
          int q;
          q = int'($urandom_range(nq - 1, 0));
          if (!created[q] || destroying[q]) continue;
          if (pick == 0 && !offered(q) && k < 3 * nq) continue;
          if (pick == 1 && (offered(q) || len_force[q] == 0) && k < 3 * nq) continue;
          victim = q;
        end
        if (victim >= 0) begin
          destroy_outstanding = victim;
          if (roll(30)) send_rate(victim, RATE_400G);
          send_ivl(RU_DESTROY, victim, qp_tc[victim], qp_rate[victim]);
          if (roll(50)) push_report(victim, qp_tc[victim], 200, 0);
          recreates_pending++;
          fork
            begin
              automatic int target = victim;
              recreate(target);
              recreates_pending--;
            end
          join_none
        end
      end
    end
    drain(300_000);
  endtask

  task automatic recreate(input int q);
    while (destroy_outstanding == q) @(negedge clk);
    if (roll(30)) push_report(q, 0, 300, 0);
    wait_cycles(int'($urandom_range(20, 0)));
    while (rep_pending[q] != 0) @(negedge clk);
    create_one(q, int'($urandom_range(3, 0)), random_rate(unlink_rate_low, unlink_rate_high));
    arrive(q, random_len());
  endtask

  // Destroys under a stream of corrections. Each class keeps one QP at 400 Gb/s in its head
  // register (classes 0 to 3 unlimited), and the transport reports 4,194 bytes but sends 162,
  // so every grant brings a correction of -4,032 bytes report_delay cycles later. The first
  // destroys come while every head is taken, when a correction enters the schedule pipeline
  // nearly every cycle. The rest come at 60% takes, below one report per cycle. Sixteen QPs
  // at 1 to 3 Gb/s in classes 4 to 7 wait in the return path for their reports. Idle QPs and
  // QPs parked in the calendar at 1 Gb/s are destroyed one after another. Every destroy must
  // end within its bound, the slow QPs' reports must keep being folded, and each slow QP must
  // get its rate in 162-byte packets within 2% when the reports come 40 cycles late. A
  // correction it loses costs it a whole charge of 4,194 bytes (33.5 us at 1 Gb/s).
  task automatic phase_destroy_busy(input int cycles);
    int victims[$];
    int gap_cycles;
    int start_takes[24];
    longint start_ns;
    real window_ns, rate_gbps, got_gbps, worst;
    set_modes(MODE_UNLIMITED, MODE_UNLIMITED, MODE_UNLIMITED, MODE_UNLIMITED, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);
    report_delay = 40;
    void'($value$plusargs("report_delay=%d", report_delay));
    claim_len = LEN_LARGE;
    for (int q = 0; q < 8; q++) create_one(q, q, RATE_400G);
    for (int q = 8; q < 24; q++) create_one(q, 4 + q % 4, random_rate(RATE_1G, 3 * RATE_1G));
    for (int q = 100; q < 124; q++) begin
      create_one(q, q % 8, RATE_1G);
      victims.push_back(q);
    end
    fixed_len = 1'b1;
    for (int q = 0; q < NUM_QP; q++) refill_len[q] = LEN_SMALL;
    refill = 1'b1;
    refill_limit = 24;
    take_pct = 100;
    destroy_bound_on = 1'b1;
    for (int q = 0; q < 24; q++) begin
      arrive(q, LEN_SMALL);
      arrive(q, LEN_SMALL);
    end
    // Half of the victims are backlogged once, so they sit in the calendar at 1 Gb/s
    for (int k = 0; k < victims.size(); k += 2) arrive(victims[k], LEN_SMALL);
    wait_cycles(2_000);
    for (int k = 0; k < 2; k++) begin
      int q;
      q = victims.pop_back();
      destroy_outstanding = q;
      send_ivl(RU_DESTROY, q, qp_tc[q], qp_rate[q]);
      while (destroy_outstanding >= 0 && cycle - destroy_sent_cycle < 20_000) @(negedge clk);
      if (destroy_outstanding >= 0) begin
        fail($sformatf("the destroy of QP %0d did not complete in 20,000 cycles", q));
        return;
      end
      wait_cycles(500);
    end

    // The reports queued at the transport go first. Then fewer takes, below one report per
    // cycle, so the reports do not queue without end.
    take_pct = 0;
    while (rep_q.size() != 0 && cycle - destroy_sent_cycle < 20_000) @(negedge clk);
    take_pct = 60;
    wait_rule_on = 1'b1;

    // A correction lost while the reports queued at the transport delays a 1 Gb/s QP by
    // 33.5 us (11,200 cycles), so the rates are measured from after that
    wait_cycles(12_000);
    for (int q = 8; q < 24; q++) start_takes[q] = qp_takes[q];
    start_ns   = longint'(now_ns);
    gap_cycles = cycles / victims.size();
    foreach (victims[k]) begin
      destroy_outstanding = victims[k];
      send_ivl(RU_DESTROY, victims[k], qp_tc[victims[k]], qp_rate[victims[k]]);
      while (destroy_outstanding >= 0 && cycle - destroy_sent_cycle < 20_000) @(negedge clk);
      if (destroy_outstanding >= 0) begin
        fail($sformatf("the destroy of QP %0d did not complete in 20,000 cycles", victims[k]));
        break;
      end
      wait_cycles(gap_cycles);
    end
    window_ns = real'(longint'(now_ns) - start_ns);
    worst = 0.0;
    for (int q = 8; q < 24; q++) begin
      rate_gbps = real'(qp_rate[q]) * 31.25e3 / 1.0e9;
      got_gbps  = real'(qp_takes[q] - start_takes[q]) * real'(LEN_SMALL) * 8.0 / window_ns;
      if ((rate_gbps - got_gbps) / rate_gbps > worst) worst = (rate_gbps - got_gbps) / rate_gbps;
      // A report that comes more than 95 cycles after its grant need not be folded
      if (report_delay <= 40 &&
          ((got_gbps - rate_gbps) / rate_gbps > 0.02 || (rate_gbps - got_gbps) / rate_gbps > 0.02))
        fail($sformatf(
             "QP %0d got %.3f Gb/s of %.3f Gb/s through the destroys", q, got_gbps, rate_gbps));
    end
    $display(
        "MEASURED: pacer destroys under corrections, slow QPs at most %.2f%% below their rates",
        100.0 * worst);
    $display(
        "MEASURED: pacer destroys under corrections, report delay %0d: %0d destroys, longest %0d cycles (bound %0d); reports under the wait rule %0d, folded %0d, missed %0d, longest from acceptance to check %0d cycles",
        report_delay, destroys_done, destroy_latency_max, DESTROY_CYCLES, rule_checked,
        rule_folded, rule_missed, rule_queued_max);
    if (rule_checked == 0) fail("no report fell under the wait rule");
    destroy_bound_on = 1'b0;
    wait_rule_on = 1'b0;
    claim_len = 0;
    report_delay = 0;
    drain(100_000);
  endtask

  // Steady QPs at mixed rates and lengths, every head taken, lateness and window rates
  task automatic phase_rates(input int cycles);
    int nq, c, rate, len;
    real budget, demand;
    nq = (NUM_QP < 48) ? NUM_QP : 48;
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_STATIC, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, (k == 2) ? 800_000 : RATE_400G);

    // Keep the sum of grant rates near half a grant per cycle
    budget = 0.5 * 333.0e6;
    for (int q = 0; q < nq; q++) begin
      c = (q == 0) ? 0 : int'($urandom_range(3, 0));
      len = (q == 0) ? LEN_LARGE : random_len();
      rate = (q == 0) ? RATE_400G : (c == 2) ? 800_000 : random_rate(RATE_1G, RATE_400G);
      demand = real'(rate) * 31_250.0 / (8.0 * len);
      while (demand > budget / 4 && c != 2 && rate > 2 * RATE_1G) begin
        rate   = rate / 2;
        demand = demand / 2;
      end
      if (demand > budget) continue;
      budget -= demand;
      refill_len[q] = len;
      create_one(q, c, rate);
      steady[q] = 1'b1;
    end
    refill = 1'b1;
    late_on = 1'b1;
    lost_on = 1'b1;
    lost_ns = 2_000;
    dump_takes = 1'b1;
    take_pct = 100;
    measure_on = 1'b1;
    for (int q = 0; q < nq; q++)
      if (created[q]) begin
        arrive(q, refill_len[q]);
        arrive(q, refill_len[q]);
        arrive(q, refill_len[q]);
      end
    wait_cycles(cycles);
    dump_takes = 1'b0;
    late_on = 1'b0;
    drain(200_000);
  endtask

  // One QP at 400 Gb/s with 162-byte packets, granted on consecutive cycles while due
  task automatic phase_line_rate(input int cycles);
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);
    refill_len[0] = LEN_SMALL;
    create_one(0, 0, RATE_400G);
    steady[0] = 1'b1;
    refill = 1'b1;
    late_on = 1'b1;
    lost_on = 1'b1;
    lost_ns = 2_000;
    dump_takes = 1'b1;
    measure_class = 0;
    arrive(0, LEN_SMALL);
    arrive(0, LEN_SMALL);
    arrive(0, LEN_SMALL);
    wait_cycles(2_000);
    measure_on = 1'b1;
    wait_cycles(cycles);
    measure_on = 1'b0;
    $display(
        "MEASURED: pacer one QP at 400 Gb/s, 162 B: %0d takes in %0d cycles = %.4f per cycle (ideal %.4f)",
        measure_takes, measure_cycles, real'(measure_takes) / real'(measure_cycles),
        3.003003 / (162.0 * 0.02));
    dump_takes = 1'b0;
    late_on = 1'b0;
    drain(20_000);
  endtask

  // Head register rule: random takes so that several QPs of a class are eligible together
  task automatic phase_head_rule(input int cycles);
    int nq;
    nq = (NUM_QP < 8) ? NUM_QP : 8;
    set_modes(MODE_DCQCN, MODE_UNLIMITED, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);
    // One line-rate QP per class is often the only one due, so it is taken twice in a row
    for (int q = 0; q < nq; q++) begin
      refill_len[q] = (q < 2) ? LEN_SMALL : random_len();
      create_one(q, q % 2, (q < 2) ? RATE_400G : random_rate(RATE_1G, RATE_1G * 20));
    end
    refill = 1'b1;
    head_rule_on = 1'b1;
    for (int q = 0; q < nq; q++) begin
      arrive(q, refill_len[q]);
      arrive(q, refill_len[q]);
    end
    // Stalls let several QPs of a class fall due together
    for (int n = 0; n < cycles; n += 2000) begin
      take_pct = 0;
      wait_cycles(int'($urandom_range(400, 50)));
      take_pct = int'($urandom_range(100, 20));
      wait_cycles(1000);
      take_pct = 100;
      wait_cycles(500);
    end
    $display(
        "MEASURED: pacer %0d QPs, head register rule checked on %0d takes with another QP waiting",
        NUM_QP, head_rule_checks);
    if (head_rule_checks == 0) fail("no take found another QP of its class waiting");
    head_rule_on = 1'b0;
    drain(50_000);
  endtask

  // Static and unlimited classes beside DCQCN; rate updates of static QPs are not used
  task automatic phase_modes(input int cycles);
    int unlimited_takes;
    set_modes(MODE_STATIC, MODE_UNLIMITED, MODE_DCQCN, MODE_STATIC, 256);
    for (int k = 0; k < NUM_TC; k++)
      send_static(k, (k == 0) ? 160_000 : (k == 3) ? 1_600_000 : RATE_400G);
    refill_len[0] = LEN_SMALL;
    refill_len[1] = LEN_LARGE;
    refill_len[2] = LEN_SMALL;
    refill_len[3] = 1000;
    create_one(0, 0, RATE_400G);
    create_one(1, 3, RATE_400G);
    create_one(2, 1, 3200);
    create_one(3, 2, 640_000);
    for (int q = 0; q < 4; q++) steady[q] = (q != 2);
    refill = 1'b1;
    late_on = 1'b1;
    lost_on = 1'b1;
    lost_ns = 2_000;
    dump_takes = 1'b1;
    for (int q = 0; q < 4; q++) begin
      arrive(q, refill_len[q]);
      arrive(q, refill_len[q]);
    end
    for (int n = 0; n < cycles; n += 500) begin
      wait_cycles(500);
      send_rate(0, random_rate(RATE_1G, RATE_400G));
    end
    unlimited_takes = qp_takes[2];
    $display("MEASURED: pacer unlimited QP taken %0d times in %0d cycles beside three paced QPs",
             unlimited_takes, cycles);
    if (unlimited_takes < cycles / 2) fail("the unlimited QP was not offered at once");
    dump_takes = 1'b0;
    late_on = 1'b0;
    drain(50_000);
  endtask

  // Backlog reports with adj, every head taken
  task automatic phase_adj(input int cycles);
    set_modes(MODE_DCQCN, MODE_STATIC, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, 160_000);
    refill_len[0] = 1000;
    refill_len[1] = LEN_SMALL;
    refill_len[2] = 600;
    create_one(0, 0, 320_000);
    create_one(1, 0, 800_000);
    create_one(2, 1, RATE_400G);
    refill = 1'b1;
    adj_noise = 2000;
    late_on = 1'b1;
    lost_on = 1'b1;
    lost_ns = 2_000;
    for (int q = 0; q < 3; q++) begin
      arrive(q, refill_len[q]);
      arrive(q, refill_len[q]);
    end
    wait_cycles(cycles);
    late_on   = 1'b0;
    adj_noise = 0;
    drain(50_000);
  endtask

  // A correction that reaches the pop engine while the QP is being popped. Each trial activates a
  // fresh QP alone in its class and sends a correction a few cycles later, so that across the
  // trials the correction meets the QP at every stage from the schedule pipeline to the head.
  // The QP then stays in its head register, and every later take is checked for lateness.
  task automatic phase_adj_pop(input int trials);
    int q, len, correction;
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);
    len = 1000;
    correction = 2000;
    late_on = 1'b1;
    lost_on = 1'b1;
    lost_ns = 2_000;
    take_pct = 100;
    for (int trial = 0; trial < trials; trial++) begin
      q = trial % NUM_QP;
      if (!created[q]) create_one(q, 0, 320_000);
      arrive(q, len);
      arrive(q, len);
      arrive(q, len);
      wait_cycles(trial % 24);
      push_report(q, 0, len, correction);
      wait_cycles(3_000);
    end
    late_on = 1'b0;
    drain(50_000);
  endtask

  // Traffic, a destroy of every QP, a timebase load back to the start of the traffic and the
  // same traffic again, so the calendar revisits slots it used before the load
  task automatic phase_reload(input int cycles);
    int nq;
    logic [TS_W-1:0] start;
    nq = (NUM_QP < 16) ? NUM_QP : 16;
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);
    fixed_len = 1'b1;
    for (int round = 0; round < 3; round++) begin
      for (int q = 0; q < nq; q++) create_one(q, q % 4, random_rate(RATE_1G * 10, RATE_400G / 4));
      start = now_ns;
      refill = 1'b1;
      lost_on = 1'b1;
      lost_ns = 20_000;
      take_pct = 100;
      for (int q = 0; q < nq; q++) begin
        arrive(q, refill_len[q]);
        arrive(q, refill_len[q]);
      end
      wait_cycles(cycles);
      drain(100_000);
      for (int q = 0; q < nq; q++) begin
        destroy_outstanding = q;
        send_ivl(RU_DESTROY, q, qp_tc[q], qp_rate[q]);
        while (destroy_outstanding >= 0) @(negedge clk);
      end
      wait_cycles(64);
      timebase <= {start, 24'd0};
      wait_cycles(200);
    end
  endtask

  // Large corrections for queued QPs at low rates. A QP at 1 Mb/s waits in its head register
  // for its next departure when a correction of 16,383 bytes (131 ms at that rate) arrives; a
  // second QP at 10 Mb/s waits in the calendar behind a busy QP of its class when it gets one.
  // Neither may be taken before its moved departure.
  task automatic phase_adj_slow(input int cycles);
    int start_takes;
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);
    refill_len[0] = 100;
    refill_len[1] = 1000;
    refill_len[2] = LEN_SMALL;
    create_one(0, 0, 32);
    create_one(1, 1, 320);
    create_one(2, 1, RATE_400G / 8);
    refill   = 1'b1;
    take_pct = 100;
    for (int q = 0; q < 3; q++) begin
      arrive(q, refill_len[q]);
      arrive(q, refill_len[q]);
    end
    wait_cycles(2_000);
    if (qp_takes[0] == 0 || qp_takes[1] == 0) fail("the slow QPs were not taken at their start");
    push_report(0, 0, refill_len[0], 16_383);
    push_report(1, 1, refill_len[1], 16_383);
    start_takes = qp_takes[0];
    wait_cycles(cycles);
    if (qp_takes[0] != start_takes)
      fail($sformatf(
           "QP 0 taken %0d times within 131 ms of its correction", qp_takes[0] - start_takes));
    refill = 1'b0;
  endtask

  // Back-to-back negative corrections for a QP kept in its head register. QP 0 sends
  // 16,383-byte packets at 2 Gb/s, so its gap (65.5 us) is just below the head's 2^16 ns limit.
  // 6 us after a take, when its departure lies less than 2^16 ns past the floor, five reports
  // with adj = -16,319 move the departure about 326 us into the past. Each correction alone is
  // below the limit. The QP must be taken again within `cycles`, where a head that added them
  // to its narrow departure without the floor read it as far ahead.
  task automatic phase_adj_burst(input int cycles);
    int start_takes, burst_cycle, wait_max;
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);
    refill_len[0] = 16_383;
    create_one(0, 0, 2 * RATE_1G);
    refill   = 1'b1;
    take_pct = 100;
    lost_on  = 1'b1;
    lost_ns  = 20_000;
    arrive(0, 16_383);
    arrive(0, 16_383);
    wait_max = 0;
    for (int trial = 0; trial < 3; trial++) begin
      start_takes = qp_takes[0];
      while (qp_takes[0] == start_takes) @(negedge clk);
      wait_cycles(2_000);
      for (int k = 0; k < 5; k++) push_report(0, 0, 16_383, -16_319);
      start_takes = qp_takes[0];
      burst_cycle = cycle;
      while (qp_takes[0] == start_takes && cycle - burst_cycle < cycles) @(negedge clk);
      if (qp_takes[0] == start_takes) begin
        fail($sformatf(
             "QP 0 not taken within %0d cycles of five corrections of -16,319 bytes", cycles));
        break;
      end
      if (cycle - burst_cycle > wait_max) wait_max = cycle - burst_cycle;
    end
    $display("MEASURED: pacer adj_burst, QP 0 taken again up to %0d cycles after the corrections",
             wait_max);
    refill = 1'b0;
  endtask

  // A create that the schedule pipeline takes late, right before a correction of the new QP.
  // QP 0 is parked in the coarse calendar, so its destroy holds the schedule pipeline for an
  // unlink, while QP 1 is created in a static class and reported with a correction. The
  // correction must be worked out at the class's static interval. Lateness is not measured
  // here: the new QP departs from the time its create reaches the schedule pipeline, which the
  // destroy delays, and the model only knows the time of the report.
  task automatic phase_create_adj(input int cycles);
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_STATIC, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, (k == 2) ? 320_000 : RATE_400G);
    take_pct = 100;
    lost_on  = 1'b1;
    lost_ns  = 2_000;
    for (int trial = 0; trial < 8; trial++) begin
      refill_len[0] = 4000;
      refill_len[1] = 1000;
      refill_len[2] = LEN_SMALL;
      create_one(0, 0, RATE_1G);
      if (!created[2]) create_one(2, 0, RATE_400G);
      refill = 1'b1;
      arrive(0, 4000);
      arrive(0, 4000);
      arrive(2, LEN_SMALL);
      arrive(2, LEN_SMALL);
      wait_cycles(2_000);
      destroy_outstanding = 0;
      send_ivl(RU_DESTROY, 0, 0, RATE_1G);
      qp_rate[1] = RATE_400G;
      send_ivl(RU_CREATE, 1, 2, RATE_400G);
      while (!created[1]) @(negedge clk);
      wait_cycles(trial);
      adj_acc[1] = 2000;
      arrive(1, 1000);
      arrive(1, 1000);
      arrive(1, 1000);
      while (destroy_outstanding >= 0) @(negedge clk);
      wait_cycles(cycles);
      refill = 1'b0;
      drain(50_000);
      destroy_outstanding = 1;
      send_ivl(RU_DESTROY, 1, 2, RATE_400G);
      while (destroy_outstanding >= 0) @(negedge clk);
    end
  endtask

  // Many QPs in one class or spread over classes, every head taken
  task automatic phase_throughput(input int classes, input int rate, input int len,
                                  input int warmup, input int cycles);
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);
    for (int q = 0; q < NUM_QP; q++) refill_len[q] = len;
    create_many(0, NUM_QP, classes, rate);
    refill   = 1'b1;
    lost_on  = 1'b1;
    lost_ns  = 400_000;
    take_pct = 100;
    if (classes == 1) measure_class = 0;
    for (int q = 0; q < NUM_QP; q++) begin
      arrive(q, len);
      arrive(q, len);
    end
    wait_cycles(warmup);
    measure_on   = 1'b1;

    // With +turns, every take is also checked against the head register rule
    head_rule_on = $test$plusargs("turns");
    wait_cycles(cycles);
    head_rule_on = 1'b0;
    measure_on   = 1'b0;
    $display(
        "MEASURED: pacer %0d QPs over %0d class(es), %0d B: %0d heads taken in %0d cycles = %.4f per cycle",
        NUM_QP, classes, len, measure_takes, measure_cycles,
        real'(measure_takes) / real'(measure_cycles));
    if (measure_takes != measure_cycles)
      fail($sformatf(
           "%0d cycles without a head taken under full backlog", measure_cycles - measure_takes));
    if ($test$plusargs("turns")) begin
      $display("MEASURED: pacer head register rule checked on %0d takes with another QP waiting",
               head_rule_checks);
      if (head_rule_checks == 0) fail("no take found another QP of its class waiting");
    end
    measure_class = -1;
    drain(400_000);
  endtask

  // Slow QPs that reach their heads only through the fine calendar's walk, beside a stream of
  // QPs that are behind schedule and so skip the calendar on every return. Class 0 is taken in
  // every cycle that class 1 does not claim, so the skipping stream is ready in almost every
  // cycle, and a class 1 QP must still be taken within the allowance of its departure.
  task automatic phase_walk_divert(input int cycles);
    int cycling, slow, start_takes[NUM_TC], slow_takes, fast_takes;
    real expected;
    cycling = 64;
    slow = 32;
    if (NUM_QP < cycling + slow) begin
      fail($sformatf("the walk_divert phase needs more than %0d QPs", NUM_QP));
      return;
    end
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);

    // 20 Gb/s with 162 B packets is three times what one grant per cycle can serve. A gap of
    // 64.8 ns keeps every class 0 QP off the head's ring.
    for (int q = 0; q < cycling; q++) begin
      refill_len[q] = LEN_SMALL;
      qp_rate[q] = 640_000;
      send_ivl(RU_CREATE, q, 0, 640_000);
    end

    // 2 Gb/s with 4,194 B packets departs every 16.8 us, inside the fine ring
    for (int q = cycling; q < cycling + slow; q++) begin
      refill_len[q] = LEN_LARGE;
      qp_rate[q] = 2 * RATE_1G;
      send_ivl(RU_CREATE, q, 1, 2 * RATE_1G);
    end
    while (ivl_q.size() != 0) @(negedge clk);
    wait_cycles(CREATE_SETTLE + 2);

    refill = 1'b1;
    refill_limit = cycling + slow;
    quiet_grants = 1'b1;
    take_pct = 100;
    measure_class = 0;
    priority_class = 1;
    lost_on = 1'b1;
    lost_ns = 20_000;
    for (int q = 0; q < cycling + slow; q++) begin
      arrive(q, refill_len[q]);
      arrive(q, refill_len[q]);
      arrive(q, refill_len[q]);
    end

    // The first take of a slow QP follows its activation, which skips the calendar
    wait_cycles(4_000);
    for (int c = 0; c < NUM_TC; c++) start_takes[c] = class_takes[c];
    late_on = 1'b1;
    late_class = 1;
    wait_cycles(cycles);
    late_on = 1'b0;
    slow_takes = class_takes[1] - start_takes[1];
    fast_takes = class_takes[0] - start_takes[0];
    expected = real'(slow) * real'(cycles) * 3.003 / (real'(LEN_LARGE) * 8.0 / 2.0);
    $display(
        "MEASURED: pacer walk beside a skipping stream: %0d class 1 takes (%.1f at the rate), %0d class 0 takes in %0d cycles, worst class 1 lateness %.1f ns",
        slow_takes, expected, fast_takes, cycles, to_ns(late_max));
    if (real'(slow_takes) < 0.9 * expected)
      fail($sformatf(
           "%0d class 1 takes, below 90%% of the %.1f its rate gives", slow_takes, expected));
    if (fast_takes + slow_takes < cycles - cycles / 100)
      fail($sformatf(
           "%0d takes in %0d cycles, so the skipping stream was not kept busy",
           fast_takes + slow_takes,
           cycles
           ));
    late_class = -1;
    drain(200_000);
  endtask

  // A crowd of slow QPs whose next departures close up keeps the fine walk behind now, while
  // ring QPs are placed about 32.3 us ahead. Measured from now, such an insert would land on a
  // slot index that the walk has still to claim in the current lap and leave 32.8 us early.
  // The crowd's gaps shrink by 4.5 ns from QP to QP while their first grants come 3 ns apart,
  // so 4,000 departures fall within about 6 us and the walk needs about 12 us for them.
  task automatic phase_walk_lag_ring(input int cycles);
    int crowd, ring, rate;
    real gap_ns;
    crowd = 4000;
    ring  = 64;
    if (NUM_QP < crowd + ring) begin
      fail($sformatf("the walk_lag_ring phase needs more than %0d QPs", NUM_QP));
      return;
    end
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);

    // Rates from the gap of a 4,194-byte packet: 32,000 LSB (1 Gb/s) gives 33,552 ns
    for (int q = 0; q < crowd; q++) begin
      gap_ns = 60_000.0 - 4.5 * real'(q);
      rate = int'(32_000.0 * 33_552.0 / gap_ns);
      refill_len[q] = LEN_LARGE;
      qp_rate[q] = rate;
      send_ivl(RU_CREATE, q, 0, rate);
    end
    for (int q = crowd; q < crowd + ring; q++) begin
      gap_ns = 32_240.0 + 2.5 * real'(q - crowd);
      rate = int'(32_000.0 * 33_552.0 / gap_ns);
      refill_len[q] = LEN_LARGE;
      qp_rate[q] = rate;
      send_ivl(RU_CREATE, q, 1, rate);
    end
    while (ivl_q.size() != 0) @(negedge clk);
    wait_cycles(CREATE_SETTLE + 2);

    // Every QP waits on its eligible list behind a held arbiter, then the crowd is granted in
    // QPN order, one per cycle, with the ring QPs first whenever they are due
    refill = 1'b1;
    refill_limit = crowd + ring;
    quiet_grants = 1'b1;
    take_pct = 0;
    measure_class = 0;
    priority_class = 1;
    for (int q = 0; q < crowd + ring; q++) begin
      arrive(q, refill_len[q]);
      arrive(q, refill_len[q]);
    end
    wait_cycles(8_000);
    take_pct  = 100;
    lag_watch = 1'b1;
    wait_cycles(cycles);
    lag_watch = 1'b0;
    $display(
        "MEASURED: pacer walk lag: worst lag %0d slots, %0d ring inserts 2,048 or more slots past the claim pointer while the walk lagged, %0d early releases",
        lag_worst, lag_inserts, early_releases);
    if (lag_inserts == 0)
      fail("no ring insert lay 2,048 or more slots past the claim pointer while the walk lagged");
    measure_class  = -1;
    priority_class = -1;
    drain(400_000);
  endtask

  // Four unlimited QPs taken and reported in every cycle from early in the sweep, then a
  // create of the last QPN but one just after the context sweep would end. The pacer's own
  // sweep must have passed that QPN by then, so the create takes its usual few cycles.
  task automatic phase_sweep_load(input int cycles);
    int q, start, latency;
    set_modes(MODE_UNLIMITED, MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);
    for (q = 3; q < 32 && q < NUM_QP - 2; q += 7) begin
      refill_len[q] = 500;
      create_one(q, 0, RATE_400G);
      steady[q] = 1'b1;
    end
    refill   = 1'b1;
    take_pct = 100;
    for (q = 3; q < 32 && q < NUM_QP - 2; q += 7) begin
      arrive(q, 500);
      arrive(q, 500);
      arrive(q, 500);
    end
    while (cycle - reset_release < NUM_QP + 16) @(negedge clk);

    q = NUM_QP - 2;
    start = cycle;
    qp_rate[q] = RATE_1G;
    send_ivl(RU_CREATE, q, 1, RATE_1G);
    while ((ivl_q.size() != 0 || !created[q] || create_waiting[q]) && cycle - start < 20_000)
      @(negedge clk);
    latency = cycle - start;
    $display("MEASURED: pacer create of QP %0d at %0d cycles after reset under load: %0d cycles",
             q, start - reset_release, latency);
    if (latency > SWEEP_CREATE_CYCLES)
      fail($sformatf(
           "create after the sweep took %0d cycles, bound %0d", latency, SWEEP_CREATE_CYCLES));

    wait_cycles(cycles);
    drain(50_000);
  endtask

  // Prompt flags of four classes under a random arbiter. Class 0 holds 32 QPs at 20 Gb/s with
  // 162-byte packets, about four times what the port serves, so each one is behind its rate at
  // every placement and every take. Their gap of 64.8 ns keeps them off the ring, so every one
  // comes back through the schedule pipeline and the straight path to its eligible list.
  // Class 1 holds one QP at 10 Gb/s with 4,194-byte packets, which stays in its head register
  // and waits there 3.4 us between grants. Class 2 holds four such QPs at 2 Gb/s, which go
  // back through the calendar whenever another one of them is due. Class 3 holds two QPs at
  // 45 Gb/s with 162-byte packets (28.8 ns), which wait in their head register and ring.
  task automatic phase_prompt(input int cycles);
    int first[NUM_TC], count[NUM_TC], rate[NUM_TC], len[NUM_TC], q, total;
    first = '{0, 32, 33, 37, 0, 0, 0, 0};
    count = '{32, 1, 4, 2, 0, 0, 0, 0};
    rate  = '{640_000, 10 * RATE_1G, 2 * RATE_1G, 1_440_000, 0, 0, 0, 0};
    len   = '{LEN_SMALL, LEN_LARGE, LEN_LARGE, LEN_SMALL, 0, 0, 0, 0};
    total = 39;
    if (NUM_QP < total) begin
      fail($sformatf("the prompt phase needs %0d QPs", total));
      return;
    end
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < count[c]; k++) begin
        q = first[c] + k;
        refill_len[q] = len[c];
        qp_rate[q] = rate[c];
        send_ivl(RU_CREATE, q, c, rate[c]);
      end
    end
    while (ivl_q.size() != 0) @(negedge clk);
    wait_cycles(CREATE_SETTLE + 2);

    refill = 1'b1;
    refill_limit = total;
    quiet_grants = 1'b1;
    take_pct = 100;
    for (q = 0; q < total; q++) begin
      arrive(q, refill_len[q]);
      arrive(q, refill_len[q]);
    end

    // A count left from the activations of class 0 has run out long before this
    wait_cycles(2_000);
    prompt_overdue_class = 0;
    prompt_lone_class = 1;
    prompt_watch = 1'b1;
    wait_cycles(cycles);
    prompt_watch = 1'b0;
    $display(
        "MEASURED: pacer prompt flags over %0d cycles: prompt cycles %0d/%0d/%0d/%0d, takes of waiting QPs checked %0d/%0d/%0d/%0d (classes 0 to 3), %0d missed, class 0 prompt in %0d cycles",
        cycles, prompt_high[0], prompt_high[1], prompt_high[2], prompt_high[3], prompt_checked[0],
        prompt_checked[1], prompt_checked[2], prompt_checked[3],
        prompt_missed[1] + prompt_missed[2] + prompt_missed[3], prompt_overdue_high);
    if (prompt_checked[1] < 4)
      fail($sformatf("only %0d takes of the class 1 QP were checked", prompt_checked[1]));
    if (prompt_checked[2] < 4)
      fail($sformatf("only %0d takes of class 2 QPs were checked", prompt_checked[2]));
    if (prompt_high[3] == 0) fail("class 3 was never prompt");
    if (class_takes[0] < cycles / 2) fail("class 0 was not kept busy");
    prompt_overdue_class = -1;
    prompt_lone_class = -1;
    drain(100_000);
  endtask

  // Returning QPs of class 0 against a stream of activations in class 1. Every class 0 take
  // goes back through the schedule pipeline, because its gap is above 32 ns and others wait.
  task automatic phase_share(input int cycles);
    int cycling, pool, next, tries, q, target;
    int base_takes, base_cycles, start_takes[NUM_TC], start_activations, start_corrections;
    int start_cycle, offers, worst_offer, return_takes, activated, corrected;
    bit turn;
    int sign  [];
    int bound;
    cycling = 64;
    pool = (NUM_QP - cycling < 4096) ? NUM_QP - cycling : 4096;
    if (pool < 1024) begin
      fail($sformatf("the share phase needs more than %0d QPs", NUM_QP));
      return;
    end
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, 256);
    for (int k = 0; k < NUM_TC; k++) send_static(k, RATE_400G);

    // 20 Gb/s with 162 B packets gives a gap of 64.8 ns, about three grants per cycle in all
    for (q = 0; q < cycling; q++) begin
      refill_len[q] = LEN_SMALL;
      qp_rate[q] = 640_000;
      send_ivl(RU_CREATE, q, 0, 640_000);
    end
    for (q = cycling; q < cycling + pool; q++) begin
      qp_rate[q] = RATE_400G;
      send_ivl(RU_CREATE, q, 1, RATE_400G);
    end
    while (ivl_q.size() != 0) @(negedge clk);
    wait_cycles(CREATE_SETTLE + 2);

    // Class 0 cycling
    refill = 1'b1;
    refill_limit = cycling;
    quiet_grants = 1'b1;
    take_pct = 100;
    measure_class = 0;
    priority_class = 1;
    for (q = 0; q < cycling; q++) begin
      arrive(q, LEN_SMALL);
      arrive(q, LEN_SMALL);
      arrive(q, LEN_SMALL);
    end
    wait_cycles(2_000);

    // Baseline without activations
    base_takes  = class_takes[0];
    base_cycles = 4_000;
    wait_cycles(base_cycles);
    base_takes = class_takes[0] - base_takes;

    // Activation stream
    for (int c = 0; c < NUM_TC; c++) start_takes[c] = class_takes[c];
    start_activations = activations;
    start_corrections = corrections;
    start_cycle = cycle;
    sign = new[cycling];
    next = 0;
    target = 0;
    turn = 1'b0;
    offers = 0;
    worst_offer = 0;
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);

      // Activations of empty class 1 QPs take turns with one-byte corrections of class 0 QPs.
      // The corrections bring no takes or empty reports after them, so the report port stays full.
      tries = 0;
      while (rep_q.size() < 2 && tries < pool) begin
        turn = !turn;
        if (turn) begin
          sign[target] = (sign[target] > 0) ? -1 : 1;
          push_report(target, 0, LEN_SMALL, sign[target]);
          target = (target + 1) % cycling;
          continue;
        end
        q = cycling + next;
        next = (next + 1) % pool;
        tries++;
        if (len_force[q] == 0 && pkts[q].size() == 0 && rep_pending[q] == 0) arrive(q, LEN_SMALL);
      end

      // First offer of each activated QP
      if (head_valid[1] && int'(head[1].qpn) < NUM_QP && activate_cycle[head[1].qpn] >= 0) begin
        q = int'(head[1].qpn);
        if (cycle - activate_cycle[q] > worst_offer) worst_offer = cycle - activate_cycle[q];
        activate_cycle[q] = -1;
        offers++;
      end
    end
    return_takes = class_takes[0] - start_takes[0];
    activated = activations - start_activations;
    corrected = corrections - start_corrections;

    // Activations still waiting for their first offer
    for (q = cycling; q < cycling + pool; q++)
      if (activate_cycle[q] >= 0 && activate_cycle[q] >= start_cycle &&
        cycle - activate_cycle[q] > worst_offer)
        worst_offer = cycle - activate_cycle[q];

    // Returns get three slots in four while activations wait, and each activation sends at most
    // one class 1 QP back. The arbiter also spends cycles on class 1, so take the lower of the
    // two limits and allow 20% for cycles in which no return waits.
    bound = 3 * cycles / 4 - activated;
    if (cycles - (class_takes[1] - start_takes[1]) < bound)
      bound = cycles - (class_takes[1] - start_takes[1]);
    bound = bound * 4 / 5;
    $display("MEASURED: pacer share, class 0 alone: %0d takes in %0d cycles = %.4f per cycle",
             base_takes, base_cycles, real'(base_takes) / real'(base_cycles));
    $display(
        "MEASURED: pacer share, class 0 beside activations: %0d takes in %0d cycles = %.4f per cycle, bound %0d",
        return_takes, cycles, real'(return_takes) / real'(cycles), bound);
    $display(
        "MEASURED: pacer share, %0d activations and %0d corrections = %.4f per cycle, %0d class 1 takes",
        activated, corrected, real'(activated + corrected) / real'(cycles),
        class_takes[1] - start_takes[1]);
    $display("MEASURED: pacer share, %0d activated QPs offered, worst %0d cycles after the report",
             offers, worst_offer);
    if (return_takes < bound)
      fail($sformatf(
           "returning QPs taken %0d times, below the share bound of %0d", return_takes, bound));
    if (activated + corrected < cycles / 5)
      fail($sformatf(
           "%0d activations and corrections in %0d cycles, below one slot in four",
           activated + corrected,
           cycles
           ));
    if (worst_offer > SHARE_OFFER_CYCLES)
      fail($sformatf(
           "an activated QP waited %0d cycles for its offer, above %0d",
           worst_offer,
           SHARE_OFFER_CYCLES
           ));

    priority_class = -1;
    measure_class  = -1;
    quiet_grants   = 1'b0;
    refill_limit   = NUM_QP;
    drain(100_000);
  endtask

  initial begin
    int seed, cycles;
    longint start_ns;
    int sweep_wait;
    int warmup;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("phase=%s", phase)) phase = "random";
    if (!$value$plusargs("wd=%s", wd)) wd = ".";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100_000;
    if (!$value$plusargs("trace_qp=%d", trace_qp)) trace_qp = -1;
    void'($urandom(seed));

    for (int q = 0; q < NUM_QP; q++) begin
      created[q] = 1'b0;
      destroying[q] = 1'b0;
      create_waiting[q] = 1'b0;
      done_cycle[q] = -1_000_000;
      create_cycle[q] = 0;
      next_gen[q] = GEN_W'($urandom_range(15, 0));
      qp_gen[q] = next_gen[q];
      len_force[q] = 0;
      len_cycle[q] = 0;
      len_ptr[q] = 0;
      for (int k = 0; k < LEN_HISTORY; k++) len_end[q][k] = 0;
      d_set[q] = 1'b0;
      adj_acc[q] = 0;
      rep_pending[q] = 0;
      qp_takes[q] = 0;
      steady[q] = 1'b0;
      lost_flag[q] = 1'b0;
      refill_len[q] = LEN_SMALL;
      last_take_cycle[q] = 0;
      activate_cycle[q] = -1;
    end
    for (int c = 0; c < NUM_TC; c++) begin
      class_takes[c] = 0;
      static_cycle[c] = -1_000_000;
      prev_shown[c] = 1'b0;
      prev_took[c] = 1'b0;
      offer_start[c] = 0;
      last_take_q[c] = -1;
    end
    for (int k = 0; k < 5; k++) destroy_state[k] = 0;
    set_modes(MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, MODE_DCQCN, 256);

    takes_fd = $fopen({wd, "/pacer_takes.txt"}, "w");
    if (takes_fd == 0) begin
      $display("TEST FAILED: cannot write %s/pacer_takes.txt", wd);
      $finish;
    end

    // Reset
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    reset_release = cycle;

    // Reports in the sweep are dropped as not created
    push_report(1, 0, 100, 0);
    push_report(2, 3, 200, 0);

    // +sweep_drops: a report for a swept QP that was never created, then two for QPs the sweep
    // has not reached, on consecutive cycles, so that drops from both ends of the report path
    // fall in one cycle
    if ($test$plusargs("sweep_drops") && NUM_QP > 256) begin
      wait_cycles(64);
      push_report(5, 0, 100, 0);
      push_report(NUM_QP - 1, 0, 100, 0);
      push_report(NUM_QP - 2, 0, 100, 0);
    end

    // The pacer sweeps its tables after reset like the context store. The system lets a create
    // through as soon as that sweep has passed the QP, which +sweep_wait=24 imitates.
    if (!$value$plusargs("sweep_wait=%d", sweep_wait)) sweep_wait = NUM_QP + 32;
    wait_cycles(sweep_wait);
    if ($value$plusargs("start_ns=%d", start_ns)) load_timebase(48'(start_ns));

    case (phase)
      "random": begin
        cycle_limit = cycles + 400_000;
        phase_random(cycles);
      end
      "unlink": begin
        cycle_limit = cycles + 400_000;
        phase_unlink(cycles);
        $display(
            "MEASURED: pacer %0d QPs, %0d destroys: offered %0d, eligible %0d, waiting %0d, empty %0d, just taken %0d; destroy latency up to %0d cycles",
            NUM_QP, destroys_done, destroy_state[0], destroy_state[1], destroy_state[2],
            destroy_state[3], destroy_state[4], destroy_latency_max);
        for (int k = 0; k < 4; k++)
        if (destroy_state[k] == 0) fail($sformatf("no destroy hit state %0d", k));
      end
      "rates": begin
        cycle_limit = cycles + 300_000;
        phase_rates(cycles);
      end
      "line_rate": begin
        cycle_limit = cycles + 100_000;
        phase_line_rate(cycles);
      end
      "head_rule": begin
        cycle_limit = cycles + 100_000;
        phase_head_rule(cycles);
      end
      "modes": begin
        cycle_limit = cycles + 100_000;
        phase_modes(cycles);
      end
      "adj": begin
        cycle_limit = cycles + 100_000;
        phase_adj(cycles);
      end
      "adj_pop": begin
        cycle_limit = cycles * 3_000 + 100_000;
        phase_adj_pop(cycles);
      end
      "reload": begin
        cycle_limit = cycles * 3 + 1_000_000;
        phase_reload(cycles);
      end
      "adj_slow": begin
        cycle_limit = cycles + 100_000;
        phase_adj_slow(cycles);
      end
      "adj_burst": begin
        cycle_limit = 400_000;
        phase_adj_burst(cycles);
      end
      "create_adj": begin
        cycle_limit = cycles * 8 + 1_000_000;
        phase_create_adj(cycles);
      end
      "throughput_class": begin
        cycle_limit = cycles + 600_000;
        phase_throughput(1, 1875, LEN_SMALL, 40_000, cycles);
      end
      "throughput_spread": begin
        if (!$value$plusargs("warmup=%d", warmup)) warmup = 20_000;
        cycle_limit = cycles + warmup + 580_000;
        phase_throughput(NUM_TC, RATE_400G, LEN_LARGE, warmup, cycles);
      end
      "share": begin
        cycle_limit = cycles + 200_000;
        phase_share(cycles);
      end
      "walk_divert": begin
        cycle_limit = cycles + 300_000;
        phase_walk_divert(cycles);
      end
      "destroy_busy": begin
        cycle_limit = cycles + 200_000;
        phase_destroy_busy(cycles);
      end
      "sweep_load": begin
        cycle_limit = cycles + NUM_QP + 100_000;
        phase_sweep_load(cycles);
      end
      "prompt": begin
        cycle_limit = cycles + 200_000;
        phase_prompt(cycles);
      end
      "walk_lag_ring": begin
        cycle_limit = cycles + 500_000;
        phase_walk_lag_ring(cycles);
      end
      default: fail($sformatf("unknown phase %s", phase));
    endcase

    // Closing checks
    if (late_count != 0) begin
      $display(
          "MEASURED: pacer %s, %0d QPs, worst lateness %.1f ns over %0d takes (QP %0d), bound %0d ns",
          phase, NUM_QP, to_ns(late_max), late_count, late_qp, allowance[0]);
      if (late_max > ns_stamp(allowance[0]))
        fail($sformatf(
             "a take was %.1f ns after its departure, above the allowance of %0d ns",
             to_ns(
                 late_max
             ),
             allowance[0]
             ));
    end
    if (ready_idle_low != 0)
      fail($sformatf(
           "bl_ready_o low in %0d cycles with no report taken for 16 cycles", ready_idle_low));
    if (seen_bad_qpn != exp_bad_qpn)
      fail($sformatf("%0d bad-QPN drops, expected %0d", seen_bad_qpn, exp_bad_qpn));
    if (seen_bad_class != exp_bad_class)
      fail($sformatf("%0d bad-class drops, expected %0d", seen_bad_class, exp_bad_class));
    if (seen_not_created < exp_not_created || seen_not_created > exp_not_created + maybe_drop)
      fail($sformatf(
           "%0d not-created drops, expected %0d to %0d",
           seen_not_created,
           exp_not_created,
           exp_not_created + maybe_drop
           ));
    if (takes_total == 0) fail("nothing was taken");
    for (int q = 0; q < NUM_QP; q++)
    if (created[q] && steady[q])
      $fdisplay(
          takes_fd,
          "# %0d %0d %0d",
          q,
          class_mode[qp_tc[q]] == MODE_STATIC ? static_rate[qp_tc[q]] : qp_rate[q],
          qp_takes[q]
      );
    $fclose(takes_fd);
    $display(
        "pacer %s: %0d takes, %0d reports applied, %0d grants to empty QPs, report port busy %0d cycles, %0d creates and %0d destroys done",
        phase, takes_total, reports_applied, empty_grants, ready_low_cycles, creates_done,
        destroys_done);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
