// Backlog-report path of the pacer. Each report is checked against the QP's head-length
// entry (created, class, length), the entry is rewritten, and the result goes three ways:
// an activation or correction to the schedule pipeline, a length update to the queued
// entries of the head unit, and the drop counters. A correction that meets its QP in the
// return path is folded there and never reaches the schedule pipeline. Creates and destroys
// from the reciprocal unit share the same read-modify-write pipeline, in arrival order with
// reports, through a short queue that keeps the report port open while a create takes the
// pipeline.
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
    input  logic          sweep_i,
    input  logic [QI-1:0] sweep_qpn_i,
    output logic          table_wr_o,

    // Per-byte intervals of the QPs
    input logic             ivl_wr_en_i,
    input logic    [QI-1:0] ivl_wr_qpn_i,
    input vg_ivl_t          ivl_wr_data_i,

    // Reports
    input  logic     bl_valid_i,
    output logic     bl_ready_o,
    input  backlog_t bl_i,

    // Create and destroy, always accepted
    input  logic             ctl_valid_i,
    input  logic             ctl_create_i,
    input  logic [QPN_W-1:0] ctl_qpn_i,
    input  logic [ TC_W-1:0] ctl_cls_i,
    output logic             create_issued_o,
    output logic [QPN_W-1:0] create_qpn_o,

    // Head-length writes, shared by every copy of the table
    output logic              hlen_wr_en_o,
    output logic [    QI-1:0] hlen_wr_qpn_o,
    output logic [HLEN_W-1:0] hlen_wr_data_o,

    // Reports offered to the wait buffer of the return path
    output logic                    fold_valid_o,
    output logic        [QPN_W-1:0] fold_qpn_o,
    output logic signed [ADJ_W-1:0] fold_adj_o,
    output logic                    fold_empty_o,
    input  logic                    fold_hit_i,

    // Activations and corrections
    output logic       rep_valid_o,
    input  logic       rep_ready_i,
    output vg_pc_rep_t rep_o,

    // Updates for queued entries, and the reports still ahead of them
    output logic                          snoop_valid_o,
    output vg_pc_snoop_t                  snoop_o,
    output logic                          issue_valid_o,
    output vg_pc_issue_t                  issue_o,
    output logic         [           1:0] flight_valid_o,
    output vg_pc_snoop_t [           1:0] flight_o,
    output logic         [LATE_SLOTS-1:0] late_valid_o,
    output vg_pc_snoop_t [LATE_SLOTS-1:0] late_o,

    // Positive corrections not yet applied, released in order as the schedule pipeline
    // applies them
    output logic         [LATER_SLOTS-1:0] later_valid_o,
    output vg_pc_later_t [LATER_SLOTS-1:0] later_o,
    input  logic                           later_done_i,

    output logic drop_bad_qpn_o,
    output logic drop_not_created_o,
    output logic drop_bad_class_o
);

  typedef struct packed {
    logic created;
    logic [TC_W-1:0] cls;
    logic [LEN_W-1:0] len;
  } hlen_t;

  // Cycles since a report was accepted, saturating
  localparam int unsigned AGE_W = 3;

  function automatic logic [AGE_W-1:0] older(input logic [AGE_W-1:0] age);
    return (age == '1) ? age : age + AGE_W'(1);
  endfunction

  typedef struct packed {
    logic valid;
    logic ctl;
    logic create;
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0] cls;
    logic [LEN_W-1:0] len;
    logic signed [ADJ_W-1:0] adj;
    logic [AGE_W-1:0] age;
    vg_ivl_t ivl;
  } op_t;

  // A report's interval is read in the cycle it is accepted and arrives when the report is
  // two cycles old, wherever it is by then
  localparam logic [AGE_W-1:0] IVL_AGE = AGE_W'(2);

  vg_ivl_t rd_ivl;

  function automatic op_t with_ivl(input op_t op, input vg_ivl_t ivl);
    op_t result;
    result = op;
    if (!op.ctl && op.age == IVL_AGE) begin
      result.ivl = ivl;
    end
    return result;
  endfunction

  localparam int unsigned REP_DEPTH = 8;
  localparam int unsigned REP_CNT_W = $clog2(REP_DEPTH + 1);
  localparam int unsigned IN_DEPTH = REPORT_QUEUE;
  localparam int unsigned IN_PTR_W = $clog2(IN_DEPTH);
  localparam int unsigned IN_CNT_W = $clog2(IN_DEPTH + 1);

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

  // Input queue. Creates, destroys and reports leave it in arrival order, one per cycle, a
  // create or destroy first when both arrive together. An empty queue is passed straight
  // through. The report port closes at three entries, which leaves room for creates and
  // destroys while reports wait for the activation FIFO.
  op_t ctl_op;
  op_t bl_op;
  op_t [IN_DEPTH-1:0] in_mem;
  logic [IN_PTR_W-1:0] in_rd;
  logic [IN_PTR_W-1:0] in_wr;
  logic [IN_CNT_W-1:0] in_count;
  logic rep_room;
  op_t cand;
  logic cand_valid;
  logic issue;
  logic issue_ctl_in;
  logic issue_bl_in;
  logic push_ctl;
  logic push_bl;
  logic [IN_CNT_W-1:0] push_count;

  assign rep_room = (32'(rep_count) + 32'(op_s1.valid && !op_s1.ctl) + 32'(op_s2.valid && !op_s2.ctl) < REP_DEPTH);
  assign bl_ready_o = (in_count <= IN_CNT_W'(2));
  assign take_report = bl_valid_i && bl_ready_o;

  always_comb begin
    ctl_op = '0;
    ctl_op.valid = 1'b1;
    ctl_op.ctl = 1'b1;
    ctl_op.create = ctl_create_i;
    ctl_op.qpn = ctl_qpn_i;
    ctl_op.cls = ctl_cls_i;
    bl_op = '0;
    bl_op.valid = 1'b1;
    bl_op.qpn = bl_i.qpn;
    bl_op.cls = bl_i.tc;
    bl_op.len = bl_i.len;
    bl_op.adj = bl_i.adj;
  end

  always_comb begin
    if (in_count != '0) begin
      cand = in_mem[in_rd];
    end else if (ctl_valid_i) begin
      cand = ctl_op;
    end else begin
      cand = bl_op;
    end
  end

  assign cand_valid = (in_count != '0) || ctl_valid_i || take_report;
  assign issue = cand_valid && (cand.ctl || rep_room);
  assign issue_ctl_in = issue && (in_count == '0) && ctl_valid_i;
  assign issue_bl_in = issue && (in_count == '0) && !ctl_valid_i;
  assign push_ctl = ctl_valid_i && !issue_ctl_in;
  assign push_bl = take_report && !issue_bl_in;
  assign push_count = IN_CNT_W'(push_ctl) + IN_CNT_W'(push_bl);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_rd <= '0;
      in_wr <= '0;
      in_count <= '0;
    end else begin
      in_rd <= in_rd + IN_PTR_W'(issue && (in_count != '0));
      in_wr <= in_wr + IN_PTR_W'(push_count);
      in_count <= in_count + push_count - IN_CNT_W'(issue && (in_count != '0));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < IN_DEPTH; entry++) begin
      in_mem[entry].age <= older(in_mem[entry].age);
      in_mem[entry].ivl <= with_ivl(in_mem[entry], rd_ivl).ivl;
    end
    if (push_ctl) begin
      in_mem[in_wr] <= ctl_op;
      in_mem[in_wr].age <= AGE_W'(1);
    end
    if (push_bl) begin
      in_mem[in_wr+IN_PTR_W'(push_ctl)] <= bl_op;
      in_mem[in_wr+IN_PTR_W'(push_ctl)].age <= AGE_W'(1);
    end
  end

  // Issue. A report for a QP the reset sweep has not reached yet is dropped as not created.
  logic issue_report;
  logic unswept;

  assign issue_report = issue && !cand.ctl;
  assign in_range = (32'(cand.qpn) < CFG.num_qp);
  assign unswept = sweep_i && (cand.qpn[QI-1:0] >= sweep_qpn_i);

  always_comb begin
    op_s0 = '0;
    if (issue && (cand.ctl || (in_range && !unswept))) begin
      op_s0 = cand;
    end
  end

  assign create_issued_o = issue && cand.ctl && cand.create;
  assign create_qpn_o = cand.qpn;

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

  // Interval of each report's QP, carried with its correction
  // The table is read at acceptance and not at issue, because a correction must be charged
  // at an interval the QP had before its report came in, as the reference departure charges
  // it. A rate rise written while the report waits in the queue would shorten the charge.
  vg_ram_1r1w #(
      .DEPTH    (CFG.num_qp),
      .WIDTH    ($bits(vg_ivl_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_ivl (
      .clk_i    (clk_i),
      .rd_en_i  (take_report),
      .rd_addr_i(bl_i.qpn[QI-1:0]),
      .rd_data_o(rd_ivl),
      .wr_en_i  (ivl_wr_en_i),
      .wr_addr_i(ivl_wr_qpn_i),
      .wr_data_i(ivl_wr_data_i)
  );

  // Created flags. They are kept apart from the head lengths so that the reset sweep only
  // meets creates and destroys on this write port, never a report.
  logic rd_created;
  logic created_wr;

  assign created_wr = op_s2.valid && op_s2.ctl;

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
      .wr_data_i(created_wr && op_s2.create)
  );

  // Pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_s1 <= '0;
      op_s2 <= '0;
      w1_valid <= 1'b0;
      w2_valid <= 1'b0;
    end else begin
      op_s1 <= with_ivl(op_s0, rd_ivl);
      op_s1.age <= older(op_s0.age);
      op_s2 <= with_ivl(op_s1, rd_ivl);
      op_s2.age <= older(op_s1.age);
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
    cur.created = rd_created;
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

  // Head lengths are read only for created QPs, so they need no sweep
  assign table_wr_o = created_wr;
  assign hlen_wr_en_o = wr_en;
  assign hlen_wr_qpn_o = wr_qpn;
  assign hlen_wr_data_o = wr_data;

  // Activations and corrections
  assign fold_valid_o = good_report;
  assign fold_qpn_o = op_s2.qpn;
  assign fold_adj_o = op_s2.adj;
  assign fold_empty_o = (op_s2.len == '0);

  always_comb begin
    rep_data = '0;
    rep_data.qpn = op_s2.qpn;
    rep_data.activate = (cur.len == '0) && (op_s2.len != '0);
    rep_data.adjust = (op_s2.adj != '0) && !fold_hit_i;
    rep_data.adj = op_s2.adj;
    rep_data.ivl = with_ivl(op_s2, rd_ivl).ivl;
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

  // The report issued in this cycle, which a class head registers its holds from
  assign issue_valid_o = op_s0.valid && !op_s0.ctl;
  assign issue_o.qpn = op_s0.qpn;
  assign issue_o.cls = op_s0.cls;
  assign issue_o.len = op_s0.len;
  assign issue_o.rise = op_s0.adj[ADJ_W-1] ? '0 : LEN_W'(op_s0.adj);

  // Reports between issue and the length update, so a head does not grant at a length that
  // is about to change by much
  assign flight_valid_o[0] = op_s1.valid && !op_s1.ctl;
  assign flight_o[0] = '{qpn: op_s1.qpn, cls: op_s1.cls, len: op_s1.len};
  assign flight_valid_o[1] = op_s2.valid && !op_s2.ctl;
  assign flight_o[1] = '{qpn: op_s2.qpn, cls: op_s2.cls, len: op_s2.len};

  // Late reports
  // A report reaches the head's pending length four cycles after it leaves the input queue,
  // and the head holds a differing length from the cycle after that. A report that waited two
  // cycles or more in the queue would miss the six cycles that the new-length rule allows, so
  // from five cycles after its acceptance each report is listed until its length is pending
  // in the head, and the head holds its QP while the lengths differ.
  localparam logic [AGE_W-1:0] LATE_AGE = AGE_W'(5);

  logic [IN_PTR_W-1:0] in_index[IN_DEPTH];
  logic snoop_late;

  always_comb begin
    for (int entry = 0; entry < IN_DEPTH; entry++) begin
      in_index[entry] = IN_PTR_W'(entry) - in_rd;
      late_valid_o[entry] = (IN_CNT_W'(in_index[entry]) < in_count) && !in_mem[entry].ctl &&
                            (in_mem[entry].age >= LATE_AGE);
      late_o[entry] = '{qpn: in_mem[entry].qpn, cls: in_mem[entry].cls, len: in_mem[entry].len};
    end
    late_valid_o[IN_DEPTH] = op_s1.valid && !op_s1.ctl && (op_s1.age >= LATE_AGE);
    late_o[IN_DEPTH] = '{qpn: op_s1.qpn, cls: op_s1.cls, len: op_s1.len};
    late_valid_o[IN_DEPTH+1] = op_s2.valid && !op_s2.ctl && (op_s2.age >= LATE_AGE);
    late_o[IN_DEPTH+1] = '{qpn: op_s2.qpn, cls: op_s2.cls, len: op_s2.len};
    late_valid_o[IN_DEPTH+2] = snoop_valid_o && snoop_late;
    late_o[IN_DEPTH+2] = snoop_o;
  end

  // Positive corrections ahead of the schedule pipeline
  // A head register must not grant a QP whose departure a large correction is about to move
  // later, so every positive one is listed from issue until the schedule pipeline has applied
  // it, and the head judges its size against the QP's interval.
  // They reach the schedule pipeline in the order they pass the check, so the ring frees its
  // oldest entry each time.
  localparam int unsigned LATER_PTR_W = $clog2(LATER_RING);

  logic [LATER_RING-1:0] later_live;
  vg_pc_later_t [LATER_RING-1:0] later_item;
  logic [LATER_PTR_W-1:0] later_wr;
  logic [LATER_PTR_W-1:0] later_rd;
  logic later_push;

  assign later_push = rep_push && rep_data.adjust && !op_s2.adj[ADJ_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      later_live <= '0;
      later_wr   <= '0;
      later_rd   <= '0;
    end else begin
      if (later_done_i) begin
        later_live[later_rd] <= 1'b0;
        later_rd <= later_rd + LATER_PTR_W'(1);
      end
      if (later_push) begin
        later_live[later_wr] <= 1'b1;
        later_wr <= later_wr + LATER_PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (later_push) begin
      later_item[later_wr] <= '{qpn: op_s2.qpn, cls: op_s2.cls, adj: LEN_W'(op_s2.adj)};
    end
  end

  assign later_valid_o = {
    later_live,
    op_s2.valid && !op_s2.ctl && !op_s2.adj[ADJ_W-1] && (op_s2.adj != '0),
    op_s1.valid && !op_s1.ctl && !op_s1.adj[ADJ_W-1] && (op_s1.adj != '0)
  };
  assign later_o = {
    later_item,
    vg_pc_later_t'{qpn: op_s2.qpn, cls: op_s2.cls, adj: LEN_W'(op_s2.adj)},
    vg_pc_later_t'{qpn: op_s1.qpn, cls: op_s1.cls, adj: LEN_W'(op_s1.adj)}
  };

  // Updates for entries already past the table read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_o <= 1'b0;
      snoop_late <= 1'b0;
    end else begin
      snoop_valid_o <= good_report;
      snoop_late <= (older(op_s2.age) >= LATE_AGE);
    end
  end

  always_ff @(posedge clk_i) begin
    snoop_o.qpn <= op_s2.qpn;
    snoop_o.cls <= op_s2.cls;
    snoop_o.len <= op_s2.len;
  end

  // Drops
  // A report dropped at issue ahead of the sweep is counted two cycles later, in the cycle in
  // which it would have reached the check, so that it never meets the drop of an earlier report
  // there in one pulse
  logic [2:1] unswept_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unswept_drop <= '0;
      drop_bad_qpn_o <= 1'b0;
      drop_not_created_o <= 1'b0;
      drop_bad_class_o <= 1'b0;
    end else begin
      unswept_drop <= {unswept_drop[1], issue_report && in_range && unswept};
      drop_bad_qpn_o <= issue_report && !in_range;
      drop_not_created_o <= unswept_drop[2] || (op_s2.valid && !op_s2.ctl && !cur.created);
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

  property p_later_room;
    @(posedge clk_i) disable iff (!rst_ni) later_push |-> !later_live[later_wr];
  endproperty
  assert property (p_later_room)
  else $error("vg_pacer_report: ring of positive corrections overflow");

  property p_later_order;
    @(posedge clk_i) disable iff (!rst_ni) later_done_i |-> later_live[later_rd];
  endproperty
  assert property (p_later_order)
  else $error("vg_pacer_report: positive correction applied that was never listed");

  property p_ctl_swept;
    @(posedge clk_i) disable iff (!rst_ni) ctl_valid_i && sweep_i |-> ctl_qpn_i[QI-1:0] < sweep_qpn_i;
  endproperty
  assert property (p_ctl_swept)
  else $error("vg_pacer_report: create or destroy ahead of the reset sweep");

  property p_in_room;
    @(posedge clk_i) disable iff (!rst_ni) 32'(in_count) + 32'(push_count) <= IN_DEPTH + 32'(issue && (in_count != '0));
  endproperty
  assert property (p_in_room)
  else $error("vg_pacer_report: input queue overflow");

  // A stalled queue moves again in the cycle after the schedule pipeline takes from the FIFO
  property p_in_moves;
    @(posedge clk_i) disable iff (!rst_ni) (in_count != '0) && !issue && rep_valid_o && rep_ready_i |=> issue;
  endproperty
  assert property (p_in_moves)
  else $error("vg_pacer_report: input queue held after the activation FIFO gave room");

  property p_one_drop;
    @(posedge clk_i) disable iff (!rst_ni) unswept_drop[2] |-> !op_s2.valid;
  endproperty
  assert property (p_one_drop)
  else $error("vg_pacer_report: two not-created drops in one cycle");

  property p_bl_stable;
    @(posedge clk_i) disable iff (!rst_ni) bl_valid_i && !bl_ready_o |=> bl_valid_i && $stable(
        bl_i
    );
  endproperty
  assert property (p_bl_stable)
  else $error("vg_pacer_report: report changed before it was accepted");

  property p_ivl_arrived;
    @(posedge clk_i) disable iff (!rst_ni) op_s2.valid && !op_s2.ctl |-> op_s2.age >= IVL_AGE;
  endproperty
  assert property (p_ivl_arrived)
  else $error("vg_pacer_report: report left before its interval was read");

`ifndef FORMAL
  // Interval each report must carry, from a copy of the table taken at its acceptance
  vg_ivl_t ivl_copy[CFG.num_qp];
  logic ivl_known[CFG.num_qp];
  logic expect_known_in[$];
  logic expect_known_out[$];
  vg_ivl_t expect_in[$];
  vg_ivl_t expect_out[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_in.delete();
      expect_out.delete();
      expect_known_in.delete();
      expect_known_out.delete();
      for (int qpn = 0; qpn < CFG.num_qp; qpn++) ivl_known[qpn] <= 1'b0;
    end else begin
      if (take_report) begin
        expect_in.push_back(ivl_copy[bl_i.qpn[QI-1:0]]);
        expect_known_in.push_back(ivl_known[bl_i.qpn[QI-1:0]]);
      end
      if (issue_report && expect_in.size() != 0) begin
        if (op_s0.valid) begin
          expect_out.push_back(expect_in[0]);
          expect_known_out.push_back(expect_known_in[0]);
        end
        void'(expect_in.pop_front());
        void'(expect_known_in.pop_front());
      end
      if (op_s2.valid && !op_s2.ctl && expect_out.size() != 0) begin
        if (expect_known_out[0] && rep_push && rep_data.adjust) begin
          assert (rep_data.ivl == expect_out[0])
          else $error("vg_pacer_report: QP %0d corrected at a later interval", op_s2.qpn);
        end
        void'(expect_out.pop_front());
        void'(expect_known_out.pop_front());
      end
      if (ivl_wr_en_i) begin
        ivl_copy[ivl_wr_qpn_i]  <= ivl_wr_data_i;
        ivl_known[ivl_wr_qpn_i] <= 1'b1;
      end
    end
  end
`endif
`endif

endmodule
