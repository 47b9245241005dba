// Event pipeline with the context store and reaction datapath
module tb_evpipe;
  import vg_pkg::*;

  timeunit 1ns; timeprecision 100ps;

`ifdef VG_TB_PROOF
  localparam vg_cfg_t CFG = VG_CFG_PROOF;
`else
  localparam vg_cfg_t CFG = VG_CFG_FULL;
`endif
  localparam int NUM_QP = int'(CFG.num_qp);
  localparam int CNP_DEPTH = int'(CFG.cnp_fifo_depth);
  localparam int SIDE_DEPTH = int'(CFG.side_fifo_depth);
  localparam int ROOM_FREE = (8 + SIDE_DEPTH + 4 < CNP_DEPTH) ? 8 + SIDE_DEPTH + 4 : CNP_DEPTH;
  localparam int SPACING = int'(RPALU_LAT);
  localparam int RX_SPACING = 16;
  localparam int LATENCY_LIMIT = 10;
  localparam int MAX_REPORTS = 40;
  localparam int NOW_HISTORY = 16;
  localparam int GAP_BINS = 16;
  localparam int READ_TO_WRITE = 4 + SPACING;
  localparam logic [DL_W-1:0] DL_HALF = DL_W'(1) << (DL_W - 1);
  // L_max of the interface specification at full size and 333 MHz, in microseconds
  localparam int TIMER_LATE_MAX_US = 51_246;

  typedef enum logic [1:0] {
    K_CNP,
    K_CFG,
    K_BYTE,
    K_TIMER
  } kind_e;

  typedef enum int {
    O_APPLIED,
    O_NOT_CREATED,
    O_IGNORED,
    O_STALE,
    O_REFUSED
  } outcome_e;

  typedef struct packed {
    kind_e kind;
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0] tc;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    vg_cfg_ev_t cfg;
    logic [31:0] cycle;
  } event_t;

  typedef struct packed {
    vg_rate_upd_t upd;
    logic check_rate;
  } rate_exp_t;

  typedef struct packed {
    vg_arm_t arm;
    logic check_gen;
  } arm_exp_t;

  typedef struct packed {
    logic [31:0] cycle;
    logic [QPN_W-1:0] qpn;
    kind_e kind;
  } log_entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic rx_valid;
  vg_rxmeta_t rx;
  logic cfg_valid;
  logic cfg_ready;
  vg_cfg_ev_t cfg_ev;
  logic cfg_rsp_valid;
  vg_cfg_rsp_t cfg_rsp;
  logic cnp_room;
  logic drain_req;
  logic drained;
  vg_class_param_t [NUM_TC-1:0] prm;
  logic [US_W-1:0] now_us;
  logic timer_valid;
  logic timer_ready;
  vg_timer_ev_t timer_ev;
  logic byte_valid;
  logic byte_ready;
  vg_byte_ev_t byte_ev;
  logic ctx_rd_en;
  logic [QPN_W-1:0] ctx_rd_qpn;
  vg_rp_ctx_t ctx_rd_data;
  logic ctx_wr_en;
  logic [QPN_W-1:0] ctx_wr_qpn;
  vg_rp_ctx_t ctx_wr_data;
  logic ctx_init_done;
  logic [QPN_W:0] sweep_ptr;
  logic alu_in_valid;
  vg_rpalu_in_t alu_in;
  logic alu_out_valid;
  vg_rpalu_out_t alu_out;
  logic rate_valid;
  logic rate_ready;
  vg_rate_upd_t rate_upd;
  logic arm_valid;
  logic arm_ready;
  vg_arm_t arm;
  logic epoch_valid;
  logic epoch_ready;
  vg_epoch_wr_t epoch_wr;
  logic qpctl_valid;
  logic qpctl_ready;
  vg_qp_ctl_t qpctl;
  vg_stat_inc_t stat_cnp_rx;
  vg_stat_inc_t stat_cnp_ignored;
  vg_stat_inc_t stat_rate_cuts;
  vg_stat_inc_t stat_timer;
  vg_stat_inc_t stat_byte;
  logic drop_bad_qpn;
  logic drop_not_created;
  logic drop_overflow;
  logic trace_valid;
  vg_trace_t trace;

  vg_ctx #(
      .CFG  (CFG),
      .ctx_t(vg_rp_ctx_t)
  ) u_ctx (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_en_i    (ctx_rd_en),
      .rd_qpn_i   (ctx_rd_qpn),
      .rd_data_o  (ctx_rd_data),
      .wr_en_i    (ctx_wr_en),
      .wr_qpn_i   (ctx_wr_qpn),
      .wr_data_i  (ctx_wr_data),
      .init_done_o(ctx_init_done),
      .sweep_ptr_o(sweep_ptr)
  );

  vg_evpipe #(
      .CFG        (CFG),
      .rxmeta_t   (vg_rxmeta_t),
      .timer_ev_t (vg_timer_ev_t),
      .byte_ev_t  (vg_byte_ev_t),
      .cfg_ev_t   (vg_cfg_ev_t),
      .cfg_rsp_t  (vg_cfg_rsp_t),
      .ctx_t      (vg_rp_ctx_t),
      .rpalu_in_t (vg_rpalu_in_t),
      .rpalu_out_t(vg_rpalu_out_t),
      .rate_upd_t (vg_rate_upd_t),
      .arm_t      (vg_arm_t),
      .epoch_wr_t (vg_epoch_wr_t),
      .qp_ctl_t   (vg_qp_ctl_t),
      .stat_inc_t (vg_stat_inc_t),
      .trace_t    (vg_trace_t)
  ) u_evpipe (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .rx_valid_i        (rx_valid),
      .rx_i              (rx),
      .cfg_valid_i       (cfg_valid),
      .cfg_ready_o       (cfg_ready),
      .cfg_i             (cfg_ev),
      .cfg_rsp_valid_o   (cfg_rsp_valid),
      .cfg_rsp_o         (cfg_rsp),
      .cnp_room_o        (cnp_room),
      .drain_req_i       (drain_req),
      .drained_o         (drained),
      .prm_i             (prm),
      .now_us_i          (now_us),
      .timer_valid_i     (timer_valid),
      .timer_ready_o     (timer_ready),
      .timer_i           (timer_ev),
      .byte_valid_i      (byte_valid),
      .byte_ready_o      (byte_ready),
      .byte_i            (byte_ev),
      .ctx_rd_en_o       (ctx_rd_en),
      .ctx_rd_qpn_o      (ctx_rd_qpn),
      .ctx_rd_data_i     (ctx_rd_data),
      .ctx_wr_en_o       (ctx_wr_en),
      .ctx_wr_qpn_o      (ctx_wr_qpn),
      .ctx_wr_data_o     (ctx_wr_data),
      .sweep_ptr_i       (sweep_ptr),
      .alu_valid_o       (alu_in_valid),
      .alu_o             (alu_in),
      .alu_valid_i       (alu_out_valid),
      .alu_i             (alu_out),
      .rate_valid_o      (rate_valid),
      .rate_ready_i      (rate_ready),
      .rate_o            (rate_upd),
      .arm_valid_o       (arm_valid),
      .arm_ready_i       (arm_ready),
      .arm_o             (arm),
      .epoch_valid_o     (epoch_valid),
      .epoch_ready_i     (epoch_ready),
      .epoch_o           (epoch_wr),
      .qpctl_valid_o     (qpctl_valid),
      .qpctl_ready_i     (qpctl_ready),
      .qpctl_o           (qpctl),
      .stat_cnp_rx_o     (stat_cnp_rx),
      .stat_cnp_ignored_o(stat_cnp_ignored),
      .stat_rate_cuts_o  (stat_rate_cuts),
      .stat_timer_o      (stat_timer),
      .stat_byte_o       (stat_byte),
      .drop_bad_qpn_o    (drop_bad_qpn),
      .drop_not_created_o(drop_not_created),
      .drop_overflow_o   (drop_overflow),
      .trace_valid_o     (trace_valid),
      .trace_o           (trace)
  );

  vg_rpalu #(
      .CFG        (CFG),
      .rpalu_in_t (vg_rpalu_in_t),
      .rpalu_out_t(vg_rpalu_out_t)
  ) u_rpalu (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (alu_in_valid),
      .in_i       (alu_in),
      .out_valid_o(alu_out_valid),
      .out_o      (alu_out)
  );

  // Random numbers, seeded by the simulator

  function automatic int unsigned rnd();
    return $urandom;
  endfunction

  function automatic int unsigned below(input int unsigned n);
    return (n == 0) ? 0 : rnd() % n;
  endfunction

  function automatic bit chance(input int percent);
    return below(100) < percent;
  endfunction

  // Bookkeeping
  int errors = 0;
  int cycle = 0;
  int cycle_limit = 100000;
  string phase;
  string label;
  bit verbose = 1'b0;
  string wd;
  int trace_fd;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: cycle %0d: %s", cycle, msg);
  endtask

  // Reference model state
  vg_rp_ctx_t model[NUM_QP];
  vg_class_param_t prm_model[NUM_TC];

  event_t pending[NUM_QP*4][$];
  event_t cfg_order[$];
  vg_cfg_rsp_t exp_rsp[$];
  int outstanding[NUM_QP];
  int accepted[NUM_QP];
  int reads[NUM_QP];
  int queued[NUM_QP];
  bit locked[NUM_QP];
  int last_cnp[NUM_QP];
  int last_record[NUM_QP];

  rate_exp_t exp_rate[$];
  arm_exp_t exp_arm[$];
  vg_epoch_wr_t exp_epoch[$];
  vg_qp_ctl_t exp_qpctl[$];

  // Counts, expected and seen
  longint exp_cnp_rx[NUM_TC], seen_cnp_rx[NUM_TC];
  longint exp_ignored[NUM_TC], seen_ignored[NUM_TC];
  longint exp_cuts[NUM_TC], seen_cuts[NUM_TC];
  longint exp_timer[NUM_TC], seen_timer[NUM_TC];
  longint exp_byte[NUM_TC], seen_byte[NUM_TC];
  longint exp_bad_qpn = 0, seen_bad_qpn = 0;
  longint exp_not_created = 0, seen_not_created = 0;
  longint unapplied_cnp = 0, seen_overflow = 0;
  longint records = 0, rx_cnps = 0, responses = 0, side_seen = 0;
  longint kind_records[4];

  // Measurements
  longint gap_hist[GAP_BINS];
  int min_gap = 1 << 30;
  int worst_latency = -1;
  int worst_trace_latency = -1;
  int worst_drain = -1;
  int side_stall_records = -1;
  int storm_records = 0;
  int storm_cycles = 0;
  int same_qp_gap_min = 1 << 30;
  int same_qp_gap_max = 0;
  int storm_commits[2] = '{-1, -1};

  // Stimulus queues, front presented
  vg_rxmeta_t rx_tx[$];
  event_t cfg_tx[$];
  event_t timer_tx[$];
  event_t byte_tx[$];

  // Traffic mix, percent per cycle
  bit gen_enable = 1'b0;
  int pool[$];
  int p_cnp = 20, p_ce = 5, p_cfg = 10, p_byte = 20, p_timer = 20, p_cd = 10;
  int p_ready = 100, p_stale = 10, p_bad_qpn = 0, p_jump = 1;
  int stall_rate = 0, stall_arm = 0, stall_epoch = 0, stall_qpctl = 0;
  bit hold_rate = 0, hold_arm = 0, hold_epoch = 0;
  int now_step = 4;

  logic [US_W-1:0] now_hist[NOW_HISTORY];
  int read_hist[READ_TO_WRITE+1];
  kind_e record_kind;
  bit record_seen;
  log_entry_t rec_log[$];
  vg_rp_op_t last_op[int];
  int quiet = 0;
  int watch_qpn = -1;
  int watch_rx_cycle = -1;
  int watch_rate_cycle = -1;
  int watch_trace_cycle = -1;

  // Event rules
  function automatic bit passed(input logic [US_W-1:0] now, input logic [DL_W-1:0] deadline);
    /*verilator no_inline_task*/
    logic [DL_W-1:0] diff;
    diff = DL_W'(now) - deadline;
    return diff < DL_HALF;
  endfunction

  function automatic bit is_active(input vg_class_param_t p);
    /*verilator no_inline_task*/
    return p.rp_en && p.mode == MODE_DCQCN;
  endfunction

  // Rates with their fractions, in 2^-8 LSB
  function automatic longint unsigned rate_r(input vg_rp_ctx_t c);
    /*verilator no_inline_task*/
    return {32'd0, c.rc, c.rc_frac};
  endfunction

  function automatic longint unsigned rate_t(input vg_rp_ctx_t c);
    /*verilator no_inline_task*/
    return {32'd0, c.rt, c.rt_frac};
  endfunction

  function automatic vg_rp_ctx_t with_rates(input vg_rp_ctx_t c, input longint unsigned r,
                                            input longint unsigned t);
    /*verilator no_inline_task*/
    vg_rp_ctx_t n;
    n = c;
    {n.rc, n.rc_frac} = 32'(r);
    {n.rt, n.rt_frac} = 32'(t);
    return n;
  endfunction

  function automatic vg_rp_ctx_t cut(input vg_rp_ctx_t c, input vg_class_param_t p);
    /*verilator no_inline_task*/
    vg_rp_ctx_t n;
    longint unsigned r, t, alpha, alpha_new, floor_rate;
    r = rate_r(c);
    t = rate_t(c);
    alpha = 64'(c.alpha);
    if (p.tgt_clamp || c.inc_flag) t = r;
    r = r - ((r * alpha + (64'd1 << 24)) >> 25);
    floor_rate = 64'(p.min_rate) << 8;
    if (r < floor_rate) r = floor_rate;
    alpha_new = alpha - (alpha >> p.g_shift) + (64'(ALPHA_ONE) >> p.g_shift);
    if (alpha_new > 64'(ALPHA_ONE)) alpha_new = 64'(ALPHA_ONE);
    n = with_rates(c, r, t);
    n.alpha = ALPHA_W'(alpha_new);
    n.tstage = '0;
    n.bstage = '0;
    n.inc_flag = 1'b0;
    return n;
  endfunction

  function automatic vg_rp_ctx_t decay(input vg_rp_ctx_t c, input vg_class_param_t p);
    /*verilator no_inline_task*/
    vg_rp_ctx_t n;
    longint unsigned alpha;
    n = c;
    alpha = 64'(c.alpha);
    n.alpha = ALPHA_W'(alpha - ((alpha + (64'd1 << p.g_shift) - 1) >> p.g_shift));
    return n;
  endfunction

  function automatic vg_rp_ctx_t increase(input vg_rp_ctx_t c, input vg_class_param_t p,
                                          input bit by_timer);
    /*verilator no_inline_task*/
    vg_rp_ctx_t n;
    longint unsigned tstage, bstage, hi, lo, f, r, t, top, bottom;
    tstage = 64'(c.tstage);
    bstage = 64'(c.bstage);
    if (by_timer) tstage = (tstage == 255) ? 255 : tstage + 1;
    else bstage = (bstage == 255) ? 255 : bstage + 1;
    hi = (tstage > bstage) ? tstage : bstage;
    lo = (tstage > bstage) ? bstage : tstage;
    f = 64'(p.f_rounds);
    top = 64'(p.max_rate) << 8;
    bottom = 64'(p.min_rate) << 8;
    r = rate_r(c);
    t = rate_t(c);
    if (hi > f) begin
      if (lo <= f || !p.hai_en) t = t + (64'(p.r_ai) << 8);
      else t = t + (((lo - f) * 64'(p.r_hai)) << 8);
      if (t > top) t = top;
    end
    r = (t + r + 1) >> 1;
    if (r < bottom) r = bottom;
    if (r > top) r = top;
    n = with_rates(c, r, t);
    n.tstage = STAGE_W'(tstage);
    n.bstage = STAGE_W'(bstage);
    n.inc_flag = 1'b1;
    return n;
  endfunction

  // Outcome of one event on a context; the timer flags depend on now
  function automatic outcome_e evaluate(input event_t ev, input vg_rp_ctx_t c,
                                        input logic [US_W-1:0] now, output vg_rp_ctx_t n,
                                        output vg_rp_op_t op, output vg_status_e status);
    vg_class_param_t p;
    p = prm_model[c.tc];
    n = c;
    op = '0;
    status = ST_OK;
    case (ev.kind)
      K_CNP: begin
        if (!c.created) return O_NOT_CREATED;
        if (!is_active(p)) return O_IGNORED;
        op.cnp = 1'b1;
        n = cut(c, p);
        n.epoch = c.epoch + 1'b1;
        n.k_armed = 1'b1;
        n.t_armed = 1'b1;
        n.k_deadline = DL_W'(now + US_W'(p.k_us));
        n.t_deadline = DL_W'(now + US_W'(p.t_us));
        return O_APPLIED;
      end
      K_BYTE: begin
        if (!c.created || ev.epoch != c.epoch) return O_STALE;
        if (!is_active(p)) return O_APPLIED;
        op.inc_byte = 1'b1;
        n = increase(c, p, 1'b0);
        return O_APPLIED;
      end
      K_TIMER: begin
        if (!c.created || ev.gen != c.gen) return O_STALE;
        if (!is_active(p)) begin
          if (c.k_armed && passed(now, c.k_deadline)) n.k_deadline = DL_W'(now + US_W'(p.k_us));
          if (c.t_armed && passed(now, c.t_deadline)) n.t_deadline = DL_W'(now + US_W'(p.t_us));
          return O_APPLIED;
        end
        op.alpha_decay = c.k_armed && passed(now, c.k_deadline);
        op.inc_timer   = c.t_armed && passed(now, c.t_deadline);
        if (op.alpha_decay) n = decay(n, p);
        if (op.inc_timer) n = increase(n, p, 1'b1);
        if (op.alpha_decay) begin
          n.k_armed = (n.alpha != '0);
          if (n.k_armed) n.k_deadline = DL_W'(now + US_W'(p.k_us));
        end
        if (op.inc_timer) begin
          n.t_armed = (n.rc < p.max_rate);
          if (n.t_armed) n.t_deadline = DL_W'(now + US_W'(p.t_us));
        end
        return O_APPLIED;
      end
      default: begin
        case (ev.cfg.op)
          CFG_CREATE: begin
            if (c.created) begin
              status = ST_EXISTS;
              return O_REFUSED;
            end
            p = prm_model[ev.cfg.tc];
            n.rc = p.max_rate;
            n.rt = p.max_rate;
            n.rc_frac = '0;
            n.rt_frac = '0;
            n.alpha = ALPHA_ONE;
            n.tstage = '0;
            n.bstage = '0;
            n.inc_flag = 1'b1;
            n.k_armed = 1'b0;
            n.t_armed = 1'b0;
            n.tc = ev.cfg.tc;
            n.created = 1'b1;
            n.epoch = c.epoch + 1'b1;
          end
          CFG_DESTROY: begin
            if (!c.created) begin
              status = ST_MISSING;
              return O_REFUSED;
            end
            n.created = 1'b0;
            n.gen = c.gen + 1'b1;
            n.k_armed = 1'b0;
            n.t_armed = 1'b0;
          end
          CFG_CTX_READ: begin
            if (!c.created) begin
              status = ST_MISSING;
              return O_REFUSED;
            end
          end
          default: begin
            if (!c.created) begin
              status = ST_MISSING;
              return O_REFUSED;
            end
            n.rc = ev.cfg.ctx.rc;
            n.rt = ev.cfg.ctx.rt;
            n.rc_frac = ev.cfg.ctx.rc_frac;
            n.rt_frac = ev.cfg.ctx.rt_frac;
            n.alpha = ev.cfg.ctx.alpha;
            n.tstage = ev.cfg.ctx.tstage;
            n.bstage = ev.cfg.ctx.bstage;
          end
        endcase
        return O_APPLIED;
      end
    endcase
  endfunction

  // The earlier of the armed deadlines, or a disarm
  function automatic vg_arm_t arm_of(input logic [QPN_W-1:0] qpn, input vg_rp_ctx_t c);
    /*verilator no_inline_task*/
    vg_arm_t a;
    a = '0;
    a.qpn = qpn;
    a.gen = c.gen;
    if (c.k_armed && c.t_armed)
      a.deadline = (DL_W'(c.t_deadline - c.k_deadline) < DL_HALF) ? c.k_deadline : c.t_deadline;
    else if (c.k_armed) a.deadline = c.k_deadline;
    else if (c.t_armed) a.deadline = c.t_deadline;
    else a.disarm = 1'b1;
    return a;
  endfunction

  function automatic string ctx_text(input vg_rp_ctx_t c);
    /*verilator no_inline_task*/
    return $sformatf(
        "rc %0d.%0d rt %0d.%0d alpha %0d ts %0d bs %0d inc %0d k %0d/%0d t %0d/%0d tc %0d cr %0d gen %0d ep %0d",
        c.rc,
        c.rc_frac,
        c.rt,
        c.rt_frac,
        c.alpha,
        c.tstage,
        c.bstage,
        c.inc_flag,
        c.k_armed,
        c.k_deadline,
        c.t_armed,
        c.t_deadline,
        c.tc,
        c.created,
        c.gen,
        c.epoch
    );
  endfunction

  // Deadlines of a disarmed timer are not part of the result
  function automatic bit ctx_match(input vg_rp_ctx_t want, input vg_rp_ctx_t seen);
    /*verilator no_inline_task*/
    vg_rp_ctx_t a, b;
    a = want;
    b = seen;
    if (!a.k_armed && !b.k_armed) begin
      a.k_deadline = '0;
      b.k_deadline = '0;
    end
    if (!a.t_armed && !b.t_armed) begin
      a.t_deadline = '0;
      b.t_deadline = '0;
    end
    return a === b;
  endfunction

  function automatic kind_e kind_of_record(input vg_trace_t r);
    /*verilator no_inline_task*/
    if (r.cfg) return K_CFG;
    if (r.op.cnp) return K_CNP;
    if (r.op.inc_byte) return K_BYTE;
    return K_TIMER;
  endfunction

  // Side effects of an applied event
  task automatic expect_side(input event_t ev, input vg_rp_ctx_t prior, input vg_rp_ctx_t after);
    rate_exp_t r;
    arm_exp_t a;
    vg_epoch_wr_t e;
    vg_qp_ctl_t q;
    r = '0;
    r.upd.qpn = ev.qpn;
    r.upd.tc = after.tc;
    r.upd.gen = after.gen;
    r.upd.rate = after.rc;
    r.upd.op = RU_RATE;
    r.check_rate = 1'b1;
    a = '0;
    a.arm = arm_of(ev.qpn, after);
    a.check_gen = !a.arm.disarm;
    e = '0;
    e.qpn = ev.qpn;
    e.created = after.created;
    e.tc = after.tc;
    e.epoch = after.epoch;
    q = '0;
    q.qpn = ev.qpn;
    q.tc = after.tc;

    case (ev.kind)
      K_CNP: begin
        if (after.rc != prior.rc) exp_rate.push_back(r);
        exp_arm.push_back(a);
        exp_epoch.push_back(e);
      end
      K_TIMER: begin
        if (after.rc != prior.rc) exp_rate.push_back(r);
        exp_arm.push_back(a);
      end
      K_BYTE: begin
        if (after.rc != prior.rc) exp_rate.push_back(r);
      end
      default: begin
        case (ev.cfg.op)
          CFG_CREATE: begin
            r.upd.op   = RU_CREATE;
            r.upd.rate = prm_model[after.tc].max_rate;
            exp_rate.push_back(r);
            exp_epoch.push_back(e);
            q.create = 1'b1;
            exp_qpctl.push_back(q);
          end
          CFG_DESTROY: begin
            r.upd.op = RU_DESTROY;
            r.upd.gen = prior.gen;
            r.check_rate = 1'b0;
            exp_rate.push_back(r);
            exp_arm.push_back(a);
            exp_epoch.push_back(e);
            exp_qpctl.push_back(q);
          end
          CFG_CTX_WRITE: begin
            if (prm_model[prior.tc].mode == MODE_DCQCN && after.rc != prior.rc)
              exp_rate.push_back(r);
          end
          default: ;
        endcase
      end
    endcase
  endtask

  // An event that leaves no record
  task automatic resolve_discard(input event_t ev, input outcome_e outcome);
    case (outcome)
      O_NOT_CREATED: exp_not_created++;
      O_IGNORED: exp_ignored[model[ev.qpn].tc]++;
      O_STALE: if (ev.kind == K_BYTE) exp_byte[model[ev.qpn].tc]++;
      default: ;
    endcase
    outstanding[ev.qpn]--;
  endtask

  // Events that the current context discards cannot be the one a record shows
  task automatic skip_discards(input int qpn, input kind_e kind);
    vg_rp_ctx_t n;
    vg_rp_op_t  op;
    vg_status_e status;
    outcome_e   outcome;
    while (pending[qpn*4+kind].size() > 0) begin
      outcome = evaluate(pending[qpn*4+kind][0], model[qpn], '0, n, op, status);
      if (outcome == O_APPLIED) break;
      resolve_discard(pending[qpn*4+kind][0], outcome);
      void'(pending[qpn*4+kind].pop_front());
    end
  endtask

  // Settle a discard at once when no waiting event can change it. An absent QP stays absent
  // because creates wait for a settled QP, class modes only change when nothing waits and
  // generations only move at a destroy. A CNP can move the epoch, so byte events wait.
  task automatic accept_event(input event_t ev);
    vg_rp_ctx_t n;
    vg_rp_op_t  op;
    vg_status_e status;
    outcome_e   outcome;
    outstanding[ev.qpn]++;
    accepted[ev.qpn]++;
    queued[ev.qpn]--;
    outcome = evaluate(ev, model[ev.qpn], now_us, n, op, status);
    if (outcome != O_APPLIED && (!model[ev.qpn].created || ev.kind != K_BYTE))
      resolve_discard(ev, outcome);
    else pending[int'(ev.qpn)*4+ev.kind].push_back(ev);
  endtask

  // A record without flags comes from a timer event, or from a byte event of an inactive class.
  // Counts leave at write-back with the record, so the count of the cycle tells the two apart.
  function automatic kind_e empty_kind(input int qpn);
    if (is_active(prm_model[model[qpn].tc])) return K_TIMER;
    if (stat_timer.valid && !stat_byte.valid) return K_TIMER;
    if (stat_byte.valid && !stat_timer.valid) return K_BYTE;
    if (pending[qpn*4+K_BYTE].size() == 0) return K_TIMER;
    if (pending[qpn*4+K_TIMER].size() == 0) return K_BYTE;
    return (pending[qpn*4+K_BYTE][0].cycle <= pending[qpn*4+K_TIMER][0].cycle) ? K_BYTE : K_TIMER;
  endfunction

  // A byte count without a byte record is a byte event found stale. Its QP is the one read
  // READ_TO_WRITE cycles earlier, the designers' distance from the read to write-back.
  task automatic take_stale_byte();
    vg_rp_ctx_t n;
    vg_rp_op_t op;
    vg_status_e status;
    outcome_e outcome;
    int qpn;
    qpn = read_hist[READ_TO_WRITE];
    if (qpn < 0) begin
      fail("byte count with no context read at the write-back distance");
      return;
    end
    if (pending[qpn*4+K_BYTE].size() == 0) return;
    outcome = evaluate(pending[qpn*4+K_BYTE][0], model[qpn], '0, n, op, status);
    if (outcome == O_APPLIED) begin
      fail($sformatf(
           "byte event of QP %0d with the current epoch %0d discarded", qpn, model[qpn].epoch));
      exp_byte[model[qpn].tc]++;
      outstanding[qpn]--;
    end else resolve_discard(pending[qpn*4+K_BYTE][0], outcome);
    void'(pending[qpn*4+K_BYTE].pop_front());
  endtask

  task automatic take_cfg_record(input vg_trace_t rec);
    event_t ev;
    vg_rp_ctx_t prior, after;
    vg_rp_op_t op;
    vg_status_e status;
    outcome_e outcome;
    vg_cfg_rsp_t rsp;
    while (cfg_order.size() > 0) begin
      ev = cfg_order[0];
      outcome = evaluate(ev, model[ev.qpn], rec.now_us, after, op, status);
      if (outcome == O_APPLIED) break;
      rsp = '0;
      rsp.op = ev.cfg.op;
      rsp.qpn = ev.qpn;
      rsp.status = status;
      exp_rsp.push_back(rsp);
      outstanding[ev.qpn]--;
      void'(cfg_order.pop_front());
    end
    if (cfg_order.size() == 0) begin
      fail($sformatf("config record for QP %0d with no config event waiting", rec.qpn));
      return;
    end
    ev = cfg_order.pop_front();
    outstanding[ev.qpn]--;
    if (ev.qpn != rec.qpn) begin
      fail($sformatf(
           "config record for QP %0d, the next config event is for QP %0d", rec.qpn, ev.qpn));
      return;
    end
    prior = model[ev.qpn];
    void'(evaluate(ev, prior, rec.now_us, after, op, status));
    if (rec.op != '0) fail($sformatf("config record for QP %0d with op %b", rec.qpn, rec.op));
    if (!ctx_match(after, rec.ctx))
      fail($sformatf(
           "config op %0d QP %0d\n  before %s\n  exp    %s\n  seen   %s",
           ev.cfg.op,
           ev.qpn,
           ctx_text(
               prior
           ),
           ctx_text(
               after
           ),
           ctx_text(
               rec.ctx
           )
           ));
    rsp = '0;
    rsp.op = ev.cfg.op;
    rsp.qpn = ev.qpn;
    rsp.status = ST_OK;
    rsp.ctx = after;
    exp_rsp.push_back(rsp);
    expect_side(ev, prior, after);
    model[ev.qpn] = after;
  endtask

  task automatic take_event_record(input vg_trace_t rec);
    int qpn;
    kind_e kind;
    event_t ev;
    vg_rp_ctx_t prior, after;
    vg_rp_op_t  op;
    vg_status_e status;
    qpn  = int'(rec.qpn);
    kind = kind_of_record(rec);
    if (rec.op == '0) kind = empty_kind(qpn);
    skip_discards(qpn, kind);
    if (pending[qpn*4+kind].size() == 0) begin
      fail($sformatf("record op %b for QP %0d with no such event waiting", rec.op, qpn));
      return;
    end
    ev = pending[qpn*4+kind].pop_front();
    outstanding[qpn]--;
    record_kind = kind;
    prior = model[qpn];
    void'(evaluate(ev, prior, rec.now_us, after, op, status));
    if (op != rec.op || !ctx_match(after, rec.ctx))
      fail($sformatf(
           "event kind %0d QP %0d now_us %0d\n  before %s\n  exp op %b %s\n  seen op %b %s",
           kind,
           qpn,
           rec.now_us,
           ctx_text(
               prior
           ),
           op,
           ctx_text(
               after
           ),
           rec.op,
           ctx_text(
               rec.ctx
           )
           ));
    case (kind)
      K_CNP:   exp_cuts[prior.tc]++;
      K_TIMER: exp_timer[prior.tc]++;
      K_BYTE:  exp_byte[prior.tc]++;
      default: ;
    endcase
    expect_side(ev, prior, after);
    model[qpn] = after;
  endtask

  task automatic take_record(input vg_trace_t rec);
    int qpn;
    int gap;
    bit now_ok;
    qpn = int'(rec.qpn);
    records++;
    kind_records[kind_of_record(rec)]++;
    rec_log.push_back({32'(cycle), rec.qpn, kind_of_record(rec)});
    if (!rec.cfg) last_op[qpn] = rec.op;
    if (trace_fd != 0)
      $fdisplay(trace_fd, "R %h %h %h %h %h", rec.op, rec.cfg, rec.qpn, rec.now_us, rec.ctx);
    if (verbose)
      $display(
          "cycle %0d record QP %0d op %b cfg %0d now_us %0d %s",
          cycle,
          qpn,
          rec.op,
          rec.cfg,
          rec.now_us,
          ctx_text(
              rec.ctx
          )
      );
    if (qpn >= NUM_QP) begin
      fail($sformatf("record for QP %0d out of range", qpn));
      return;
    end
    now_ok = 1'b0;
    for (int i = 0; i < NOW_HISTORY; i++) if (now_hist[i] == rec.now_us) now_ok = 1'b1;
    if (!now_ok) fail($sformatf("record now_us %0d was not driven recently", rec.now_us));

    gap = cycle - last_record[qpn];
    if (gap < SPACING) fail($sformatf("records of QP %0d only %0d cycles apart", qpn, gap));
    if (gap < min_gap) min_gap = gap;
    if (gap < GAP_BINS) gap_hist[gap]++;
    last_record[qpn] = cycle;
    if (qpn == watch_qpn && watch_trace_cycle < 0) watch_trace_cycle = cycle;

    if (rec.cfg) take_cfg_record(rec);
    else take_event_record(rec);
  endtask

  task automatic take_response(input vg_cfg_rsp_t rsp);
    event_t ev;
    vg_rp_ctx_t after;
    vg_rp_op_t op;
    vg_status_e status;
    vg_cfg_rsp_t want;
    outcome_e outcome;
    responses++;
    if (exp_rsp.size() == 0) begin
      if (cfg_order.size() == 0) begin
        fail($sformatf("config response for QP %0d with no config event", rsp.qpn));
        return;
      end
      ev = cfg_order.pop_front();
      outstanding[ev.qpn]--;
      outcome = evaluate(ev, model[ev.qpn], now_us, after, op, status);
      if (outcome == O_APPLIED) begin
        fail($sformatf("config op %0d QP %0d answered without a record", ev.cfg.op, ev.qpn));
        return;
      end
      want = '0;
      want.op = ev.cfg.op;
      want.qpn = ev.qpn;
      want.status = status;
      exp_rsp.push_back(want);
    end
    want = exp_rsp.pop_front();
    if (rsp.op != want.op || rsp.qpn != want.qpn || rsp.status != want.status ||
        (want.status == ST_OK && !ctx_match(
            want.ctx, rsp.ctx
        )))
      fail($sformatf(
           "config response op %0d QP %0d status %0d, expected op %0d QP %0d status %0d\n  exp  %s\n  seen %s",
           rsp.op,
           rsp.qpn,
           rsp.status,
           want.op,
           want.qpn,
           want.status,
           ctx_text(
               want.ctx
           ),
           ctx_text(
               rsp.ctx
           )
           ));
    if (int'(want.qpn) < NUM_QP && (want.op == CFG_CREATE || want.op == CFG_DESTROY))
      locked[want.qpn] = 1'b0;
  endtask

  // Side-effect streams in write-back order
  task automatic take_rate(input vg_rate_upd_t upd);
    rate_exp_t want;
    side_seen++;
    if (exp_rate.size() == 0) begin
      fail($sformatf("rate update op %0d QP %0d rate %0d not expected", upd.op, upd.qpn, upd.rate));
      return;
    end
    want = exp_rate.pop_front();
    if (upd.op != want.upd.op || upd.qpn != want.upd.qpn || upd.tc != want.upd.tc ||
        upd.gen != want.upd.gen || (want.check_rate && upd.rate != want.upd.rate))
      fail($sformatf(
           "rate update op %0d QP %0d tc %0d gen %0d rate %0d, expected op %0d QP %0d tc %0d gen %0d rate %0d",
           upd.op,
           upd.qpn,
           upd.tc,
           upd.gen,
           upd.rate,
           want.upd.op,
           want.upd.qpn,
           want.upd.tc,
           want.upd.gen,
           want.upd.rate
           ));
  endtask

  task automatic take_arm(input vg_arm_t a);
    arm_exp_t want;
    side_seen++;
    if (exp_arm.size() == 0) begin
      fail($sformatf("arm of QP %0d (disarm %0d) not expected", a.qpn, a.disarm));
      return;
    end
    want = exp_arm.pop_front();
    if (a.disarm != want.arm.disarm || a.qpn != want.arm.qpn ||
        (!a.disarm && a.deadline != want.arm.deadline) || (want.check_gen && a.gen != want.arm.gen))
      fail($sformatf(
           "arm QP %0d disarm %0d deadline %0d gen %0d, expected QP %0d disarm %0d deadline %0d gen %0d",
           a.qpn,
           a.disarm,
           a.deadline,
           a.gen,
           want.arm.qpn,
           want.arm.disarm,
           want.arm.deadline,
           want.arm.gen
           ));
  endtask

  task automatic take_epoch(input vg_epoch_wr_t e);
    vg_epoch_wr_t want;
    side_seen++;
    if (exp_epoch.size() == 0) begin
      fail($sformatf("epoch write for QP %0d not expected", e.qpn));
      return;
    end
    want = exp_epoch.pop_front();
    if (e !== want)
      fail($sformatf(
           "epoch write QP %0d created %0d tc %0d epoch %0d, expected QP %0d created %0d tc %0d epoch %0d",
           e.qpn,
           e.created,
           e.tc,
           e.epoch,
           want.qpn,
           want.created,
           want.tc,
           want.epoch
           ));
  endtask

  task automatic take_qpctl(input vg_qp_ctl_t c);
    vg_qp_ctl_t want;
    side_seen++;
    if (exp_qpctl.size() == 0) begin
      fail($sformatf("QP control for QP %0d not expected", c.qpn));
      return;
    end
    want = exp_qpctl.pop_front();
    if (c !== want)
      fail($sformatf(
           "QP control QP %0d create %0d tc %0d, expected QP %0d create %0d tc %0d",
           c.qpn,
           c.create,
           c.tc,
           want.qpn,
           want.create,
           want.tc
           ));
  endtask

  // Monitor, sampled before the edge updates the design
  logic drain_d1 = 1'b0, drain_d2 = 1'b0;
  bit drained_seen = 1'b0;
  int drain_start = -1;
  bit rate_wait = 0, arm_wait = 0, epoch_wait = 0, qpctl_wait = 0;
  vg_rate_upd_t rate_prev;
  vg_arm_t arm_prev;
  vg_epoch_wr_t epoch_prev;
  vg_qp_ctl_t qpctl_prev;

  always @(posedge clk) begin
    event_t ev;
    bit activity;
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d in phase %s", cycle, phase);
      $finish;
    end
    for (int i = NOW_HISTORY - 1; i > 0; i--) now_hist[i] = now_hist[i-1];
    now_hist[0] = now_us;

    if (rst_n) begin
      // Inputs
      if (rx_valid && rx.cnp) begin
        rx_cnps++;
        if (int'(rx.qpn) >= NUM_QP) exp_bad_qpn++;
        else begin
          ev = '0;
          ev.kind = K_CNP;
          ev.qpn = rx.qpn;
          ev.tc = rx.tc;
          ev.cycle = 32'(cycle);
          accept_event(ev);
          exp_cnp_rx[rx.tc]++;
          if (int'(rx.qpn) == watch_qpn && watch_rx_cycle < 0) watch_rx_cycle = cycle;
        end
      end
      if (cfg_valid && cfg_ready) begin
        ev = cfg_tx.pop_front();
        ev.cycle = 32'(cycle);
        cfg_order.push_back(ev);
        outstanding[ev.qpn]++;
        accepted[ev.qpn]++;
        queued[ev.qpn]--;
      end
      if (byte_valid && byte_ready) begin
        ev = byte_tx.pop_front();
        ev.cycle = 32'(cycle);
        accept_event(ev);
      end
      if (timer_valid && timer_ready) begin
        ev = timer_tx.pop_front();
        ev.cycle = 32'(cycle);
        accept_event(ev);
      end

      // Trace and responses
      for (int i = READ_TO_WRITE; i > 0; i--) read_hist[i] = read_hist[i-1];
      read_hist[0] = ctx_rd_en ? int'(ctx_rd_qpn) : -1;
      record_kind  = K_CFG;
      if (trace_valid) begin
        if (int'(trace.qpn) != read_hist[READ_TO_WRITE])
          fail($sformatf(
               "record of QP %0d, the read %0d cycles earlier was of QP %0d",
               trace.qpn,
               READ_TO_WRITE,
               read_hist[READ_TO_WRITE]
               ));
        take_record(trace);
      end
      if (stat_byte.valid && record_kind != K_BYTE) take_stale_byte();
      if (cfg_rsp_valid) take_response(cfg_rsp);

      // Side effects, held stable until taken
      if (rate_wait && (!rate_valid || rate_upd !== rate_prev))
        fail("rate_o changed before it was taken");
      if (arm_wait && (!arm_valid || arm !== arm_prev)) fail("arm_o changed before it was taken");
      if (epoch_wait && (!epoch_valid || epoch_wr !== epoch_prev))
        fail("epoch_o changed before it was taken");
      if (qpctl_wait && (!qpctl_valid || qpctl !== qpctl_prev))
        fail("qpctl_o changed before it was taken");
      rate_wait  = rate_valid && !rate_ready;
      arm_wait   = arm_valid && !arm_ready;
      epoch_wait = epoch_valid && !epoch_ready;
      qpctl_wait = qpctl_valid && !qpctl_ready;
      rate_prev  = rate_upd;
      arm_prev   = arm;
      epoch_prev = epoch_wr;
      qpctl_prev = qpctl;
      if (rate_valid && int'(rate_upd.qpn) == watch_qpn && watch_rate_cycle < 0 &&
          watch_rx_cycle >= 0)
        watch_rate_cycle = cycle;
      if (rate_valid && rate_ready) take_rate(rate_upd);
      if (arm_valid && arm_ready) take_arm(arm);
      if (epoch_valid && epoch_ready) take_epoch(epoch_wr);
      if (qpctl_valid && qpctl_ready) take_qpctl(qpctl);

      // Counts
      if (stat_cnp_rx.valid) seen_cnp_rx[stat_cnp_rx.tc]++;
      if (stat_cnp_ignored.valid) seen_ignored[stat_cnp_ignored.tc]++;
      if (stat_rate_cuts.valid) seen_cuts[stat_rate_cuts.tc]++;
      if (stat_timer.valid) seen_timer[stat_timer.tc]++;
      if (stat_byte.valid) seen_byte[stat_byte.tc]++;
      if (drop_bad_qpn) seen_bad_qpn++;
      if (drop_not_created) seen_not_created++;
      if (drop_overflow) seen_overflow++;

      if (ctx_rd_en && int'(ctx_rd_qpn) < NUM_QP) reads[ctx_rd_qpn]++;

      // Commit drain
      if (ctx_rd_en && drain_d1 && drain_d2)
        fail($sformatf("context read of QP %0d while draining", ctx_rd_qpn));
      activity = trace_valid || cfg_rsp_valid || rate_valid || arm_valid || epoch_valid ||
          qpctl_valid || ctx_rd_en || stat_cnp_ignored.valid || stat_rate_cuts.valid ||
          stat_timer.valid || stat_byte.valid || drop_not_created;
      if (drain_req && !drain_d1) drain_start = cycle;
      if (drain_req && drained) begin
        if (!drained_seen && drain_start >= 0 && cycle - drain_start > worst_drain)
          worst_drain = cycle - drain_start;
        drained_seen = 1'b1;
      end
      if (!drain_req) drained_seen = 1'b0;
      if (drained_seen && activity) fail("pipeline activity after drained_o");
      drain_d2 = drain_d1;
      drain_d1 = drain_req;

      quiet = (activity || rx_valid || cfg_valid || byte_valid || timer_valid) ? 0 : quiet + 1;
    end
  end

  // Drive one cycle
  task automatic drive();
    if (rx_tx.size() > 0) begin
      rx_valid <= 1'b1;
      rx <= rx_tx.pop_front();
    end else begin
      rx_valid <= 1'b0;
      rx <= vg_rxmeta_t'(rnd());
    end
    cfg_valid <= (cfg_tx.size() > 0);
    cfg_ev <= (cfg_tx.size() > 0) ? cfg_tx[0].cfg : vg_cfg_ev_t'({rnd(), rnd(), rnd(), rnd(), rnd(), rnd()});
    byte_valid <= (byte_tx.size() > 0);
    byte_ev <= (byte_tx.size() > 0) ? vg_byte_ev_t'({byte_tx[0].qpn, byte_tx[0].epoch}) :
        vg_byte_ev_t'(rnd());
    timer_valid <= (timer_tx.size() > 0);
    timer_ev <= (timer_tx.size() > 0) ? vg_timer_ev_t'({timer_tx[0].qpn, timer_tx[0].gen}) :
        vg_timer_ev_t'(rnd());

    if (stall_rate > 0) stall_rate--;
    else if (p_ready < 100 && chance(1)) stall_rate = 10 + below(60);
    if (stall_arm > 0) stall_arm--;
    else if (p_ready < 100 && chance(1)) stall_arm = 10 + below(60);
    if (stall_epoch > 0) stall_epoch--;
    else if (p_ready < 100 && chance(1)) stall_epoch = 10 + below(60);
    if (stall_qpctl > 0) stall_qpctl--;
    else if (p_ready < 100 && chance(1)) stall_qpctl = 10 + below(60);
    rate_ready  <= !hold_rate && stall_rate == 0 && chance(p_ready);
    arm_ready   <= !hold_arm && stall_arm == 0 && chance(p_ready);
    epoch_ready <= !hold_epoch && stall_epoch == 0 && chance(p_ready);
    qpctl_ready <= stall_qpctl == 0 && chance(p_ready);
  endtask

  task automatic advance_time();
    if (now_step > 0 && cycle % now_step == 0) now_us <= now_us + 1;
    if (p_jump > 0 && below(1000) < p_jump) now_us <= now_us + below(3000);
  endtask

  // Stimulus
  function automatic vg_rp_ctx_t random_write(input int qpn);
    vg_rp_ctx_t c;
    vg_class_param_t p;
    p = prm_model[model[qpn].tc];
    c = '0;
    if (chance(85)) begin
      c.rc = p.min_rate + below(p.max_rate - p.min_rate + 1);
      c.rt = p.min_rate + below(p.max_rate - p.min_rate + 1);
    end else begin
      c.rc = 1 + below(RATE_400G);
      c.rt = 1 + below(RATE_400G);
    end
    c.rc_frac = RATE_FRAC_W'(rnd());
    c.rt_frac = RATE_FRAC_W'(rnd());
    if (chance(5)) c.rc_frac = '0;
    c.alpha  = chance(10) ? ALPHA_ONE : ALPHA_W'(below(ALPHA_ONE));
    c.tstage = chance(70) ? STAGE_W'(below(10)) : STAGE_W'(below(256));
    c.bstage = chance(70) ? STAGE_W'(below(10)) : STAGE_W'(below(256));
    return c;
  endfunction

  task automatic push_cnp(input int qpn, input int tc = -1);
    vg_rxmeta_t r;
    r.qpn = QPN_W'(qpn);
    r.tc  = (tc < 0) ? TC_W'(below(8)) : TC_W'(tc);
    r.ce  = 1'(below(2));
    r.cnp = 1'b1;
    rx_tx.push_back(r);
    if (qpn < NUM_QP) begin
      queued[qpn]++;
      last_cnp[qpn] = cycle;
    end
  endtask

  task automatic push_cfg(input int qpn, input vg_cfg_op_e op, input int tc = 0);
    event_t ev;
    ev = '0;
    ev.kind = K_CFG;
    ev.qpn = QPN_W'(qpn);
    ev.cfg.op = op;
    ev.cfg.qpn = QPN_W'(qpn);
    ev.cfg.tc = TC_W'(tc);
    ev.cfg.ctx = vg_rp_ctx_t'({rnd(), rnd(), rnd(), rnd(), rnd()});
    if (op == CFG_CTX_WRITE) ev.cfg.ctx = random_write(qpn);
    if (op == CFG_CREATE || op == CFG_DESTROY) locked[qpn] = 1'b1;
    cfg_tx.push_back(ev);
    queued[qpn]++;
  endtask

  task automatic push_byte(input int qpn, input int epoch);
    event_t ev;
    ev = '0;
    ev.kind = K_BYTE;
    ev.qpn = QPN_W'(qpn);
    ev.epoch = EPOCH_W'(epoch);
    byte_tx.push_back(ev);
    queued[qpn]++;
  endtask

  task automatic push_timer(input int qpn, input int gen);
    event_t ev;
    ev = '0;
    ev.kind = K_TIMER;
    ev.qpn = QPN_W'(qpn);
    ev.gen = GEN_W'(gen);
    timer_tx.push_back(ev);
    queued[qpn]++;
  endtask

  // Every event read from the context store, so a create or destroy is ordered after them.
  // One read per issued event is the designers' table load; if reads go missing the QP just
  // never qualifies.
  function automatic bit settled(input int qpn);
    return outstanding[qpn] == 0 && queued[qpn] == 0 && accepted[qpn] == reads[qpn];
  endfunction

  function automatic int pick_qp();
    int qpn;
    for (int i = 0; i < 8; i++) begin
      qpn = pool[below(pool.size())];
      if (!locked[qpn]) return qpn;
    end
    return -1;
  endfunction

  task automatic generate_cycle();
    int qpn;
    if (rx_tx.size() == 0) begin
      if (p_bad_qpn > 0 && chance(p_bad_qpn)) push_cnp(NUM_QP + below((1 << QPN_W) - NUM_QP));
      else if (chance(p_cnp)) begin
        qpn = pick_qp();
        if (qpn >= 0 && cycle - last_cnp[qpn] >= RX_SPACING) push_cnp(qpn);
      end else if (chance(p_ce)) begin
        rx_tx.push_back(vg_rxmeta_t'({QPN_W'(rnd()), TC_W'(rnd()), 1'b1, 1'b0}));
      end
    end
    if (cfg_tx.size() == 0 && chance(p_cfg)) begin
      qpn = pick_qp();
      if (qpn >= 0) begin
        if (chance(p_cd) && settled(qpn)) begin
          if (model[qpn].created && chance(70)) push_cfg(qpn, CFG_DESTROY);
          else push_cfg(qpn, CFG_CREATE, below(NUM_TC));
        end else if (chance(50)) push_cfg(qpn, CFG_CTX_READ);
        else push_cfg(qpn, CFG_CTX_WRITE);
      end
    end
    if (byte_tx.size() == 0 && chance(p_byte)) begin
      qpn = pick_qp();
      if (qpn >= 0)
        push_byte(qpn, chance(p_stale) ? int'(model[qpn].epoch) - 1 - int'(below(4
                  )) : int'(model[qpn].epoch));
    end
    if (timer_tx.size() == 0 && chance(p_timer)) begin
      qpn = pick_qp();
      if (qpn >= 0)
        push_timer(qpn, chance(p_stale) ? int'(model[qpn].gen) + 1 + int'(below(3
                   )) : int'(model[qpn].gen));
    end
  endtask

  // The only caller of the stimulus tasks, to keep the simulator from copying them
  always @(negedge clk) begin
    if (rst_n) begin
      if (gen_enable) generate_cycle();
      drive();
      advance_time();
    end
  end

  // Work of the main process lands after the drivers of the same edge
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  task automatic steps(input int n);
    repeat (n) step();
  endtask

  // Waits until nothing is queued or moving
  task automatic settle(input int idle);
    int start;
    start = cycle;
    gen_enable = 1'b0;
    while (rx_tx.size() > 0 || cfg_tx.size() > 0 || byte_tx.size() > 0 || timer_tx.size() > 0)
      step();

    // The last input is sampled one edge after it leaves its queue
    steps(2);
    while (quiet < idle) begin
      step();
      if (cycle - start > 20000) begin
        fail("pipeline did not settle within 20,000 cycles");
        return;
      end
    end
  endtask

  // Every event still waiting must be one that leaves no record
  task automatic resolve_all(input string where);
    vg_rp_ctx_t n;
    vg_rp_op_t op;
    vg_status_e status;
    outcome_e outcome;
    event_t ev;
    int lost;
    lost = 0;
    for (int qpn = 0; qpn < NUM_QP; qpn++) begin
      for (int k = 0; k < 4; k++) begin
        while (pending[qpn*4+k].size() > 0) begin
          ev = pending[qpn*4+k].pop_front();
          outcome = evaluate(ev, model[qpn], now_us, n, op, status);
          if (outcome != O_APPLIED) resolve_discard(ev, outcome);
          else if (ev.kind == K_CNP) begin
            unapplied_cnp++;
            outstanding[qpn]--;
          end else begin
            lost++;
            outstanding[qpn]--;
            if (lost <= 5)
              fail($sformatf(
                   "%s: event kind %0d for QP %0d accepted in cycle %0d never applied",
                   where,
                   ev.kind,
                   qpn,
                   ev.cycle
                   ));
          end
        end
      end
    end
    if (lost > 0) fail($sformatf("%s: %0d events lost", where, lost));
    if (cfg_order.size() > 0 || exp_rsp.size() > 0)
      fail($sformatf(
           "%s: %0d config events without a response", where, cfg_order.size() + exp_rsp.size()));
    cfg_order.delete();
    exp_rsp.delete();
    if (exp_rate.size() + exp_arm.size() + exp_epoch.size() + exp_qpctl.size() > 0)
      fail($sformatf(
           "%s: side effects missing: rate %0d arm %0d epoch %0d qpctl %0d",
           where,
           exp_rate.size(),
           exp_arm.size(),
           exp_epoch.size(),
           exp_qpctl.size()
           ));
    exp_rate.delete();
    exp_arm.delete();
    exp_epoch.delete();
    exp_qpctl.delete();
    for (int qpn = 0; qpn < NUM_QP; qpn++) begin
      if (outstanding[qpn] != 0)
        fail($sformatf("%s: QP %0d has %0d events unaccounted", where, qpn, outstanding[qpn]));
      outstanding[qpn] = 0;
      locked[qpn] = 1'b0;
    end
    check_counts(where);
  endtask

  task automatic check_counts(input string where);
    longint ignored_seen, ignored_exp;
    ignored_seen = 0;
    ignored_exp  = 0;
    for (int c = 0; c < NUM_TC; c++) begin
      if (seen_cnp_rx[c] != exp_cnp_rx[c])
        fail($sformatf(
             "%s: CNP_RX class %0d seen %0d expected %0d", where, c, seen_cnp_rx[c], exp_cnp_rx[c]
             ));
      if (seen_ignored[c] > exp_ignored[c] || (seen_overflow == 0 && seen_ignored[c] != exp_ignored[c]))
        fail($sformatf(
             "%s: CNP_IGNORED class %0d seen %0d expected %0d",
             where,
             c,
             seen_ignored[c],
             exp_ignored[c]
             ));
      ignored_seen += seen_ignored[c];
      ignored_exp += exp_ignored[c];
      if (seen_cuts[c] != exp_cuts[c])
        fail($sformatf(
             "%s: RATE_CUTS class %0d seen %0d expected %0d", where, c, seen_cuts[c], exp_cuts[c]));
      if (seen_timer[c] != exp_timer[c])
        fail($sformatf(
             "%s: TIMER_EVENTS class %0d seen %0d expected %0d",
             where,
             c,
             seen_timer[c],
             exp_timer[c]
             ));
      if (seen_byte[c] != exp_byte[c])
        fail($sformatf(
             "%s: BYTE_EVENTS class %0d seen %0d expected %0d", where, c, seen_byte[c], exp_byte[c]
             ));
    end
    if (seen_bad_qpn != exp_bad_qpn)
      fail($sformatf("%s: RX_CNP_BAD_QPN seen %0d expected %0d", where, seen_bad_qpn, exp_bad_qpn));
    if (seen_not_created > exp_not_created ||
        (seen_overflow == 0 && seen_not_created != exp_not_created))
      fail($sformatf(
           "%s: RX_CNP_NOT_CREATED seen %0d expected %0d", where, seen_not_created, exp_not_created
           ));

    // An overflow drops whichever CNP arrives, so only the sum of the outcomes is fixed
    if (seen_overflow < unapplied_cnp ||
        ignored_seen + seen_not_created + seen_overflow != ignored_exp + exp_not_created + unapplied_cnp)
      fail($sformatf(
           "%s: CNPs not applied: ignored %0d, absent %0d, overflow %0d; the model has ignored %0d, absent %0d, %0d left over",
           where,
           ignored_seen,
           seen_not_created,
           seen_overflow,
           ignored_exp,
           exp_not_created,
           unapplied_cnp
           ));
  endtask

  // Class parameters, driven and modelled together
  function automatic vg_class_param_t random_class(input int c);
    vg_class_param_t p;
    p = CLASS_PARAM_RESET;
    p.g_shift = chance(5) ? 4'd0 : GSHIFT_W'(1 + below(10));
    p.f_rounds = STAGE_W'(1 + below(6));
    p.k_us = chance(10) ? TMR_W'(1 + below(4095)) : TMR_W'(1 + below(40));
    p.t_us = chance(10) ? TMR_W'(1 + below(4095)) : TMR_W'(1 + below(40));
    p.hai_en = 1'(below(2));
    p.tgt_clamp = 1'(below(2));
    p.r_ai = RATE_W'(below(200_000));
    p.r_hai = RATE_W'(below(1_000_000));
    p.min_rate = RATE_W'(1 + below(200_000));
    p.max_rate = p.min_rate + RATE_W'(below(RATE_400G - p.min_rate + 1));
    if (chance(30)) p.max_rate = RATE_400G;
    p.static_rate = RATE_W'(1 + below(RATE_400G));
    p.mode = MODE_DCQCN;
    p.rp_en = 1'b1;
    if (c == 2) p.mode = MODE_STATIC;
    if (c == 3) p.rp_en = 1'b0;
    if (c == 4) p.mode = MODE_UNLIMITED;
    return p;
  endfunction

  task automatic set_class(input int c, input vg_class_param_t p);
    prm_model[c] = p;
    prm[c] = p;
    if (trace_fd != 0) $fdisplay(trace_fd, "P %0d %h", c, p);
  endtask

  // Keep the class mode: a change of activeness under waiting events would make the
  // model's view of events that left no record ambiguous
  task automatic retune_class(input int c);
    vg_class_param_t p;
    p = random_class(c);
    p.mode = prm_model[c].mode;
    p.rp_en = prm_model[c].rp_en;
    set_class(c, p);
  endtask

  // Commit: wait for room, drain, switch, resume
  task automatic commit(input bit retune);
    int start;
    int saved_cnp;
    start = cycle;
    saved_cnp = p_cnp;
    while (!cnp_room) begin
      step();

      // A CNP load beyond what the pipeline serves keeps the FIFO full, so ease off
      if (cycle - start == 500) p_cnp = 0;
      if (cycle - start > 5000) begin
        fail("cnp_room_o stayed low for 4,500 cycles without CNPs");
        p_cnp = saved_cnp;
        return;
      end
    end
    p_cnp = saved_cnp;
    drain_req <= 1'b1;
    step();
    start = cycle;
    while (!(drained && drain_req)) begin
      step();
      if (cycle - start > 5000) begin
        fail("drained_o did not rise within 5,000 cycles");
        drain_req <= 1'b0;
        return;
      end
    end
    steps(1 + below(4));
    if (retune) retune_class(below(NUM_TC));
    drain_req <= 1'b0;
    step();
  endtask

  task automatic create_qps(input int first, input int count, input int classes);
    for (int qpn = first; qpn < first + count; qpn++) begin
      push_cfg(qpn, CFG_CREATE, classes == 0 ? 0 : int'(below(classes)));
      if (cfg_tx.size() > 4) while (cfg_tx.size() > 1) step();
    end
    settle(20);
  endtask

  // Records since rec_log was cleared against a list of (QP, kind, offset)
  task automatic expect_sequence(input string name, input int qpns[], input kind_e kinds[],
                                 input int offsets[]);
    string seen;
    bit ok;
    seen = "";
    foreach (rec_log[i])
      seen = {
        seen,
        $sformatf(
            " (%0d %0d @%0d)", rec_log[i].qpn, rec_log[i].kind, rec_log[i].cycle - rec_log[0].cycle
        )
      };
    ok = rec_log.size() == qpns.size();
    for (int i = 0; ok && i < qpns.size(); i++)
      ok = int'(rec_log[i].qpn) == qpns[i] && rec_log[i].kind == kinds[i] &&
          int'(rec_log[i].cycle - rec_log[0].cycle) == offsets[i];
    if (!ok) fail($sformatf("%s: records (QP kind @offset):%s", name, seen));
    else $display("%s: records (QP kind @offset):%s", name, seen);
  endtask

  task automatic hold_issue(input bit on);
    drain_req <= on;
    step();
  endtask

  // Directed issue order, spacing, latency, room and stall cases
  // A CNP arms both timers of the QP, time moves on to the given lateness after the K
  // deadline and stands still while a timer event of the QP is applied
  task automatic late_timer(input int qpn, input int late, input bit due);
    int saved_step;
    int saved_jump;
    vg_rp_op_t op;
    push_cnp(qpn);
    settle(20);
    saved_step = now_step;
    saved_jump = p_jump;
    now_step = 0;
    p_jump = 0;
    step();
    now_us = now_us + US_W'(DL_W'(model[qpn].k_deadline - DL_W'(now_us))) + US_W'(late);
    steps(NOW_HISTORY);
    last_op.delete(qpn);
    push_timer(qpn, model[qpn].gen);
    settle(20);
    op = last_op.exists(qpn) ? last_op[qpn] : '0;
    if (!last_op.exists(qpn)) fail($sformatf("no record of the timer event of QP %0d", qpn));
    else if ((op.alpha_decay && op.inc_timer) != due || op.cnp || op.inc_byte)
      fail($sformatf(
           "timer event of QP %0d %0d us after its deadline applied op %b, expected %s",
           qpn,
           late,
           op,
           due ? "decay and increase" : "nothing"
           ));
    now_step = saved_step;
    p_jump   = saved_jump;
  endtask

  task automatic run_order();
    int first;
    int qpns[];
    kind_e kinds[];
    int offsets[];
    int count;
    vg_class_param_t p;
    p = CLASS_PARAM_RESET;
    p.k_us = 3;
    p.t_us = 3;
    set_class(0, p);
    for (int c = 1; c < NUM_TC; c++) set_class(c, random_class(c));
    first = 1;
    create_qps(first, 64, 0);

    // Priority among heads of one QP
    hold_issue(1);
    push_cnp(first);
    push_cfg(first, CFG_CTX_READ);
    push_byte(first, model[first].epoch + 1);
    push_timer(first, model[first].gen);
    steps(8);
    rec_log.delete();
    hold_issue(0);
    settle(20);
    qpns = '{first, first, first, first};
    kinds = '{K_CNP, K_CFG, K_BYTE, K_TIMER};
    offsets = '{0, 3, 6, 9};
    expect_sequence("priority of one QP", qpns, kinds, offsets);

    // Another QP passes a head held by the hazard
    hold_issue(1);
    push_cnp(first + 1);
    push_byte(first + 1, model[first+1].epoch + 1);
    push_timer(first + 2, model[first+2].gen);
    steps(8);
    rec_log.delete();
    hold_issue(0);
    settle(20);
    qpns = '{first + 1, first + 2, first + 1};
    kinds = '{K_CNP, K_TIMER, K_BYTE};
    offsets = '{0, 1, 3};
    expect_sequence("bypass of a blocked head", qpns, kinds, offsets);

    // A held head also holds the lower inputs of its QP, and its own FIFO
    hold_issue(1);
    push_cnp(first);
    push_byte(first, model[first].epoch + 1);
    push_byte(first + 1, model[first+1].epoch);
    push_timer(first, model[first].gen);
    steps(8);
    rec_log.delete();
    hold_issue(0);
    settle(20);
    qpns = '{first, first, first + 1, first};
    kinds = '{K_CNP, K_BYTE, K_BYTE, K_TIMER};
    offsets = '{0, 3, 4, 6};
    expect_sequence("held head keeps its QP's order", qpns, kinds, offsets);

    // Distinct QPs in priority order, one per cycle
    hold_issue(1);
    push_timer(first + 3, model[first+3].gen);
    push_byte(first + 2, model[first+2].epoch);
    push_cfg(first + 1, CFG_CTX_READ);
    push_cnp(first);
    steps(8);
    rec_log.delete();
    hold_issue(0);
    settle(20);
    qpns = '{first, first + 1, first + 2, first + 3};
    kinds = '{K_CNP, K_CFG, K_BYTE, K_TIMER};
    offsets = '{0, 1, 2, 3};
    expect_sequence("distinct QPs back to back", qpns, kinds, offsets);

    // Same input, same QP
    hold_issue(1);
    repeat (3) push_timer(first + 4, model[first+4].gen);
    steps(8);
    rec_log.delete();
    hold_issue(0);
    settle(20);
    qpns = '{first + 4, first + 4, first + 4};
    kinds = '{K_TIMER, K_TIMER, K_TIMER};
    offsets = '{0, 3, 6};
    expect_sequence("timer events of one QP", qpns, kinds, offsets);

    // Timer events applied long after their deadline: past 4,096 us, at the full-size
    // lateness bound and just short of half the deadline range the decay and increase still
    // apply, and at half the range the deadline no longer reads as passed
    late_timer(first + 56, 5_000, 1'b1);
    late_timer(first + 57, TIMER_LATE_MAX_US, 1'b1);
    late_timer(first + 58, int'(DL_HALF) - 1, 1'b1);
    late_timer(first + 59, int'(DL_HALF), 1'b0);

    // CNP at rx to rate_o
    for (int i = 0; i < 8; i++) begin
      watch_qpn = first + 8 + i;
      watch_rx_cycle = -1;
      watch_rate_cycle = -1;
      watch_trace_cycle = -1;
      steps(30);
      push_cnp(watch_qpn);
      settle(30);
      if (watch_rate_cycle < 0) fail($sformatf("no rate update for the CNP of QP %0d", watch_qpn));
      else begin
        if (watch_rate_cycle - watch_rx_cycle > worst_latency)
          worst_latency = watch_rate_cycle - watch_rx_cycle;
        if (watch_trace_cycle - watch_rx_cycle > worst_trace_latency)
          worst_trace_latency = watch_trace_cycle - watch_rx_cycle;
      end
    end
    watch_qpn = -1;
    if (worst_latency > LATENCY_LIMIT)
      fail($sformatf("CNP to rate_o took %0d cycles, the limit is %0d", worst_latency, LATENCY_LIMIT
           ));

    // cnp_room_o against the free entries of the CNP FIFO
    hold_issue(1);
    steps(4);
    for (int n = 0; n <= CNP_DEPTH && n <= CNP_DEPTH - ROOM_FREE + 4; n++) begin
      if (n > 0) push_cnp(first + n - 1);
      steps(4);
      if (cnp_room !== (CNP_DEPTH - n >= ROOM_FREE))
        fail($sformatf(
             "cnp_room_o %b with %0d CNPs waiting, room needs %0d free of %0d",
             cnp_room,
             n,
             ROOM_FREE,
             CNP_DEPTH
             ));
    end
    hold_issue(0);
    settle(30);

    // A side queue that is not taken stops issue
    for (int which = 0; which < 3; which++) begin
      hold_rate  = (which == 0);
      hold_arm   = (which == 1);
      hold_epoch = (which == 2);
      steps(2);
      count = records;
      for (int i = 0; i < 40; i++) begin
        push_cnp(first + 16 + i);
        step();
      end
      steps(100);
      count = int'(records) - count;
      if (count > side_stall_records) side_stall_records = count;
      if (count > SIDE_DEPTH || count < 1)
        fail($sformatf(
             "%0d CNPs applied while %s was not taken, queue depth %0d",
             count,
             which == 0 ? "rate_o" : which == 1 ? "arm_o" : "epoch_o",
             SIDE_DEPTH
             ));
      hold_rate  = 0;
      hold_arm   = 0;
      hold_epoch = 0;
      settle(30);
    end
    resolve_all("order");
  endtask

  // Random traffic in rounds, with commits and settled checks
  task automatic run_random(input bit many, input int rounds);
    vg_class_param_t p;
    int qps;
    for (int c = 0; c < NUM_TC; c++) set_class(c, random_class(c));
    qps = many ? NUM_QP : ((NUM_QP < 6) ? NUM_QP : 6);
    create_qps(0, qps, NUM_TC);
    for (int i = 0; i < qps; i++) pool.push_back(i);
    if (!many && NUM_QP > 200) begin
      pool.push_back(200);
      pool.push_back(201);
    end
    p_bad_qpn = (NUM_QP < (1 << QPN_W)) ? 2 : 0;

    for (int round = 0; round < rounds; round++) begin
      p_cnp = many ? 10 + below(50) : 10 + below(40);
      p_cfg = below(30);
      p_byte = 10 + below(60);
      p_timer = 10 + below(60);
      p_cd = many ? 2 : 15;
      p_ready = (round % 3 == 0) ? 100 : 60 + below(40);
      p_stale = below(20);
      p_jump = below(3);
      now_step = 1 + below(8);
      gen_enable = 1'b1;
      for (int part = 0; part < 4; part++) begin
        steps(200 + below(600));
        if (chance(60)) commit(1);
      end
      if (round % 4 == 3 || round == rounds - 1) begin
        settle(40);
        resolve_all($sformatf("round %0d", round));
        // Activeness changes only here, with nothing waiting
        if (chance(50)) begin
          p = prm_model[5];
          p.mode = (p.mode == MODE_DCQCN) ? MODE_STATIC : MODE_DCQCN;
          drain_req <= 1'b1;
          steps(3);
          set_class(5, p);
          drain_req <= 1'b0;
          step();
        end
      end
    end
    gen_enable = 1'b0;
  endtask

  // CNPs every cycle: distinct QPs, with commits, then one QP
  task automatic run_storm();
    vg_class_param_t p;
    int qps;
    int first_cycle;
    int start_records;
    int last_qp0;
    int gap;
    int state;
    int commits;
    commits = 0;
    p = CLASS_PARAM_RESET;
    p.k_us = 4000;
    p.t_us = 4000;
    for (int c = 0; c < NUM_TC; c++) set_class(c, p);
    qps = (NUM_QP >= 256) ? 256 : NUM_QP;
    create_qps(0, qps, 0);

    if (qps >= RX_SPACING) begin
      for (int i = 0; i < 4000; i++) begin
        push_cnp(i % qps);
        step();
        if (i == 500) begin
          first_cycle   = cycle;
          start_records = int'(records);
        end
        if (i == 3500) begin
          storm_cycles  = cycle - first_cycle;
          storm_records = int'(records) - start_records;
        end
      end
      settle(30);
      resolve_all("distinct-QP storm");
      if (seen_overflow != 0)
        fail($sformatf("%0d CNPs dropped at one per cycle for distinct QPs", seen_overflow));
      if (storm_records != storm_cycles)
        fail($sformatf(
             "%0d CNPs applied in %0d cycles for distinct QPs", storm_records, storm_cycles));

      // Repeated commits under the same load. At one CNP per cycle a drain's backlog never
      // clears, so later commits wait for room; with one free cycle in eight they go through.
      for (int pass = 0; pass < 2; pass++) begin
        state   = 0;
        commits = 0;
        for (int i = 0; i < 3000; i++) begin
          if (pass == 0 || i % 8 != 7) push_cnp(i % qps);
          if (i % 300 == 100 && state == 0) state = 1;
          if (state == 1 && cnp_room) begin
            drain_req <= 1'b1;
            state = 2;
          end else if (state == 2 && drain_req && drained) begin
            drain_req <= 1'b0;
            state = 0;
            commits++;
          end
          step();
        end
        drain_req <= 1'b0;
        settle(30);
        resolve_all("distinct-QP storm with commits");
        if (seen_overflow != 0) fail($sformatf("%0d CNPs dropped around commits", seen_overflow));
        if (commits < ((pass == 0) ? 1 : 9))
          fail($sformatf("only %0d commits completed under the storm", commits));
        storm_commits[pass] = commits;
      end
    end

    // One QP every cycle overflows the FIFO
    last_qp0 = -1;
    rec_log.delete();
    for (int i = 0; i < 400; i++) begin
      push_cnp(0);
      step();
    end
    settle(30);
    foreach (rec_log[i]) begin
      if (rec_log[i].qpn == 0 && rec_log[i].kind == K_CNP) begin
        if (last_qp0 >= 0) begin
          gap = int'(rec_log[i].cycle) - last_qp0;
          if (gap < same_qp_gap_min) same_qp_gap_min = gap;
          if (gap > same_qp_gap_max) same_qp_gap_max = gap;
        end
        last_qp0 = int'(rec_log[i].cycle);
      end
    end
    if (same_qp_gap_max != SPACING || same_qp_gap_min != SPACING)
      fail($sformatf(
           "CNPs of one QP applied %0d to %0d cycles apart, expected exactly %0d",
           same_qp_gap_min,
           same_qp_gap_max,
           SPACING
           ));
    resolve_all("same-QP storm");
    if (seen_overflow == 0) fail("same-QP CNPs every cycle never overflowed the CNP FIFO");
  endtask

  // Timer events behind a stream of higher-priority events: first one QP that always has a
  // byte event waiting, then CNPs in every cycle for distinct QPs
  localparam int TIMER_WAIT_LIMIT = 24 + 4 + READ_TO_WRITE;
  localparam int TIMER_PATIENT_GAP = 1024 + 16;
  int patient_gap = -1;
  int patient_timers = 0;
  int timer_wait_worst[2] = '{-1, -1};
  int timer_wait_count[2] = '{0, 0};

  task automatic note_timer_waits(input int which, input int pushed[int]);
    int found[int];
    int wait_cycles;
    foreach (rec_log[i]) begin
      if (rec_log[i].kind == K_TIMER && pushed.exists(
              int'(rec_log[i].qpn)
          ) && !found.exists(
              int'(rec_log[i].qpn)
          )) begin
        found[int'(rec_log[i].qpn)] = 1;
        wait_cycles = int'(rec_log[i].cycle) - pushed[int'(rec_log[i].qpn)];
        timer_wait_count[which]++;
        if (wait_cycles > timer_wait_worst[which]) timer_wait_worst[which] = wait_cycles;
        if (wait_cycles > TIMER_WAIT_LIMIT)
          fail($sformatf(
               "timer event of QP %0d applied %0d cycles after it was sent, the limit is %0d",
               rec_log[i].qpn,
               wait_cycles,
               TIMER_WAIT_LIMIT
               ));
      end
    end
    foreach (pushed[qpn])
      if (!found.exists(qpn)) fail($sformatf("timer event of QP %0d never applied", qpn));
  endtask

  task automatic run_timer_starve();
    vg_class_param_t p;
    int first;
    int pushed[int];
    int victim;
    p = CLASS_PARAM_RESET;
    p.k_us = 3;
    p.t_us = 3;
    set_class(0, p);
    first = 1;
    create_qps(first, 96, 0);

    // One QP with a byte event always waiting, issued every third cycle
    rec_log.delete();
    for (int i = 0; i < 3000; i++) begin
      while (byte_tx.size() < 2) push_byte(first, model[first].epoch);
      if (i == 30) begin
        push_timer(first, model[first].gen);
        pushed[first] = cycle;
      end
      step();
    end
    settle(30);
    note_timer_waits(0, pushed);

    // CNPs in every cycle for 64 QPs in turn, and a timer event for another QP now and then
    if (NUM_QP >= 96) begin
      pushed.delete();
      rec_log.delete();
      for (int i = 0; i < 2000; i++) begin
        push_cnp(first + i % 64, 0);
        if (i % 100 == 50) begin
          victim = first + 64 + (i / 100);
          push_timer(victim, model[victim].gen);
          pushed[victim] = cycle;
        end
        step();
      end
      settle(30);
      note_timer_waits(1, pushed);

      // The same for 8,000 cycles with a timer event always waiting. Once the CNP FIFO is half
      // full, timer events go once in 1,025 cycles, and no CNP may be dropped.
      rec_log.delete();
      for (int i = 0; i < 8000; i++) begin
        push_cnp(first + i % 64, 0);
        if (timer_tx.size() < 2) begin
          victim = first + 64 + int'(below(32));
          push_timer(victim, model[victim].gen);
        end
        step();
      end
      settle(30);
      patient_gap = 0;
      patient_timers = 0;
      begin
        int last;
        last = -1;
        foreach (rec_log[i]) begin
          if (rec_log[i].kind != K_TIMER) continue;
          patient_timers++;
          if (last >= 0 && int'(rec_log[i].cycle) - last > patient_gap)
            patient_gap = int'(rec_log[i].cycle) - last;
          last = int'(rec_log[i].cycle);
        end
      end
      if (patient_gap > TIMER_PATIENT_GAP)
        fail($sformatf(
             "timer events %0d cycles apart behind CNPs in every cycle, the limit is %0d",
             patient_gap,
             TIMER_PATIENT_GAP
             ));
      if (seen_overflow != 0)
        fail($sformatf("%0d CNPs dropped for timer events in 8,000 cycles", seen_overflow));
    end
    resolve_all("timer starvation");
  endtask

  // Byte events held behind CNPs in every cycle. The stream covers 16 QPs in turn, so each of
  // them gets a CNP every 16 cycles and exactly 16 over the stream, and a byte event sent
  // ahead of the stream must never be applied after a CNP of its QP.
  localparam int BYTE_ISSUE_LIMIT = 9;
  localparam int BYTE_WAIT_LIMIT = 4 + READ_TO_WRITE;
  localparam int BYTE_STREAM_QPS = 16;
  localparam int BYTE_LINE = 18;
  localparam int BYTE_ALIAS_CNPS = 16;
  int byte_wait_worst[3] = '{-1, -1, -1};
  int byte_wait_count[3] = '{0, 0, 0};

  task automatic byte_wait_pass(input int which, input int first, input int qpns[]);
    int push_cycle;
    int resolved[int];
    bit seen[int];
    int byte_cycle;
    int wait_cycles;
    int limit;
    int cnps_before;
    rec_log.delete();
    foreach (qpns[k]) push_byte(qpns[k], model[qpns[k]].epoch);
    push_cycle = cycle;
    for (int i = 0; i < BYTE_STREAM_QPS * 16; i++) begin
      push_cnp(first + i % BYTE_STREAM_QPS, 0);
      step();
      foreach (qpns[k]) begin
        if (pending[qpns[k]*4+K_BYTE].size() > 0) seen[qpns[k]] = 1'b1;
        else if (seen.exists(qpns[k]) && !resolved.exists(qpns[k])) resolved[qpns[k]] = cycle;
      end
    end
    settle(30);

    foreach (qpns[k]) begin
      byte_cycle = -1;
      foreach (rec_log[i])
      if (int'(rec_log[i].qpn) == qpns[k] && rec_log[i].kind == K_BYTE)
        byte_cycle = rec_log[i].cycle;
      cnps_before = 0;
      foreach (rec_log[i])
      if (byte_cycle >= 0 && int'(rec_log[i].qpn) == qpns[k] && rec_log[i].kind == K_CNP &&
          int'(rec_log[i].cycle) < byte_cycle)
        cnps_before++;
      if (cnps_before > 0)
        fail($sformatf(
             "byte event of QP %0d sent before the stream applied in cycle %0d, after %0d CNPs of its QP",
             qpns[k],
             byte_cycle,
             cnps_before
             ));
      limit = (k + 1) * BYTE_ISSUE_LIMIT + BYTE_WAIT_LIMIT;
      if (!resolved.exists(qpns[k])) begin
        fail($sformatf("byte event of QP %0d still waiting at the end of the stream", qpns[k]));
        continue;
      end
      wait_cycles = resolved[qpns[k]] - push_cycle;
      byte_wait_count[which]++;
      if (wait_cycles > byte_wait_worst[which]) byte_wait_worst[which] = wait_cycles;
      if (wait_cycles > limit)
        fail($sformatf(
             "byte event of QP %0d, %0d in line, left the pipeline %0d cycles after it was sent, the limit is %0d",
             qpns[k],
             k + 1,
             wait_cycles,
             limit
             ));
    end
  endtask

  // A byte event at the end of a full line while its QP's CNPs, queued behind a held issue,
  // are applied. Each CNP moves the QP's epoch, so the event must be discarded, never applied
  // after them.
  task automatic byte_alias_pass(input int first);
    int target;
    int cnps;
    int bytes;
    int cnps_before;
    target = first + BYTE_LINE;
    hold_issue(1);
    rec_log.delete();
    for (int k = 0; k < BYTE_LINE - 1; k++) push_byte(first + k, model[first+k].epoch);
    push_byte(target, model[target].epoch);
    for (int i = 0; i < BYTE_ALIAS_CNPS * RX_SPACING; i++) begin
      case (i % RX_SPACING)
        0: push_cnp(target, 0);
        1: push_cnp(target + 1, 0);
        2: push_cnp(target + 2, 0);
        default: ;
      endcase
      step();
    end
    hold_issue(0);
    settle(40);

    cnps = 0;
    bytes = 0;
    cnps_before = 0;
    foreach (rec_log[i]) begin
      if (int'(rec_log[i].qpn) != target) continue;
      if (rec_log[i].kind == K_CNP) cnps++;
      if (rec_log[i].kind == K_BYTE) begin
        bytes++;
        cnps_before = cnps;
      end
    end
    if (cnps != BYTE_ALIAS_CNPS)
      fail($sformatf("QP %0d got %0d of its %0d CNPs", target, cnps, BYTE_ALIAS_CNPS));
    if (bytes > 0 && cnps_before > 0)
      fail($sformatf("byte event of QP %0d applied after %0d CNPs of its QP", target, cnps_before));
    else
      $display(
          "byte event of QP %0d behind %0d others: %0d records, %0d CNPs of its QP before it",
          target,
          BYTE_LINE - 1,
          bytes,
          cnps_before
      );
  endtask

  task automatic run_byte_wait();
    vg_class_param_t p;
    int first;
    int line[];
    int qpns[];
    kind_e kinds[];
    int offsets[];
    p = CLASS_PARAM_RESET;
    p.k_us = 4000;
    p.t_us = 4000;
    set_class(0, p);
    first = 1;
    create_qps(first, BYTE_STREAM_QPS + 2, 0);

    // After four open cycles behind CNPs of other QPs the byte event goes ahead of the CNP and
    // config events of its own QP
    hold_issue(1);
    for (int i = 1; i <= 4; i++) push_cnp(first + i, 0);
    push_cnp(first, 0);
    push_cfg(first, CFG_CTX_READ);
    push_byte(first, model[first].epoch);
    steps(8);
    rec_log.delete();
    hold_issue(0);
    settle(20);
    qpns = '{first + 1, first + 2, first + 3, first + 4, first, first, first};
    kinds = '{K_CNP, K_CNP, K_CNP, K_CNP, K_BYTE, K_CNP, K_CFG};
    offsets = '{0, 1, 2, 3, 4, 7, 10};
    expect_sequence("urgent byte event ahead of its QP's CNP and config", qpns, kinds, offsets);

    // One byte event whose QP gets its first CNP 15 cycles into the stream
    byte_wait_pass(0, first, '{first + 15});

    // Six in line, the last one's QP getting its first CNP 10 cycles in
    byte_wait_pass(1, first,
                   '{first + 15, first + 14, first + 13, first + 12, first + 11, first + 10});

    // As many in line as the byte counter's queue and the byte input hold, the first two for
    // QPs outside the stream
    line = new[BYTE_LINE];
    foreach (line[k]) line[k] = (k < 2) ? first + BYTE_STREAM_QPS + k : first + BYTE_LINE - 1 - k;
    byte_wait_pass(2, first, line);

    // A full line ahead of a byte event whose QP gets 16 CNPs meanwhile
    create_qps(first + BYTE_LINE, 3, 0);
    byte_alias_pass(first);
    if (seen_overflow != 0) fail($sformatf("%0d CNPs dropped behind byte events", seen_overflow));
    resolve_all("byte wait");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("phase=%s", phase)) phase = "random_few";
    if (!$value$plusargs("wd=%s", wd)) wd = ".";
    verbose = $test$plusargs("verbose");
    label   = $sformatf("%s, %0d QPs", phase, NUM_QP);
    void'($urandom(seed));
    trace_fd = $fopen({wd, "/evpipe_trace.txt"}, "w");
    if (trace_fd == 0) begin
      $display("TEST FAILED: cannot write the trace in %s", wd);
      $finish;
    end

    for (int c = 0; c < NUM_TC; c++) begin
      exp_cnp_rx[c] = 0;
      seen_cnp_rx[c] = 0;
      exp_ignored[c] = 0;
      seen_ignored[c] = 0;
      exp_cuts[c] = 0;
      seen_cuts[c] = 0;
      exp_timer[c] = 0;
      seen_timer[c] = 0;
      exp_byte[c] = 0;
      seen_byte[c] = 0;
      prm[c] = CLASS_PARAM_RESET;
      prm_model[c] = CLASS_PARAM_RESET;
    end
    for (int i = 0; i < 4; i++) kind_records[i] = 0;
    for (int i = 0; i < GAP_BINS; i++) gap_hist[i] = 0;
    for (int qpn = 0; qpn < NUM_QP; qpn++) begin
      model[qpn] = '0;
      outstanding[qpn] = 0;
      accepted[qpn] = 0;
      reads[qpn] = 0;
      queued[qpn] = 0;
      locked[qpn] = 1'b0;
      last_cnp[qpn] = -1000;
      last_record[qpn] = -1000;
    end
    now_us = US_W'(rnd());
    for (int i = 0; i < NOW_HISTORY; i++) now_hist[i] = now_us;
    for (int i = 0; i <= READ_TO_WRITE; i++) read_hist[i] = -1;
    rx_valid = 1'b0;
    rx = '0;
    cfg_valid = 1'b0;
    cfg_ev = '0;
    byte_valid = 1'b0;
    byte_ev = '0;
    timer_valid = 1'b0;
    timer_ev = '0;
    drain_req = 1'b0;
    rate_ready = 1'b1;
    arm_ready = 1'b1;
    epoch_ready = 1'b1;
    qpctl_ready = 1'b1;

    // Reset: every valid output low
    repeat (5) begin
      @(negedge clk);
      if (trace_valid !== 1'b0 || rate_valid !== 1'b0 || arm_valid !== 1'b0 ||
          epoch_valid !== 1'b0 || qpctl_valid !== 1'b0 || cfg_rsp_valid !== 1'b0)
        fail("a valid output is not low in reset");
    end
    rst_n = 1'b1;
    while (!ctx_init_done) step();
    steps(4);
    $display("phase %s, %0d QPs, CNP FIFO %0d, side queues %0d, context sweep done at cycle %0d",
             phase, NUM_QP, CNP_DEPTH, SIDE_DEPTH, cycle);

    case (phase)
      "order": begin
        cycle_limit = cycle + 100_000;
        if (NUM_QP < 64) fail("the directed cases need at least 64 QPs");
        else run_order();
      end
      "storm": begin
        cycle_limit = cycle + 100_000;
        run_storm();
      end
      "timer_starve": begin
        cycle_limit = cycle + 100_000;
        run_timer_starve();
      end
      "byte_wait": begin
        cycle_limit = cycle + 100_000;
        run_byte_wait();
      end
      "random_many": begin
        cycle_limit = cycle + 400_000;
        run_random(1, 16);
      end
      default: begin
        cycle_limit = cycle + 400_000;
        run_random(0, 40);
      end
    endcase
    settle(40);
    resolve_all("end");
    $fclose(trace_fd);

    $display(
        "%0d records (CNP %0d, config %0d, byte %0d, timer %0d), %0d responses, %0d side effects, %0d CNPs at rx",
        records, kind_records[K_CNP], kind_records[K_CFG], kind_records[K_BYTE],
        kind_records[K_TIMER], responses, side_seen, rx_cnps);
    $display("discarded: %0d CNPs of absent QPs, %0d CNPs at bad QPNs, %0d CNP overflows",
             seen_not_created, seen_bad_qpn, seen_overflow);
    if (records == 0) fail("no record checked");
    if (min_gap < (1 << 30)) begin
      $display(
          "MEASURED: evpipe %s same-QP record spacing min %0d cycles (%0d at 3, %0d at 4, %0d at 5)",
          label, min_gap, gap_hist[3], gap_hist[4], gap_hist[5]);
    end
    if (worst_latency >= 0) begin
      $display("MEASURED: evpipe %s CNP at rx_i to rate_o %0d cycles (limit %0d)", label,
               worst_latency, LATENCY_LIMIT);
      $display("MEASURED: evpipe %s CNP at rx_i to trace record %0d cycles", label,
               worst_trace_latency);
    end
    if (side_stall_records >= 0)
      $display(
          "MEASURED: evpipe %s events applied while rate_o, arm_o or epoch_o is held at most %0d (side queue depth %0d)",
          label,
          side_stall_records,
          SIDE_DEPTH
      );
    if (worst_drain >= 0)
      $display("MEASURED: evpipe %s drain_req_i to drained_o worst %0d cycles", label, worst_drain);
    if (storm_cycles > 0)
      $display(
          "MEASURED: evpipe %s distinct-QP CNPs applied per cycle %0d/%0d = %.3f",
          label,
          storm_records,
          storm_cycles,
          real'(storm_records) / real'(storm_cycles)
      );
    if (storm_commits[0] >= 0)
      $display(
          "MEASURED: evpipe %s commits completed in 3,000 cycles of distinct-QP CNPs: %0d at every cycle, %0d at 7 of 8",
          label,
          storm_commits[0],
          storm_commits[1]
      );
    if (same_qp_gap_max > 0)
      $display(
          "MEASURED: evpipe %s same-QP CNPs every cycle applied %0d cycles apart, %0d overflows",
          label,
          same_qp_gap_min,
          seen_overflow
      );
    for (int which = 0; which < 2; which++)
    if (timer_wait_count[which] > 0)
      $display(
          "MEASURED: evpipe %s timer event to its record behind %s: worst %0d cycles over %0d events (limit %0d)",
          label,
          (which == 0) ? "a same-QP byte stream" : "CNPs in every cycle",
          timer_wait_worst[which],
          timer_wait_count[which],
          TIMER_WAIT_LIMIT
      );
    if (patient_gap >= 0)
      $display(
          "MEASURED: evpipe %s timer events behind CNPs in every cycle for 8,000 cycles: %0d applied, at most %0d cycles apart (limit %0d), %0d CNP overflows",
          label,
          patient_timers,
          patient_gap,
          TIMER_PATIENT_GAP,
          seen_overflow
      );
    for (int which = 0; which < 3; which++)
    if (byte_wait_count[which] > 0)
      $display(
          "MEASURED: evpipe %s byte event sent to leaving the pipeline behind CNPs in every cycle, %s: worst %0d cycles over %0d events",
          label,
          (which == 0) ? "alone" : (which == 1) ? "six in line" : "18 in line",
          byte_wait_worst[which],
          byte_wait_count[which]
      );
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

