// Fine calendar level of the pacer: a ring of 16 ns slots with two families of linked
// sub-lists, one for the schedule pipeline's inserts and one for the coarse level's
// cascades, each with its own slot words, links and append port. An insert pushes its QP in
// front of a sub-list through a read-modify-write of the slot word. The walk claims a slot
// once it has fully passed, reads both families' words and chases their sub-lists toward the
// eligible lists. Entries for a passed slot go straight to the eligible lists, and entries
// 2,048 or more slots past the claim pointer go to the coarse level.
module vg_pacer_fine
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    localparam int unsigned QI = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1,
    localparam int unsigned FI = $clog2(CFG.cal_fine_slots),
    localparam int unsigned SUBS = CFG.sublists,
    localparam int unsigned SUB_W = (SUBS > 1) ? $clog2(SUBS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input logic [SLOT_W-1:0] now_slot_i,

    // Inserts from the schedule pipeline and cascades from the coarse level
    input  logic       ins_valid_i,
    output logic       ins_ready_o,
    input  vg_pc_ins_t ins_i,
    input  logic       casc_valid_i,
    output logic       casc_ready_o,
    input  vg_pc_ins_t casc_i,

    // Entries beyond the ring, always accepted by the coarse level
    output logic                     coarse_valid_o,
    output vg_pc_ins_t               coarse_o,
    input  logic                     coarse_empty_i,
    output logic       [SLOT_W-FI:0] claim_coarse_o,
    output logic                     lagging_o,

    // Entries that are due, toward the eligible lists
    output logic             elig_valid_o,
    input  logic             elig_ready_i,
    output logic [QPN_W-1:0] elig_qpn_o,
    output logic [ TC_W-1:0] elig_cls_o,

    // Location of each appended QP, per family
    output logic          loc_wr_en_o,
    output logic [QI-1:0] loc_wr_qpn_o,
    output logic          casc_loc_en_o,
    output logic [QI-1:0] casc_loc_qpn_o,

    // Destroy
    input  logic             freeze_i,
    output logic             idle_o,
    input  logic             unlink_valid_i,
    input  logic             unlink_casc_i,
    input  logic [QPN_W-1:0] unlink_qpn_i,
    output logic             unlink_done_o
);

  localparam int unsigned SLOTS = CFG.cal_fine_slots;
  localparam int unsigned FAMILIES = 2;
  localparam int unsigned INSERT = 0;
  localparam int unsigned CASCADE = 1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned DIVERT_DEPTH = 6;
  localparam int unsigned DIVERT_CNT_W = $clog2(DIVERT_DEPTH + 1);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WORDS_AHEAD = 2;
  localparam int unsigned FETCH_CNT_W = $clog2(WORDS_AHEAD + 1);
  localparam int unsigned COUNT_W = QI + 1;
  localparam int unsigned NEXT_BANKS = 2;
  localparam logic [SUB_W-1:0] SUB_MASK = SUB_W'(SUBS - 1);

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0]  cls;
  } item_t;

  typedef struct packed {
    logic valid;
    logic [QPN_W-1:0] head;
  } sub_t;

  typedef struct packed {sub_t [SUBS-1:0] sub;} word_t;

  typedef struct packed {
    logic [FI-1:0] slot;
    logic [SUB_W-1:0] sub;
  } where_t;

  typedef struct packed {
    logic valid;
    logic divert;
    vg_pc_ins_t item;
  } app_t;

  // Claim pointer
  logic [SLOT_W-1:0] claim_slot;
  logic [SLOT_W-1:0] walk_lag;
  logic snap;
  logic claim;
  logic claim_q;
  logic [FI-1:0] claim_index;
  logic [2:1] word_rd_valid;

  assign claim_coarse_o = claim_slot[SLOT_W-1:FI-1];
  assign walk_lag = now_slot_i - claim_slot;

  // The walk is more than two slots behind, so due QPs may be waiting in passed slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lagging_o <= 1'b0;
    end else begin
      lagging_o <= !walk_lag[SLOT_W-1] && (walk_lag > SLOT_W'(2));
    end
  end

  // Per-family signals
  logic [FAMILIES-1:0] in_valid;
  vg_pc_ins_t [FAMILIES-1:0] in_item;
  logic [FAMILIES-1:0] in_room;
  logic [FAMILIES-1:0] in_coarse;
  logic [FAMILIES-1:0] in_take;
  logic [FAMILIES-1:0] app_busy;
  logic [FAMILIES-1:0] app_entering;
  logic [FAMILIES-1:0] unlink_req;
  logic [FAMILIES-1:0] unlink_busy;
  logic [FAMILIES-1:0] unlink_done;
  logic [FAMILIES-1:0] app_write;
  logic [FAMILIES-1:0][QI-1:0] app_qpn;
  logic [FAMILIES-1:0] divert_valid;
  logic [FAMILIES-1:0] divert_pop;
  item_t [FAMILIES-1:0] divert_head;
  logic [FAMILIES-1:0] walk_valid;
  logic [FAMILIES-1:0] walk_pop;
  item_t [FAMILIES-1:0] walk_head;
  logic [FAMILIES-1:0] chase_busy;
  logic [FAMILIES-1:0][FETCH_CNT_W-1:0] fetch_count;
  logic [FAMILIES-1:0] family_empty;

  assign in_valid = {casc_valid_i, ins_valid_i};
  assign in_item = {casc_i, ins_i};
  assign unlink_req = {unlink_casc_i, unlink_valid_i};

  // The coarse level takes one entry per cycle. A schedule insert goes first, and a cascaded
  // entry that must go back to the coarse level waits.
  assign in_take[INSERT] = in_valid[INSERT] && in_room[INSERT];
  assign in_take[CASCADE] = in_valid[CASCADE] && in_room[CASCADE] &&
                            !(in_coarse[CASCADE] && in_take[INSERT] && in_coarse[INSERT]);
  assign ins_ready_o = in_room[INSERT];
  assign casc_ready_o = in_room[CASCADE] &&
                        !(in_coarse[CASCADE] && in_take[INSERT] && in_coarse[INSERT]);
  assign coarse_valid_o = (in_take[INSERT] && in_coarse[INSERT]) ||
                          (in_take[CASCADE] && in_coarse[CASCADE]);
  assign coarse_o = (in_take[INSERT] && in_coarse[INSERT]) ? in_item[INSERT] : in_item[CASCADE];

  assign loc_wr_en_o = app_write[INSERT];
  assign loc_wr_qpn_o = app_qpn[INSERT];
  assign casc_loc_en_o = app_write[CASCADE];
  assign casc_loc_qpn_o = app_qpn[CASCADE];
  assign unlink_done_o = |unlink_done;

  // Walk: claim a passed slot and clear its flags, read both words a cycle later
  logic [SLOT_W-1:0] claim_ahead;
  logic [2:0] words_pending;
  logic [FAMILIES-1:0][2:0] family_pending;

  assign claim_ahead = claim_slot - now_slot_i;

  always_comb begin
    words_pending = '0;
    for (int family = 0; family < FAMILIES; family++) begin
      family_pending[family] = 3'(fetch_count[family]) + 3'(claim_q) + 3'(word_rd_valid[1]) +
                               3'(word_rd_valid[2]);
      if (family_pending[family] > words_pending) begin
        words_pending = family_pending[family];
      end
    end
  end

  assign claim = !freeze_i && claim_ahead[SLOT_W-1] && (words_pending < 3'(WORDS_AHEAD)) && !snap;

  // Nothing is queued anywhere, so the pointer can follow a timebase load
  assign snap = (family_empty == '1) && coarse_empty_i && (words_pending == '0) &&
                (chase_busy == '0) && (app_busy == '0) && (app_entering == '0) &&
                (claim_slot != now_slot_i) && !freeze_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_slot <= '0;
      claim_q <= 1'b0;
      word_rd_valid <= '0;
    end else begin
      claim_q <= claim;
      word_rd_valid <= {word_rd_valid[1], claim_q};
      if (snap) begin
        claim_slot <= now_slot_i;
      end else if (claim) begin
        claim_slot <= claim_slot + SLOT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim) begin
      claim_index <= claim_slot[FI-1:0];
    end
  end

  // Families
  for (genvar family = 0; family < FAMILIES; family++) begin : g_family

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

    assign in_room[family] = (unlink_busy == '0) && (unlink_req == '0) &&
                             (divert_count <= DIVERT_CNT_W'(DIVERT_DEPTH - 3));
    assign in_ahead = in_item[family].slot - claim_slot;
    assign in_wait = in_item[family].slot - now_slot_i;

    // An entry whose slot has already passed skips the slot lists, even where the walk has
    // not reached that slot yet, so a walk that fell behind is not fed by due entries
    assign in_divert = (prm_i[in_item[family].cls].mode == MODE_UNLIMITED) || in_ahead[SLOT_W-1] ||
                       in_wait[SLOT_W-1];
    assign in_coarse[family] = !in_divert && (in_ahead >= SLOT_W'(SLOTS));

    always_comb begin
      app_s0 = '0;
      app_s0.valid = in_take[family] && !in_coarse[family];
      app_s0.divert = in_divert;
      app_s0.item = in_item[family];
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

    assign app_busy[family] = app_s1.valid || app_s2.valid;
    assign app_entering[family] = app_s0.valid;

    // Slot words, one copy for inserts and unlinks and one for the walk, written together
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
        .rd_en_i  (claim_q),
        .rd_addr_i(claim_index),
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
    assign app_ahead = app_s2.item.slot - claim_slot;
    assign app_wait = app_s2.item.slot - now_slot_i;
    assign app_late = app_s2.divert || app_ahead[SLOT_W-1] || app_wait[SLOT_W-1];
    assign app_write[family] = app_s2.valid && !app_late;
    assign app_qpn[family] = app_s2.item.qpn[QI-1:0];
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
      end else if (app_write[family]) begin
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
      end else if (snap) begin
        app_flag <= 1'b0;
      end else if (app_write[family] && app_index == app_s1_index) begin
        app_flag <= 1'b1;
      end else if (claim && claim_slot[FI-1:0] == app_s1_index) begin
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
        if (snap) begin
          flag <= '0;
        end else begin
          if (claim) begin
            flag[claim_slot[FI-1:0]] <= 1'b0;
          end
          if (app_write[family]) begin
            flag[app_index] <= 1'b1;
          end
        end
        if (claim) begin
          flag_rd[1] <= flag[claim_slot[FI-1:0]];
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
        .push_valid_i(word_rd_valid[2]),
        .push_ready_o(fetch_push_ready),
        .push_data_i (fetch_in),
        .pop_valid_o (fetch_valid),
        .pop_ready_i (fetch_pop),
        .pop_data_o  (fetched),
        .count_o     (fetch_count[family])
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
        .busy_o        (chase_busy[family]),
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
        .pop_valid_o (divert_valid[family]),
        .pop_ready_i (divert_pop[family]),
        .pop_data_o  (divert_head[family]),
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
        .pop_valid_o (walk_valid[family]),
        .pop_ready_i (walk_pop[family]),
        .pop_data_o  (walk_head[family]),
        .count_o     (unused_walk_count)
    );

    // Entry count, for the pointer snap
    logic [COUNT_W-1:0] count;
    logic handed_out;
    logic ul_fix;

    assign handed_out = chase_valid && chase_ready;
    assign family_empty[family] = (count == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count <= '0;
      end else begin
        count <= count + COUNT_W'(app_write[family]) - COUNT_W'(handed_out) - COUNT_W'(ul_fix);
      end
    end

    // Link tables and destroy unlink. The unlink reads the slot word that the QP's next word
    // names, then mends the word or the entry in front.
    logic ul_ends_rd;
    where_t ul_ends_where;
    logic ul_ends_land;
    where_t ul_where;
    logic ul_empty;
    logic ul_head;
    logic unused_ul_tail;
    item_t ul_next;
    logic [QPN_W-1:0] unused_ul_prev;
    word_t ul_word;
    sub_t ul_old;
    logic ul_word_wr;
    word_t ul_word_new;
    item_t app_item;
    where_t app_where;

    assign app_item  = '{qpn: app_s2.item.qpn, cls: app_s2.item.cls};
    assign app_where = '{slot: app_index, sub: app_sub};

    vg_pacer_list #(
        .item_t   (item_t),
        .where_t  (where_t),
        .NUM_QP   (CFG.num_qp),
        .RAM_MACRO(CFG.ram_macro != 0),
        .ENDS_READ(1'b1),
        .STACK    (1'b1),
        .BANKS    (NEXT_BANKS)
    ) u_list (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .app_i          (app_write[family]),
        .app_item_i     (app_item),
        .app_where_i    (app_where),
        .app_old_valid_i(app_old_valid),
        .app_old_tail_i (app_old_head),
        .walk_rd_en_i   (chase_rd_en),
        .walk_rd_addr_i (chase_rd_addr),
        .next_rd_data_o (next_rd_data),
        .unlink_valid_i (unlink_req[family]),
        .unlink_qpn_i   (unlink_qpn_i),
        .busy_o         (unlink_busy[family]),
        .ends_rd_o      (ul_ends_rd),
        .ends_rd_where_o(ul_ends_where),
        .ends_land_o    (ul_ends_land),
        .ends_valid_i   (ul_old.valid),
        .ends_head_i    (ul_old.head),
        .ends_tail_i    (ul_old.head),
        .fix_o          (ul_fix),
        .fix_where_o    (ul_where),
        .fix_empty_o    (ul_empty),
        .fix_head_o     (ul_head),
        .fix_tail_o     (unused_ul_tail),
        .fix_next_o     (ul_next),
        .fix_prev_o     (unused_ul_prev),
        .done_o         (unlink_done[family])
    );

    always_ff @(posedge clk_i) begin
      if (ul_ends_land) begin
        ul_word <= flag[ul_where.slot] ? word_a_rd_data : '0;
      end
    end

    assign ul_old = ul_word.sub[ul_where.sub&SUB_MASK];
    assign ul_word_wr = ul_empty || ul_head;

    always_comb begin
      ul_word_new = ul_word;
      if (ul_empty) begin
        ul_word_new.sub[ul_where.sub&SUB_MASK].valid = 1'b0;
      end else begin
        ul_word_new.sub[ul_where.sub&SUB_MASK].head = ul_next.qpn;
      end
    end

    // Port sharing: the unlink runs only while the appends and the walk are stopped
    assign word_a_rd_en = unlink_busy[family] ? ul_ends_rd : app_s0.valid;
    assign word_a_rd_addr = unlink_busy[family] ? ul_ends_where.slot : app_s0.item.slot[FI-1:0];
    assign word_wr_en = ul_word_wr || app_write[family];
    assign word_wr_addr = ul_word_wr ? ul_where.slot : app_index;
    assign word_wr_data = ul_word_wr ? ul_word_new : app_new;

    // Checks
    logic unused_fields;

    assign unused_fields = ^{ul_ends_where.sub, unused_ul_tail, unused_ul_prev, ul_next.cls};

`ifndef SYNTHESIS
    property p_fetch_room;
      @(posedge clk_i) disable iff (!rst_ni) word_rd_valid[2] |-> fetch_push_ready;
    endproperty
    assert property (p_fetch_room)
    else $error("vg_pacer_fine: slot word queue overflow");

    property p_divert_room;
      @(posedge clk_i) disable iff (!rst_ni) divert_push |-> divert_push_ready;
    endproperty
    assert property (p_divert_room)
    else $error("vg_pacer_fine: divert FIFO overflow");

    property p_count_known;
      @(posedge clk_i) disable iff (!rst_ni) handed_out |-> count != '0;
    endproperty
    assert property (p_count_known)
    else $error("vg_pacer_fine: walk handed out more entries than were appended");

    property p_append_not_claimed;
      @(posedge clk_i) disable iff (!rst_ni)
        app_write[family] && claim |-> claim_slot[FI-1:0] != app_index;
    endproperty
    assert property (p_append_not_claimed)
    else $error("vg_pacer_fine: append to the slot the walk claims");

    property p_append_in_ring;
      @(posedge clk_i) disable iff (!rst_ni) app_write[family] |-> app_ahead < SLOT_W'(SLOTS);
    endproperty
    assert property (p_append_in_ring)
    else $error("vg_pacer_fine: append beyond the ring from the claim pointer");
`else
    logic unused_ready;

    assign unused_ready = fetch_push_ready || divert_push_ready;
`endif

  end

  // Four queues merged toward the eligible lists in rotation
  localparam int unsigned SOURCES = 2 * FAMILIES;

  logic [SOURCES-1:0] out_valid;
  item_t [SOURCES-1:0] out_item;
  logic [SOURCES-1:0] out_pop;
  logic [1:0] out_turn;
  logic [1:0] out_pick;
  logic out_any;

  assign out_valid = {
    divert_valid[CASCADE], walk_valid[CASCADE], divert_valid[INSERT], walk_valid[INSERT]
  };
  assign out_item = {
    divert_head[CASCADE], walk_head[CASCADE], divert_head[INSERT], walk_head[INSERT]
  };

  always_comb begin
    out_any  = 1'b0;
    out_pick = out_turn;
    for (int step = SOURCES - 1; step >= 0; step--) begin
      logic [1:0] index;
      index = out_turn + 2'(step);
      if (out_valid[index]) begin
        out_any  = 1'b1;
        out_pick = index;
      end
    end
  end

  assign elig_valid_o = out_any;
  assign elig_qpn_o = out_item[out_pick].qpn;
  assign elig_cls_o = out_item[out_pick].cls;
  assign out_pop = (elig_ready_i && out_any) ? SOURCES'(1) << out_pick : '0;
  assign walk_pop = {out_pop[2], out_pop[0]};
  assign divert_pop = {out_pop[3], out_pop[1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_turn <= '0;
    end else if (elig_ready_i && out_any) begin
      out_turn <= out_pick + 2'd1;
    end
  end

  assign idle_o = (app_busy == '0) && (divert_valid == '0) && (walk_valid == '0) &&
                  (chase_busy == '0) && (words_pending == '0);

  // Checks
`ifndef SYNTHESIS
  property p_unlink_frozen;
    @(posedge clk_i) disable iff (!rst_ni) (unlink_req != '0) |-> freeze_i && idle_o;
  endproperty
  assert property (p_unlink_frozen)
  else $error("vg_pacer_fine: unlink while the calendar moves");

  property p_snap_quiet;
    @(posedge clk_i) disable iff (!rst_ni) snap |-> (app_write == '0);
  endproperty
  assert property (p_snap_quiet)
  else $error("vg_pacer_fine: pointer snap while a slot word is written");

  property p_unlink_one_family;
    @(posedge clk_i) disable iff (!rst_ni) !(unlink_valid_i && unlink_casc_i);
  endproperty
  assert property (p_unlink_one_family)
  else $error("vg_pacer_fine: unlink from both families at once");
`endif

endmodule
