// Register block: parameter sets, commands, commit, interrupt and statistics reads.
// Parameters are written to shadow copies and reach the rest of the block only through a
// commit, which checks every shadow value, drains the event pipeline, switches all active
// copies in one cycle and then sends the static class rates for conversion to intervals.
module vg_csr
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type cfg_ev_t = vg_cfg_ev_t,
    parameter type cfg_rsp_t = vg_cfg_rsp_t,
    parameter type rate_upd_t = vg_rate_upd_t
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [AXI_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [           2:0] s_axil_awprot_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    input  logic [AXI_DATA_W-1:0] s_axil_wdata_i,
    input  logic [           3:0] s_axil_wstrb_i,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    output logic [           1:0] s_axil_bresp_o,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    input  logic [AXI_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [           2:0] s_axil_arprot_i,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,
    output logic [AXI_DATA_W-1:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,

    // Active parameters
    output vg_class_param_t [NUM_TC-1:0] prm_o,
    output vg_glob_param_t               glob_o,

    // Commit handshake with the event pipeline
    input  logic cnp_room_i,
    output logic drain_req_o,
    input  logic drained_i,

    // Config events and responses
    output logic                 cfg_valid_o,
    input  logic                 cfg_ready_i,
    output cfg_ev_t              cfg_o,
    input  logic                 cfg_rsp_valid_i,
    input  cfg_rsp_t             cfg_rsp_i,
    input  logic                 qp_done_i,
    input  logic     [QPN_W-1:0] qp_done_qpn_i,
    input  logic     [  QPN_W:0] sweep_ptr_i,

    // Static class rates to the reciprocal unit
    output logic      static_valid_o,
    input  logic      static_ready_i,
    output rate_upd_t static_o,

    // Timebase
    output logic            tb_load_o,
    output logic [TS_W-1:0] tb_value_o,
    input  logic [TS_W-1:0] now_ns_i,

    // Statistics
    output logic        snap_o,
    output logic        stat_rd_en_o,
    output logic [ 7:0] stat_rd_addr_o,
    input  logic [63:0] stat_rd_data_i,

    // Errors and interrupt
    input  logic [NUM_ERRS-1:0] err_i,
    output logic                irq_o
);

  localparam logic [AXI_DATA_W-1:0] BLOCK_ID = 32'h5647_4343;
  localparam logic [AXI_DATA_W-1:0] BLOCK_VERSION = 32'h0001_0000;
  localparam int unsigned CMD_WORDS = 5;
  localparam int unsigned NUM_GLOB_REGS = 3;
  localparam int unsigned NUM_CLASS_REGS = 10;
  localparam int unsigned SWEEP_W = QPN_W + 1;
  localparam logic [SWEEP_W-1:0] NUM_QP = SWEEP_W'(CFG.num_qp);
  localparam logic [BCNT_W-1:0] B_BYTES_MIN = BCNT_W'(64);

  // Interrupt bits
  localparam int unsigned IRQ_CMD_DONE = 0;
  localparam int unsigned IRQ_COMMIT_DONE = 1;
  localparam int unsigned IRQ_ERR_LSB = 4;
  localparam int unsigned IRQ_W = IRQ_ERR_LSB + NUM_ERRS;
  localparam logic [IRQ_W-1:0] IRQ_MASK = 8'hF3;

  // Word offsets inside the class and global sets
  localparam logic [3:0] CLS_CTRL = 4'd0;
  localparam logic [3:0] CLS_TIMERS = 4'd1;
  localparam logic [3:0] CLS_B_BYTES = 4'd2;
  localparam logic [3:0] CLS_R_AI = 4'd3;
  localparam logic [3:0] CLS_R_HAI = 4'd4;
  localparam logic [3:0] CLS_MIN_RATE = 4'd5;
  localparam logic [3:0] CLS_MAX_RATE = 4'd6;
  localparam logic [3:0] CLS_STATIC_RATE = 4'd7;
  localparam logic [3:0] CLS_N_NS = 4'd8;
  localparam logic [3:0] CLS_ALLOWANCE_NS = 4'd9;

  localparam logic [3:0] GLB_CNP_CLASS = 4'd0;
  localparam logic [3:0] GLB_CNP_CAP = 4'd1;
  localparam logic [3:0] GLB_TB_INC = 4'd2;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_NUM_QP,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_TIME_LO,
    REG_TIME_HI,
    REG_CMD,
    REG_CMD_QPN,
    REG_CMD_STATUS,
    REG_CMD_DATA,
    REG_COMMIT,
    REG_COMMIT_STATUS,
    REG_GLOB_SHADOW,
    REG_GLOB_ACTIVE,
    REG_CLASS_SHADOW,
    REG_CLASS_ACTIVE,
    REG_STAT_CLASS,
    REG_STAT_PORT
  } reg_e;

  typedef struct packed {
    reg_e            name;
    logic [TC_W-1:0] tc;
    logic [3:0]      index;
  } reg_sel_t;

  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_CHECK,
    COMMIT_ROOM,
    COMMIT_DRAIN,
    COMMIT_STATIC
  } commit_state_e;

  // Address decode on word addresses, ignoring the two low bits
  function automatic reg_sel_t decode(input logic [AXI_ADDR_W-3:0] word);
    reg_sel_t sel;
    sel = '0;
    sel.name = REG_NONE;
    sel.tc = word[6:4];
    sel.index = word[3:0];

    if (word[13:5] == 9'h000) begin
      unique case (word[4:0])
        5'h00:   sel.name = REG_ID;
        5'h01:   sel.name = REG_VERSION;
        5'h02:   sel.name = REG_NUM_QP;
        5'h03:   sel.name = REG_STATUS;
        5'h04:   sel.name = REG_IRQ_STATUS;
        5'h05:   sel.name = REG_IRQ_ENABLE;
        5'h06:   sel.name = REG_TIME_LO;
        5'h07:   sel.name = REG_TIME_HI;
        5'h10:   sel.name = REG_CMD;
        5'h11:   sel.name = REG_CMD_QPN;
        5'h12:   sel.name = REG_CMD_STATUS;
        5'h14, 5'h15, 5'h16, 5'h17, 5'h18: begin
          sel.name  = REG_CMD_DATA;
          sel.index = 4'(word[4:0] - 5'h14);
        end
        default: ;
      endcase
    end else if (word[13:5] == 9'h001) begin
      if (word[4:0] == 5'h00) begin
        sel.name = REG_COMMIT;
      end else if (word[4:0] == 5'h01) begin
        sel.name = REG_COMMIT_STATUS;
      end
    end else if (word[13:5] == 9'h002 || word[13:5] == 9'h003) begin
      if (word[4:0] < 5'(NUM_GLOB_REGS)) begin
        sel.name = word[5] ? REG_GLOB_ACTIVE : REG_GLOB_SHADOW;
      end
    end else if (word[13:7] == 7'h08 || word[13:7] == 7'h10) begin
      if (word[3:0] < 4'(NUM_CLASS_REGS)) begin
        sel.name = word[11] ? REG_CLASS_ACTIVE : REG_CLASS_SHADOW;
      end
    end else if (word[13:8] == 6'h10) begin
      sel.tc = word[7:5];
      sel.index = word[4:1];
      if (word[4:1] < 4'(NUM_CLASS_STATS)) begin
        sel.name = REG_STAT_CLASS;
      end
    end else if (word[13:5] == 9'h090) begin
      sel.index = word[4:1];
      if (word[4:1] < 4'(NUM_PORT_DROPS)) begin
        sel.name = REG_STAT_PORT;
      end
    end
    return sel;
  endfunction

  // Class register layout
  function automatic logic [AXI_DATA_W-1:0] class_read(input vg_class_param_t p,
                                                       input logic [3:0] index);
    logic [AXI_DATA_W-1:0] d;
    d = '0;
    unique case (index)
      CLS_CTRL: begin
        d[1:0] = p.mode;
        d[4] = p.rp_en;
        d[5] = p.np_en;
        d[6] = p.hai_en;
        d[7] = p.tgt_clamp;
        d[11:8] = p.g_shift;
        d[23:16] = p.f_rounds;
        d[31:24] = p.weight;
      end
      CLS_TIMERS: begin
        d[11:0]  = p.k_us;
        d[27:16] = p.t_us;
      end
      CLS_B_BYTES: d[BCNT_W-1:0] = p.b_bytes;
      CLS_R_AI: d[RATE_W-1:0] = p.r_ai;
      CLS_R_HAI: d[RATE_W-1:0] = p.r_hai;
      CLS_MIN_RATE: d[RATE_W-1:0] = p.min_rate;
      CLS_MAX_RATE: d[RATE_W-1:0] = p.max_rate;
      CLS_STATIC_RATE: d[RATE_W-1:0] = p.static_rate;
      CLS_N_NS: d[NWIN_W-1:0] = p.n_ns;
      CLS_ALLOWANCE_NS: d[15:0] = p.allowance_ns;
      default: ;
    endcase
    return d;
  endfunction

  function automatic vg_class_param_t class_write(input vg_class_param_t p, input logic [3:0] index,
                                                  input logic [AXI_DATA_W-1:0] d);
    vg_class_param_t q;
    q = p;
    unique case (index)
      CLS_CTRL: begin
        q.mode = vg_mode_e'(d[1:0]);
        q.rp_en = d[4];
        q.np_en = d[5];
        q.hai_en = d[6];
        q.tgt_clamp = d[7];
        q.g_shift = d[11:8];
        q.f_rounds = d[23:16];
        q.weight = d[31:24];
      end
      CLS_TIMERS: begin
        q.k_us = d[11:0];
        q.t_us = d[27:16];
      end
      CLS_B_BYTES: q.b_bytes = d[BCNT_W-1:0];
      CLS_R_AI: q.r_ai = d[RATE_W-1:0];
      CLS_R_HAI: q.r_hai = d[RATE_W-1:0];
      CLS_MIN_RATE: q.min_rate = d[RATE_W-1:0];
      CLS_MAX_RATE: q.max_rate = d[RATE_W-1:0];
      CLS_STATIC_RATE: q.static_rate = d[RATE_W-1:0];
      CLS_N_NS: q.n_ns = d[NWIN_W-1:0];
      CLS_ALLOWANCE_NS: q.allowance_ns = d[15:0];
      default: ;
    endcase
    return q;
  endfunction

  // Global register layout
  function automatic logic [AXI_DATA_W-1:0] glob_read(input vg_glob_param_t g,
                                                      input logic [3:0] index);
    logic [AXI_DATA_W-1:0] d;
    d = '0;
    unique case (index)
      GLB_CNP_CLASS: d[TC_W-1:0] = g.cnp_tc;
      GLB_CNP_CAP: begin
        d[15:0]  = g.cap_interval;
        d[23:16] = g.cap_burst;
      end
      GLB_TB_INC: d = g.tb_inc;
      default: ;
    endcase
    return d;
  endfunction

  function automatic vg_glob_param_t glob_write(input vg_glob_param_t g, input logic [3:0] index,
                                                input logic [AXI_DATA_W-1:0] d);
    vg_glob_param_t q;
    q = g;
    unique case (index)
      GLB_CNP_CLASS: q.cnp_tc = d[TC_W-1:0];
      GLB_CNP_CAP: begin
        q.cap_interval = d[15:0];
        q.cap_burst = d[23:16];
      end
      GLB_TB_INC: q.tb_inc = d;
      default: ;
    endcase
    return q;
  endfunction

  // Register access bus
  logic                                       wr_en;
  logic            [          AXI_ADDR_W-3:0] wr_word;
  logic            [          AXI_DATA_W-1:0] wr_data;
  logic                                       wr_err;
  logic                                       rd_en;
  logic            [          AXI_ADDR_W-3:0] rd_word;
  logic            [          AXI_DATA_W-1:0] rd_data;
  logic                                       rd_err;
  reg_sel_t                                   wr_sel;
  reg_sel_t                                   rd_sel;
  logic                                       wr_ok;

  // Parameter sets
  vg_class_param_t [              NUM_TC-1:0] shadow_prm_q;
  vg_class_param_t [              NUM_TC-1:0] active_prm_q;
  vg_glob_param_t                             shadow_glob_q;
  vg_glob_param_t                             active_glob_q;

  // Commit
  commit_state_e                              commit_state_q;
  vg_status_e                                 commit_status_q;
  logic                                       commit_done;
  logic                                       drain_req_q;
  logic            [                TC_W-1:0] static_tc_q;
  logic                                       commit_busy;
  logic                                       commit_start;
  logic                                       params_ok;

  // Commands
  logic                                       cmd_busy;
  logic                                       cmd_done;
  logic                                       cmd_start;
  logic                                       cmd_qpn_wr;
  logic            [           CMD_WORDS-1:0] cmd_data_wr;
  logic            [               QPN_W-1:0] cmd_qpn;
  logic            [CMD_WORDS*AXI_DATA_W-1:0] cmd_data;
  logic            [                     3:0] cmd_last_opcode;
  vg_status_e                                 cmd_last_status;

  // Interrupt and time
  logic            [               IRQ_W-1:0] irq_status_q;
  logic            [               IRQ_W-1:0] irq_enable_q;
  logic            [               IRQ_W-1:0] irq_status_d;
  logic            [               IRQ_W-1:0] irq_enable_d;
  logic            [               IRQ_W-1:0] irq_set;
  logic            [               IRQ_W-1:0] irq_clear;
  logic                                       irq_q;
  logic            [     TS_W-AXI_DATA_W-1:0] time_hi_q;

  // Read return
  logic            [          AXI_DATA_W-1:0] rd_data_q;
  logic                                       rd_err_q;
  logic                                       rd_stat_q;
  logic                                       rd_high_q;
  logic            [          AXI_DATA_W-1:0] rd_value;

  logic                                       init_done;

  // AXI front end
  vg_csr_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .wr_en_o         (wr_en),
      .wr_word_o       (wr_word),
      .wr_data_o       (wr_data),
      .wr_err_i        (wr_err),
      .rd_en_o         (rd_en),
      .rd_word_o       (rd_word),
      .rd_data_i       (rd_data),
      .rd_err_i        (rd_err)
  );

  // Protection bits carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  // Write decode
  assign wr_sel = decode(wr_word);

  always_comb begin
    unique case (wr_sel.name)
      REG_IRQ_STATUS, REG_IRQ_ENABLE: wr_ok = 1'b1;
      REG_CMD, REG_CMD_QPN, REG_CMD_DATA: wr_ok = !cmd_busy;
      REG_COMMIT, REG_GLOB_SHADOW, REG_CLASS_SHADOW: wr_ok = !commit_busy;
      default: wr_ok = 1'b0;
    endcase
  end

  assign wr_err = !wr_ok;

  // Shadow writes are refused while a commit runs, so the checked values are the ones that
  // get switched in.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_glob_q <= GLOB_PARAM_RESET;
      for (int c = 0; c < NUM_TC; c++) begin
        shadow_prm_q[c] <= CLASS_PARAM_RESET;
      end
    end else if (wr_en && wr_ok) begin
      if (wr_sel.name == REG_GLOB_SHADOW) begin
        shadow_glob_q <= glob_write(shadow_glob_q, wr_sel.index, wr_data);
      end
      if (wr_sel.name == REG_CLASS_SHADOW) begin
        shadow_prm_q[wr_sel.tc] <= class_write(shadow_prm_q[wr_sel.tc], wr_sel.index, wr_data);
      end
    end
  end

  // Command engine
  assign cmd_start  = wr_en && wr_ok && (wr_sel.name == REG_CMD);
  assign cmd_qpn_wr = wr_en && wr_ok && (wr_sel.name == REG_CMD_QPN);

  always_comb begin
    cmd_data_wr = '0;
    for (int w = 0; w < CMD_WORDS; w++) begin
      cmd_data_wr[w] = wr_en && wr_ok && (wr_sel.name == REG_CMD_DATA) && (wr_sel.index == 4'(w));
    end
  end

  vg_csr_cmd #(
      .CFG      (CFG),
      .cfg_ev_t (cfg_ev_t),
      .cfg_rsp_t(cfg_rsp_t)
  ) u_cmd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (cmd_start),
      .qpn_wr_i       (cmd_qpn_wr),
      .data_wr_i      (cmd_data_wr),
      .wr_data_i      (wr_data),
      .busy_o         (cmd_busy),
      .done_o         (cmd_done),
      .qpn_o          (cmd_qpn),
      .data_o         (cmd_data),
      .last_opcode_o  (cmd_last_opcode),
      .last_status_o  (cmd_last_status),
      .cfg_valid_o    (cfg_valid_o),
      .cfg_ready_i    (cfg_ready_i),
      .cfg_o          (cfg_o),
      .cfg_rsp_valid_i(cfg_rsp_valid_i),
      .cfg_rsp_i      (cfg_rsp_i),
      .qp_done_i      (qp_done_i),
      .qp_done_qpn_i  (qp_done_qpn_i),
      .sweep_ptr_i    (sweep_ptr_i),
      .tb_load_o      (tb_load_o),
      .tb_value_o     (tb_value_o),
      .snap_o         (snap_o)
  );

  // Commit sequence
  assign commit_start = wr_en && wr_ok && (wr_sel.name == REG_COMMIT) && wr_data[0];
  assign commit_busy = (commit_state_q != COMMIT_IDLE);
  assign commit_done = ((commit_state_q == COMMIT_CHECK) && !params_ok) ||
                       ((commit_state_q == COMMIT_STATIC) && static_ready_i &&
                        (static_tc_q == TC_W'(NUM_TC - 1)));

  // Range check of every shadow class set
  always_comb begin
    params_ok = 1'b1;
    for (int c = 0; c < NUM_TC; c++) begin
      params_ok &= (shadow_prm_q[c].mode != vg_mode_e'(2'd3));
      params_ok &= (shadow_prm_q[c].f_rounds != '0) && (shadow_prm_q[c].weight != '0);
      params_ok &= (shadow_prm_q[c].k_us != '0) && (shadow_prm_q[c].t_us != '0);
      params_ok &= (shadow_prm_q[c].b_bytes >= B_BYTES_MIN);
      params_ok &= (shadow_prm_q[c].min_rate != '0);
      params_ok &= (shadow_prm_q[c].min_rate <= shadow_prm_q[c].max_rate);
      params_ok &= (shadow_prm_q[c].max_rate <= RATE_400G);
      params_ok &= (shadow_prm_q[c].static_rate != '0);
      params_ok &= (shadow_prm_q[c].static_rate <= RATE_400G);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_state_q <= COMMIT_IDLE;
      commit_status_q <= ST_OK;
      drain_req_q <= 1'b0;
      static_tc_q <= '0;
      active_glob_q <= GLOB_PARAM_RESET;
      for (int c = 0; c < NUM_TC; c++) begin
        active_prm_q[c] <= CLASS_PARAM_RESET;
      end
    end else begin
      // The status, the drain request and the class count each take one assignment under one
      // enable, so that no select arm in front of them is left without a value. The drain
      // request is high exactly in COMMIT_DRAIN, and the class count is 0 outside
      // COMMIT_STATIC, which it leaves after the last class.
      if (commit_done) begin
        commit_status_q <= (commit_state_q == COMMIT_CHECK) ? ST_BAD_PARAM : ST_OK;
      end
      drain_req_q <= ((commit_state_q == COMMIT_ROOM) && cnp_room_i) ||
                     ((commit_state_q == COMMIT_DRAIN) && !drained_i);
      if ((commit_state_q == COMMIT_STATIC) && static_ready_i) begin
        static_tc_q <= (static_tc_q == TC_W'(NUM_TC - 1)) ? '0 : static_tc_q + TC_W'(1);
      end

      unique case (commit_state_q)
        COMMIT_IDLE: begin
          if (commit_start) begin
            commit_state_q <= COMMIT_CHECK;
          end
        end
        COMMIT_CHECK: begin
          if (params_ok) begin
            commit_state_q <= COMMIT_ROOM;
          end else begin
            commit_state_q <= COMMIT_IDLE;
          end
        end
        COMMIT_ROOM: begin
          if (cnp_room_i) begin
            commit_state_q <= COMMIT_DRAIN;
          end
        end
        COMMIT_DRAIN: begin
          if (drained_i) begin
            active_prm_q   <= shadow_prm_q;
            active_glob_q  <= shadow_glob_q;
            commit_state_q <= COMMIT_STATIC;
          end
        end
        COMMIT_STATIC: begin
          if (static_ready_i && (static_tc_q == TC_W'(NUM_TC - 1))) begin
            commit_state_q <= COMMIT_IDLE;
          end
        end
        default: commit_state_q <= COMMIT_IDLE;
      endcase
    end
  end

  assign prm_o = active_prm_q;
  assign glob_o = active_glob_q;
  assign drain_req_o = drain_req_q;

  assign static_valid_o = (commit_state_q == COMMIT_STATIC);

  always_comb begin
    static_o = '0;
    static_o.op = RU_STATIC;
    static_o.tc = static_tc_q;
    static_o.rate = active_prm_q[static_tc_q].static_rate;
  end

  // Interrupt status and enable. A set in the cycle of a clear wins, so no event is lost.
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CMD_DONE] = cmd_done;
    irq_set[IRQ_COMMIT_DONE] = commit_done;
    irq_set[IRQ_ERR_LSB+:NUM_ERRS] = err_i;
  end

  always_comb begin
    irq_clear = '0;
    irq_enable_d = irq_enable_q;
    if (wr_en && wr_ok && (wr_sel.name == REG_IRQ_STATUS)) begin
      irq_clear = wr_data[IRQ_W-1:0] & IRQ_MASK;
    end
    if (wr_en && wr_ok && (wr_sel.name == REG_IRQ_ENABLE)) begin
      irq_enable_d = wr_data[IRQ_W-1:0] & IRQ_MASK;
    end
    irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // Read decode and register mux
  assign rd_sel = decode(rd_word);
  assign init_done = (sweep_ptr_i >= NUM_QP);

  always_comb begin
    rd_value = '0;
    unique case (rd_sel.name)
      REG_ID: rd_value = BLOCK_ID;
      REG_VERSION: rd_value = BLOCK_VERSION;
      REG_NUM_QP: rd_value = AXI_DATA_W'(CFG.num_qp);
      REG_STATUS: rd_value = {29'b0, commit_busy, cmd_busy, init_done};
      REG_IRQ_STATUS: rd_value = AXI_DATA_W'(irq_status_q);
      REG_IRQ_ENABLE: rd_value = AXI_DATA_W'(irq_enable_q);
      REG_TIME_LO: rd_value = now_ns_i[AXI_DATA_W-1:0];
      REG_TIME_HI: rd_value = AXI_DATA_W'(time_hi_q);
      REG_CMD_QPN: rd_value = AXI_DATA_W'(cmd_qpn);
      REG_CMD_STATUS: rd_value = {cmd_busy, 19'b0, cmd_last_opcode, 4'b0, cmd_last_status};
      REG_CMD_DATA: begin
        for (int w = 0; w < CMD_WORDS; w++) begin
          if (rd_sel.index == 4'(w)) begin
            rd_value = cmd_data[w*AXI_DATA_W+:AXI_DATA_W];
          end
        end
      end
      REG_COMMIT_STATUS: rd_value = {commit_busy, 27'b0, commit_status_q};
      REG_GLOB_SHADOW: rd_value = glob_read(shadow_glob_q, rd_sel.index);
      REG_GLOB_ACTIVE: rd_value = glob_read(active_glob_q, rd_sel.index);
      REG_CLASS_SHADOW: rd_value = class_read(shadow_prm_q[rd_sel.tc], rd_sel.index);
      REG_CLASS_ACTIVE: rd_value = class_read(active_prm_q[rd_sel.tc], rd_sel.index);
      default: ;
    endcase
  end

  // Statistics reads go to the snapshot bank, whose data arrive with the read return
  assign stat_rd_en_o = rd_en && ((rd_sel.name == REG_STAT_CLASS) ||
                                  (rd_sel.name == REG_STAT_PORT));

  always_comb begin
    if (rd_sel.name == REG_STAT_PORT) begin
      stat_rd_addr_o = {1'b1, 3'b000, rd_sel.index};
    end else begin
      stat_rd_addr_o = {1'b0, rd_sel.tc, rd_sel.index};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
      rd_err_q  <= 1'b0;
      rd_stat_q <= 1'b0;
      rd_high_q <= 1'b0;
      time_hi_q <= '0;
    end else if (rd_en) begin
      rd_data_q <= rd_value;
      rd_err_q  <= (rd_sel.name == REG_NONE);
      rd_stat_q <= stat_rd_en_o;
      rd_high_q <= rd_word[0];
      if (rd_sel.name == REG_TIME_LO) begin
        time_hi_q <= now_ns_i[TS_W-1:AXI_DATA_W];
      end
    end
  end

  assign rd_data = !rd_stat_q ? rd_data_q :
                   rd_high_q ? stat_rd_data_i[63:32] : stat_rd_data_i[31:0];
  assign rd_err = rd_err_q;

  // Checks
`ifndef SYNTHESIS
  property p_drain_held;
    @(posedge clk_i) disable iff (!rst_ni) drain_req_o && !drained_i |=> drain_req_o;
  endproperty
  assert property (p_drain_held)
  else $error("vg_csr: drain request dropped before the pipeline drained");

  property p_commit_regs;
    @(posedge clk_i) disable iff (!rst_ni)
      (drain_req_q == (commit_state_q == COMMIT_DRAIN)) &&
      ((commit_state_q == COMMIT_STATIC) || (static_tc_q == '0));
  endproperty
  assert property (p_commit_regs)
  else $error("vg_csr: drain request or class count out of step with the commit state");

  property p_static_held;
    @(posedge clk_i) disable iff (!rst_ni)
      static_valid_o && !static_ready_i |=> static_valid_o && $stable(
        static_o
    );
  endproperty
  assert property (p_static_held)
  else $error("vg_csr: static rate changed before it was taken");

  property p_active_switch;
    @(posedge clk_i) disable iff (!rst_ni)
      !(commit_state_q == COMMIT_DRAIN && drained_i) |=> $stable(
        prm_o
    ) && $stable(
        glob_o
    );
  endproperty
  assert property (p_active_switch)
  else $error("vg_csr: active parameters changed outside a commit switch");

  property p_active_in_range;
    @(posedge clk_i) disable iff (!rst_ni) (commit_state_q == COMMIT_DRAIN) |-> params_ok;
  endproperty
  assert property (p_active_in_range)
  else $error("vg_csr: shadow values left their range during a commit");

  property p_irq_level;
    @(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q);
  endproperty
  assert property (p_irq_level)
  else $error("vg_csr: interrupt disagrees with status and enable");

  property p_cmd_done;
    @(posedge clk_i) disable iff (!rst_ni) cmd_busy |=> cmd_busy || irq_status_q[IRQ_CMD_DONE];
  endproperty
  assert property (p_cmd_done)
  else $error("vg_csr: command ended without CMD_DONE");

  property p_commit_done;
    @(posedge clk_i) disable iff (!rst_ni)
      commit_busy |=> commit_busy || irq_status_q[IRQ_COMMIT_DONE];
  endproperty
  assert property (p_commit_done)
  else $error("vg_csr: commit ended without COMMIT_DONE");

  property p_stat_addr;
    @(posedge clk_i) disable iff (!rst_ni)
      stat_rd_en_o |-> (stat_rd_addr_o[7] ? (stat_rd_addr_o[3:0] < 4'(NUM_PORT_DROPS)) :
                                            (stat_rd_addr_o[3:0] < 4'(NUM_CLASS_STATS)));
  endproperty
  assert property (p_stat_addr)
  else $error("vg_csr: statistics read outside the counter map");
`endif

endmodule
