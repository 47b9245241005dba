// Cover points seen at the block's ports and top-level nets, bound into vg_top
module vg_top_cover
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         rx_valid_i,
    input vg_rxmeta_t                   rx_i,
    input logic                         timer_valid_i,
    input vg_timer_ev_t                 timer_i,
    input logic                         byte_valid_i,
    input vg_byte_ev_t                  byte_i,
    input logic                         trace_valid_i,
    input vg_trace_t                    trace_i,
    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input logic                         tb_load_i,
    input logic            [  TS_W-1:0] now_ns_i,
    input logic            [  US_W-1:0] now_us_i,
    input logic                         gnt_valid_i,
    input logic                         gnt_ready_i,
    input vg_grant_t                    gnt_i,
    input logic                         cnp_valid_i,
    input logic                         cnp_ready_i,
    input vg_cnpreq_t                   cnp_i,
    input logic            [NUM_TC-1:0] pfc_pause_i,
    input logic                         cnp_queue_full_i
);

  localparam int unsigned HISTORY = 3;
  localparam int unsigned RECORD_HISTORY = 7;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_CNP,
    KIND_TIMER,
    KIND_BYTE
  } kind_e;

  longint unsigned cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle <= '0;
    else cycle <= cycle + 1;
  end

  // Event inputs of the last three cycles
  logic [HISTORY-1:0] cnp_seen;
  logic [HISTORY-1:0] timer_seen;
  logic [HISTORY-1:0] byte_seen;
  logic [HISTORY-1:0][QPN_W-1:0] cnp_qpn;
  logic [HISTORY-1:0][QPN_W-1:0] timer_qpn;
  logic [HISTORY-1:0][QPN_W-1:0] byte_qpn;

  always_comb begin
    cnp_seen[0] = rx_valid_i && rx_i.cnp;
    cnp_qpn[0] = rx_i.qpn;
    timer_seen[0] = timer_valid_i;
    timer_qpn[0] = timer_i.qpn;
    byte_seen[0] = byte_valid_i;
    byte_qpn[0] = byte_i.qpn;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnp_seen[HISTORY-1:1]   <= '0;
      timer_seen[HISTORY-1:1] <= '0;
      byte_seen[HISTORY-1:1]  <= '0;
    end else begin
      cnp_seen[HISTORY-1:1]   <= cnp_seen[HISTORY-2:0];
      timer_seen[HISTORY-1:1] <= timer_seen[HISTORY-2:0];
      byte_seen[HISTORY-1:1]  <= byte_seen[HISTORY-2:0];
    end
  end

  always_ff @(posedge clk_i) begin
    cnp_qpn[HISTORY-1:1]   <= cnp_qpn[HISTORY-2:0];
    timer_qpn[HISTORY-1:1] <= timer_qpn[HISTORY-2:0];
    byte_qpn[HISTORY-1:1]  <= byte_qpn[HISTORY-2:0];
  end

  // A CNP, a timer event and a byte event of one QP at the pipeline inputs within three
  // consecutive cycles, one of them in this cycle
  logic three_inputs;

  always_comb begin
    three_inputs = 1'b0;
    for (int c = 0; c < HISTORY; c++) begin
      for (int t = 0; t < HISTORY; t++) begin
        for (int b = 0; b < HISTORY; b++) begin
          if (cnp_seen[c] && timer_seen[t] && byte_seen[b] && (c == 0 || t == 0 || b == 0) &&
              cnp_qpn[c] == timer_qpn[t] && cnp_qpn[c] == byte_qpn[b]) begin
            three_inputs = 1'b1;
          end
        end
      end
    end
  end

  // Records of the three kinds for one QP in three successive same-QP slots, three cycles apart
  kind_e [RECORD_HISTORY-1:0] record_kind;
  logic [RECORD_HISTORY-1:0][QPN_W-1:0] record_qpn;
  logic three_records;

  always_comb begin
    record_kind[0] = KIND_NONE;
    if (trace_valid_i && !trace_i.cfg) begin
      if (trace_i.op.cnp) record_kind[0] = KIND_CNP;
      else if (trace_i.op.alpha_decay || trace_i.op.inc_timer) record_kind[0] = KIND_TIMER;
      else if (trace_i.op.inc_byte) record_kind[0] = KIND_BYTE;
    end
    record_qpn[0] = trace_i.qpn;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_kind[RECORD_HISTORY-1:1] <= '0;
    end else begin
      record_kind[RECORD_HISTORY-1:1] <= record_kind[RECORD_HISTORY-2:0];
    end
  end

  always_ff @(posedge clk_i) begin
    record_qpn[RECORD_HISTORY-1:1] <= record_qpn[RECORD_HISTORY-2:0];
  end

  assign three_records = record_kind[0] != KIND_NONE && record_kind[3] != KIND_NONE &&
      record_kind[6] != KIND_NONE && record_kind[0] != record_kind[3] &&
      record_kind[0] != record_kind[6] && record_kind[3] != record_kind[6] &&
      record_qpn[0] == record_qpn[3] && record_qpn[0] == record_qpn[6];

  // Timebase wraps after a load through the registers
  logic loaded;
  logic [TS_W-1:0] last_ns;
  logic [US_W-1:0] last_us;
  logic ns_wrap;
  logic deadline_wrap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded  <= 1'b0;
      last_ns <= '0;
      last_us <= '0;
    end else begin
      if (tb_load_i) loaded <= 1'b1;
      last_ns <= now_ns_i;
      last_us <= now_us_i;
    end
  end

  assign ns_wrap = loaded && !tb_load_i && (now_ns_i < last_ns);
  assign deadline_wrap = loaded && !tb_load_i && (now_us_i == last_us + 1) &&
      (now_us_i[DL_W-1:0] == '0);

  // A parameter change of the QP's class between a CNP and the alpha timer that follows it
  longint unsigned last_cnp[CFG.num_qp];
  longint unsigned last_change[NUM_TC];
  vg_class_param_t [NUM_TC-1:0] last_prm;
  logic change_before_timer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < CFG.num_qp; q++) last_cnp[q] <= '0;
      for (int c = 0; c < NUM_TC; c++) last_change[c] <= '0;
      last_prm <= prm_i;
    end else begin
      if (trace_valid_i && !trace_i.cfg && trace_i.op.cnp) last_cnp[trace_i.qpn] <= cycle;
      for (int c = 0; c < NUM_TC; c++) begin
        if (prm_i[c] != last_prm[c]) last_change[c] <= cycle;
      end
      last_prm <= prm_i;
    end
  end

  assign change_before_timer = trace_valid_i && !trace_i.cfg && trace_i.op.alpha_decay &&
      last_cnp[trace_i.qpn] != 0 && last_change[trace_i.ctx.tc] > last_cnp[trace_i.qpn];

  // Ports
  logic grant;
  vg_mode_e grant_mode;
  logic [NUM_TC-1:0] cnp_class;

  assign grant = gnt_valid_i && gnt_ready_i;
  assign grant_mode = prm_i[gnt_i.tc].mode;
  assign cnp_class = NUM_TC'(1) << cnp_i.tc;

  // Cover points
  cp_cnp_timer_byte_inputs_one_qp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) three_inputs);

  cp_cnp_timer_byte_records_one_qp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) three_records);

  cp_timebase_ns_wrap_after_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ns_wrap);

  cp_timebase_deadline_wrap_after_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) deadline_wrap);

  cp_param_change_between_cnp_and_alpha_timer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) change_before_timer);

  cp_cnp_sent_all_data_classes_paused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cnp_valid_i && cnp_ready_i && ((pfc_pause_i | cnp_class) == '1));

  cp_cnp_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cnp_queue_full_i);

  // A grant in each mode on each class
  `define VG_COVER_MODE(CLASS, MODE, NAME) \
  cp_grant_class``CLASS``_``NAME : \
  cover property (@(posedge clk_i) disable iff (!rst_ni) \
      grant && gnt_i.tc == TC_W'(CLASS) && grant_mode == MODE);

  `VG_COVER_MODE(0, MODE_DCQCN, dcqcn)
  `VG_COVER_MODE(1, MODE_DCQCN, dcqcn)
  `VG_COVER_MODE(2, MODE_DCQCN, dcqcn)
  `VG_COVER_MODE(3, MODE_DCQCN, dcqcn)
  `VG_COVER_MODE(4, MODE_DCQCN, dcqcn)
  `VG_COVER_MODE(5, MODE_DCQCN, dcqcn)
  `VG_COVER_MODE(6, MODE_DCQCN, dcqcn)
  `VG_COVER_MODE(7, MODE_DCQCN, dcqcn)
  `VG_COVER_MODE(0, MODE_STATIC, static)
  `VG_COVER_MODE(1, MODE_STATIC, static)
  `VG_COVER_MODE(2, MODE_STATIC, static)
  `VG_COVER_MODE(3, MODE_STATIC, static)
  `VG_COVER_MODE(4, MODE_STATIC, static)
  `VG_COVER_MODE(5, MODE_STATIC, static)
  `VG_COVER_MODE(6, MODE_STATIC, static)
  `VG_COVER_MODE(7, MODE_STATIC, static)
  `VG_COVER_MODE(0, MODE_UNLIMITED, unlimited)
  `VG_COVER_MODE(1, MODE_UNLIMITED, unlimited)
  `VG_COVER_MODE(2, MODE_UNLIMITED, unlimited)
  `VG_COVER_MODE(3, MODE_UNLIMITED, unlimited)
  `VG_COVER_MODE(4, MODE_UNLIMITED, unlimited)
  `VG_COVER_MODE(5, MODE_UNLIMITED, unlimited)
  `VG_COVER_MODE(6, MODE_UNLIMITED, unlimited)
  `VG_COVER_MODE(7, MODE_UNLIMITED, unlimited)
  `undef VG_COVER_MODE

endmodule

bind vg_top vg_top_cover #(
    .CFG(CFG)
) u_top_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .rx_valid_i      (rx_valid_i),
    .rx_i            (rx_i),
    .timer_valid_i   (timer_valid),
    .timer_i         (timer_ev),
    .byte_valid_i    (byte_valid),
    .byte_i          (byte_ev),
    .trace_valid_i   (trace_valid_o),
    .trace_i         (trace_o),
    .prm_i           (prm),
    .tb_load_i       (tb_load),
    .now_ns_i        (now_ns),
    .now_us_i        (now_us),
    .gnt_valid_i     (gnt_valid_o),
    .gnt_ready_i     (gnt_ready_i),
    .gnt_i           (gnt_o),
    .cnp_valid_i     (cnp_valid_o),
    .cnp_ready_i     (cnp_ready_i),
    .cnp_i           (cnp_o),
    .pfc_pause_i     (pfc_pause_i),
    .cnp_queue_full_i(np_err_queue_full)
);
