// Eligible lists of the pacer and the pop engine that feeds the prefetch queues. Every class
// has several doubly linked sub-lists with heads and tails in flops, so an append takes one
// cycle and pops of different sub-lists overlap their two-cycle next-pointer reads. A pop
// also reads the QP's departure, interval and head length, and updates that arrive while
// the pop is in flight are patched into it.
module vg_pacer_elig
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    localparam int unsigned QI = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1,
    localparam int unsigned SUBS = CFG.sublists,
    localparam int unsigned SUB_W = (SUBS > 1) ? $clog2(SUBS) : 1,
    localparam int unsigned HLEN_W = 1 + TC_W + LEN_W,
    localparam int unsigned PF_CNT_W = $clog2(CFG.prefetch_depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Appends
    input  logic             app_valid_i,
    output logic             app_ready_o,
    input  logic [QPN_W-1:0] app_qpn_i,
    input  logic [ TC_W-1:0] app_cls_i,

    // Table copies written by other owners
    input logic                       pay_wr_en_i,
    input logic    [          QI-1:0] pay_wr_qpn_i,
    input logic    [DEP_W+PEND_W-1:0] pay_wr_data_i,
    input logic                       ivl_wr_en_i,
    input logic    [          QI-1:0] ivl_wr_qpn_i,
    input vg_ivl_t                    ivl_wr_data_i,
    input logic                       hlen_wr_en_i,
    input logic    [          QI-1:0] hlen_wr_qpn_i,
    input logic    [      HLEN_W-1:0] hlen_wr_data_i,

    // Updates for pops in flight
    input logic                      snoop_valid_i,
    input vg_pc_snoop_t              snoop_i,
    input logic                      adj_snoop_valid_i,
    input logic         [ QPN_W-1:0] adj_snoop_qpn_i,
    input logic signed  [PEND_W-1:0] adj_snoop_amount_i,
    input logic                      ivl_snoop_valid_i,
    input logic         [ QPN_W-1:0] ivl_snoop_qpn_i,
    input vg_ivl_t                   ivl_snoop_i,

    // Prefetch queues
    input  logic         [NUM_TC-1:0][PF_CNT_W-1:0] pf_free_i,
    output logic         [NUM_TC-1:0]               pf_push_o,
    output vg_pc_entry_t                            pf_entry_o,
    output logic         [NUM_TC-1:0][        QI:0] count_o,
    output logic         [NUM_TC-1:0][        QI:0] count_kept_o,

    // Moves seen by the destroy sequencer
    output logic          app_take_o,
    output logic          pop_en_o,
    output logic [QI-1:0] pop_qpn_o,

    // Destroy
    input  logic             app_drop_i,
    input  logic             kill_valid_i,
    input  logic [QPN_W-1:0] kill_qpn_i,
    input  logic             unlink_valid_i,
    input  logic [QPN_W-1:0] unlink_qpn_i,
    output logic             unlink_done_o
);

  typedef struct packed {
    logic [TC_W-1:0]  cls;
    logic [SUB_W-1:0] sub;
  } where_t;

  typedef struct packed {
    logic created;
    logic [TC_W-1:0] cls;
    logic [LEN_W-1:0] len;
  } hlen_t;

  typedef struct packed {
    logic valid;
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0] cls;
    logic [SUB_W-1:0] sub;
    logic last;
    logic len_set;
    logic [LEN_W-1:0] len;
    logic ivl_set;
    vg_ivl_t ivl;
    logic signed [PEND_W-1:0] amount;
  } pop_t;

  // Sub-list state is sized to a power of two, so every index value names an entry
  localparam int unsigned SUB_SLOTS = 1 << SUB_W;

  logic [NUM_TC-1:0][SUB_SLOTS-1:0] list_valid;
  logic [NUM_TC-1:0][SUB_SLOTS-1:0] list_busy;
  logic [NUM_TC-1:0][SUB_SLOTS-1:0][QPN_W-1:0] list_head;
  logic [NUM_TC-1:0][SUB_SLOTS-1:0][QPN_W-1:0] list_tail;
  logic [NUM_TC-1:0][SUB_W-1:0] app_sub;
  logic [NUM_TC-1:0][SUB_W-1:0] pop_sub;

  // Tables
  logic [QPN_W-1:0] next_rd_data;
  logic pop_issue;
  logic [QPN_W-1:0] pop_qpn;
  logic [DEP_W-1:0] rd_dep;
  logic signed [PEND_W-1:0] rd_pend;
  vg_ivl_t rd_ivl;
  hlen_t rd_hlen;

  vg_ram_1r1w #(
      .DEPTH    (CFG.num_qp),
      .WIDTH    (DEP_W + PEND_W),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_pay (
      .clk_i    (clk_i),
      .rd_en_i  (pop_issue),
      .rd_addr_i(pop_qpn[QI-1:0]),
      .rd_data_o({rd_pend, rd_dep}),
      .wr_en_i  (pay_wr_en_i),
      .wr_addr_i(pay_wr_qpn_i),
      .wr_data_i(pay_wr_data_i)
  );

  vg_ram_1r1w #(
      .DEPTH    (CFG.num_qp),
      .WIDTH    ($bits(vg_ivl_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_ivl (
      .clk_i    (clk_i),
      .rd_en_i  (pop_issue),
      .rd_addr_i(pop_qpn[QI-1:0]),
      .rd_data_o(rd_ivl),
      .wr_en_i  (ivl_wr_en_i),
      .wr_addr_i(ivl_wr_qpn_i),
      .wr_data_i(ivl_wr_data_i)
  );

  vg_ram_1r1w #(
      .DEPTH    (CFG.num_qp),
      .WIDTH    (HLEN_W),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_hlen (
      .clk_i    (clk_i),
      .rd_en_i  (pop_issue),
      .rd_addr_i(pop_qpn[QI-1:0]),
      .rd_data_o(rd_hlen),
      .wr_en_i  (hlen_wr_en_i),
      .wr_addr_i(hlen_wr_qpn_i),
      .wr_data_i(hlen_wr_data_i)
  );

  // Append. An entry of a destroyed QP is taken and dropped. No append is taken in the cycle
  // an unlink starts, because that cycle reads the links an append to the same list writes.
  logic ul_busy;
  logic [SUB_W-1:0] app_k;
  logic app_take;
  logic app_fire;
  logic app_old_valid;
  logic [QPN_W-1:0] app_old_tail;
  where_t app_where;

  assign app_ready_o = !ul_busy && !unlink_valid_i;
  assign app_take = app_valid_i && app_ready_o;
  assign app_fire = app_take && !app_drop_i;
  assign app_k = app_sub[app_cls_i];
  assign app_old_valid = list_valid[app_cls_i][app_k];
  assign app_old_tail = list_tail[app_cls_i][app_k];
  assign app_where = '{cls: app_cls_i, sub: app_k};

  assign app_take_o = app_take;

  // Pop select: classes in rotation, and sub-lists in rotation within a class
  localparam int unsigned POP_STAGES = 2;
  logic [TC_W-1:0] class_turn;
  logic [TC_W-1:0] pop_cls;
  logic [SUB_W-1:0] pop_k;
  logic pop_last;
  logic [NUM_TC-1:0] class_ready;
  logic [NUM_TC-1:0][SUB_W-1:0] class_pick;
  logic [NUM_TC-1:0][PF_CNT_W:0] inflight;
  pop_t [POP_STAGES:1] pop_stage;

  always_comb begin
    for (int cls = 0; cls < NUM_TC; cls++) begin
      inflight[cls] = '0;
      for (int stage = 1; stage <= POP_STAGES; stage++) begin
        if (pop_stage[stage].valid && pop_stage[stage].cls == TC_W'(cls)) begin
          inflight[cls] = inflight[cls] + (PF_CNT_W + 1)'(1);
        end
      end
    end
  end

  // A sub-list whose head is being destroyed is not popped, so that the unlink finds the QP
  // where the place table says it is
  logic [NUM_TC-1:0][SUB_SLOTS-1:0] head_dying;
  logic ul_walk_hold;
  logic ul_list_hold;
  where_t ul_where;

  always_comb begin
    for (int cls = 0; cls < NUM_TC; cls++) begin
      for (int sub = 0; sub < SUB_SLOTS; sub++) begin
        head_dying[cls][sub] = kill_valid_i && (list_head[cls][sub] == kill_qpn_i);
      end
    end
  end

  always_comb begin
    for (int cls = 0; cls < NUM_TC; cls++) begin
      class_ready[cls] = 1'b0;
      class_pick[cls]  = pop_sub[cls];
      for (int step = SUBS - 1; step >= 0; step--) begin
        logic [SUB_W-1:0] index;
        index = SUB_W'((32'(pop_sub[cls]) + 32'(step)) % SUBS);
        if (list_valid[cls][index] && !list_busy[cls][index] && !head_dying[cls][index] &&
            !(ul_list_hold && ul_where.cls == TC_W'(cls) && ul_where.sub == index)) begin
          class_ready[cls] = 1'b1;
          class_pick[cls]  = index;
        end
      end
      if ({1'b0, pf_free_i[cls]} <= inflight[cls]) begin
        class_ready[cls] = 1'b0;
      end
    end
  end

  // A class whose prefetch queue has run dry goes first. Its head is about to fall idle, while
  // a class with entries queued can wait a few cycles without losing a grant.
  logic [NUM_TC-1:0] class_dry;
  logic [NUM_TC-1:0] class_first;

  always_comb begin
    for (int cls = 0; cls < NUM_TC; cls++) begin
      class_dry[cls] = (32'(pf_free_i[cls]) == CFG.prefetch_depth) && (inflight[cls] == '0);
    end
    class_first = class_ready & class_dry;
    if (class_first == '0) begin
      class_first = class_ready;
    end
  end

  always_comb begin
    pop_issue = 1'b0;
    pop_cls   = class_turn;
    for (int step = NUM_TC - 1; step >= 0; step--) begin
      logic [TC_W-1:0] index;
      index = class_turn + TC_W'(step);
      if (class_first[index]) begin
        pop_issue = 1'b1;
        pop_cls   = index;
      end
    end
    if (ul_walk_hold) begin
      pop_issue = 1'b0;
    end
  end

  assign pop_k = class_pick[pop_cls];
  assign pop_qpn = list_head[pop_cls][pop_k];
  assign pop_last = (pop_qpn == list_tail[pop_cls][pop_k]);

  assign pop_en_o = pop_issue;
  assign pop_qpn_o = pop_qpn[QI-1:0];

  // List state
  logic ret_valid;
  logic [TC_W-1:0] ret_cls;
  logic [SUB_W-1:0] ret_sub;
  logic ul_fix;
  logic ul_empty;
  logic ul_head;
  logic ul_tail;
  logic [QPN_W-1:0] ul_next;
  logic [QPN_W-1:0] ul_prev;

  assign ret_valid = pop_stage[2].valid && !pop_stage[2].last;
  assign ret_cls   = pop_stage[2].cls;
  assign ret_sub   = pop_stage[2].sub;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid <= '0;
      list_busy <= '0;
      app_sub <= '0;
      pop_sub <= '0;
      class_turn <= '0;
    end else begin
      if (pop_issue) begin
        class_turn <= pop_cls + TC_W'(1);
        pop_sub[pop_cls] <= (32'(pop_k) == SUBS - 1) ? '0 : pop_k + SUB_W'(1);
        if (pop_last) begin
          list_valid[pop_cls][pop_k] <= 1'b0;
        end else begin
          list_busy[pop_cls][pop_k] <= 1'b1;
        end
      end
      if (ret_valid) begin
        list_busy[ret_cls][ret_sub] <= 1'b0;
      end
      if (app_fire) begin
        app_sub[app_cls_i] <= (32'(app_k) == SUBS - 1) ? '0 : app_k + SUB_W'(1);
        list_valid[app_cls_i][app_k] <= 1'b1;
      end
      if (ul_empty) begin
        list_valid[ul_where.cls][ul_where.sub] <= 1'b0;
      end
    end
  end

  // An append to a sub-list emptied by a pop in the same cycle starts it afresh
  logic app_restart;

  assign app_restart = !app_old_valid ||
                       (pop_issue && pop_last && pop_cls == app_cls_i && pop_k == app_k);

  always_ff @(posedge clk_i) begin
    if (ret_valid) begin
      list_head[ret_cls][ret_sub] <= next_rd_data;
    end
    if (app_fire) begin
      list_tail[app_cls_i][app_k] <= app_qpn_i;
      if (app_restart) begin
        list_head[app_cls_i][app_k] <= app_qpn_i;
      end
    end
    if (ul_head) begin
      list_head[ul_where.cls][ul_where.sub] <= ul_next;
    end
    if (ul_tail) begin
      list_tail[ul_where.cls][ul_where.sub] <= ul_prev;
    end
  end

  // Entries per class, which the head unit uses to keep QPs in turn
  // A popped entry is counted until it leaves the pop pipeline, in the cycle of its push into
  // the prefetch queue, so the head's count of QPs waiting misses none in between.
  // The count that stays into the next cycle, before this cycle's append, goes out as well, so
  // a head can register a test on the next count. The append arrives late in the cycle.
  logic [NUM_TC-1:0][QI:0] list_count;
  logic [NUM_TC-1:0][QI:0] list_kept;

  always_comb begin
    for (int cls = 0; cls < NUM_TC; cls++) begin
      list_kept[cls] = list_count[cls] -
          (QI + 1)'(pop_stage[POP_STAGES].valid && pop_stage[POP_STAGES].cls == TC_W'(cls)) -
          (QI + 1)'(ul_fix && ul_where.cls == TC_W'(cls));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_count <= '0;
    end else begin
      for (int cls = 0; cls < NUM_TC; cls++) begin
        list_count[cls] <= list_kept[cls] + (QI + 1)'(app_fire && app_cls_i == TC_W'(cls));
      end
    end
  end

  assign count_o = list_count;
  assign count_kept_o = list_kept;

  // Pop pipeline with update patches
  function automatic pop_t patch(input pop_t entry, input logic len_hit,
                                 input logic [QPN_W-1:0] len_qpn, input logic [LEN_W-1:0] len,
                                 input logic adj_hit, input logic [QPN_W-1:0] adj_qpn,
                                 input logic signed [PEND_W-1:0] adj_amount, input logic ivl_hit,
                                 input logic [QPN_W-1:0] ivl_qpn, input vg_ivl_t ivl_upd);
    pop_t result;
    result = entry;
    if (len_hit && entry.valid && entry.qpn == len_qpn) begin
      result.len_set = 1'b1;
      result.len = len;
    end
    if (adj_hit && entry.valid && entry.qpn == adj_qpn) begin
      result.amount = pend_add(entry.amount, adj_amount);
    end
    if (ivl_hit && entry.valid && entry.qpn == ivl_qpn) begin
      result.ivl_set = 1'b1;
      result.ivl = ivl_upd;
    end
    return result;
  endfunction

  pop_t pop_new;
  pop_t push_patched;

  always_comb begin
    pop_new = '0;
    pop_new.valid = pop_issue;
    pop_new.qpn = pop_qpn;
    pop_new.cls = pop_cls;
    pop_new.sub = pop_k;
    pop_new.last = pop_last;
  end

  // A correction is snooped one cycle after its departure-copy write, which a pop issued in
  // that cycle already reads, so the issue stage takes no correction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_stage <= '0;
    end else begin
      pop_stage[1] <= patch(
          pop_new,
          snoop_valid_i,
          snoop_i.qpn,
          snoop_i.len,
          1'b0,
          adj_snoop_qpn_i,
          adj_snoop_amount_i,
          ivl_snoop_valid_i,
          ivl_snoop_qpn_i,
          ivl_snoop_i
      );
      pop_stage[2] <= patch(
          pop_stage[1],
          snoop_valid_i,
          snoop_i.qpn,
          snoop_i.len,
          adj_snoop_valid_i,
          adj_snoop_qpn_i,
          adj_snoop_amount_i,
          ivl_snoop_valid_i,
          ivl_snoop_qpn_i,
          ivl_snoop_i
      );
    end
  end

  // Read data lands in the second stage and is pushed from there, which keeps the credit
  // loop through the prefetch queue at four cycles
  always_comb begin
    push_patched = patch(
      pop_stage[2],
      snoop_valid_i,
      snoop_i.qpn,
      snoop_i.len,
      adj_snoop_valid_i,
      adj_snoop_qpn_i,
      adj_snoop_amount_i,
      ivl_snoop_valid_i,
      ivl_snoop_qpn_i,
      ivl_snoop_i
    );
    pf_entry_o.qpn = push_patched.qpn;
    pf_entry_o.len = push_patched.len_set ? push_patched.len : rd_hlen.len;
    pf_entry_o.ivl = push_patched.ivl_set ? push_patched.ivl : rd_ivl;
    pf_entry_o.dep = rd_dep + widen(push_patched.amount);
    pf_entry_o.seen = pend_add(rd_pend, push_patched.amount);
    pf_push_o = '0;
    pf_push_o[pop_stage[2].cls] = pop_stage[2].valid &&
        !(kill_valid_i && pop_stage[2].qpn == kill_qpn_i);
  end

  // Link tables and destroy unlink
  vg_pacer_list #(
      .item_t   (logic [QPN_W-1:0]),
      .where_t  (where_t),
      .NUM_QP   (CFG.num_qp),
      .RAM_MACRO(CFG.ram_macro != 0),
      .UNLINK   (1'b1)
  ) u_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .app_i          (app_fire),
      .app_item_i     (app_qpn_i),
      .app_where_i    (app_where),
      .app_old_valid_i(!app_restart),
      .app_old_tail_i (app_old_tail),
      .walk_rd_en_i   (pop_issue && !pop_last),
      .walk_rd_addr_i (pop_qpn[QI-1:0]),
      .next_rd_data_o (next_rd_data),
      .unlink_valid_i (unlink_valid_i),
      .unlink_qpn_i   (unlink_qpn_i),
      .busy_o         (ul_busy),
      .walk_hold_o    (ul_walk_hold),
      .list_hold_o    (ul_list_hold),
      .ends_valid_i   (list_valid[ul_where.cls][ul_where.sub]),
      .ends_head_i    (list_head[ul_where.cls][ul_where.sub]),
      .ends_tail_i    (list_tail[ul_where.cls][ul_where.sub]),
      .fix_o          (ul_fix),
      .fix_where_o    (ul_where),
      .fix_empty_o    (ul_empty),
      .fix_head_o     (ul_head),
      .fix_tail_o     (ul_tail),
      .fix_next_o     (ul_next),
      .fix_prev_o     (ul_prev),
      .done_o         (unlink_done_o)
  );

  logic unused_bits;

  assign unused_bits = ^{snoop_i.cls, rd_hlen.created, rd_hlen.cls, push_patched.valid, push_patched.cls,
                         push_patched.sub, push_patched.last};

  // Checks
`ifndef SYNTHESIS
  property p_destroyed_not_popped;
    @(posedge clk_i) disable iff (!rst_ni) kill_valid_i && pop_issue |-> pop_qpn != kill_qpn_i;
  endproperty
  assert property (p_destroyed_not_popped)
  else $error("vg_pacer_elig: pop of a QP being destroyed");

  property p_dry_first;
    @(posedge clk_i) disable iff (!rst_ni)
      pop_issue && (class_ready & class_dry) != '0 |-> class_dry[pop_cls];
  endproperty
  assert property (p_dry_first)
  else $error("vg_pacer_elig: pop for a class with entries queued while a dry class waits");

  property p_push_room;
    @(posedge clk_i) disable iff (!rst_ni) pop_stage[2].valid |-> pf_free_i[pop_stage[2].cls] != '0;
  endproperty
  assert property (p_push_room)
  else $error("vg_pacer_elig: prefetch push without room");
`endif

endmodule
