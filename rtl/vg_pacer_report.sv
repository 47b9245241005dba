// Backlog-report path of the pacer. Each report is checked against the QP's head-length
// entry (created, class, length), the entry is rewritten, and the result goes three ways:
// an activation or correction to the schedule pipeline, a length update to the queued
// entries of the head unit, and the drop counters. Creates and destroys from the
// reciprocal unit share the same read-modify-write pipeline ahead of reports.
module vg_pacer_report
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type backlog_t = vg_backlog_t,
    localparam int unsigned QI = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1,
    localparam int unsigned HLEN_W = 1 + TC_W + LEN_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Reset sweep
    input logic          sweep_i,
    input logic [QI-1:0] sweep_qpn_i,

    // Reports
    input  logic     bl_valid_i,
    output logic     bl_ready_o,
    input  backlog_t bl_i,

    // Create and destroy
    input logic             ctl_valid_i,
    input logic             ctl_create_i,
    input logic [QPN_W-1:0] ctl_qpn_i,
    input logic [ TC_W-1:0] ctl_cls_i,

    // Head-length writes, shared by every copy of the table
    output logic              hlen_wr_en_o,
    output logic [    QI-1:0] hlen_wr_qpn_o,
    output logic [HLEN_W-1:0] hlen_wr_data_o,

    // Activations and corrections
    output logic       rep_valid_o,
    input  logic       rep_ready_i,
    output vg_pc_rep_t rep_o,

    // Updates for queued entries
    output logic         snoop_valid_o,
    output vg_pc_snoop_t snoop_o,

    output logic drop_bad_qpn_o,
    output logic drop_not_created_o,
    output logic drop_bad_class_o
);

  typedef struct packed {
    logic created;
    logic [TC_W-1:0] cls;
    logic [LEN_W-1:0] len;
  } hlen_t;

  typedef struct packed {
    logic valid;
    logic ctl;
    logic create;
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0] cls;
    logic [LEN_W-1:0] len;
    logic signed [ADJ_W-1:0] adj;
  } op_t;

  localparam int unsigned REP_DEPTH = 8;
  localparam int unsigned REP_CNT_W = $clog2(REP_DEPTH + 1);

  logic take_report;
  logic in_range;
  op_t op_s0;
  op_t op_s1;
  op_t op_s2;
  hlen_t rd_data;
  hlen_t cur;
  hlen_t next_entry;
  logic wr_en;
  logic [QI-1:0] wr_qpn;
  hlen_t wr_data;
  logic w1_valid;
  logic [QI-1:0] w1_qpn;
  hlen_t w1_data;
  logic w2_valid;
  logic [QI-1:0] w2_qpn;
  hlen_t w2_data;
  logic good_report;
  logic rep_push;
  vg_pc_rep_t rep_data;
  logic [REP_CNT_W-1:0] rep_count;
  logic rep_push_ready;

  // Input select
  assign bl_ready_o = !ctl_valid_i && (rep_count <= REP_CNT_W'(REP_DEPTH - 3));
  assign take_report = bl_valid_i && bl_ready_o;
  assign in_range = (32'(bl_i.qpn) < CFG.num_qp);

  always_comb begin
    op_s0 = '0;
    if (ctl_valid_i) begin
      op_s0.valid  = 1'b1;
      op_s0.ctl    = 1'b1;
      op_s0.create = ctl_create_i;
      op_s0.qpn    = ctl_qpn_i;
      op_s0.cls    = ctl_cls_i;
    end else if (take_report && in_range && !sweep_i) begin
      op_s0.valid = 1'b1;
      op_s0.qpn   = bl_i.qpn;
      op_s0.cls   = bl_i.tc;
      op_s0.len   = bl_i.len;
      op_s0.adj   = bl_i.adj;
    end
  end

  vg_ram_1r1w #(
      .DEPTH    (CFG.num_qp),
      .WIDTH    (HLEN_W),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_hlen (
      .clk_i    (clk_i),
      .rd_en_i  (op_s0.valid),
      .rd_addr_i(op_s0.qpn[QI-1:0]),
      .rd_data_o(rd_data),
      .wr_en_i  (hlen_wr_en_o),
      .wr_addr_i(hlen_wr_qpn_o),
      .wr_data_i(hlen_wr_data_o)
  );

  // Pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_s1 <= '0;
      op_s2 <= '0;
      w1_valid <= 1'b0;
      w2_valid <= 1'b0;
    end else begin
      op_s1 <= op_s0;
      op_s2 <= op_s1;
      w1_valid <= wr_en;
      w2_valid <= w1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    w1_qpn  <= wr_qpn;
    w1_data <= wr_data;
    w2_qpn  <= w1_qpn;
    w2_data <= w1_data;
  end

  // Writes of the last two cycles are not yet visible in the read data
  always_comb begin
    cur = rd_data;
    if (w2_valid && w2_qpn == op_s2.qpn[QI-1:0]) begin
      cur = w2_data;
    end
    if (w1_valid && w1_qpn == op_s2.qpn[QI-1:0]) begin
      cur = w1_data;
    end
  end

  assign good_report = op_s2.valid && !op_s2.ctl && cur.created && (cur.cls == op_s2.cls);

  always_comb begin
    next_entry = cur;
    if (op_s2.ctl) begin
      next_entry.created = op_s2.create;
      next_entry.cls = op_s2.create ? op_s2.cls : '0;
      next_entry.len = '0;
    end else begin
      next_entry.len = op_s2.len;
    end
  end

  assign wr_en = op_s2.valid && (op_s2.ctl || good_report);
  assign wr_qpn = op_s2.qpn[QI-1:0];
  assign wr_data = next_entry;

  assign hlen_wr_en_o = sweep_i || wr_en;
  assign hlen_wr_qpn_o = sweep_i ? sweep_qpn_i : wr_qpn;
  assign hlen_wr_data_o = sweep_i ? '0 : wr_data;

  // Activations and corrections
  always_comb begin
    rep_data = '0;
    rep_data.qpn = op_s2.qpn;
    rep_data.activate = (cur.len == '0) && (op_s2.len != '0);
    rep_data.adjust = (op_s2.adj != '0);
    rep_data.adj = op_s2.adj;
  end

  assign rep_push = good_report && (rep_data.activate || rep_data.adjust);

  vg_fifo #(
      .T    (vg_pc_rep_t),
      .DEPTH(REP_DEPTH)
  ) u_rep_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rep_push),
      .push_ready_o(rep_push_ready),
      .push_data_i (rep_data),
      .pop_valid_o (rep_valid_o),
      .pop_ready_i (rep_ready_i),
      .pop_data_o  (rep_o),
      .count_o     (rep_count)
  );

  // Updates for entries already past the table read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_o <= 1'b0;
    end else begin
      snoop_valid_o <= good_report;
    end
  end

  always_ff @(posedge clk_i) begin
    snoop_o.qpn <= op_s2.qpn;
    snoop_o.cls <= op_s2.cls;
    snoop_o.len <= op_s2.len;
  end

  // Drops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_bad_qpn_o <= 1'b0;
      drop_not_created_o <= 1'b0;
      drop_bad_class_o <= 1'b0;
    end else begin
      drop_bad_qpn_o <= take_report && !in_range;
      drop_not_created_o <= (take_report && in_range && sweep_i) ||
                            (op_s2.valid && !op_s2.ctl && !cur.created);
      drop_bad_class_o <= op_s2.valid && !op_s2.ctl && cur.created && (cur.cls != op_s2.cls);
    end
  end

  // Checks
`ifndef SYNTHESIS
  property p_rep_room;
    @(posedge clk_i) disable iff (!rst_ni) rep_push |-> rep_push_ready;
  endproperty
  assert property (p_rep_room)
  else $error("vg_pacer_report: activation FIFO overflow");

  property p_no_ctl_in_sweep;
    @(posedge clk_i) disable iff (!rst_ni) sweep_i |-> !ctl_valid_i;
  endproperty
  assert property (p_no_ctl_in_sweep)
  else $error("vg_pacer_report: create or destroy during the reset sweep");

  property p_bl_stable;
    @(posedge clk_i) disable iff (!rst_ni) bl_valid_i && !bl_ready_o |=> bl_valid_i && $stable(
        bl_i
    );
  endproperty
  assert property (p_bl_stable)
  else $error("vg_pacer_report: report changed before it was accepted");
`endif

endmodule
