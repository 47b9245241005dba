// Shared definitions of verdigris-cc
package vg_pkg;

  // Port field widths
  localparam int unsigned QPN_W = 13;
  localparam int unsigned TC_W = 3;
  localparam int unsigned NUM_TC = 8;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned ADJ_W = 15;
  localparam int unsigned BYTES_W = 16;

  // Reaction point formats
  localparam int unsigned RATE_W = 24;
  localparam int unsigned RATE_FRAC_W = 8;
  localparam int unsigned ALPHA_FRAC_W = 24;
  localparam int unsigned ALPHA_W = ALPHA_FRAC_W + 1;
  localparam logic [ALPHA_W-1:0] ALPHA_ONE = ALPHA_W'(1) << ALPHA_FRAC_W;
  localparam int unsigned STAGE_W = 8;
  localparam int unsigned GSHIFT_W = 4;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned EPOCH_W = 8;
  localparam logic [RATE_W-1:0] RATE_400G = RATE_W'(12_800_000);

  // Time formats
  localparam int unsigned TS_W = 48;
  localparam int unsigned TS_FRAC_W = 24;
  localparam int unsigned US_W = 32;
  // Timer deadlines in microseconds. Half the range must exceed the worst timer lateness.
  localparam int unsigned DL_W = 18;
  localparam int unsigned TMR_W = 12;
  localparam int unsigned NP_TS_W = 30;
  localparam int unsigned NWIN_W = 24;
  localparam int unsigned TB_INC_W = 32;

  // Per-byte interval: ivl_ns = mant * 2^(exp - IVL_BIAS), mant normalized to [2^15, 2^16)
  localparam int unsigned IVL_MANT_W = 16;
  localparam int unsigned IVL_EXP_W = 6;
  localparam int unsigned IVL_BIAS = 40;

  // Pacer departure fraction
  localparam int unsigned DEP_FRAC_W = 16;

  // Byte counter and B
  localparam int unsigned BCNT_W = 26;

  // Register interface
  localparam int unsigned AXI_ADDR_W = 16;
  localparam int unsigned AXI_DATA_W = 32;

  // Block configuration
  typedef struct packed {
    int unsigned num_qp;
    int unsigned wheel_slots;
    int unsigned wheel_banks;
    int unsigned wheel_sublists;
    int unsigned cal_fine_slots;
    int unsigned cal_coarse_slots;
    int unsigned sublists;
    int unsigned prefetch_depth;
    int unsigned cnp_fifo_depth;
    int unsigned side_fifo_depth;
    int unsigned np_queue_depth;
    int unsigned scrub_period;
    int unsigned ram_macro;
  } vg_cfg_t;

  localparam vg_cfg_t VG_CFG_FULL = '{
      num_qp: 8192,
      wheel_slots: 64,
      wheel_banks: 4,
      wheel_sublists: 2,
      cal_fine_slots: 2048,
      cal_coarse_slots: 64,
      sublists: 4,
      prefetch_depth: 8,
      cnp_fifo_depth: 64,
      side_fifo_depth: 16,
      np_queue_depth: 64,
      scrub_period: 4096,
      ram_macro: 0
  };

  localparam vg_cfg_t VG_CFG_ASAP7 = '{
      num_qp: 8192,
      wheel_slots: 64,
      wheel_banks: 4,
      wheel_sublists: 2,
      cal_fine_slots: 2048,
      cal_coarse_slots: 64,
      sublists: 4,
      prefetch_depth: 8,
      cnp_fifo_depth: 64,
      side_fifo_depth: 16,
      np_queue_depth: 64,
      scrub_period: 4096,
      ram_macro: 1
  };

  // Layout size: the ASAP7 build with fewer QPs, every other field as at full size
  localparam vg_cfg_t VG_CFG_LAYOUT = '{
      num_qp: 512,
      wheel_slots: 64,
      wheel_banks: 4,
      wheel_sublists: 2,
      cal_fine_slots: 2048,
      cal_coarse_slots: 64,
      sublists: 4,
      prefetch_depth: 8,
      cnp_fifo_depth: 64,
      side_fifo_depth: 16,
      np_queue_depth: 64,
      scrub_period: 4096,
      ram_macro: 1
  };

  localparam vg_cfg_t VG_CFG_PROOF = '{
      num_qp: 4,
      wheel_slots: 8,
      wheel_banks: 1,
      wheel_sublists: 1,
      cal_fine_slots: 8,
      cal_coarse_slots: 4,
      sublists: 1,
      prefetch_depth: 2,
      cnp_fifo_depth: 8,
      side_fifo_depth: 4,
      np_queue_depth: 4,
      scrub_period: 16,
      ram_macro: 0
  };

`ifdef VG_LAYOUT
  localparam vg_cfg_t VG_CFG_DEFAULT = VG_CFG_LAYOUT;
`elsif VG_ASAP7
  localparam vg_cfg_t VG_CFG_DEFAULT = VG_CFG_ASAP7;
`else
  localparam vg_cfg_t VG_CFG_DEFAULT = VG_CFG_FULL;
`endif

  // Class modes
  typedef enum logic [1:0] {
    MODE_DCQCN = 2'd0,
    MODE_STATIC = 2'd1,
    MODE_UNLIMITED = 2'd2
  } vg_mode_e;

  // Per-class parameter set
  typedef struct packed {
    vg_mode_e mode;
    logic rp_en;
    logic np_en;
    logic hai_en;
    logic tgt_clamp;
    logic [GSHIFT_W-1:0] g_shift;
    logic [STAGE_W-1:0] f_rounds;
    logic [TMR_W-1:0] k_us;
    logic [TMR_W-1:0] t_us;
    logic [BCNT_W-1:0] b_bytes;
    logic [RATE_W-1:0] r_ai;
    logic [RATE_W-1:0] r_hai;
    logic [RATE_W-1:0] min_rate;
    logic [RATE_W-1:0] max_rate;
    logic [RATE_W-1:0] static_rate;
    logic [NWIN_W-1:0] n_ns;
    logic [15:0] allowance_ns;
    logic [7:0] weight;
  } vg_class_param_t;

  localparam vg_class_param_t CLASS_PARAM_RESET = '{
      mode: MODE_DCQCN,
      rp_en: 1'b1,
      np_en: 1'b1,
      hai_en: 1'b1,
      tgt_clamp: 1'b1,
      g_shift: 4'd8,
      f_rounds: 8'd5,
      k_us: 12'd55,
      t_us: 12'd55,
      b_bytes: 26'd4_194_304,
      r_ai: 24'd6_400,
      r_hai: 24'd64_000,
      min_rate: 24'd3_200,
      max_rate: RATE_400G,
      static_rate: RATE_400G,
      n_ns: 24'd50_000,
      allowance_ns: 16'd256,
      weight: 8'd1
  };

  // Block-wide parameters
  typedef struct packed {
    logic [TC_W-1:0] cnp_tc;
    logic [15:0] cap_interval;
    logic [7:0] cap_burst;
    logic [TB_INC_W-1:0] tb_inc;
  } vg_glob_param_t;

  // 3.003003 ns per cycle in 8.24 fixed point
  localparam logic [TB_INC_W-1:0] TB_INC_333MHZ = 32'd50_381_707;

  localparam vg_glob_param_t GLOB_PARAM_RESET = '{
      cnp_tc: 3'd7,
      cap_interval: 16'd0,
      cap_burst: 8'd8,
      tb_inc: TB_INC_333MHZ
  };

  // Top-level port payloads
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0] tc;
    logic [LEN_W-1:0] len;
    logic signed [ADJ_W-1:0] adj;
  } vg_backlog_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0]  tc;
    logic [LEN_W-1:0] len;
  } vg_grant_t;

  typedef struct packed {
    logic [QPN_W-1:0]   qpn;
    logic [BYTES_W-1:0] bytes;
  } vg_compl_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0] tc;
    logic ce;
    logic cnp;
  } vg_rxmeta_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0]  tc;
  } vg_cnpreq_t;

  // Reaction point context
  typedef struct packed {
    logic [RATE_W-1:0] rc;
    logic [RATE_W-1:0] rt;
    logic [RATE_FRAC_W-1:0] rc_frac;
    logic [RATE_FRAC_W-1:0] rt_frac;
    logic [ALPHA_W-1:0] alpha;
    logic [STAGE_W-1:0] tstage;
    logic [STAGE_W-1:0] bstage;
    logic inc_flag;
    logic k_armed;
    logic t_armed;
    logic [DL_W-1:0] k_deadline;
    logic [DL_W-1:0] t_deadline;
    logic [TC_W-1:0] tc;
    logic created;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
  } vg_rp_ctx_t;

  localparam int unsigned CTX_W = $bits(vg_rp_ctx_t);
  localparam int unsigned CTX_WORDS = (CTX_W + 31) / 32;

  // Event pipeline inputs
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0]  tc;
  } vg_cnp_ev_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [GEN_W-1:0] gen;
  } vg_timer_ev_t;

  typedef struct packed {
    logic [QPN_W-1:0]   qpn;
    logic [EPOCH_W-1:0] epoch;
  } vg_byte_ev_t;

  typedef enum logic [1:0] {
    CFG_CREATE = 2'd0,
    CFG_DESTROY = 2'd1,
    CFG_CTX_READ = 2'd2,
    CFG_CTX_WRITE = 2'd3
  } vg_cfg_op_e;

  typedef struct packed {
    vg_cfg_op_e op;
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0] tc;
    vg_rp_ctx_t ctx;
  } vg_cfg_ev_t;

  // Command status codes
  typedef enum logic [3:0] {
    ST_OK = 4'd0,
    ST_BAD_QPN = 4'd1,
    ST_EXISTS = 4'd2,
    ST_MISSING = 4'd3,
    ST_QPS_EXIST = 4'd4,
    ST_BAD_OP = 4'd5,
    ST_BAD_PARAM = 4'd6
  } vg_status_e;

  typedef struct packed {
    vg_cfg_op_e op;
    logic [QPN_W-1:0] qpn;
    vg_status_e status;
    vg_rp_ctx_t ctx;
  } vg_cfg_rsp_t;

  // Reaction datapath
  typedef struct packed {
    logic cnp;
    logic alpha_decay;
    logic inc_timer;
    logic inc_byte;
  } vg_rp_op_t;

  typedef struct packed {
    vg_rp_op_t op;
    logic [RATE_W-1:0] rc;
    logic [RATE_W-1:0] rt;
    logic [RATE_FRAC_W-1:0] rc_frac;
    logic [RATE_FRAC_W-1:0] rt_frac;
    logic [ALPHA_W-1:0] alpha;
    logic [STAGE_W-1:0] tstage;
    logic [STAGE_W-1:0] bstage;
    logic inc_flag;
    vg_class_param_t prm;
  } vg_rpalu_in_t;

  typedef struct packed {
    logic [RATE_W-1:0] rc;
    logic [RATE_W-1:0] rt;
    logic [RATE_FRAC_W-1:0] rc_frac;
    logic [RATE_FRAC_W-1:0] rt_frac;
    logic [ALPHA_W-1:0] alpha;
    logic [STAGE_W-1:0] tstage;
    logic [STAGE_W-1:0] bstage;
    logic inc_flag;
    logic rate_changed;
  } vg_rpalu_out_t;

  localparam int unsigned RPALU_LAT = 3;

  // Event pipeline side effects
  typedef enum logic [1:0] {
    RU_RATE = 2'd0,
    RU_CREATE = 2'd1,
    RU_DESTROY = 2'd2,
    RU_STATIC = 2'd3
  } vg_ru_op_e;

  typedef struct packed {
    vg_ru_op_e op;
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0] tc;
    logic [GEN_W-1:0] gen;
    logic [RATE_W-1:0] rate;
  } vg_rate_upd_t;

  typedef struct packed {
    logic [IVL_MANT_W-1:0] mant;
    logic [IVL_EXP_W-1:0]  exp;
  } vg_ivl_t;

  typedef struct packed {
    vg_ru_op_e op;
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0] tc;
    logic [GEN_W-1:0] gen;
    vg_ivl_t ivl;
  } vg_ivl_upd_t;

  typedef struct packed {
    logic disarm;
    logic [QPN_W-1:0] qpn;
    logic [GEN_W-1:0] gen;
    logic [DL_W-1:0] deadline;
  } vg_arm_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic created;
    logic [TC_W-1:0] tc;
    logic [EPOCH_W-1:0] epoch;
  } vg_epoch_wr_t;

  typedef struct packed {
    logic create;
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0] tc;
  } vg_qp_ctl_t;

  // Pacer to arbiter
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [LEN_W-1:0] len;
  } vg_head_t;

  // Event trace
  typedef struct packed {
    vg_rp_op_t op;
    logic cfg;
    logic [QPN_W-1:0] qpn;
    logic [US_W-1:0] now_us;
    vg_rp_ctx_t ctx;
  } vg_trace_t;

  // Statistics
  typedef enum int unsigned {
    SC_GRANTS = 0,
    SC_GRANT_BYTES = 1,
    SC_CNP_SENT = 2,
    SC_CNP_DROPPED = 3,
    SC_CNP_RX = 4,
    SC_CNP_IGNORED = 5,
    SC_CE_MARKED = 6,
    SC_CE_IGNORED = 7,
    SC_COMPLETIONS = 8,
    SC_COMPL_BYTES = 9,
    SC_RATE_CUTS = 10,
    SC_TIMER_EVENTS = 11,
    SC_BYTE_EVENTS = 12,
    SC_PAUSED_CYCLES = 13
  } vg_stat_class_e;

  localparam int unsigned NUM_CLASS_STATS = 14;

  typedef enum int unsigned {
    PD_RX_CNP_BAD_QPN = 0,
    PD_RX_CNP_NOT_CREATED = 1,
    PD_RX_CNP_OVERFLOW = 2,
    PD_RX_CE_BAD_QPN = 3,
    PD_RX_CE_NOT_CREATED = 4,
    PD_BL_BAD_QPN = 5,
    PD_BL_NOT_CREATED = 6,
    PD_BL_BAD_CLASS = 7,
    PD_CPL_BAD_QPN = 8,
    PD_CPL_NOT_CREATED = 9
  } vg_port_drop_e;

  localparam int unsigned NUM_PORT_DROPS = 10;

  typedef struct packed {
    logic valid;
    logic [TC_W-1:0] tc;
    logic [BYTES_W-1:0] amount;
  } vg_stat_inc_t;

  localparam vg_stat_inc_t STAT_INC_NONE = '0;

  // Sticky error bits
  typedef enum int unsigned {
    ERR_CNP_OVERFLOW = 0,
    ERR_CNP_QUEUE_FULL = 1,
    ERR_BAD_QPN = 2,
    ERR_NOT_CREATED = 3
  } vg_err_e;

  localparam int unsigned NUM_ERRS = 4;

endpackage
