// Schedule pipeline of the pacer: the only reader and writer of the per-QP schedule table.
// It takes QPs leaving the head registers, activations and corrections from the report path,
// and creates and destroys, one per cycle, and places every QP that stays backlogged into
// the calendar with its departure time. Corrections to a QP that is already queued are kept
// as a pending amount and folded in when the QP comes back from its head register.
module vg_pacer_sched
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    localparam int unsigned QI = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1,
    localparam int unsigned HLEN_W = 1 + TC_W + LEN_W
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input logic [NUM_TC-1:0][DEP_W-1:0] floor_i,
    input logic [DEP_W-1:0] now_dep_i,
    input vg_ivl_t [NUM_TC-1:0] class_ivl_i,

    // Reset sweep
    input  logic          sweep_i,
    input  logic [QI-1:0] sweep_qpn_i,
    output logic          table_wr_o,

    // Table copies written by other owners
    input logic              hlen_wr_en_i,
    input logic [    QI-1:0] hlen_wr_qpn_i,
    input logic [HLEN_W-1:0] hlen_wr_data_i,

    // Create and destroy, always accepted
    input logic             ctl_valid_i,
    input logic             ctl_create_i,
    input logic [QPN_W-1:0] ctl_qpn_i,
    input logic [ TC_W-1:0] ctl_cls_i,

    // QPs leaving head registers
    input  logic       ret_valid_i,
    output logic       ret_ready_o,
    input  vg_pc_ret_t ret_i,

    // Activations and corrections
    input  logic       rep_valid_i,
    output logic       rep_ready_o,
    input  vg_pc_rep_t rep_i,

    // Destroy handshake
    input  logic freeze_i,
    output logic idle_o,

    // Calendar inserts and the departure copy read at head load
    output logic                          ins_valid_o,
    input  logic                          ins_ready_i,
    output vg_pc_ins_t                    ins_o,
    output logic                          pay_wr_en_o,
    output logic       [          QI-1:0] pay_wr_qpn_o,
    output logic       [DEP_W+PEND_W-1:0] pay_wr_data_o,

    // Corrections waiting for a QP that is already queued
    output logic                     adj_snoop_valid_o,
    output logic        [ QPN_W-1:0] adj_snoop_qpn_o,
    output logic        [  TC_W-1:0] adj_snoop_cls_o,
    output logic signed [PEND_W-1:0] adj_snoop_amount_o,

    // A positive correction has been applied and its snoop sent
    output logic later_done_o
);

  localparam int unsigned INS_DEPTH = 8;
  localparam int unsigned INS_CNT_W = $clog2(INS_DEPTH + 1);
  localparam int unsigned CTL_DEPTH = 4;
  localparam int unsigned SHARE_W = 3;
  localparam logic [2**SHARE_W-1:0] REPORT_SLOTS = 8'b0100_1001;
  localparam logic [2**SHARE_W-1:0] RUN_SLOTS = 8'b0101_1101;

  typedef struct packed {
    logic created;
    logic [TC_W-1:0] cls;
    logic linked;
    logic [DEP_W-1:0] dep;
    logic signed [PEND_W-1:0] pend;
  } sched_t;

  typedef struct packed {
    logic created;
    logic [TC_W-1:0] cls;
    logic [LEN_W-1:0] len;
  } hlen_t;

  typedef enum logic [2:0] {
    OP_RET = 3'd0,
    OP_REP = 3'd1,
    OP_CREATE = 3'd2,
    OP_DESTROY = 3'd3
  } op_e;

  typedef struct packed {
    logic valid;
    op_e kind;
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0] cls;
    logic [DEP_W-1:0] dep;
    logic signed [PEND_W-1:0] seen;
    logic activate;
    logic adjust;
    logic signed [ADJ_W-1:0] adj;
    vg_ivl_t ivl;
  } op_t;

  typedef struct packed {
    logic create;
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0] cls;
  } ctl_t;

  // Create and destroy queue
  ctl_t ctl_in;
  ctl_t ctl_head;
  logic ctl_pending;
  logic ctl_pop;
  logic ctl_push_ready;
  logic [$clog2(CTL_DEPTH+1)-1:0] unused_ctl_count;

  assign ctl_in = '{create: ctl_create_i, qpn: ctl_qpn_i, cls: ctl_cls_i};

  vg_fifo #(
      .T    (ctl_t),
      .DEPTH(CTL_DEPTH)
  ) u_ctl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ctl_valid_i),
      .push_ready_o(ctl_push_ready),
      .push_data_i (ctl_in),
      .pop_valid_o (ctl_pending),
      .pop_ready_i (ctl_pop),
      .pop_data_o  (ctl_head),
      .count_o     (unused_ctl_count)
  );

  // Issue
  logic [INS_CNT_W-1:0] ins_count;
  logic room;
  logic [SHARE_W-1:0] share_count;
  logic after_correction;
  logic correction_run;
  logic rep_turn;
  op_t op_s0;
  op_t op_s1;
  op_t op_s2;
  op_t op_s3;

  assign room = !freeze_i && (ins_count <= INS_CNT_W'(INS_DEPTH - 4));

  // While returns wait, reports get three issue slots in eight, or five in eight while
  // corrections follow corrections. A run of corrections is the backlog of stale reports after
  // a cold start, which must drain for the grant rate to recover. Activations get no more,
  // because they would fill one class faster than its returns can drain it.
  assign correction_run = after_correction && !rep_i.activate;
  assign rep_turn = correction_run ? RUN_SLOTS[share_count] : REPORT_SLOTS[share_count];

  // The class of a correction is read a stage ahead of the write forwarding, so a report does
  // not issue right behind a create, whose class it could miss
  logic create_ahead;

  assign create_ahead = op_s1.valid && (op_s1.kind == OP_CREATE);

  always_comb begin
    op_s0 = '0;
    ctl_pop = 1'b0;
    ret_ready_o = 1'b0;
    rep_ready_o = 1'b0;
    if (room) begin
      if (ctl_pending) begin
        ctl_pop = 1'b1;
        op_s0.valid = 1'b1;
        op_s0.kind = ctl_head.create ? OP_CREATE : OP_DESTROY;
        op_s0.qpn = ctl_head.qpn;
        op_s0.cls = ctl_head.cls;
      end else if (rep_valid_i && (rep_turn || !ret_valid_i) && !create_ahead) begin
        rep_ready_o = 1'b1;
        op_s0.valid = 1'b1;
        op_s0.kind = OP_REP;
        op_s0.qpn = rep_i.qpn;
        op_s0.activate = rep_i.activate;
        op_s0.adjust = rep_i.adjust;
        op_s0.adj = rep_i.adj;
        op_s0.ivl = rep_i.ivl;
      end else if (ret_valid_i) begin
        ret_ready_o = 1'b1;
        op_s0.valid = 1'b1;
        op_s0.kind  = OP_RET;
        op_s0.qpn   = ret_i.qpn;
        op_s0.dep   = ret_i.dep;
        op_s0.seen  = ret_i.seen;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_count <= '0;
    end else if (op_s0.valid) begin
      share_count <= share_count + SHARE_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_correction <= 1'b0;
    end else if (rep_ready_o) begin
      after_correction <= !rep_i.activate;
    end
  end

  // Tables
  sched_t rd_sched;
  hlen_t rd_hlen;
  logic wr_en;
  logic [QI-1:0] wr_qpn;
  sched_t wr_data;

  vg_ram_1r1w #(
      .DEPTH    (CFG.num_qp),
      .WIDTH    ($bits(sched_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_sched (
      .clk_i    (clk_i),
      .rd_en_i  (op_s0.valid),
      .rd_addr_i(op_s0.qpn[QI-1:0]),
      .rd_data_o(rd_sched),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_qpn),
      .wr_data_i(wr_data)
  );

  // Created flags. The reset sweep clears only these, so it meets creates and destroys on
  // their write port but never a return or a report.
  logic rd_created;
  logic s3_created;
  logic created_wr;

  assign created_wr = op_s3.valid && (op_s3.kind == OP_CREATE || op_s3.kind == OP_DESTROY);
  assign table_wr_o = created_wr;

  vg_ram_1r1w #(
      .DEPTH    (CFG.num_qp),
      .WIDTH    (1),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_created (
      .clk_i    (clk_i),
      .rd_en_i  (op_s0.valid),
      .rd_addr_i(op_s0.qpn[QI-1:0]),
      .rd_data_o(rd_created),
      .wr_en_i  (sweep_i || created_wr),
      .wr_addr_i(created_wr ? wr_qpn : sweep_qpn_i),
      .wr_data_i(created_wr && (op_s3.kind == OP_CREATE))
  );

  vg_ram_1r1w #(
      .DEPTH    (CFG.num_qp),
      .WIDTH    (HLEN_W),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_hlen (
      .clk_i    (clk_i),
      .rd_en_i  (op_s0.valid),
      .rd_addr_i(op_s0.qpn[QI-1:0]),
      .rd_data_o(rd_hlen),
      .wr_en_i  (hlen_wr_en_i),
      .wr_addr_i(hlen_wr_qpn_i),
      .wr_data_i(hlen_wr_data_i)
  );

  // Pipeline registers
  logic [3:1] wb_valid;
  logic [3:1][QI-1:0] wb_qpn;
  sched_t [3:1] wb_data;
  sched_t s3_sched;
  hlen_t s3_hlen;
  logic [DEP_W-1:0] s3_scaled;
  logic s3_negative;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_s1 <= '0;
      op_s2 <= '0;
      op_s3 <= '0;
      wb_valid <= '0;
    end else begin
      op_s1 <= op_s0;
      op_s2 <= op_s1;
      op_s3 <= op_s2;
      wb_valid <= {wb_valid[2:1], wr_en};
    end
  end

  always_ff @(posedge clk_i) begin
    wb_qpn  <= {wb_qpn[2:1], wr_qpn};
    wb_data <= {wb_data[2:1], wr_data};
  end

  // Correction amount, at the interval that came with the report and with the class taken
  // from the freshest copy of the entry. The sign is split off a stage ahead and applied in
  // the adds of stage 3, because the multiply stage has no time left for a negation.
  logic [ADJ_W-1:0] s2_magnitude;
  logic s2_negative;
  logic [TC_W-1:0] s2_cls;
  vg_ivl_t s2_ivl;

  always_ff @(posedge clk_i) begin
    s2_negative  <= op_s1.adj[ADJ_W-1];
    s2_magnitude <= op_s1.adj[ADJ_W-1] ? ADJ_W'(-op_s1.adj) : ADJ_W'(op_s1.adj);
  end

  always_comb begin
    s2_cls = rd_sched.cls;
    for (int age = 2; age >= 1; age--) begin
      if (wb_valid[age] && wb_qpn[age] == op_s2.qpn[QI-1:0]) begin
        s2_cls = wb_data[age].cls;
      end
    end
    s2_ivl = mode_ivl(prm_i[s2_cls].mode, op_s2.ivl, class_ivl_i[s2_cls]);
  end

  always_ff @(posedge clk_i) begin
    s3_sched <= rd_sched;
    s3_created <= rd_created;
    s3_hlen <= rd_hlen;
    s3_scaled <= scale_product(32'(s2_magnitude) * 32'(s2_ivl.mant), s2_ivl.exp);
    s3_negative <= s2_negative;
  end

  // Writes issued after this entry was read are forwarded, newest first
  sched_t cur;

  always_comb begin
    cur = s3_sched;
    cur.created = s3_created;
    for (int age = 3; age >= 1; age--) begin
      if (wb_valid[age] && wb_qpn[age] == op_s3.qpn[QI-1:0]) begin
        cur = wb_data[age];
      end
    end
  end

  // New entry
  sched_t next_entry;
  logic do_insert;
  logic [DEP_W-1:0] moved;
  logic [DEP_W-1:0] floor_dep;
  logic unlimited;
  logic signed [PEND_W-1:0] pend_sum;

  // Subtraction as an inverted operand and a carry in
  logic [DEP_W-1:0] s3_flipped;

  assign s3_flipped = s3_scaled ^ {DEP_W{s3_negative}};
  assign moved = cur.dep + s3_flipped + DEP_W'(s3_negative);
  assign floor_dep = floor_i[cur.cls];
  assign unlimited = (prm_i[cur.cls].mode == MODE_UNLIMITED);
  assign pend_sum = cur.pend + PEND_W'(s3_flipped) + PEND_W'(s3_negative);

  always_comb begin
    next_entry = cur;
    do_insert = 1'b0;
    wr_en = 1'b0;
    case (op_s3.kind)
      OP_CREATE: begin
        wr_en = op_s3.valid;
        next_entry = '{created: 1'b1, cls: op_s3.cls, linked: 1'b0, dep: now_dep_i, pend: '0};
      end
      OP_DESTROY: begin
        wr_en = op_s3.valid;
        next_entry = '0;
        next_entry.dep = cur.dep;
      end
      // An unlimited QP is placed at the floor, so a lead it kept from a paced mode does not
      // hold it back once its class is paced again
      OP_RET: begin
        wr_en = op_s3.valid && cur.created;
        next_entry.dep = unlimited ? floor_dep : op_s3.dep + widen(cur.pend - op_s3.seen);
        next_entry.pend = '0;
        next_entry.linked = (s3_hlen.len != '0);
        do_insert = wr_en && next_entry.linked;
      end
      default: begin
        wr_en = op_s3.valid && cur.created;
        if (op_s3.adjust) begin
          if (cur.linked) begin
            next_entry.pend = pend_sum;
          end else begin
            next_entry.dep = moved;
          end
        end
        if (op_s3.activate && !cur.linked) begin
          if (unlimited) begin
            next_entry.dep = floor_dep;
          end else if (op_s3.adjust) begin
            next_entry.dep = ($signed(moved - floor_dep) < 0) ? floor_dep : moved;
          end else begin
            next_entry.dep = ($signed(cur.dep - floor_dep) < 0) ? floor_dep : cur.dep;
          end
          next_entry.linked = 1'b1;
          do_insert = wr_en;
        end
      end
    endcase
  end

  assign wr_qpn  = op_s3.qpn[QI-1:0];
  assign wr_data = next_entry;

  // Calendar inserts
  vg_pc_ins_t ins_data;
  logic ins_push_ready;

  assign ins_data = '{
          qpn: op_s3.qpn,
          cls: next_entry.cls,
          slot: next_entry.dep[DEP_W-1:SLOT_LSB]
      };

  vg_fifo #(
      .T    (vg_pc_ins_t),
      .DEPTH(INS_DEPTH)
  ) u_ins_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(do_insert),
      .push_ready_o(ins_push_ready),
      .push_data_i (ins_data),
      .pop_valid_o (ins_valid_o),
      .pop_ready_i (ins_ready_i),
      .pop_data_o  (ins_o),
      .count_o     (ins_count)
  );

  // A correction to a queued QP is added to its departure copy and sent to the queued
  // entries, which keep the total they have seen. When the QP comes back from its head
  // register, the part it has not seen is folded in.
  logic adj_queued;

  assign adj_queued = wr_en && (op_s3.kind == OP_REP) && op_s3.adjust && cur.linked;
  assign pay_wr_en_o = do_insert || adj_queued;
  assign pay_wr_qpn_o = op_s3.qpn[QI-1:0];
  assign pay_wr_data_o = adj_queued ? {pend_sum, cur.dep + widen(
      pend_sum
  )} : {PEND_W'(0), next_entry.dep};

  // The head register sees the snoop one cycle after it is sent, so the report path keeps a
  // positive correction listed until then
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adj_snoop_valid_o <= 1'b0;
      later_done_o <= 1'b0;
    end else begin
      adj_snoop_valid_o <= adj_queued;
      later_done_o <= op_s3.valid && (op_s3.kind == OP_REP) && op_s3.adjust && !op_s3.adj[ADJ_W-1];
    end
  end

  always_ff @(posedge clk_i) begin
    adj_snoop_qpn_o <= op_s3.qpn;
    adj_snoop_cls_o <= cur.cls;
    adj_snoop_amount_o <= PEND_W'(s3_flipped) + PEND_W'(s3_negative);
  end

  logic unused_bits;

  assign unused_bits = ^{
    op_s3.adj[ADJ_W-2:0], op_s3.activate && op_s3.adjust, op_s3.ivl, s3_hlen.created, s3_hlen.cls
  };

  assign idle_o = !op_s1.valid && !op_s2.valid && !op_s3.valid && !ins_valid_o;

  // Checks
`ifndef SYNTHESIS
  property p_ins_room;
    @(posedge clk_i) disable iff (!rst_ni) do_insert |-> ins_push_ready;
  endproperty
  assert property (p_ins_room)
  else $error("vg_pacer_sched: insert FIFO overflow");

  property p_ctl_room;
    @(posedge clk_i) disable iff (!rst_ni) ctl_valid_i |-> ctl_push_ready;
  endproperty
  assert property (p_ctl_room)
  else $error("vg_pacer_sched: create and destroy queue overflow");

  property p_create_fresh;
    @(posedge clk_i) disable iff (!rst_ni) op_s3.valid && op_s3.kind == OP_CREATE |-> !cur.created;
  endproperty
  assert property (p_create_fresh)
  else $error("vg_pacer_sched: create of a QP that exists");
`endif

endmodule
