// Formal harness for the event pipeline with its context store and reaction datapath
module fv_evpipe
  import vg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rx_valid_i,
    input vg_rxmeta_t rx_i,
    input logic cfg_valid_i,
    input vg_cfg_ev_t cfg_i,
    input logic timer_valid_i,
    input vg_timer_ev_t timer_i,
    input logic byte_valid_i,
    input vg_byte_ev_t byte_i,
    input logic [US_W-1:0] now_us_i,
    input vg_rpalu_out_t alu_any_i
);

  localparam vg_cfg_t CFG = VG_CFG_PROOF;
  localparam int unsigned NQ = CFG.num_qp;
  localparam int unsigned QW = $clog2(NQ);

  // Issue bounds in counted cycles (Event pipeline and context store, Latency), and the fixed
  // time from issue to write-back. The wait counts stop at 63, beyond any wait within the
  // proof's depth, which keeps the solver's work down.
  localparam int unsigned WAIT_W = 6;
  localparam int unsigned COMMIT = 8;
  localparam int unsigned CNP_BOUND = 3 * CFG.cnp_fifo_depth;
  localparam int unsigned CFG_BOUND = 6;
  localparam int unsigned BYTE_BOUND = 14;
  localparam int unsigned TIMER_BOUND = 22;
  localparam int unsigned TIMER_PATIENT_BOUND = 2054;

  // Every class in DCQCN mode with RP enabled
  vg_class_param_t [NUM_TC-1:0] prm;

  for (genvar c = 0; c < NUM_TC; c++) begin : g_param
    assign prm[c] = CLASS_PARAM_RESET;
  end

  // Unit outputs
  logic cfg_ready;
  logic cfg_rsp_valid;
  vg_cfg_rsp_t cfg_rsp;
  logic cnp_room;
  logic drained;
  logic timer_ready;
  logic byte_ready;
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
  vg_rate_upd_t rate_upd;
  logic arm_valid;
  vg_arm_t arm;
  logic epoch_valid;
  vg_epoch_wr_t epoch_wr;
  logic qpctl_valid;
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
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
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
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rx_valid_i        (rx_valid_i),
      .rx_i              (rx_i),
      .cfg_valid_i       (cfg_valid_i),
      .cfg_ready_o       (cfg_ready),
      .cfg_i             (cfg_i),
      .cfg_rsp_valid_o   (cfg_rsp_valid),
      .cfg_rsp_o         (cfg_rsp),
      .cnp_room_o        (cnp_room),
      .drain_req_i       (1'b0),
      .drained_o         (drained),
      .prm_i             (prm),
      .now_us_i          (now_us_i),
      .timer_valid_i     (timer_valid_i),
      .timer_ready_o     (timer_ready),
      .timer_i           (timer_i),
      .byte_valid_i      (byte_valid_i),
      .byte_ready_o      (byte_ready),
      .byte_i            (byte_i),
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
      .rate_ready_i      (1'b1),
      .rate_o            (rate_upd),
      .arm_valid_o       (arm_valid),
      .arm_ready_i       (1'b1),
      .arm_o             (arm),
      .epoch_valid_o     (epoch_valid),
      .epoch_ready_i     (1'b1),
      .epoch_o           (epoch_wr),
      .qpctl_valid_o     (qpctl_valid),
      .qpctl_ready_i     (1'b1),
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

`ifdef FV_FREE_RPALU
  // Any datapath result at the datapath's own latency, which keeps multipliers out of the
  // proof. Event flow must not depend on the values.
  logic [RPALU_LAT-1:0] alu_valid_pipe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alu_valid_pipe <= '0;
    else alu_valid_pipe <= {alu_valid_pipe[RPALU_LAT-2:0], alu_in_valid};
  end

  assign alu_out_valid = alu_valid_pipe[RPALU_LAT-1];
  assign alu_out = alu_any_i;
`else
  vg_rpalu #(
      .CFG        (CFG),
      .rpalu_in_t (vg_rpalu_in_t),
      .rpalu_out_t(vg_rpalu_out_t)
  ) u_rpalu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (alu_in_valid),
      .in_i       (alu_in),
      .out_valid_o(alu_out_valid),
      .out_o      (alu_out)
  );
`endif

  // Reset in the first cycle, then a cycle count from the end of the context sweep
  logic started = 1'b0;
  logic [7:0] cycle;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb assume (rst_ni == started);

  // Input handshakes
  logic cnp_in;
  logic cfg_in;
  logic timer_in;
  logic byte_in;

  assign cnp_in   = rst_ni && rx_valid_i && rx_i.cnp;
  assign cfg_in   = cfg_valid_i && cfg_ready;
  assign timer_in = timer_valid_i && timer_ready;
  assign byte_in  = byte_valid_i && byte_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle <= '0;
    else if (ctx_init_done && cycle != 8'hff) cycle <= cycle + 8'd1;
  end

  always_ff @(posedge clk_i) begin
    if (started && $past(rst_ni)) begin
      if ($past(cfg_valid_i && !cfg_ready)) assume (cfg_valid_i && cfg_i == $past(cfg_i));
      if ($past(timer_valid_i && !timer_ready)) begin
        assume (timer_valid_i && timer_i == $past(timer_i));
      end
      if ($past(byte_valid_i && !byte_ready)) assume (byte_valid_i && byte_i == $past(byte_i));
      assume (now_us_i == $past(now_us_i));
    end
  end

  // Per-QP view built from the ports: create sent, create answered, CNPs in flight, and the
  // epoch of the latest trace record
  logic [NQ-1:0] create_sent;
  logic [NQ-1:0] live;
  logic [NQ-1:0][3:0] cnp_open;
  logic [NQ-1:0][3:0] byte_open;
  logic [NQ-1:0][EPOCH_W-1:0] epoch_seen;
  logic [NQ-1:0][7:0] last_cnp;

  logic [QW-1:0] rx_q;
  logic [QW-1:0] cfg_q;
  logic [QW-1:0] timer_q;
  logic [QW-1:0] byte_q;
  logic [QW-1:0] trace_q;
  logic [QW-1:0] rsp_q;

  assign rx_q = rx_i.qpn[QW-1:0];
  assign cfg_q = cfg_i.qpn[QW-1:0];
  assign timer_q = timer_i.qpn[QW-1:0];
  assign byte_q = byte_i.qpn[QW-1:0];
  assign trace_q = trace.qpn[QW-1:0];
  assign rsp_q = cfg_rsp.qpn[QW-1:0];

  logic rx_in_range;
  logic [NQ-1:0] creating;

  // The order of a create and another event of its QP in the same cycle is free
  always_comb begin
    creating = '0;
    if (cfg_in && cfg_i.op == CFG_CREATE) creating[cfg_q] = 1'b1;
  end
  logic byte_applies;
  logic timer_applies;
  logic cnp_applies;

  assign rx_in_range   = (rx_i.qpn < QPN_W'(NQ));
  assign cnp_applies   = rx_in_range && live[rx_q];
  assign timer_applies = live[timer_q] && timer_i.gen == '0;
  assign byte_applies  = live[byte_q] && byte_i.epoch == epoch_seen[byte_q];

  // Trace record kinds, with every class active
  logic rec_cfg;
  logic rec_cnp;
  logic rec_byte;
  logic rec_timer;

  assign rec_cfg   = trace_valid && trace.cfg;
  assign rec_cnp   = trace_valid && !trace.cfg && trace.op.cnp;
  assign rec_byte  = trace_valid && !trace.cfg && !trace.op.cnp && trace.op.inc_byte;
  assign rec_timer = trace_valid && !trace.cfg && !trace.op.cnp && !trace.op.inc_byte;

  // Offered load stays within issue capacity, so every event has a latency bound: at most
  // one event accepted in any two cycles, and events of one QP at least RPALU_LAT cycles
  // apart. At the proof size the pipeline issues only while fewer than side_fifo_depth (4)
  // events are in flight, which is about one event every two cycles.
  logic [NQ-1:0][1:0] qp_gap;
  logic [NQ-1:0] qp_accept;

  always_comb begin
    qp_accept = '0;
    if (cnp_in && rx_in_range) qp_accept[rx_q] = 1'b1;
    if (cfg_in) qp_accept[cfg_q] = 1'b1;
    if (timer_in) qp_accept[timer_q] = 1'b1;
    if (byte_in) qp_accept[byte_q] = 1'b1;
  end

  logic accepted_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_last <= 1'b0;
    end else begin
      accepted_last <= cnp_in || cfg_in || timer_in || byte_in;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qp_gap <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (qp_accept[q]) qp_gap[q] <= 2'(RPALU_LAT - 1);
        else if (qp_gap[q] != '0) qp_gap[q] <= qp_gap[q] - 2'd1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (32'(cnp_in) + 32'(cfg_in) + 32'(timer_in) + 32'(byte_in) <= 1);
      assume (!(accepted_last && (cnp_in || cfg_in || timer_in || byte_in)));
      for (int q = 0; q < NQ; q++) begin
        if (qp_accept[q]) assume (qp_gap[q] == '0);
      end
    end
  end

  // Stimulus rules
  always_comb begin
    assume (rx_i.qpn < QPN_W'(2 * NQ));
    if (rst_ni) begin
      // only creates and context reads of QPs in range
      if (cfg_valid_i) begin
        assume (cfg_i.op == CFG_CREATE || cfg_i.op == CFG_CTX_READ);
        assume (cfg_i.qpn < QPN_W'(NQ));
      end

      // no event for a QP whose create is still on its way, and no QPN beyond the table
      // except on the rx port
      if (timer_valid_i) begin
        assume (timer_i.qpn < QPN_W'(NQ));
        assume (live[timer_q] || !(create_sent[timer_q] || creating[timer_q]));
      end
      if (byte_valid_i) begin
        assume (byte_i.qpn < QPN_W'(NQ));
        assume (live[byte_q] || !(create_sent[byte_q] || creating[byte_q]));
        assume (!live[byte_q] || cnp_open[byte_q] == '0);
        assume (!live[byte_q] || byte_i.epoch <= epoch_seen[byte_q]);
      end
      if (rx_valid_i && rx_i.cnp && rx_in_range) begin
        assume (live[rx_q] || !(create_sent[rx_q] || creating[rx_q]));
        assume (byte_open[rx_q] == '0);
        assume (last_cnp[rx_q] >= 8'd16);
      end
    end
  end

  // Expected outcomes, one queue per input
  logic cnp_empty;
  logic cfg_empty;
  logic byte_empty;
  logic timer_empty;
  logic [QW-1:0] cnp_head;
  logic [QW-1:0] byte_head;
  logic [QW-1:0] timer_head;
  logic [QW+1:0] cfg_rec_head;
  logic rsp_empty;
  logic [QW+5:0] rsp_head;

  fv_queue #(
      .DEPTH(8),
      .W    (QW)
  ) u_cnp_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cycle_i    (cycle),
      .push_i     (cnp_in && cnp_applies),
      .push_data_i(rx_q),
      .pop_i      (rec_cnp),
      .empty_o    (cnp_empty),
      .full_o     (),
      .head_o     (cnp_head),
      .head_age_o (),
      .count_o    ()
  );

  fv_queue #(
      .DEPTH(8),
      .W    (QW)
  ) u_byte_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cycle_i    (cycle),
      .push_i     (byte_in && byte_applies),
      .push_data_i(byte_q),
      .pop_i      (rec_byte),
      .empty_o    (byte_empty),
      .full_o     (),
      .head_o     (byte_head),
      .head_age_o (),
      .count_o    ()
  );

  fv_queue #(
      .DEPTH(8),
      .W    (QW)
  ) u_timer_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cycle_i    (cycle),
      .push_i     (timer_in && timer_applies),
      .push_data_i(timer_q),
      .pop_i      (rec_timer),
      .empty_o    (timer_empty),
      .full_o     (),
      .head_o     (timer_head),
      .head_age_o (),
      .count_o    ()
  );

  // A create of a new QP and a read of a created one leave a record
  logic cfg_ok;
  vg_status_e cfg_status;

  always_comb begin
    if (cfg_i.op == CFG_CREATE) begin
      cfg_ok = !create_sent[cfg_q];
      cfg_status = cfg_ok ? ST_OK : ST_EXISTS;
    end else begin
      cfg_ok = create_sent[cfg_q];
      cfg_status = cfg_ok ? ST_OK : ST_MISSING;
    end
  end

  fv_queue #(
      .DEPTH(8),
      .W    (QW + 2)
  ) u_cfg_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cycle_i    (cycle),
      .push_i     (cfg_in && cfg_ok),
      .push_data_i({cfg_i.op, cfg_q}),
      .pop_i      (rec_cfg),
      .empty_o    (cfg_empty),
      .full_o     (),
      .head_o     (cfg_rec_head),
      .head_age_o (),
      .count_o    ()
  );

  fv_queue #(
      .DEPTH(8),
      .W    (QW + 6)
  ) u_rsp_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cycle_i    (cycle),
      .push_i     (cfg_in),
      .push_data_i({cfg_i.op, cfg_status, cfg_q}),
      .pop_i      (cfg_rsp_valid),
      .empty_o    (rsp_empty),
      .full_o     (),
      .head_o     (rsp_head),
      .head_age_o (),
      .count_o    ()
  );

  // Counted outcomes: every byte event, every CNP out of range, every CNP of a QP never created
  logic [4:0] byte_count_open;
  logic [4:0] bad_qpn_open;
  logic [4:0] not_created_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byte_count_open <= '0;
      bad_qpn_open <= '0;
      not_created_open <= '0;
    end else begin
      byte_count_open <= byte_count_open + 5'(byte_in) - 5'(stat_byte.valid);
      bad_qpn_open <= bad_qpn_open + 5'(cnp_in && !rx_in_range) - 5'(drop_bad_qpn);
      not_created_open <= not_created_open + 5'(cnp_in && rx_in_range && !live[rx_q]) -
                          5'(drop_not_created);
    end
  end

  // Per-QP bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      create_sent <= '0;
      live <= '0;
      cnp_open <= '0;
      byte_open <= '0;
      epoch_seen <= '0;
      for (int q = 0; q < NQ; q++) last_cnp[q] <= 8'hff;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (last_cnp[q] != 8'hff) last_cnp[q] <= last_cnp[q] + 8'd1;
        if (cnp_in && rx_in_range && rx_q == QW'(q)) last_cnp[q] <= 8'd0;
        cnp_open[q] <= cnp_open[q] + 4'(cnp_in && cnp_applies && rx_q == QW'(q)) -
                       4'(rec_cnp && trace_q == QW'(q));
        byte_open[q] <= byte_open[q] + 4'(byte_in && byte_applies && byte_q == QW'(q)) -
                        4'(rec_byte && trace_q == QW'(q));
        if (trace_valid && trace_q == QW'(q)) epoch_seen[q] <= trace.ctx.epoch;
      end
      if (cfg_in && cfg_i.op == CFG_CREATE) create_sent[cfg_q] <= 1'b1;
      if (cfg_rsp_valid && cfg_rsp.op == CFG_CREATE && cfg_rsp.status == ST_OK) begin
        live[rsp_q] <= 1'b1;
      end
    end
  end

  // Latency. The bound leaves out cycles that only the issue stage sees (closed issue, urgent
  // heads and which input is issued), so those few signals are read from it. Every event must
  // be issued within its bound of counted cycles, and written back COMMIT cycles later.
  localparam int unsigned H_CNP = 0;
  localparam int unsigned H_CFG = 1;
  localparam int unsigned H_BYTE = 2;
  localparam int unsigned H_TIMER = 3;

  logic [3:0] take;
  logic issue_open;
  logic timer_urgent;
  logic byte_urgent;

  assign take = dut.u_issue.head_take;
  assign issue_open = dut.u_issue.open_i;
  assign timer_urgent = dut.u_issue.timer_urgent;
  assign byte_urgent = dut.u_issue.byte_urgent;

  // Issues that hold others back, and the two cycles after each
  logic urgent_timer_issue;
  logic urgent_issue;
  logic [1:0] urgent_timer_hist;
  logic [1:0] urgent_hist;
  logic [1:0] cnp_hist;

  assign urgent_timer_issue = take[H_TIMER] && timer_urgent;
  assign urgent_issue = urgent_timer_issue || (take[H_BYTE] && byte_urgent);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_timer_hist <= '0;
      urgent_hist <= '0;
      cnp_hist <= '0;
    end else begin
      urgent_timer_hist <= {urgent_timer_hist[0], urgent_timer_issue};
      urgent_hist <= {urgent_hist[0], urgent_issue};
      cnp_hist <= {cnp_hist[0], take[H_CNP]};
    end
  end

  logic count_timer;
  logic count_byte;
  logic count_cnp;
  logic count_cfg;

  assign count_timer = issue_open;
  assign count_byte  = issue_open && !urgent_timer_issue && (urgent_timer_hist == '0);
  assign count_cnp   = issue_open && !urgent_issue && !byte_urgent && (urgent_hist == '0);
  assign count_cfg   = count_cnp && !take[H_CNP] && (cnp_hist == '0);

  // One entry per event in the unit's input FIFOs, holding whether it leaves a record
  logic cnp_wait_empty;
  logic cfg_wait_empty;
  logic byte_wait_empty;
  logic timer_wait_empty;
  logic cnp_wait_applies;
  logic cfg_wait_applies;
  logic byte_wait_applies;
  logic timer_wait_applies;
  logic [WAIT_W-1:0] cnp_wait;
  logic [WAIT_W-1:0] cfg_wait;
  logic [WAIT_W-1:0] byte_wait;
  logic [WAIT_W-1:0] timer_wait;
  logic timer_patient;
  logic [$clog2(CFG.cnp_fifo_depth + 1)-1:0] cnp_waiting;
  logic cnp_backlog;

  assign cnp_backlog = (32'(cnp_waiting) >= CFG.cnp_fifo_depth / 2);

  fv_wait #(
      .DEPTH (CFG.cnp_fifo_depth),
      .W     (1),
      .WAIT_W(WAIT_W)
  ) u_cnp_wait (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (cnp_in && rx_in_range),
      .push_data_i(cnp_applies),
      .pop_i      (take[H_CNP]),
      .tick_i     (count_cnp),
      .mark_i     (1'b0),
      .empty_o    (cnp_wait_empty),
      .full_o     (),
      .head_o     (cnp_wait_applies),
      .head_wait_o(cnp_wait),
      .head_mark_o(),
      .count_o    (cnp_waiting)
  );

  fv_wait #(
      .DEPTH (2),
      .W     (1),
      .WAIT_W(WAIT_W)
  ) u_cfg_wait (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (cfg_in),
      .push_data_i(cfg_ok),
      .pop_i      (take[H_CFG]),
      .tick_i     (count_cfg),
      .mark_i     (1'b0),
      .empty_o    (cfg_wait_empty),
      .full_o     (),
      .head_o     (cfg_wait_applies),
      .head_wait_o(cfg_wait),
      .head_mark_o(),
      .count_o    ()
  );

  fv_wait #(
      .DEPTH (2),
      .W     (1),
      .WAIT_W(WAIT_W)
  ) u_byte_wait (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (byte_in),
      .push_data_i(byte_applies),
      .pop_i      (take[H_BYTE]),
      .tick_i     (count_byte),
      .mark_i     (1'b0),
      .empty_o    (byte_wait_empty),
      .full_o     (),
      .head_o     (byte_wait_applies),
      .head_wait_o(byte_wait),
      .head_mark_o(),
      .count_o    ()
  );

  // A timer event that saw the CNP FIFO half full while it waited has the longer bound
  fv_wait #(
      .DEPTH (2),
      .W     (1),
      .WAIT_W(WAIT_W)
  ) u_timer_wait (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (timer_in),
      .push_data_i(timer_applies),
      .pop_i      (take[H_TIMER]),
      .tick_i     (count_timer),
      .mark_i     (cnp_backlog),
      .empty_o    (timer_wait_empty),
      .full_o     (),
      .head_o     (timer_wait_applies),
      .head_wait_o(timer_wait),
      .head_mark_o(timer_patient),
      .count_o    ()
  );

  // Issued events on their way to write-back, with whether each leaves a record
  logic [COMMIT:1] cnp_flow;
  logic [COMMIT:1] cfg_flow;
  logic [COMMIT:1] byte_flow;
  logic [COMMIT:1] timer_flow;
  logic [COMMIT:1] cnp_flow_applies;
  logic [COMMIT:1] cfg_flow_applies;
  logic [COMMIT:1] byte_flow_applies;
  logic [COMMIT:1] timer_flow_applies;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnp_flow <= '0;
      cfg_flow <= '0;
      byte_flow <= '0;
      timer_flow <= '0;
      cnp_flow_applies <= '0;
      cfg_flow_applies <= '0;
      byte_flow_applies <= '0;
      timer_flow_applies <= '0;
    end else begin
      cnp_flow <= {cnp_flow[COMMIT-1:1], take[H_CNP]};
      cfg_flow <= {cfg_flow[COMMIT-1:1], take[H_CFG]};
      byte_flow <= {byte_flow[COMMIT-1:1], take[H_BYTE]};
      timer_flow <= {timer_flow[COMMIT-1:1], take[H_TIMER]};
      cnp_flow_applies <= {cnp_flow_applies[COMMIT-1:1], cnp_wait_applies};
      cfg_flow_applies <= {cfg_flow_applies[COMMIT-1:1], cfg_wait_applies};
      byte_flow_applies <= {byte_flow_applies[COMMIT-1:1], byte_wait_applies};
      timer_flow_applies <= {timer_flow_applies[COMMIT-1:1], timer_wait_applies};
    end
  end

`ifndef FV_REACH
  // Checks
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifndef FV_NO_ORDER
      cnp_record_expected : assert (!rec_cnp || (!cnp_empty && trace_q == cnp_head));
      byte_record_expected : assert (!rec_byte || (!byte_empty && trace_q == byte_head));
      timer_record_expected : assert (!rec_timer || (!timer_empty && trace_q == timer_head));
      cfg_record_expected : assert (!rec_cfg || (!cfg_empty && trace_q == cfg_rec_head[QW-1:0]));
      record_qpn_in_range : assert (!trace_valid || trace.qpn < QPN_W'(NQ));
      response_expected :
      assert (!cfg_rsp_valid || (!rsp_empty &&
                                                     {cfg_rsp.op, cfg_rsp.status, rsp_q} == rsp_head &&
                                                     cfg_rsp.qpn < QPN_W'(NQ)));
`endif

`ifndef FV_NO_LATENCY
      issue_from_input :
      assert (!(take[H_CNP] && cnp_wait_empty) &&
                                 !(take[H_CFG] && cfg_wait_empty) &&
                                 !(take[H_BYTE] && byte_wait_empty) &&
                                 !(take[H_TIMER] && timer_wait_empty));
      cnp_issued_in_time : assert (cnp_wait_empty || 32'(cnp_wait) + 32'(count_cnp) <= CNP_BOUND);
      cfg_issued_in_time : assert (cfg_wait_empty || 32'(cfg_wait) + 32'(count_cfg) <= CFG_BOUND);
      byte_issued_in_time :
      assert (byte_wait_empty || 32'(byte_wait) + 32'(count_byte) <= BYTE_BOUND);
      timer_issued_in_time :
      assert (timer_wait_empty || 32'(timer_wait) + 32'(count_timer) <=
              (timer_patient || cnp_backlog ? TIMER_PATIENT_BOUND : TIMER_BOUND));
      cnp_committed :
      assert (!cnp_flow[COMMIT] || (cnp_flow_applies[COMMIT] ? rec_cnp : drop_not_created));
      cfg_committed :
      assert (!cfg_flow[COMMIT] || (cfg_rsp_valid && (rec_cfg == cfg_flow_applies[COMMIT])));
      byte_committed :
      assert (!byte_flow[COMMIT] || (stat_byte.valid && (rec_byte == byte_flow_applies[COMMIT])));
      timer_committed : assert (!timer_flow[COMMIT] || (rec_timer == timer_flow_applies[COMMIT]));
`endif

      byte_count_no_extra : assert (!stat_byte.valid || byte_count_open != '0);
      bad_qpn_no_extra : assert (!drop_bad_qpn || bad_qpn_open != '0);
      not_created_no_extra : assert (!drop_not_created || not_created_open != '0);
      no_overflow : assert (!drop_overflow);
      no_ignored_cnp : assert (!stat_cnp_ignored.valid);
    end
  end
`endif

  // Reachability: a record of each kind matched by the checks and a context read answered,
  // which the bounded proof must reach, and two corner cases covered separately
  logic [4:0] goal;
  logic [1:0] corner;

  assign goal[0] = rec_cnp && !cnp_empty && trace_q == cnp_head;
  assign goal[1] = rec_cfg && !cfg_empty && trace_q == cfg_rec_head[QW-1:0];
  assign goal[2] = rec_byte && !byte_empty && trace_q == byte_head;
  assign goal[3] = rec_timer && !timer_empty && trace_q == timer_head;
  assign goal[4] = cfg_rsp_valid && !rsp_empty && cfg_rsp.status == ST_OK &&
                   cfg_rsp.op == CFG_CTX_READ;
  assign corner[0] = rec_cnp && cnp_open[trace_q] == 4'd1 && cnp_empty == 1'b0;
  assign corner[1] = stat_byte.valid && byte_empty;

`ifdef FV_REACH
  // One goal, chosen by the value of FV_REACH, as an assertion of its negation, so that the
  // bounded engine reports the cycle in which it is first met
  always_ff @(posedge clk_i) begin
    if (rst_ni) reach_goal : assert (!goal[`FV_REACH]);
  end
`else
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_cnp_record : cover (goal[0]);
      cover_cfg_record : cover (goal[1]);
      cover_byte_record : cover (goal[2]);
      cover_timer_record : cover (goal[3]);
      cover_read_response : cover (goal[4]);
      cover_two_cnp_qps : cover (corner[0]);
      cover_stale_byte : cover (corner[1]);
    end
  end
`endif

endmodule
