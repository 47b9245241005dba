// One family of the fine calendar level: slot words, flags and link tables of one set of
// sub-lists, with its own append port, its share of the walk and its two queues toward the
// eligible lists. An insert that is neither due nor beyond the ring is pushed in front of a
// sub-list through a read-modify-write of its slot word. The walk pointer lives in the level
// above, which claims each slot for both families at once.
module vg_pacer_fine_family
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type item_t = logic [QPN_W+TC_W-1:0],
    parameter int unsigned WORDS_AHEAD = 2,
    localparam int unsigned QI = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1,
    localparam int unsigned FI = $clog2(CFG.cal_fine_slots),
    localparam int unsigned SUBS = CFG.sublists,
    localparam int unsigned SUB_W = (SUBS > 1) ? $clog2(SUBS) : 1,
    localparam int unsigned FETCH_CNT_W = $clog2(WORDS_AHEAD + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input logic [SLOT_W-1:0] now_slot_i,

    // Walk pointer
    input logic [SLOT_W-1:0] claim_slot_i,
    input logic claim_i,
    input logic snap_i,
    input logic claim_q_i,
    input logic [FI-1:0] claim_index_i,
    input logic word_valid_i,
    output logic [FETCH_CNT_W-1:0] fetch_count_o,
    output logic chase_busy_o,
    output logic empty_o,

    // Entries in, taken by the level above
    input logic in_take_i,
    input vg_pc_ins_t in_item_i,
    output logic in_room_o,
    output logic in_coarse_o,
    output logic app_busy_o,
    output logic app_entering_o,

    // Slot word written by an append
    output logic app_write_o,

    // Queues toward the eligible lists
    output logic  divert_valid_o,
    input  logic  divert_pop_i,
    output item_t divert_head_o,
    output logic  walk_valid_o,
    input  logic  walk_pop_i,
    output item_t walk_head_o
);

  localparam int unsigned SLOTS = CFG.cal_fine_slots;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned DIVERT_DEPTH = 6;
  localparam int unsigned DIVERT_CNT_W = $clog2(DIVERT_DEPTH + 1);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned COUNT_W = QI + 1;
  localparam int unsigned NEXT_BANKS = 2;
  localparam logic [SUB_W-1:0] SUB_MASK = SUB_W'(SUBS - 1);

  typedef struct packed {
    logic valid;
    logic [QPN_W-1:0] head;
  } sub_t;

  typedef struct packed {sub_t [SUBS-1:0] sub;} word_t;

  typedef struct packed {
    logic valid;
    logic divert;
    vg_pc_ins_t item;
  } app_t;

  // Slot flags: set by an insert, cleared when the walk claims the slot or the pointer
  // jumps. A word whose flag is clear holds nothing of this lap.
  logic [SLOTS-1:0] flag;
  logic [3:1] flag_rd;
  logic word_wr_en;
  logic [FI-1:0] word_wr_addr;
  word_t word_wr_data;

  // Input routing
  logic [SLOT_W-1:0] in_ahead;
  logic [SLOT_W-1:0] in_wait;
  logic in_divert;
  logic [DIVERT_CNT_W-1:0] divert_count;
  app_t app_s0;
  app_t app_s1;
  app_t app_s2;

  assign in_room_o = (divert_count <= DIVERT_CNT_W'(DIVERT_DEPTH - 3));
  assign in_ahead = in_item_i.slot - claim_slot_i;
  assign in_wait = in_item_i.slot - now_slot_i;

  // An entry whose slot has already passed skips the slot lists, even where the walk has
  // not reached that slot yet, so a walk that fell behind is not fed by due entries
  assign in_divert = (prm_i[in_item_i.cls].mode == MODE_UNLIMITED) || in_ahead[SLOT_W-1] ||
                     in_wait[SLOT_W-1];
  assign in_coarse_o = !in_divert && (in_ahead >= SLOT_W'(SLOTS));

  always_comb begin
    app_s0 = '0;
    app_s0.valid = in_take_i && !in_coarse_o;
    app_s0.divert = in_divert;
    app_s0.item = in_item_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_s1 <= '0;
      app_s2 <= '0;
    end else begin
      app_s1 <= app_s0;
      app_s2 <= app_s1;
    end
  end

  assign app_busy_o = app_s1.valid || app_s2.valid;
  assign app_entering_o = app_s0.valid;

  // Slot words, one copy for inserts and one for the walk, written together
  logic word_a_rd_en;
  logic [FI-1:0] word_a_rd_addr;
  word_t word_a_rd_data;
  word_t word_b_rd_data;

  vg_ram_1r1w #(
      .DEPTH    (SLOTS),
      .WIDTH    ($bits(word_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_word_insert (
      .clk_i    (clk_i),
      .rd_en_i  (word_a_rd_en),
      .rd_addr_i(word_a_rd_addr),
      .rd_data_o(word_a_rd_data),
      .wr_en_i  (word_wr_en),
      .wr_addr_i(word_wr_addr),
      .wr_data_i(word_wr_data)
  );

  vg_ram_1r1w #(
      .DEPTH    (SLOTS),
      .WIDTH    ($bits(word_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_word_walk (
      .clk_i    (clk_i),
      .rd_en_i  (claim_q_i),
      .rd_addr_i(claim_index_i),
      .rd_data_o(word_b_rd_data),
      .wr_en_i  (word_wr_en),
      .wr_addr_i(word_wr_addr),
      .wr_data_i(word_wr_data)
  );

  // Writes of the last two cycles are forwarded to the append stage
  logic [2:1] ww_valid;
  logic [2:1][FI-1:0] ww_addr;
  word_t [2:1] ww_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ww_valid <= '0;
    end else begin
      ww_valid <= {ww_valid[1], word_wr_en};
    end
  end

  always_ff @(posedge clk_i) begin
    ww_addr <= {ww_addr[1], word_wr_addr};
    ww_data <= {ww_data[1], word_wr_data};
  end

  // Append stage: re-check the slot against the walk, push the QP in front of a sub-list
  logic [FI-1:0] app_index;
  logic [SLOT_W-1:0] app_ahead;
  logic [SLOT_W-1:0] app_wait;
  logic app_late;
  logic [SUB_W-1:0] app_sub;
  word_t app_word;
  word_t app_new;
  logic app_old_valid;
  logic [QPN_W-1:0] app_old_head;
  logic divert_push;
  logic app_flag;

  assign app_index = app_s2.item.slot[FI-1:0];
  assign app_ahead = app_s2.item.slot - claim_slot_i;
  assign app_wait = app_s2.item.slot - now_slot_i;
  assign app_late = app_s2.divert || app_ahead[SLOT_W-1] || app_wait[SLOT_W-1];
  assign app_write_o = app_s2.valid && !app_late;
  assign divert_push = app_s2.valid && app_late;

  always_comb begin
    app_word = word_a_rd_data;
    for (int age = 2; age >= 1; age--) begin
      if (ww_valid[age] && ww_addr[age] == app_index) begin
        app_word = ww_data[age];
      end
    end
    if (!app_flag) begin
      app_word = '0;
    end
  end

  assign app_old_valid = app_word.sub[app_sub&SUB_MASK].valid;
  assign app_old_head  = app_word.sub[app_sub&SUB_MASK].head;

  always_comb begin
    app_new = app_word;
    app_new.sub[app_sub&SUB_MASK] = '{valid: 1'b1, head: app_s2.item.qpn};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_sub <= '0;
    end else if (app_write_o) begin
      app_sub <= (32'(app_sub) == SUBS - 1) ? '0 : app_sub + SUB_W'(1);
    end
  end

  // Flags. The append stage takes its slot's flag from the stage before, with the
  // changes of that cycle applied, to keep the wide flag select off the word path.
  logic [FI-1:0] app_s1_index;

  assign app_s1_index = app_s1.item.slot[FI-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_flag <= 1'b0;
    end else if (snap_i) begin
      app_flag <= 1'b0;
    end else if (app_write_o && app_index == app_s1_index) begin
      app_flag <= 1'b1;
    end else if (claim_i && claim_slot_i[FI-1:0] == app_s1_index) begin
      app_flag <= 1'b0;
    end else begin
      app_flag <= flag[app_s1_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag <= '0;
      flag_rd <= '0;
    end else begin
      if (snap_i) begin
        flag <= '0;
      end else begin
        if (claim_i) begin
          flag[claim_slot_i[FI-1:0]] <= 1'b0;
        end
        if (app_write_o) begin
          flag[app_index] <= 1'b1;
        end
      end
      if (claim_i) begin
        flag_rd[1] <= flag[claim_slot_i[FI-1:0]];
      end
      flag_rd[3:2] <= flag_rd[2:1];
    end
  end

  // Walk side: queue the claimed word, masked by the flag it had at the claim
  word_t fetch_in;
  word_t fetched;
  logic  fetch_valid;
  logic  fetch_pop;
  logic  fetch_push_ready;

  assign fetch_in = flag_rd[3] ? word_b_rd_data : '0;

  vg_fifo #(
      .T    (word_t),
      .DEPTH(WORDS_AHEAD)
  ) u_fetch_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(word_valid_i),
      .push_ready_o(fetch_push_ready),
      .push_data_i (fetch_in),
      .pop_valid_o (fetch_valid),
      .pop_ready_i (fetch_pop),
      .pop_data_o  (fetched),
      .count_o     (fetch_count_o)
  );

  // Cursors. Each takes its sub-list of the oldest word as soon as it is free, and the word
  // is dropped once every sub-list has been taken.
  logic [SUBS-1:0] load_valid;
  item_t [SUBS-1:0] load_head;
  logic [SUBS-1:0][QPN_W-1:0] unused_load_tail;
  logic [SUBS-1:0] chase_load;
  logic [SUBS-1:0] chase_free;
  logic [SUBS-1:0] taken;
  logic [SUBS-1:0] taken_now;
  logic chase_valid;
  logic chase_ready;
  item_t chase_item;
  logic [NEXT_BANKS-1:0] chase_rd_en;
  logic [NEXT_BANKS-1:0][QI-1:0] chase_rd_addr;
  item_t [NEXT_BANKS-1:0] next_rd_data;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      load_valid[sub] = fetched.sub[sub].valid;
      load_head[sub] = '{qpn: fetched.sub[sub].head, cls: '0};
      unused_load_tail[sub] = '0;
    end
  end

  // Empty sub-lists count as taken at once
  assign chase_load = {SUBS{fetch_valid}} & ~taken & load_valid & chase_free;
  assign taken_now  = taken | chase_load | ~load_valid;
  assign fetch_pop  = fetch_valid && (taken_now == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken <= '0;
    end else if (fetch_pop) begin
      taken <= '0;
    end else if (fetch_valid) begin
      taken <= taken | chase_load;
    end
  end

  vg_pacer_chase #(
      .item_t  (item_t),
      .SUBS    (SUBS),
      .QI      (QI),
      .OWN_WORD(1'b1),
      .BANKS   (NEXT_BANKS)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (chase_load),
      .load_valid_i  (load_valid),
      .load_head_i   (load_head),
      .load_tail_i   (unused_load_tail),
      .free_o        (chase_free),
      .busy_o        (chase_busy_o),
      .out_valid_o   (chase_valid),
      .out_ready_i   (chase_ready),
      .out_o         (chase_item),
      .next_rd_en_o  (chase_rd_en),
      .next_rd_addr_o(chase_rd_addr),
      .next_rd_data_i(next_rd_data)
  );

  // Output queues toward the eligible lists
  item_t divert_item;
  logic divert_push_ready;
  logic [OUT_CNT_W-1:0] unused_walk_count;

  assign divert_item = '{qpn: app_s2.item.qpn, cls: app_s2.item.cls};

  vg_fifo #(
      .T    (item_t),
      .DEPTH(DIVERT_DEPTH)
  ) u_divert_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(divert_push),
      .push_ready_o(divert_push_ready),
      .push_data_i (divert_item),
      .pop_valid_o (divert_valid_o),
      .pop_ready_i (divert_pop_i),
      .pop_data_o  (divert_head_o),
      .count_o     (divert_count)
  );

  vg_fifo #(
      .T    (item_t),
      .DEPTH(OUT_DEPTH)
  ) u_walk_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(chase_valid),
      .push_ready_o(chase_ready),
      .push_data_i (chase_item),
      .pop_valid_o (walk_valid_o),
      .pop_ready_i (walk_pop_i),
      .pop_data_o  (walk_head_o),
      .count_o     (unused_walk_count)
  );

  // Entry count, for the pointer snap
  logic [COUNT_W-1:0] count;
  logic handed_out;

  assign handed_out = chase_valid && chase_ready;
  assign empty_o = (count == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count <= '0;
    end else begin
      count <= count + COUNT_W'(app_write_o) - COUNT_W'(handed_out);
    end
  end

  // Link tables
  item_t app_item;
  logic unused_busy;
  logic unused_walk_hold;
  logic unused_list_hold;
  logic unused_fix;
  logic unused_fix_empty;
  logic unused_fix_head;
  logic unused_fix_tail;
  logic [1:0] unused_fix_where;
  item_t unused_fix_next;
  logic [QPN_W-1:0] unused_fix_prev;
  logic unused_done;

  assign app_item = '{qpn: app_s2.item.qpn, cls: app_s2.item.cls};

  vg_pacer_list #(
      .item_t   (item_t),
      .NUM_QP   (CFG.num_qp),
      .RAM_MACRO(CFG.ram_macro != 0),
      .STACK    (1'b1),
      .BANKS    (NEXT_BANKS)
  ) u_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .app_i          (app_write_o),
      .app_item_i     (app_item),
      .app_where_i    ('0),
      .app_old_valid_i(app_old_valid),
      .app_old_tail_i (app_old_head),
      .walk_rd_en_i   (chase_rd_en),
      .walk_rd_addr_i (chase_rd_addr),
      .next_rd_data_o (next_rd_data),
      .unlink_valid_i (1'b0),
      .unlink_qpn_i   ('0),
      .busy_o         (unused_busy),
      .walk_hold_o    (unused_walk_hold),
      .list_hold_o    (unused_list_hold),
      .ends_valid_i   (1'b0),
      .ends_head_i    ('0),
      .ends_tail_i    ('0),
      .fix_o          (unused_fix),
      .fix_where_o    (unused_fix_where),
      .fix_empty_o    (unused_fix_empty),
      .fix_head_o     (unused_fix_head),
      .fix_tail_o     (unused_fix_tail),
      .fix_next_o     (unused_fix_next),
      .fix_prev_o     (unused_fix_prev),
      .done_o         (unused_done)
  );

  assign word_a_rd_en = app_s0.valid;
  assign word_a_rd_addr = app_s0.item.slot[FI-1:0];
  assign word_wr_en = app_write_o;
  assign word_wr_addr = app_index;
  assign word_wr_data = app_new;

  // Checks
`ifndef SYNTHESIS
  property p_fetch_room;
    @(posedge clk_i) disable iff (!rst_ni) word_valid_i |-> fetch_push_ready;
  endproperty
  assert property (p_fetch_room)
  else $error("vg_pacer_fine_family: slot word queue overflow");

  property p_divert_room;
    @(posedge clk_i) disable iff (!rst_ni) divert_push |-> divert_push_ready;
  endproperty
  assert property (p_divert_room)
  else $error("vg_pacer_fine_family: divert FIFO overflow");

  property p_count_known;
    @(posedge clk_i) disable iff (!rst_ni) handed_out |-> count != '0;
  endproperty
  assert property (p_count_known)
  else $error("vg_pacer_fine_family: walk handed out more entries than were appended");

  property p_append_not_claimed;
    @(posedge clk_i) disable iff (!rst_ni)
      app_write_o && claim_i |-> claim_slot_i[FI-1:0] != app_index;
  endproperty
  assert property (p_append_not_claimed)
  else $error("vg_pacer_fine_family: append to the slot the walk claims");

  property p_append_in_ring;
    @(posedge clk_i) disable iff (!rst_ni) app_write_o |-> app_ahead < SLOT_W'(SLOTS);
  endproperty
  assert property (p_append_in_ring)
  else $error("vg_pacer_fine_family: append beyond the ring from the claim pointer");
`else
  logic unused_ready;

  assign unused_ready = fetch_push_ready || divert_push_ready;
`endif

endmodule
