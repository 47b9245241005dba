// Register map: addresses, access, reset values, defined bits and commit ranges

typedef enum {
  REG_RO,      // fixed value
  REG_LIVE,    // read only, value moves (STATUS, TIME_LO, TIME_HI)
  REG_RW,
  REG_W1C,
  REG_WO,
  REG_SHADOW,
  REG_ACTIVE,
  REG_STAT
} vg_reg_kind_e;

typedef struct {
  logic [15:0] addr;
  string name;
  vg_reg_kind_e kind;
  logic [31:0] reset;
  logic [31:0] mask;
} vg_reg_t;

class vg_reg_model;
  // Block registers
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] VERSION = 16'h0004;
  localparam logic [15:0] NUM_QP = 16'h0008;
  localparam logic [15:0] STATUS = 16'h000C;
  localparam logic [15:0] IRQ_STATUS = 16'h0010;
  localparam logic [15:0] IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] TIME_LO = 16'h0018;
  localparam logic [15:0] TIME_HI = 16'h001C;
  localparam logic [15:0] CMD = 16'h0040;
  localparam logic [15:0] CMD_QPN = 16'h0044;
  localparam logic [15:0] CMD_STATUS = 16'h0048;
  localparam logic [15:0] CMD_DATA0 = 16'h0050;
  localparam logic [15:0] COMMIT = 16'h0080;
  localparam logic [15:0] COMMIT_STATUS = 16'h0084;
  localparam logic [15:0] CNP_CLASS = 16'h0100;
  localparam logic [15:0] CNP_CAP = 16'h0104;
  localparam logic [15:0] TB_INC = 16'h0108;
  localparam logic [15:0] ACTIVE_OFFSET = 16'h0080;

  // Class sets
  localparam logic [15:0] CLASS_SHADOW = 16'h1000;
  localparam logic [15:0] CLASS_ACTIVE = 16'h2000;
  localparam logic [15:0] CTRL = 16'h00;
  localparam logic [15:0] TIMERS = 16'h04;
  localparam logic [15:0] B_BYTES = 16'h08;
  localparam logic [15:0] R_AI = 16'h0C;
  localparam logic [15:0] R_HAI = 16'h10;
  localparam logic [15:0] MIN_RATE = 16'h14;
  localparam logic [15:0] MAX_RATE = 16'h18;
  localparam logic [15:0] STATIC_RATE = 16'h1C;
  localparam logic [15:0] N_NS = 16'h20;
  localparam logic [15:0] ALLOWANCE_NS = 16'h24;
  localparam int unsigned CLASS_REGS = 10;

  // Statistics
  localparam logic [15:0] CLASS_STATS = 16'h4000;
  localparam logic [15:0] PORT_DROPS = 16'h4800;

  // Interrupt bits
  localparam int unsigned IRQ_CMD_DONE = 0;
  localparam int unsigned IRQ_COMMIT_DONE = 1;
  localparam int unsigned IRQ_CNP_OVERFLOW = 4;
  localparam int unsigned IRQ_CNP_QUEUE_FULL = 5;
  localparam int unsigned IRQ_BAD_QPN = 6;
  localparam int unsigned IRQ_NOT_CREATED = 7;
  localparam logic [31:0] IRQ_MASK = 32'h0000_00F3;

  // Commands
  localparam int unsigned OP_CREATE = 1;
  localparam int unsigned OP_DESTROY = 2;
  localparam int unsigned OP_CTX_READ = 3;
  localparam int unsigned OP_CTX_WRITE = 4;
  localparam int unsigned OP_TB_LOAD = 5;
  localparam int unsigned OP_SNAPSHOT = 6;

  localparam logic [31:0] CTRL_RESET = 32'h0105_08F0;
  localparam logic [31:0] CTRL_MASK = 32'hFFFF_0FF3;
  localparam int unsigned RATE_MAX = 12_800_000;

  vg_reg_t regs[$];
  int position[int];

  // Shadow values written by the tests and the active values they expect
  logic [31:0] shadow[int];
  logic [31:0] active[int];

  function new(int unsigned num_qp);
    logic [31:0] class_reset[CLASS_REGS] = '{
        CTRL_RESET,
        32'h0037_0037,
        32'd4_194_304,
        32'd6_400,
        32'd64_000,
        32'd3_200,
        32'd12_800_000,
        32'd12_800_000,
        32'd50_000,
        32'd256
    };
    logic [31:0] class_mask[CLASS_REGS] = '{
        CTRL_MASK,
        32'h0FFF_0FFF,
        32'h03FF_FFFF,
        32'h00FF_FFFF,
        32'h00FF_FFFF,
        32'h00FF_FFFF,
        32'h00FF_FFFF,
        32'h00FF_FFFF,
        32'h00FF_FFFF,
        32'h0000_FFFF
    };
    string class_names[CLASS_REGS] = '{
        "CTRL",
        "TIMERS",
        "B_BYTES",
        "R_AI",
        "R_HAI",
        "MIN_RATE",
        "MAX_RATE",
        "STATIC_RATE",
        "N_NS",
        "ALLOWANCE_NS"
    };

    add(ID, "ID", REG_RO, 32'h5647_4343, '1);
    add(VERSION, "VERSION", REG_RO, 32'h0001_0000, '1);
    add(NUM_QP, "NUM_QP", REG_RO, num_qp, '1);
    add(STATUS, "STATUS", REG_LIVE, 0, 32'h7);
    add(IRQ_STATUS, "IRQ_STATUS", REG_W1C, 0, IRQ_MASK);
    add(IRQ_ENABLE, "IRQ_ENABLE", REG_RW, 0, IRQ_MASK);
    add(TIME_LO, "TIME_LO", REG_LIVE, 0, '1);
    add(TIME_HI, "TIME_HI", REG_LIVE, 0, 32'h0000_FFFF);
    add(CMD, "CMD", REG_WO, 0, 32'h0000_070F);
    add(CMD_QPN, "CMD_QPN", REG_RW, 0, 32'h0000_1FFF);
    add(CMD_STATUS, "CMD_STATUS", REG_RO, 0, 32'h8000_0F0F);
    for (int i = 0; i < 5; i++)
      add(CMD_DATA0 + 16'(4 * i), $sformatf("CMD_DATA%0d", i), REG_RW, 0, '1);
    add(COMMIT, "COMMIT", REG_WO, 0, 32'h1);
    add(COMMIT_STATUS, "COMMIT_STATUS", REG_RO, 0, 32'h8000_000F);
    add(CNP_CLASS, "CNP_CLASS", REG_SHADOW, 7, 32'h7);
    add(CNP_CAP, "CNP_CAP", REG_SHADOW, 32'h0008_0000, 32'h00FF_FFFF);
    add(TB_INC, "TB_INC", REG_SHADOW, 32'd50_381_707, '1);
    add(CNP_CLASS + ACTIVE_OFFSET, "CNP_CLASS active", REG_ACTIVE, 7, 32'h7);
    add(CNP_CAP + ACTIVE_OFFSET, "CNP_CAP active", REG_ACTIVE, 32'h0008_0000, 32'h00FF_FFFF);
    add(TB_INC + ACTIVE_OFFSET, "TB_INC active", REG_ACTIVE, 32'd50_381_707, '1);

    for (int c = 0; c < 8; c++) begin
      for (int r = 0; r < CLASS_REGS; r++) begin
        add(class_addr(c, 16'(4 * r)), $sformatf("%s[%0d]", class_names[r], c), REG_SHADOW,
            class_reset[r], class_mask[r]);
        add(class_addr(c, 16'(4 * r), 1'b1), $sformatf("%s[%0d] active", class_names[r], c),
            REG_ACTIVE, class_reset[r], class_mask[r]);
      end
    end

    for (int c = 0; c < 8; c++)
      for (int i = 0; i < 14; i++)
        for (int h = 0; h < 2; h++)
          add(stat_addr(c, i) + 16'(4 * h), $sformatf("class stat %0d[%0d].%0d", i, c, h), REG_STAT,
              0, '1);
    for (int k = 0; k < 10; k++)
      for (int h = 0; h < 2; h++)
        add(drop_addr(k) + 16'(4 * h), $sformatf("port drop %0d.%0d", k, h), REG_STAT, 0, '1);

    reset_values();
  endfunction

  function void add(logic [15:0] addr, string name, vg_reg_kind_e kind, logic [31:0] reset,
                    logic [31:0] mask);
    vg_reg_t r;
    r.addr = addr;
    r.name = name;
    r.kind = kind;
    r.reset = reset;
    r.mask = mask;
    position[addr] = regs.size();
    regs.push_back(r);
  endfunction

  function void reset_values();
    foreach (regs[i]) begin
      if (regs[i].kind == REG_SHADOW) shadow[regs[i].addr] = regs[i].reset;
      if (regs[i].kind == REG_ACTIVE) active[regs[i].addr] = regs[i].reset;
    end
  endfunction

  static function logic [15:0] class_addr(int unsigned c, logic [15:0] offset, bit act = 1'b0);
    return (act ? CLASS_ACTIVE : CLASS_SHADOW) + 16'(16'h40 * c) + offset;
  endfunction

  static function logic [15:0] stat_addr(int unsigned c, int unsigned i);
    return CLASS_STATS + 16'(16'h80 * c) + 16'(8 * i);
  endfunction

  static function logic [15:0] drop_addr(int unsigned k);
    return PORT_DROPS + 16'(8 * k);
  endfunction

  static function logic [15:0] active_of(logic [15:0] addr);
    if (addr >= CLASS_SHADOW && addr < CLASS_ACTIVE) return addr + 16'h1000;
    return addr + ACTIVE_OFFSET;
  endfunction

  function bit mapped(logic [15:0] addr);
    return position.exists(addr);
  endfunction

  function vg_reg_t get(logic [15:0] addr);
    return regs[position[addr]];
  endfunction

  // Range rules applied at a commit
  function bit class_in_range(int unsigned c, output string why);
    logic [31:0] ctrl = shadow[class_addr(c, CTRL)];
    logic [31:0] timers = shadow[class_addr(c, TIMERS)];
    logic [31:0] b_bytes = shadow[class_addr(c, B_BYTES)];
    logic [31:0] min_rate = shadow[class_addr(c, MIN_RATE)];
    logic [31:0] max_rate = shadow[class_addr(c, MAX_RATE)];
    logic [31:0] static_rate = shadow[class_addr(c, STATIC_RATE)];
    why = "";
    if (ctrl[1:0] > 2) why = "mode";
    else if (ctrl[23:16] == 0) why = "f_rounds";
    else if (ctrl[31:24] == 0) why = "weight";
    else if (timers[11:0] == 0) why = "k_us";
    else if (timers[27:16] == 0) why = "t_us";
    else if (b_bytes < 64) why = "b_bytes";
    else if (min_rate == 0 || min_rate > max_rate) why = "min_rate";
    else if (max_rate > RATE_MAX) why = "max_rate";
    else if (static_rate == 0 || static_rate > RATE_MAX) why = "static_rate";
    return why == "";
  endfunction

  function bit commit_valid(output string why);
    for (int c = 0; c < 8; c++) begin
      if (!class_in_range(c, why)) begin
        why = $sformatf("class %0d %s", c, why);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function void apply_commit();
    foreach (shadow[a]) active[active_of(16'(a))] = shadow[a];
  endfunction

  // Active class parameters as the design's struct
  function vg_pkg::vg_class_param_t class_params(int unsigned c, bit use_shadow = 1'b0);
    vg_pkg::vg_class_param_t p;
    logic [31:0] v[CLASS_REGS];
    for (int r = 0; r < CLASS_REGS; r++)
    v[r] = use_shadow ? shadow[class_addr(c, 16'(4*r))] : active[class_addr(c, 16'(4*r), 1'b1)];
    p.mode = vg_pkg::vg_mode_e'(v[0][1:0]);
    p.rp_en = v[0][4];
    p.np_en = v[0][5];
    p.hai_en = v[0][6];
    p.tgt_clamp = v[0][7];
    p.g_shift = v[0][11:8];
    p.f_rounds = v[0][23:16];
    p.weight = v[0][31:24];
    p.k_us = v[1][11:0];
    p.t_us = v[1][27:16];
    p.b_bytes = v[2][25:0];
    p.r_ai = v[3][23:0];
    p.r_hai = v[4][23:0];
    p.min_rate = v[5][23:0];
    p.max_rate = v[6][23:0];
    p.static_rate = v[7][23:0];
    p.n_ns = v[8][23:0];
    p.allowance_ns = v[9][15:0];
    return p;
  endfunction
endclass
