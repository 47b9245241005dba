// One bank of the timing wheel: the nodes of the QPs whose low QPN bits select it and the walk
// that surfaces them, with the slot lists in vg_twheel_lists. Every list change happens in the
// last stage of one pipeline in issue order, so the head and tail flops need no forwarding. The
// node, next and prev tables are read two stages earlier and forwarded from the last three writes.
// Relinks go first, then arms, then the walk, which pops only while its event FIFO has room. A
// walk that can pop goes first once WALK_SHARE - 1 cycles have passed since its last pop.
module vg_twheel_bank
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter int unsigned BANK = 0,
    parameter type arm_t = vg_arm_t,
    parameter type timer_ev_t = vg_timer_ev_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [DL_W-1:0] now_i,
    input logic            resync_i,

    input  logic arm_valid_i,
    output logic arm_ready_o,
    input  arm_t arm_i,

    output logic      timer_valid_o,
    input  logic      timer_ready_i,
    output timer_ev_t timer_o,

    output logic init_done_o
);

  localparam int unsigned NUM_BANKS = CFG.wheel_banks;
  localparam int unsigned BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam int unsigned NUM_NODES = CFG.num_qp / NUM_BANKS;
  localparam int unsigned IDX_W = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;
  localparam int unsigned SLOTS = CFG.wheel_slots;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SUBS = CFG.wheel_sublists;
  localparam int unsigned SUB_W = (SUBS > 1) ? $clog2(SUBS) : 1;
  localparam int unsigned SUB_SHIFT = (SUBS > 1) ? $clog2(SUBS) : 0;
  localparam int unsigned GROUP_W = SLOT_W + 1;
  localparam int unsigned NUM_LISTS = 2 * SLOTS * SUBS;
  localparam int unsigned LIST_W = $clog2(NUM_LISTS);
  localparam int unsigned BLOCK_W = DL_W - SLOT_W;
  localparam int unsigned ARM_DEPTH = 4;
  localparam int unsigned RELINK_DEPTH = 4;
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned ARM_CNT_W = $clog2(ARM_DEPTH + 1);
  localparam int unsigned RELINK_CNT_W = $clog2(RELINK_DEPTH + 1);
  localparam int unsigned EVENT_CNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned WALK_SHARE = 4;
  localparam int unsigned WALK_WAIT_W = $clog2(WALK_SHARE);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [LIST_W-1:0] list_t;
  typedef logic [GROUP_W-1:0] group_t;

  typedef struct packed {
    logic armed;
    logic linked;
    logic pending;
    logic [GEN_W-1:0] gen;
    logic [DL_W-1:0] deadline;
    logic [DL_W-1:0] link_dl;
    list_t list;
  } node_t;

  typedef enum logic [1:0] {
    OP_NONE,
    OP_ARM,
    OP_RELINK,
    OP_POP
  } op_e;

  typedef struct packed {
    op_e kind;
    idx_t node;
    logic disarm;
    logic [GEN_W-1:0] gen;
    logic [DL_W-1:0] deadline;
    list_t list;
  } op_t;

  typedef struct packed {
    logic en;
    idx_t addr;
    idx_t data;
  } ptr_wr_t;

  // Deadline tests, modulo the deadline range
  function automatic logic passed(input logic [DL_W-1:0] deadline, input logic [DL_W-1:0] now);
    logic [DL_W-1:0] diff;
    diff = now - deadline;
    return !diff[DL_W-1];
  endfunction

  function automatic logic not_earlier(input logic [DL_W-1:0] deadline,
                                       input logic [DL_W-1:0] linked_at);
    logic [DL_W-1:0] diff;
    diff = deadline - linked_at;
    return !diff[DL_W-1];
  endfunction

  function automatic list_t list_of(input group_t group, input logic [SUB_W-1:0] sub);
    return LIST_W'((32'(group) << SUB_SHIFT) | 32'(sub));
  endfunction

  function automatic idx_t node_of(input logic [QPN_W-1:0] qpn);
    return IDX_W'(qpn >> BANK_W);
  endfunction

  logic init_done;

  assign init_done_o = init_done;

  // Arm FIFO
  logic arm_pop_valid;
  logic arm_pop;
  arm_t arm_head;
  logic [ARM_CNT_W-1:0] unused_arm_count;

  vg_fifo #(
      .T    (arm_t),
      .DEPTH(ARM_DEPTH)
  ) u_arm_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(arm_valid_i),
      .push_ready_o(arm_ready_o),
      .push_data_i (arm_i),
      .pop_valid_o (arm_pop_valid),
      .pop_ready_i (arm_pop),
      .pop_data_o  (arm_head),
      .count_o     (unused_arm_count)
  );

  // Relink FIFO
  logic relink_push;
  idx_t relink_push_node;
  logic relink_push_ready;
  logic relink_pop_valid;
  logic relink_pop;
  idx_t relink_head;
  logic [RELINK_CNT_W-1:0] relink_count;

  vg_fifo #(
      .T    (idx_t),
      .DEPTH(RELINK_DEPTH)
  ) u_relink_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(relink_push),
      .push_ready_o(relink_push_ready),
      .push_data_i (relink_push_node),
      .pop_valid_o (relink_pop_valid),
      .pop_ready_i (relink_pop),
      .pop_data_o  (relink_head),
      .count_o     (relink_count)
  );

  // Timer event FIFO
  logic event_push;
  timer_ev_t event_data;
  logic event_push_ready;
  logic [EVENT_CNT_W-1:0] event_count;

  vg_fifo #(
      .T    (timer_ev_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(event_push),
      .push_ready_o(event_push_ready),
      .push_data_i (event_data),
      .pop_valid_o (timer_valid_o),
      .pop_ready_i (timer_ready_i),
      .pop_data_o  (timer_o),
      .count_o     (event_count)
  );

  // Walk position
  logic [DL_W-1:0] cur_q;
  logic cascade_q;
  logic [SUB_W-1:0] rotate_q;
  group_t cur_group;

  assign cur_group = cascade_q ? {1'b1, cur_q[2*SLOT_W-1:SLOT_W]} : {1'b0, cur_q[SLOT_W-1:0]};

  // Pipeline registers
  op_t s1_q;
  op_t s2_q;

  // Issue: claims on the relink and event FIFOs by ops still in flight
  logic [RELINK_CNT_W+1:0] relink_claims;
  logic [EVENT_CNT_W+1:0] event_claims;
  logic relink_room;
  logic event_room;

  assign relink_claims = (RELINK_CNT_W + 2)'(relink_count) +
                         (RELINK_CNT_W + 2)'(s1_q.kind == OP_ARM) +
                         (RELINK_CNT_W + 2)'(s2_q.kind == OP_ARM);
  assign event_claims = (EVENT_CNT_W + 2)'(event_count) +
                        (EVENT_CNT_W + 2)'(s1_q.kind == OP_POP) +
                        (EVENT_CNT_W + 2)'(s2_q.kind == OP_POP);
  assign relink_room = (relink_claims < (RELINK_CNT_W + 2)'(RELINK_DEPTH));
  assign event_room = (event_claims < (EVENT_CNT_W + 2)'(EVENT_DEPTH));

  // Sub-list to pop: valid, no pop of it in flight, next in rotation
  idx_t cur_head[SUBS];
  logic [SUBS-1:0] cur_valid;
  logic [SUBS-1:0] pop_candidate;
  logic pop_any;
  logic [SUB_W-1:0] pop_sub;
  list_t pop_list;

  always_comb begin
    for (int s = 0; s < SUBS; s++) begin
      list_t list;
      list = list_of(cur_group, SUB_W'(s));
      pop_candidate[s] = cur_valid[s] &&
                         !((s1_q.kind == OP_POP) && (s1_q.list == list)) &&
                         !((s2_q.kind == OP_POP) && (s2_q.list == list));
    end
    pop_any = 1'b0;
    pop_sub = '0;
    for (int k = 0; k < SUBS; k++) begin
      logic [SUB_W-1:0] s;
      s = SUB_W'((32'(rotate_q) + k) % SUBS);
      if (!pop_any && pop_candidate[s]) begin
        pop_any = 1'b1;
        pop_sub = s;
      end
    end
    pop_list = list_of(cur_group, pop_sub);
  end

  // Walk share
  logic walk_ready;
  logic walk_turn;
  logic [WALK_WAIT_W-1:0] walk_wait_q;

  assign walk_ready = pop_any && event_room && passed(cur_q, now_i);
  assign walk_turn  = walk_ready && (walk_wait_q == WALK_WAIT_W'(WALK_SHARE - 1));

  op_t op0;

  always_comb begin
    op0 = '0;
    relink_pop = 1'b0;
    arm_pop = 1'b0;
    if (init_done) begin
      if (walk_turn) begin
        op0.kind = OP_POP;
        op0.node = cur_head[pop_sub];
        op0.list = pop_list;
      end else if (relink_pop_valid) begin
        op0.kind   = OP_RELINK;
        op0.node   = relink_head;
        relink_pop = 1'b1;
      end else if (arm_pop_valid && relink_room) begin
        op0.kind = OP_ARM;
        op0.node = node_of(arm_head.qpn);
        op0.disarm = arm_head.disarm;
        op0.gen = arm_head.gen;
        op0.deadline = arm_head.deadline;
        arm_pop = 1'b1;
      end else if (walk_ready) begin
        op0.kind = OP_POP;
        op0.node = cur_head[pop_sub];
        op0.list = pop_list;
      end
    end
  end

  // Node, next and prev tables, read in stage 0 and forwarded for stage 2
  node_t node_cur;
  node_t fwd_new;
  node_t fwd_old;
  node_t fwd_rd;
  logic fwd_new_hit;
  logic fwd_old_hit;
  idx_t next_cur;
  idx_t prev_cur;
  node_t node_data;
  ptr_wr_t next_wr;
  ptr_wr_t prev_wr;
  logic node_we;
  logic rd_en;

  assign rd_en = (op0.kind != OP_NONE);

  vg_twheel_tables #(
      .CFG      (CFG),
      .NUM_NODES(NUM_NODES),
      .node_t   (node_t)
  ) u_tables (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_o   (init_done),
      .rd_en_i       (rd_en),
      .rd_node_i     (op0.node),
      .s1_node_i     (s1_q.node),
      .s2_node_i     (s2_q.node),
      .node_we_i     (node_we),
      .node_data_i   (node_data),
      .next_we_i     (next_wr.en),
      .next_addr_i   (next_wr.addr),
      .next_data_i   (next_wr.data),
      .prev_we_i     (prev_wr.en),
      .prev_addr_i   (prev_wr.addr),
      .prev_data_i   (prev_wr.data),
      .node_o        (node_cur),
      .node_new_o    (fwd_new),
      .node_old_o    (fwd_old),
      .node_rd_o     (fwd_rd),
      .node_new_hit_o(fwd_new_hit),
      .node_old_hit_o(fwd_old_hit),
      .next_o        (next_cur),
      .prev_o        (prev_cur)
  );

  // Deadline tests of the node. Each forwarding candidate gets its own subtracts and the result
  // is selected as node_cur is, so the wide forwarding select is not in front of them.
  localparam int unsigned PICK_NOW = 0;
  localparam int unsigned PICK_NEAR = 1;
  localparam int unsigned PICK_FAR = 2;
  localparam int unsigned PICK_LAST = 3;

  function automatic logic [1:0] pick_of(input logic [DL_W-1:0] deadline,
                                         input logic [DL_W-1:0] walk, input logic [DL_W-1:0] now);
    logic [DL_W-1:0] delta;
    logic [BLOCK_W-1:0] blocks;
    delta  = deadline - walk;
    blocks = deadline[DL_W-1:SLOT_W] - walk[DL_W-1:SLOT_W];
    if (passed(deadline, now)) begin
      return 2'(PICK_NOW);
    end else if (delta < DL_W'(SLOTS)) begin
      return 2'(PICK_NEAR);
    end else if (blocks < BLOCK_W'(SLOTS)) begin
      return 2'(PICK_FAR);
    end
    return 2'(PICK_LAST);
  endfunction

  logic node_due;
  logic node_earlier;
  logic [1:0] node_pick;
  logic unused_fwd;

  // Only the deadline fields of the candidates are read here
  assign unused_fwd = ^{fwd_new, fwd_old, fwd_rd};

  always_comb begin
    if (fwd_new_hit) begin
      node_due = passed(fwd_new.deadline, now_i);
      node_earlier = !not_earlier(s2_q.deadline, fwd_new.link_dl);
      node_pick = pick_of(fwd_new.deadline, cur_q, now_i);
    end else if (fwd_old_hit) begin
      node_due = passed(fwd_old.deadline, now_i);
      node_earlier = !not_earlier(s2_q.deadline, fwd_old.link_dl);
      node_pick = pick_of(fwd_old.deadline, cur_q, now_i);
    end else begin
      node_due = passed(fwd_rd.deadline, now_i);
      node_earlier = !not_earlier(s2_q.deadline, fwd_rd.link_dl);
      node_pick = pick_of(fwd_rd.deadline, cur_q, now_i);
    end
  end

  // Decide each op
  node_t node_new;
  logic unlink;
  list_t unlink_list;
  logic link;
  logic [DL_W-1:0] link_dl;
  group_t link_group;
  logic pop_live;
  logic pop_head;
  logic unlink_head;
  logic unlink_tail;

  always_comb begin
    node_new = node_cur;
    node_we = 1'b0;
    unlink = 1'b0;
    unlink_list = node_cur.list;
    link = 1'b0;
    link_dl = node_cur.deadline;
    event_push = 1'b0;
    relink_push = 1'b0;
    pop_live = 1'b0;

    // The list comes from the op kind, not from the head test, so one head read serves both
    if (s2_q.kind == OP_POP) begin
      unlink_list = s2_q.list;
    end

    unique case (s2_q.kind)
      OP_POP: begin
        // A pop whose head moved under it since issue does nothing and is tried again
        pop_live = pop_head;
        if (pop_live) begin
          node_we = 1'b1;
          unlink = 1'b1;
          node_new.linked = 1'b0;
          if (node_due) begin
            event_push = 1'b1;
            node_new.armed = 1'b0;
          end else begin
            link = 1'b1;
            link_dl = node_cur.deadline;
          end
        end
      end

      OP_ARM: begin
        node_we = 1'b1;
        if (s2_q.disarm) begin
          node_new.armed = 1'b0;
          node_new.linked = 1'b0;
          unlink = node_cur.linked;
        end else begin
          node_new.armed = 1'b1;
          node_new.gen = s2_q.gen;
          node_new.deadline = s2_q.deadline;
          if (node_cur.linked) begin
            // Earlier than where the node sits: unlink now and link again from the relink FIFO
            if (node_earlier) begin
              unlink = 1'b1;
              node_new.linked = 1'b0;
              node_new.pending = 1'b1;
              relink_push = 1'b1;
            end
          end else if (!node_cur.pending) begin
            link = 1'b1;
            link_dl = s2_q.deadline;
          end
        end
      end

      OP_RELINK: begin
        node_we = 1'b1;
        node_new.pending = 1'b0;
        link = node_cur.pending && node_cur.armed;
        link_dl = node_cur.deadline;
      end

      default: begin
      end
    endcase
  end

  // Placement: an arm links at its own deadline, every other op at the node's
  logic [1:0] pick;
  list_t link_list;
  logic link_empty;
  idx_t link_tail;
  logic cur_empty;

  always_comb begin
    if (s2_q.kind == OP_ARM) begin
      pick = pick_of(s2_q.deadline, cur_q, now_i);
    end else begin
      pick = node_pick;
    end
  end

  assign relink_push_node = s2_q.node;

  always_comb begin
    event_data = '0;
    event_data.qpn = (QPN_W'(s2_q.node) << BANK_W) | QPN_W'(BANK);
    event_data.gen = node_cur.gen;
  end

  // Slot lists
  vg_twheel_lists #(
      .CFG      (CFG),
      .NUM_NODES(NUM_NODES)
  ) u_lists (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cur_i        (cur_q[2*SLOT_W-1:0]),
      .cur_group_i  (cur_group),
      .cur_head_o   (cur_head),
      .cur_valid_o  (cur_valid),
      .cur_empty_o  (cur_empty),
      .node_i       (s2_q.node),
      .pop_i        (s2_q.kind == OP_POP),
      .pop_list_i   (s2_q.list),
      .pop_head_o   (pop_head),
      .unlink_i     (unlink),
      .unlink_list_i(unlink_list),
      .next_i       (next_cur),
      .prev_i       (prev_cur),
      .unlink_head_o(unlink_head),
      .unlink_tail_o(unlink_tail),
      .link_i       (link),
      .link_dl_i    (link_dl[2*SLOT_W-1:0]),
      .pick_i       (pick),
      .link_group_o (link_group),
      .link_list_o  (link_list),
      .link_empty_o (link_empty),
      .link_tail_o  (link_tail)
  );

  // Next and prev writes, at most one of each: an interior unlink or a link behind a tail
  always_comb begin
    next_wr = '0;
    prev_wr = '0;
    if (unlink && !unlink_head && !unlink_tail) begin
      next_wr = '{en: 1'b1, addr: prev_cur, data: next_cur};
      prev_wr = '{en: 1'b1, addr: next_cur, data: prev_cur};
    end
    if (link && !link_empty) begin
      next_wr = '{en: 1'b1, addr: link_tail, data: s2_q.node};
      prev_wr = '{en: 1'b1, addr: s2_q.node, data: link_tail};
    end
  end

  // Node write, with the list it is linked into
  always_comb begin
    node_data = node_new;
    if (link) begin
      node_data.linked = 1'b1;
      node_data.link_dl = link_dl;
      node_data.list = link_list;
    end
  end

  // Walk: leave a list only once it is empty and nothing links into it in the same cycle
  logic link_to_cur;
  logic advance;

  assign link_to_cur = link && (link_group == cur_group);
  assign advance = init_done && cur_empty && !link_to_cur;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
      cascade_q <= 1'b1;
      rotate_q <= '0;
      walk_wait_q <= '0;
      s1_q <= '0;
      s2_q <= '0;
    end else begin
      if (op0.kind == OP_POP) begin
        rotate_q <= (32'(pop_sub) == SUBS - 1) ? '0 : pop_sub + SUB_W'(1);
      end

      if (op0.kind == OP_POP) begin
        walk_wait_q <= '0;
      end else if (walk_wait_q != WALK_WAIT_W'(WALK_SHARE - 1)) begin
        walk_wait_q <= walk_wait_q + WALK_WAIT_W'(1);
      end

      if (resync_i) begin
        cur_q <= now_i;
        cascade_q <= 1'b1;
      end else if (advance) begin
        if (cascade_q) begin
          cascade_q <= 1'b0;
        end else if (cur_q != now_i) begin
          cur_q <= cur_q + DL_W'(1);
          cascade_q <= ((cur_q + DL_W'(1)) % DL_W'(SLOTS) == '0);
        end
      end

      s1_q <= op0;
      s2_q <= s1_q;
    end
  end

  // Checks
`ifndef SYNTHESIS
  logic [3:0] arm_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_wait_q <= '0;
    end else if (!init_done || arm_ready_o) begin
      arm_wait_q <= '0;
    end else if (arm_wait_q != '1) begin
      arm_wait_q <= arm_wait_q + 4'd1;
    end
  end

  property p_arm_wait_bound;
    @(posedge clk_i) disable iff (!rst_ni) arm_wait_q <= 4'(RELINK_DEPTH + 4);
  endproperty
  assert property (p_arm_wait_bound)
  else $error("vg_twheel_bank: arm FIFO full for too long");

  property p_walk_share;
    @(posedge clk_i) disable iff (!rst_ni) walk_turn |-> (op0.kind == OP_POP);
  endproperty
  assert property (p_walk_share)
  else $error("vg_twheel_bank: walk passed over on its turn");

  property p_event_room;
    @(posedge clk_i) disable iff (!rst_ni) event_push |-> event_push_ready;
  endproperty
  assert property (p_event_room)
  else $error("vg_twheel_bank: timer event FIFO overflow");

  property p_relink_room;
    @(posedge clk_i) disable iff (!rst_ni) relink_push |-> relink_push_ready;
  endproperty
  assert property (p_relink_room)
  else $error("vg_twheel_bank: relink FIFO overflow");

  property p_pop_is_linked;
    @(posedge clk_i) disable iff (!rst_ni)
      pop_live |-> node_cur.linked && node_cur.armed && (node_cur.list == s2_q.list);
  endproperty
  assert property (p_pop_is_linked)
  else $error("vg_twheel_bank: popped node not linked in its list");

  property p_unlink_is_linked;
    @(posedge clk_i) disable iff (!rst_ni) unlink |-> node_cur.linked;
  endproperty
  assert property (p_unlink_is_linked)
  else $error("vg_twheel_bank: unlink of a node that is not linked");

  property p_link_is_free;
    @(posedge clk_i) disable iff (!rst_ni) link && !unlink |-> !node_cur.linked;
  endproperty
  assert property (p_link_is_free)
  else $error("vg_twheel_bank: link of a node that is already linked");

  property p_link_unlink_is_pop;
    @(posedge clk_i) disable iff (!rst_ni)
      link && unlink |-> pop_live && unlink_head && (unlink_list == s2_q.list);
  endproperty
  assert property (p_link_unlink_is_pop)
  else $error("vg_twheel_bank: unlink and link in one op other than a pop");

  property p_one_pointer_write;
    @(posedge clk_i) disable iff (!rst_ni)
      link && !link_empty |-> !(unlink && !unlink_head && !unlink_tail);
  endproperty
  assert property (p_one_pointer_write)
  else $error("vg_twheel_bank: two next-pointer writes in one op");

  property p_not_cascading_slot;
    @(posedge clk_i) disable iff (!rst_ni)
      link && link_group[SLOT_W] |-> link_group[SLOT_W-1:0] != cur_q[2*SLOT_W-1:SLOT_W];
  endproperty
  assert property (p_not_cascading_slot)
  else $error("vg_twheel_bank: link into the level-1 slot of the current block");

  property p_walk_not_ahead;
    @(posedge clk_i) disable iff (!rst_ni) init_done && !resync_i |-> passed(
        cur_q, now_i
    );
  endproperty
  assert property (p_walk_not_ahead)
  else $error("vg_twheel_bank: walk position ahead of the timebase");

  property p_arm_in_bank;
    @(posedge clk_i) disable iff (!rst_ni)
      arm_valid_i |-> ((32'(arm_i.qpn) % NUM_BANKS) == BANK) && (32'(arm_i.qpn) < CFG.num_qp);
  endproperty
  assert property (p_arm_in_bank)
  else $error("vg_twheel_bank: arm for a QP of another bank");

  // The tests run before the forwarding select agree with the same tests on node_cur
  property p_forwarded_tests;
    @(posedge clk_i) disable iff (!rst_ni) (s2_q.kind != OP_NONE) |-> (node_due == passed(
        node_cur.deadline, now_i
    )) && (node_earlier == !not_earlier(
        s2_q.deadline, node_cur.link_dl
    )) && (node_pick == pick_of(
        node_cur.deadline, cur_q, now_i
    ));
  endproperty
  assert property (p_forwarded_tests)
  else $error("vg_twheel_bank: deadline tests disagree with the forwarded node");

  property p_link_pick;
    @(posedge clk_i) disable iff (!rst_ni) link |-> (pick == pick_of(
        link_dl, cur_q, now_i
    ));
  endproperty
  assert property (p_link_pick)
  else $error("vg_twheel_bank: placement not at the linked deadline");

  property p_event_never_early;
    @(posedge clk_i) disable iff (!rst_ni) event_push |-> passed(
        node_cur.deadline, now_i
    );
  endproperty
  assert property (p_event_never_early)
  else $error("vg_twheel_bank: timer event before its deadline");
`endif

endmodule
