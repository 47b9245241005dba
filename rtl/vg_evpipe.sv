// Read-modify-write pipeline for the reaction-point contexts. Four input FIFOs (CNP, config,
// byte, timer) feed an arbiter that issues one event per cycle, the context is read, brought
// up to date from the events still in flight, and handed to the event rules and the reaction
// datapath. The result is written back, traced and turned into side effects for the reciprocal
// unit, the wheel, byte accounting and the notification point. Two events of one QP are
// issued RPALU_LAT cycles apart, so a result is always ready when the next one needs it.
module vg_evpipe
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type rxmeta_t = vg_rxmeta_t,
    parameter type timer_ev_t = vg_timer_ev_t,
    parameter type byte_ev_t = vg_byte_ev_t,
    parameter type cfg_ev_t = vg_cfg_ev_t,
    parameter type cfg_rsp_t = vg_cfg_rsp_t,
    parameter type ctx_t = vg_rp_ctx_t,
    parameter type rpalu_in_t = vg_rpalu_in_t,
    parameter type rpalu_out_t = vg_rpalu_out_t,
    parameter type rate_upd_t = vg_rate_upd_t,
    parameter type arm_t = vg_arm_t,
    parameter type epoch_wr_t = vg_epoch_wr_t,
    parameter type qp_ctl_t = vg_qp_ctl_t,
    parameter type stat_inc_t = vg_stat_inc_t,
    parameter type trace_t = vg_trace_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Receive metadata, CNP path
    input logic    rx_valid_i,
    input rxmeta_t rx_i,

    // Config events
    input  logic     cfg_valid_i,
    output logic     cfg_ready_o,
    input  cfg_ev_t  cfg_i,
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    // Commit drain
    output logic cnp_room_o,
    input  logic drain_req_i,
    output logic drained_o,

    // Parameters and time
    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input logic            [  US_W-1:0] now_us_i,

    // Timer and byte events
    input  logic      timer_valid_i,
    output logic      timer_ready_o,
    input  timer_ev_t timer_i,
    input  logic      byte_valid_i,
    output logic      byte_ready_o,
    input  byte_ev_t  byte_i,

    // Context store
    output logic             ctx_rd_en_o,
    output logic [QPN_W-1:0] ctx_rd_qpn_o,
    input  ctx_t             ctx_rd_data_i,
    output logic             ctx_wr_en_o,
    output logic [QPN_W-1:0] ctx_wr_qpn_o,
    output ctx_t             ctx_wr_data_o,
    input  logic [  QPN_W:0] sweep_ptr_i,

    // Reaction datapath
    output logic       alu_valid_o,
    output rpalu_in_t  alu_o,
    input  logic       alu_valid_i,
    input  rpalu_out_t alu_i,

    // Side effects
    output logic      rate_valid_o,
    input  logic      rate_ready_i,
    output rate_upd_t rate_o,
    output logic      arm_valid_o,
    input  logic      arm_ready_i,
    output arm_t      arm_o,
    output logic      epoch_valid_o,
    input  logic      epoch_ready_i,
    output epoch_wr_t epoch_o,
    output logic      qpctl_valid_o,
    input  logic      qpctl_ready_i,
    output qp_ctl_t   qpctl_o,

    // Statistics and errors
    output stat_inc_t stat_cnp_rx_o,
    output stat_inc_t stat_cnp_ignored_o,
    output stat_inc_t stat_rate_cuts_o,
    output stat_inc_t stat_timer_o,
    output stat_inc_t stat_byte_o,
    output logic      drop_bad_qpn_o,
    output logic      drop_overflow_o,
    output logic      drop_not_created_o,

    // Event trace
    output logic   trace_valid_o,
    output trace_t trace_o
);

  // Offsets count cycles from arbitration. The context is read at 1, brought up to date at 3,
  // and the rules run at 4 while the datapath starts.
  localparam int unsigned LAT = RPALU_LAT;
  localparam int unsigned OFF_RULES = 4;
  localparam int unsigned OFF_RESULT = OFF_RULES + LAT;
  localparam int unsigned OFF_WB = OFF_RESULT + 1;
  localparam int unsigned HIST_N = 2;
  localparam int unsigned BUSY_N = (LAT > 1) ? LAT - 1 : 1;
  localparam int unsigned FLIGHT_W = $clog2(OFF_WB + 1);
  localparam int unsigned TAG_W = (GEN_W > EPOCH_W) ? GEN_W : EPOCH_W;

  // A drain takes the events in flight, the side queues emptying at one entry per cycle, and
  // a few cycles of handshake with the register block. At the proof size the CNP FIFO is
  // smaller than that, and the whole FIFO is asked for instead.
  localparam int unsigned SIDE_DEPTH = (CFG.side_fifo_depth > 1) ? CFG.side_fifo_depth : 2;
  localparam int unsigned DRAIN_CYCLES = OFF_WB + SIDE_DEPTH + 4;
  localparam int unsigned CNP_ROOM = (DRAIN_CYCLES < CFG.cnp_fifo_depth) ? DRAIN_CYCLES :
      CFG.cnp_fifo_depth;

  // Issued event
  typedef struct packed {
    logic is_cnp;
    logic is_cfg;
    logic is_byte;
    logic is_timer;
    logic [QPN_W-1:0] qpn;
    logic [TAG_W-1:0] tag;
    cfg_ev_t cfg;
  } event_t;

  // Outcome of the rules, carried to write-back
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    vg_rp_op_t op;
    logic cfg;
    logic [US_W-1:0] now_us;
    ctx_t ctx;
    logic [RATE_W-1:0] max_rate;
    logic t_late;
    logic rc_set_changed;
    logic write;
    logic record;
    logic rate_if_changed;
    logic rate_create;
    logic rate_destroy;
    logic arm_nearest;
    logic arm_disarm;
    logic epoch_msg;
    logic qpctl_msg;
    logic [GEN_W-1:0] msg_gen;
    vg_cfg_op_e rsp_op;
    vg_status_e rsp_status;
    logic st_cnp_ignored;
    logic st_rate_cut;
    logic st_timer;
    logic st_byte;
    logic st_not_created;
  } result_t;

  logic issue;
  event_t issue_ev;
  logic pos_valid[1:OFF_RESULT];
  logic [QPN_W-1:0] pos_qpn[1:OFF_RESULT];
  logic [BUSY_N-1:0] busy_valid;
  logic [BUSY_N-1:0][QPN_W-1:0] busy_qpn;
  logic [FLIGHT_W-1:0] in_flight;
  logic side_room;
  logic side_empty;
  result_t rules_res;
  logic exec_valid[1:LAT];
  result_t exec_res[1:LAT];
  result_t last;
  ctx_t result_ctx;
  logic wb_valid;
  result_t wb;

  // Inputs and arbitration

  // A QP stays busy until its result can be forwarded to the rules stage
  always_comb begin
    busy_valid = '0;
    busy_qpn   = '0;
    for (int k = 1; k < LAT; k++) begin
      busy_valid[k-1] = pos_valid[k];
      busy_qpn[k-1]   = pos_qpn[k];
    end
  end

  vg_evpipe_issue #(
      .CFG       (CFG),
      .rxmeta_t  (rxmeta_t),
      .timer_ev_t(timer_ev_t),
      .byte_ev_t (byte_ev_t),
      .cfg_ev_t  (cfg_ev_t),
      .stat_inc_t(stat_inc_t),
      .BUSY_N    (BUSY_N),
      .CNP_ROOM  (CNP_ROOM)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rx_valid_i     (rx_valid_i),
      .rx_i           (rx_i),
      .cfg_valid_i    (cfg_valid_i),
      .cfg_ready_o    (cfg_ready_o),
      .cfg_i          (cfg_i),
      .byte_valid_i   (byte_valid_i),
      .byte_ready_o   (byte_ready_o),
      .byte_i         (byte_i),
      .timer_valid_i  (timer_valid_i),
      .timer_ready_o  (timer_ready_o),
      .timer_i        (timer_i),
      .busy_valid_i   (busy_valid),
      .busy_qpn_i     (busy_qpn),
      .drain_i        (drain_req_i),
      .open_i         (!drain_req_i && side_room),
      .issue_o        (issue),
      .issue_cnp_o    (issue_ev.is_cnp),
      .issue_cfg_o    (issue_ev.is_cfg),
      .issue_byte_o   (issue_ev.is_byte),
      .issue_timer_o  (issue_ev.is_timer),
      .issue_qpn_o    (issue_ev.qpn),
      .issue_tag_o    (issue_ev.tag),
      .issue_cfg_ev_o (issue_ev.cfg),
      .cnp_room_o     (cnp_room_o),
      .stat_cnp_rx_o  (stat_cnp_rx_o),
      .drop_bad_qpn_o (drop_bad_qpn_o),
      .drop_overflow_o(drop_overflow_o)
  );

  // Issue history and events in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k <= OFF_RESULT; k++) begin
        pos_valid[k] <= 1'b0;
      end
      in_flight <= '0;
    end else begin
      pos_valid[1] <= issue;
      for (int k = 2; k <= OFF_RESULT; k++) begin
        pos_valid[k] <= pos_valid[k-1];
      end
      in_flight <= in_flight + FLIGHT_W'(issue) - FLIGHT_W'(wb_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    pos_qpn[1] <= issue_ev.qpn;
    for (int k = 2; k <= OFF_RESULT; k++) begin
      pos_qpn[k] <= pos_qpn[k-1];
    end
  end

  // Context read and forward select

  logic   read_valid;
  event_t read_ev;
  logic   wait_valid;
  event_t wait_ev;
  logic   select_valid;
  event_t select_ev;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid   <= 1'b0;
      wait_valid   <= 1'b0;
      select_valid <= 1'b0;
    end else begin
      read_valid   <= issue;
      wait_valid   <= read_valid;
      select_valid <= wait_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    read_ev   <= issue_ev;
    wait_ev   <= read_ev;
    select_ev <= wait_ev;
  end

  assign ctx_rd_en_o  = read_valid;
  assign ctx_rd_qpn_o = read_ev.qpn;

  // Written-back results kept after the write
  logic hist_valid[1:HIST_N];
  logic [QPN_W-1:0] hist_qpn[1:HIST_N];
  ctx_t hist_ctx[1:HIST_N];

  // The RAM read sees every result written before the read cycle. The write-back register
  // and its history cover the three results written since, newest first. The two youngest
  // results are still in the datapath and are taken in the rules stage instead.
  ctx_t select_ctx;
  logic select_from_result;
  logic select_from_wb;
  logic [TC_W-1:0] select_tc;
  logic [TC_W-1:0] young_tc;

  // Class of the event one datapath latency ahead
  if (LAT > 1) begin : g_young_exec
    assign young_tc = exec_res[LAT-1].ctx.tc;
  end else begin : g_young_rules
    assign young_tc = rules_res.ctx.tc;
  end

  always_comb begin
    select_ctx = ctx_rd_data_i;
    for (int k = HIST_N; k >= 1; k--) begin
      if (hist_valid[k] && (hist_qpn[k] == select_ev.qpn)) begin
        select_ctx = hist_ctx[k];
      end
    end
    if (wb_valid && (wb.qpn == select_ev.qpn)) begin
      select_ctx = wb.ctx;
    end
    select_from_result = pos_valid[OFF_RESULT-1] && (pos_qpn[OFF_RESULT-1] == select_ev.qpn);
    select_from_wb = pos_valid[OFF_RESULT] && (pos_qpn[OFF_RESULT] == select_ev.qpn);

    // Class parameters are looked up here, so the rules stage starts from a register
    select_tc = select_ctx.tc;
    if (select_from_wb) begin
      select_tc = last.ctx.tc;
    end
    if (select_from_result) begin
      select_tc = young_tc;
    end
    if (select_ev.is_cfg && (select_ev.cfg.op == CFG_CREATE)) begin
      select_tc = select_ev.cfg.tc;
    end
  end

  logic rules_valid;
  event_t rules_ev;
  ctx_t rules_ctx;
  logic rules_from_result;
  logic rules_from_wb;
  vg_class_param_t rules_prm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rules_valid       <= 1'b0;
      rules_from_result <= 1'b0;
      rules_from_wb     <= 1'b0;
    end else begin
      rules_valid       <= select_valid;
      rules_from_result <= select_valid && select_from_result;
      rules_from_wb     <= select_valid && select_from_wb;
    end
  end

  always_ff @(posedge clk_i) begin
    rules_ev  <= select_ev;
    rules_ctx <= select_ctx;
    rules_prm <= prm_i[select_tc];
  end

  // Event rules and datapath operands

  ctx_t cur;
  ctx_t rules_next;
  vg_rp_op_t rules_op;
  logic rules_t_late;
  logic rules_rc_set_changed;
  logic rules_write;
  logic rules_record;
  logic rules_rate_if_changed;
  logic rules_rate_create;
  logic rules_rate_destroy;
  logic rules_arm_nearest;
  logic rules_arm_disarm;
  logic rules_epoch_msg;
  logic rules_qpctl_msg;
  vg_status_e rules_status;
  logic rules_st_cnp_ignored;
  logic rules_st_rate_cut;
  logic rules_st_timer;
  logic rules_st_byte;
  logic rules_st_not_created;

  // The youngest result comes straight from the datapath output in this cycle
  assign cur = rules_from_result ? result_ctx : (rules_from_wb ? wb.ctx : rules_ctx);

  vg_evpipe_rules #(
      .cfg_ev_t(cfg_ev_t),
      .ctx_t   (ctx_t)
  ) u_rules (
      .is_cnp_i         (rules_ev.is_cnp),
      .is_cfg_i         (rules_ev.is_cfg),
      .is_byte_i        (rules_ev.is_byte),
      .is_timer_i       (rules_ev.is_timer),
      .tag_i            (rules_ev.tag),
      .cfg_i            (rules_ev.cfg),
      .ctx_i            (cur),
      .prm_i            (rules_prm),
      .now_us_i         (now_us_i),
      .op_o             (rules_op),
      .ctx_o            (rules_next),
      .t_late_o         (rules_t_late),
      .rc_set_changed_o (rules_rc_set_changed),
      .write_o          (rules_write),
      .record_o         (rules_record),
      .rate_if_changed_o(rules_rate_if_changed),
      .rate_create_o    (rules_rate_create),
      .rate_destroy_o   (rules_rate_destroy),
      .arm_nearest_o    (rules_arm_nearest),
      .arm_disarm_o     (rules_arm_disarm),
      .epoch_msg_o      (rules_epoch_msg),
      .qpctl_msg_o      (rules_qpctl_msg),
      .status_o         (rules_status),
      .st_cnp_ignored_o (rules_st_cnp_ignored),
      .st_rate_cut_o    (rules_st_rate_cut),
      .st_timer_o       (rules_st_timer),
      .st_byte_o        (rules_st_byte),
      .st_not_created_o (rules_st_not_created)
  );

  always_comb begin
    rules_res                 = '0;
    rules_res.qpn             = rules_ev.qpn;
    rules_res.op              = rules_op;
    rules_res.cfg             = rules_ev.is_cfg;
    rules_res.now_us          = now_us_i;
    rules_res.ctx             = rules_next;
    rules_res.max_rate        = rules_prm.max_rate;
    rules_res.t_late          = rules_t_late;
    rules_res.rc_set_changed  = rules_rc_set_changed;
    rules_res.write           = rules_write;
    rules_res.record          = rules_record;
    rules_res.rate_if_changed = rules_rate_if_changed;
    rules_res.rate_create     = rules_rate_create;
    rules_res.rate_destroy    = rules_rate_destroy;
    rules_res.arm_nearest     = rules_arm_nearest;
    rules_res.arm_disarm      = rules_arm_disarm;
    rules_res.epoch_msg       = rules_epoch_msg;
    rules_res.qpctl_msg       = rules_qpctl_msg;
    rules_res.msg_gen         = cur.gen;
    rules_res.rsp_op          = rules_ev.cfg.op;
    rules_res.rsp_status      = rules_status;
    rules_res.st_cnp_ignored  = rules_st_cnp_ignored;
    rules_res.st_rate_cut     = rules_st_rate_cut;
    rules_res.st_timer        = rules_st_timer;
    rules_res.st_byte         = rules_st_byte;
    rules_res.st_not_created  = rules_st_not_created;
  end

  always_comb begin
    alu_o          = '0;
    alu_o.op       = rules_op;
    alu_o.rc       = cur.rc;
    alu_o.rt       = cur.rt;
    alu_o.rc_frac  = cur.rc_frac;
    alu_o.rt_frac  = cur.rt_frac;
    alu_o.alpha    = cur.alpha;
    alu_o.tstage   = cur.tstage;
    alu_o.bstage   = cur.bstage;
    alu_o.inc_flag = cur.inc_flag;
    alu_o.prm      = rules_prm;
  end

  assign alu_valid_o = rules_valid && (rules_op != '0);

  // Datapath wait and result

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k <= LAT; k++) begin
        exec_valid[k] <= 1'b0;
      end
    end else begin
      exec_valid[1] <= rules_valid;
      for (int k = 2; k <= LAT; k++) begin
        exec_valid[k] <= exec_valid[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    exec_res[1] <= rules_res;
    for (int k = 2; k <= LAT; k++) begin
      exec_res[k] <= exec_res[k-1];
    end
  end

  // The rate timer stays armed after an increase only below the class maximum. This compare
  // also reaches the rules stage when a timer event of the same QP follows at the minimum
  // spacing, and is the one late input there.
  result_t result;
  logic last_alu;
  logic result_rc_changed;

  assign last = exec_res[LAT];
  assign last_alu = exec_valid[LAT] && (last.op != '0);

  always_comb begin
    result_ctx = last.ctx;
    if (last_alu) begin
      result_ctx.rc       = alu_i.rc;
      result_ctx.rt       = alu_i.rt;
      result_ctx.rc_frac  = alu_i.rc_frac;
      result_ctx.rt_frac  = alu_i.rt_frac;
      result_ctx.alpha    = alu_i.alpha;
      result_ctx.tstage   = alu_i.tstage;
      result_ctx.bstage   = alu_i.bstage;
      result_ctx.inc_flag = alu_i.inc_flag;
    end
    if (last.t_late) begin
      result_ctx.t_armed = (alu_i.rc < last.max_rate);
    end
    result_rc_changed = last_alu ? alu_i.rate_changed : last.rc_set_changed;
    result = last;
    result.ctx = result_ctx;
  end

  // Write-back

  logic wb_rc_changed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid <= 1'b0;
      for (int k = 1; k <= HIST_N; k++) begin
        hist_valid[k] <= 1'b0;
      end
    end else begin
      wb_valid <= exec_valid[LAT];
      hist_valid[1] <= wb_valid;
      for (int k = 2; k <= HIST_N; k++) begin
        hist_valid[k] <= hist_valid[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wb <= result;
    wb_rc_changed <= result_rc_changed;
    hist_qpn[1] <= wb.qpn;
    hist_ctx[1] <= wb.ctx;
    for (int k = 2; k <= HIST_N; k++) begin
      hist_qpn[k] <= hist_qpn[k-1];
      hist_ctx[k] <= hist_ctx[k-1];
    end
  end

  assign ctx_wr_en_o   = wb_valid && wb.write;
  assign ctx_wr_qpn_o  = wb.qpn;
  assign ctx_wr_data_o = wb.ctx;

  // Trace and config response
  always_comb begin
    trace_o          = '0;
    trace_o.op       = wb.op;
    trace_o.cfg      = wb.cfg;
    trace_o.qpn      = wb.qpn;
    trace_o.now_us   = wb.now_us;
    trace_o.ctx      = wb.ctx;

    cfg_rsp_o        = '0;
    cfg_rsp_o.op     = wb.rsp_op;
    cfg_rsp_o.qpn    = wb.qpn;
    cfg_rsp_o.status = wb.rsp_status;
    cfg_rsp_o.ctx    = wb.ctx;
  end

  assign trace_valid_o   = wb_valid && wb.record;
  assign cfg_rsp_valid_o = wb_valid && wb.cfg;

  // Statistics
  function automatic stat_inc_t count_one(input logic valid, input logic [TC_W-1:0] tc);
    stat_inc_t inc;
    inc        = '0;
    inc.valid  = valid;
    inc.tc     = tc;
    inc.amount = BYTES_W'(1);
    return inc;
  endfunction

  assign stat_cnp_ignored_o = count_one(wb_valid && wb.st_cnp_ignored, wb.ctx.tc);
  assign stat_rate_cuts_o = count_one(wb_valid && wb.st_rate_cut, wb.ctx.tc);
  assign stat_timer_o = count_one(wb_valid && wb.st_timer, wb.ctx.tc);
  assign stat_byte_o = count_one(wb_valid && wb.st_byte, wb.ctx.tc);
  assign drop_not_created_o = wb_valid && wb.st_not_created;

  // Side effects

  logic rate_push;
  rate_upd_t rate_msg;
  logic arm_push;
  arm_t arm_msg;
  logic epoch_push;
  epoch_wr_t epoch_msg;
  logic qpctl_push;
  qp_ctl_t qpctl_msg;
  logic k_first;

  // Of two armed deadlines the wheel gets the earlier one
  assign k_first = ((wb.ctx.t_deadline - wb.ctx.k_deadline) & (DL_W'(1) << (DL_W - 1))) == '0;

  always_comb begin
    rate_msg      = '0;
    rate_msg.op   = RU_RATE;
    rate_msg.qpn  = wb.qpn;
    rate_msg.tc   = wb.ctx.tc;
    rate_msg.gen  = wb.msg_gen;
    rate_msg.rate = wb.ctx.rc;
    if (wb.rate_create) begin
      rate_msg.op   = RU_CREATE;
      rate_msg.rate = wb.max_rate;
    end
    if (wb.rate_destroy) begin
      rate_msg.op   = RU_DESTROY;
      rate_msg.rate = '0;
    end
    rate_push = wb_valid &&
        (wb.rate_create || wb.rate_destroy || (wb.rate_if_changed && wb_rc_changed));

    arm_msg = '0;
    arm_msg.qpn = wb.qpn;
    arm_msg.gen = wb.msg_gen;
    arm_msg.disarm = wb.arm_disarm || !(wb.ctx.k_armed || wb.ctx.t_armed);
    if (wb.ctx.k_armed && (!wb.ctx.t_armed || k_first)) begin
      arm_msg.deadline = wb.ctx.k_deadline;
    end else if (wb.ctx.t_armed) begin
      arm_msg.deadline = wb.ctx.t_deadline;
    end
    arm_push          = wb_valid && (wb.arm_nearest || wb.arm_disarm);

    epoch_msg         = '0;
    epoch_msg.qpn     = wb.qpn;
    epoch_msg.created = wb.ctx.created;
    epoch_msg.tc      = wb.ctx.tc;
    epoch_msg.epoch   = wb.ctx.epoch;
    epoch_push        = wb_valid && wb.epoch_msg;

    qpctl_msg         = '0;
    qpctl_msg.create  = wb.ctx.created;
    qpctl_msg.qpn     = wb.qpn;
    qpctl_msg.tc      = wb.ctx.tc;
    qpctl_push        = wb_valid && wb.qpctl_msg;
  end

  vg_evpipe_side #(
      .CFG       (CFG),
      .rate_upd_t(rate_upd_t),
      .arm_t     (arm_t),
      .epoch_wr_t(epoch_wr_t),
      .qp_ctl_t  (qp_ctl_t),
      .FLIGHT_W  (FLIGHT_W)
  ) u_side (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rate_push_i  (rate_push),
      .rate_i       (rate_msg),
      .arm_push_i   (arm_push),
      .arm_i        (arm_msg),
      .epoch_push_i (epoch_push),
      .epoch_i      (epoch_msg),
      .qpctl_push_i (qpctl_push),
      .qpctl_i      (qpctl_msg),
      .in_flight_i  (in_flight),
      .room_o       (side_room),
      .empty_o      (side_empty),
      .rate_valid_o (rate_valid_o),
      .rate_ready_i (rate_ready_i),
      .rate_o       (rate_o),
      .arm_valid_o  (arm_valid_o),
      .arm_ready_i  (arm_ready_i),
      .arm_o        (arm_o),
      .epoch_valid_o(epoch_valid_o),
      .epoch_ready_i(epoch_ready_i),
      .epoch_o      (epoch_o),
      .qpctl_valid_o(qpctl_valid_o),
      .qpctl_ready_i(qpctl_ready_i),
      .qpctl_o      (qpctl_o)
  );

  // Commit drain
  assign drained_o = drain_req_i && (in_flight == '0) && side_empty;

  // Fields left unread outside the checks
  logic unused_inputs;
  assign unused_inputs = ^{sweep_ptr_i, alu_valid_i, wb.t_late, wb.rc_set_changed};

  // Checks

`ifndef SYNTHESIS
  property p_alu_return;
    @(posedge clk_i) disable iff (!rst_ni) alu_valid_i == last_alu;
  endproperty
  assert property (p_alu_return)
  else $error("vg_evpipe: datapath result out of step");

  property p_alu_rate_changed;
    @(posedge clk_i) disable iff (!rst_ni)
      alu_valid_i |-> (alu_i.rate_changed == (alu_i.rc != last.ctx.rc));
  endproperty
  assert property (p_alu_rate_changed)
  else $error("vg_evpipe: datapath rate_changed disagrees with rc");

  for (genvar k = 1; k < LAT; k++) begin : g_spacing
    property p_spacing;
      @(posedge clk_i) disable iff (!rst_ni)
        issue |-> !(pos_valid[k] && (pos_qpn[k] == issue_ev.qpn));
    endproperty
    assert property (p_spacing)
    else $error("vg_evpipe: events of one QP issued inside the datapath latency");
  end

  property p_drain_quiet;
    @(posedge clk_i) disable iff (!rst_ni) drain_req_i |-> !issue;
  endproperty
  assert property (p_drain_quiet)
  else $error("vg_evpipe: issue during a drain");

  property p_flight_bound;
    @(posedge clk_i) disable iff (!rst_ni) in_flight <= FLIGHT_W'(OFF_WB);
  endproperty
  assert property (p_flight_bound)
  else $error("vg_evpipe: in-flight count out of range");

  property p_one_kind;
    @(posedge clk_i) disable iff (!rst_ni) rules_valid |-> $onehot(
        {rules_ev.is_cnp, rules_ev.is_cfg, rules_ev.is_byte, rules_ev.is_timer}
    );
  endproperty
  assert property (p_one_kind)
  else $error("vg_evpipe: event of no single kind");

  property p_create_swept;
    @(posedge clk_i) disable iff (!rst_ni)
      (issue && issue_ev.is_cfg && (issue_ev.cfg.op == CFG_CREATE)) |->
      ({1'b0, issue_ev.qpn} < sweep_ptr_i);
  endproperty
  assert property (p_create_swept)
  else $error("vg_evpipe: create ahead of the context sweep");

  // Only a decay to zero, an increase to the class maximum or a destroy stops a timer
  property p_timers_kept;
    @(posedge clk_i) disable iff (!rst_ni)
      (rules_valid && (rules_ev.is_timer || rules_ev.is_byte)) |->
      ((!cur.k_armed || rules_next.k_armed || rules_op.alpha_decay) &&
       (!cur.t_armed || rules_next.t_armed));
  endproperty
  assert property (p_timers_kept)
  else $error("vg_evpipe: timer or byte event stopped a timer it did not apply");

  property p_wb_known;
    @(posedge clk_i) disable iff (!rst_ni) wb_valid |-> !$isunknown(
        wb.ctx
    );
  endproperty
  assert property (p_wb_known)
  else $error("vg_evpipe: unknown context at write-back");
`endif

endmodule
