// Fine calendar level of the pacer: a ring of 16 ns slots, each holding several linked
// sub-lists. New entries are appended through a read-modify-write of the slot word; the walk
// claims a slot once it has fully passed, reads its word, and chases the sub-lists toward
// the eligible lists. Entries for a slot already claimed go straight to the eligible lists,
// and entries beyond the ring go to the coarse level.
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

    // Location of each appended QP
    output logic          loc_wr_en_o,
    output logic [QI-1:0] loc_wr_qpn_o,

    // Destroy
    input  logic             freeze_i,
    output logic             idle_o,
    input  logic             unlink_valid_i,
    input  logic [QPN_W-1:0] unlink_qpn_i,
    output logic             unlink_done_o
);

  localparam int unsigned SLOTS = CFG.cal_fine_slots;
  localparam int unsigned TAG_W = SLOT_W - FI;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [SUB_W-1:0] SUB_MASK = SUB_W'(SUBS - 1);

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0]  cls;
  } item_t;

  typedef struct packed {
    logic valid;
    item_t head;
    logic [QPN_W-1:0] tail;
  } sub_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    sub_t [SUBS-1:0]  sub;
  } word_t;

  typedef struct packed {
    logic [FI-1:0] slot;
    logic [SUB_W-1:0] sub;
  } where_t;

  typedef struct packed {
    logic valid;
    logic divert;
    vg_pc_ins_t item;
  } app_t;

  // Table ports
  logic word_a_rd_en;
  logic [FI-1:0] word_a_rd_addr;
  word_t word_a_rd_data;
  logic word_b_rd_en;
  logic [FI-1:0] word_b_rd_addr;
  word_t word_b_rd_data;
  logic word_wr_en;
  logic [FI-1:0] word_wr_addr;
  word_t word_wr_data;
  item_t next_rd_data;

  // Slot words, one copy for appends and one for the walk
  vg_ram_1r1w #(
      .DEPTH    (SLOTS),
      .WIDTH    ($bits(word_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_word_append (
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
      .rd_en_i  (word_b_rd_en),
      .rd_addr_i(word_b_rd_addr),
      .rd_data_o(word_b_rd_data),
      .wr_en_i  (word_wr_en),
      .wr_addr_i(word_wr_addr),
      .wr_data_i(word_wr_data)
  );

  // Slot words written since reset or since the last pointer snap. A word that was never
  // written reads as empty, so the ring needs no sweep and takes inserts from the first cycle.
  // The walk leaves the words it has read in place, and a snap finds the calendar empty, so
  // we drop every mark at a snap. Otherwise a timebase load back in time would replay the
  // stale sub-lists of words whose tags come round again.
  logic [SLOTS-1:0] word_written;
  logic [2:1] word_a_fresh;
  logic [2:1] word_b_fresh;
  word_t word_a_data;
  word_t word_b_data;
  logic snap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_written <= '0;
      word_a_fresh <= '0;
      word_b_fresh <= '0;
    end else begin
      if (snap) begin
        word_written <= '0;
      end else if (word_wr_en) begin
        word_written[word_wr_addr] <= 1'b1;
      end
      if (word_a_rd_en) begin
        word_a_fresh[1] <= word_written[word_a_rd_addr];
      end
      if (word_b_rd_en) begin
        word_b_fresh[1] <= word_written[word_b_rd_addr];
      end
      word_a_fresh[2] <= word_a_fresh[1];
      word_b_fresh[2] <= word_b_fresh[1];
    end
  end

  assign word_a_data = word_a_fresh[2] ? word_a_rd_data : '0;
  assign word_b_data = word_b_fresh[2] ? word_b_rd_data : '0;

  // Claim pointer
  logic [SLOT_W-1:0] claim_slot;
  logic [OUT_CNT_W-1:0] divert_count;
  logic divert_push;
  logic divert_push_ready;
  logic unlink_busy;

  assign claim_coarse_o = claim_slot[SLOT_W-1:FI-1];

  // The walk is more than two slots behind, so due QPs may be waiting in passed slots
  logic [SLOT_W-1:0] walk_lag;

  assign walk_lag = now_slot_i - claim_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lagging_o <= 1'b0;
    end else begin
      lagging_o <= !walk_lag[SLOT_W-1] && (walk_lag > SLOT_W'(2));
    end
  end

  // Input select and routing, cascades first
  vg_pc_ins_t in_item;
  logic in_valid;
  logic in_room;
  logic [SLOT_W-1:0] in_ahead;
  logic [SLOT_W-1:0] in_wait;
  logic in_divert;
  logic in_coarse;
  app_t app_s0;
  app_t app_s1;
  app_t app_s2;

  assign in_room = !unlink_busy && !unlink_valid_i && (divert_count <= OUT_CNT_W'(OUT_DEPTH - 3));
  assign casc_ready_o = in_room;
  assign ins_ready_o = in_room && !casc_valid_i;
  assign in_valid = (casc_valid_i || ins_valid_i) && in_room;
  assign in_item = casc_valid_i ? casc_i : ins_i;
  assign in_ahead = in_item.slot - claim_slot;
  assign in_wait = in_item.slot - now_slot_i;

  // An entry whose slot has already passed skips the slot lists, even where the walk has not
  // reached that slot yet, so a walk that fell behind is not fed by due entries
  assign in_divert = (prm_i[in_item.cls].mode == MODE_UNLIMITED) || in_ahead[SLOT_W-1] ||
                     in_wait[SLOT_W-1];
  assign in_coarse = !in_divert && (in_ahead >= SLOT_W'(SLOTS));

  assign coarse_valid_o = in_valid && in_coarse;
  assign coarse_o = in_item;

  always_comb begin
    app_s0 = '0;
    app_s0.valid = in_valid && !in_coarse;
    app_s0.divert = in_divert;
    app_s0.item = in_item;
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

  // Slot word writes of the last two cycles are forwarded to the append stage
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

  word_t app_word;
  logic [FI-1:0] app_index;
  logic [TAG_W-1:0] app_tag;
  logic app_late;
  logic app_write;
  logic [SUB_W-1:0] app_sub;
  logic app_old_valid;
  logic [QPN_W-1:0] app_old_tail;
  word_t app_new;

  assign app_index = app_s2.item.slot[FI-1:0];
  assign app_tag   = app_s2.item.slot[SLOT_W-1:FI];

  always_comb begin
    app_word = word_a_data;
    for (int age = 2; age >= 1; age--) begin
      if (ww_valid[age] && ww_addr[age] == app_index) begin
        app_word = ww_data[age];
      end
    end
    if (app_word.tag != app_tag) begin
      app_word = '0;
      app_word.tag = app_tag;
    end
  end

  // The walk may have claimed the slot while this append was reading its word
  logic [SLOT_W-1:0] app_ahead;
  logic [SLOT_W-1:0] app_wait;

  assign app_ahead = app_s2.item.slot - claim_slot;
  assign app_wait = app_s2.item.slot - now_slot_i;
  assign app_late = app_s2.divert || app_ahead[SLOT_W-1] || app_wait[SLOT_W-1];
  assign app_write = app_s2.valid && !app_late;
  assign divert_push = app_s2.valid && app_late;
  assign app_old_valid = app_word.sub[app_sub&SUB_MASK].valid;
  assign app_old_tail = app_word.sub[app_sub&SUB_MASK].tail;

  always_comb begin
    app_new = app_word;
    app_new.sub[app_sub&SUB_MASK].tail = app_s2.item.qpn;
    if (!app_old_valid) begin
      app_new.sub[app_sub&SUB_MASK].valid = 1'b1;
      app_new.sub[app_sub&SUB_MASK].head  = '{qpn: app_s2.item.qpn, cls: app_s2.item.cls};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_sub <= '0;
    end else if (app_write) begin
      app_sub <= (32'(app_sub) == SUBS - 1) ? '0 : app_sub + SUB_W'(1);
    end
  end

  assign loc_wr_en_o  = app_write;
  assign loc_wr_qpn_o = app_s2.item.qpn[QI-1:0];

  // Walk: claim a passed slot, read its word a cycle later, queue the word for the cursors
  localparam int unsigned WORDS_AHEAD = 2;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    word_t word;
  } fetched_t;

  logic [SLOT_W-1:0] claim_ahead;
  logic claim;
  logic claim_q;
  logic [FI-1:0] claim_index;
  logic [TAG_W-1:0] claim_tag;
  logic [2:1] word_rd_valid;
  logic [2:1][TAG_W-1:0] word_rd_tag;
  logic [1:0] fetch_count;
  logic fetch_valid;
  logic fetch_pop;
  logic fetch_push_ready;
  fetched_t fetch_in;
  fetched_t fetched;
  logic chase_busy;
  logic fine_empty;
  logic [2:0] words_pending;

  assign claim_ahead = claim_slot - now_slot_i;
  assign words_pending = 3'(fetch_count) + 3'(claim_q) + 3'(word_rd_valid[1]) +
                         3'(word_rd_valid[2]);
  assign claim = !freeze_i && claim_ahead[SLOT_W-1] && (words_pending < 3'(WORDS_AHEAD)) && !snap;

  // Nothing is queued anywhere, so the pointer can follow a timebase load
  assign snap = fine_empty && coarse_empty_i && (words_pending == '0) && !chase_busy &&
                !app_s0.valid && !app_s1.valid && !app_s2.valid &&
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
      claim_tag   <= claim_slot[SLOT_W-1:FI];
    end
    word_rd_tag <= {word_rd_tag[1], claim_tag};
  end

  assign word_b_rd_en = claim_q;
  assign word_b_rd_addr = claim_index;
  assign fetch_in = '{tag: word_rd_tag[2], word: word_b_data};

  vg_fifo #(
      .T    (fetched_t),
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
      .count_o     (fetch_count)
  );

  // Cursors. Each cursor takes its sub-list of the oldest fetched word as soon as it is
  // free, and the word is dropped once every sub-list has been taken.
  logic [SUBS-1:0] load_valid;
  item_t [SUBS-1:0] load_head;
  logic [SUBS-1:0][QPN_W-1:0] load_tail;
  logic [SUBS-1:0] chase_load;
  logic [SUBS-1:0] chase_free;
  logic [SUBS-1:0] taken;
  logic [SUBS-1:0] taken_now;
  logic walk_valid;
  logic walk_ready;
  item_t walk_item;
  logic chase_rd_en;
  logic [QI-1:0] chase_rd_addr;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      load_valid[sub] = fetched.word.sub[sub].valid && (fetched.word.tag == fetched.tag);
      load_head[sub]  = fetched.word.sub[sub].head;
      load_tail[sub]  = fetched.word.sub[sub].tail;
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
      .item_t(item_t),
      .SUBS  (SUBS),
      .QI    (QI)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (chase_load),
      .load_valid_i  (load_valid),
      .load_head_i   (load_head),
      .load_tail_i   (load_tail),
      .free_o        (chase_free),
      .busy_o        (chase_busy),
      .out_valid_o   (walk_valid),
      .out_ready_i   (walk_ready),
      .out_o         (walk_item),
      .next_rd_en_o  (chase_rd_en),
      .next_rd_addr_o(chase_rd_addr),
      .next_rd_data_i(next_rd_data)
  );

  // Entry count, for the pointer snap
  localparam int unsigned COUNT_W = QI + 1;
  logic [COUNT_W-1:0] fine_count;
  logic walk_pop;
  logic unlink_dec;

  assign walk_pop   = walk_valid && walk_ready;
  assign fine_empty = (fine_count == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_count <= '0;
    end else begin
      fine_count <= fine_count + COUNT_W'(app_write) - COUNT_W'(walk_pop) - COUNT_W'(unlink_dec);
    end
  end

  // Output queues, merged toward the eligible lists
  item_t divert_item;
  item_t divert_head;
  logic divert_valid;
  logic divert_pop;
  item_t walk_head;
  logic walk_out_valid;
  logic walk_out_pop;
  logic [OUT_CNT_W-1:0] unused_walk_count;
  logic prefer_walk;

  assign divert_item = '{qpn: app_s2.item.qpn, cls: app_s2.item.cls};

  vg_fifo #(
      .T    (item_t),
      .DEPTH(OUT_DEPTH)
  ) u_divert_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(divert_push),
      .push_ready_o(divert_push_ready),
      .push_data_i (divert_item),
      .pop_valid_o (divert_valid),
      .pop_ready_i (divert_pop),
      .pop_data_o  (divert_head),
      .count_o     (divert_count)
  );

  vg_fifo #(
      .T    (item_t),
      .DEPTH(OUT_DEPTH)
  ) u_walk_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(walk_valid),
      .push_ready_o(walk_ready),
      .push_data_i (walk_item),
      .pop_valid_o (walk_out_valid),
      .pop_ready_i (walk_out_pop),
      .pop_data_o  (walk_head),
      .count_o     (unused_walk_count)
  );

  assign elig_valid_o = walk_out_valid || divert_valid;
  assign walk_out_pop = elig_ready_i && walk_out_valid && (prefer_walk || !divert_valid);
  assign divert_pop   = elig_ready_i && divert_valid && !walk_out_pop;
  assign elig_qpn_o   = walk_out_pop || !divert_valid ? walk_head.qpn : divert_head.qpn;
  assign elig_cls_o   = walk_out_pop || !divert_valid ? walk_head.cls : divert_head.cls;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_walk <= 1'b0;
    end else if (elig_valid_o && elig_ready_i) begin
      prefer_walk <= !walk_out_pop;
    end
  end

  // Link tables and destroy unlink. The unlink reads both links, then the slot word the
  // prev link names, then patches.
  logic ul_ends_rd;
  where_t ul_ends_where;
  logic ul_ends_land;
  logic ul_fix;
  where_t ul_where;
  logic ul_empty;
  logic ul_head;
  logic ul_tail;
  item_t ul_next;
  logic [QPN_W-1:0] ul_prev;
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
      .ENDS_READ(1'b1)
  ) u_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .app_i          (app_write),
      .app_item_i     (app_item),
      .app_where_i    (app_where),
      .app_old_valid_i(app_old_valid),
      .app_old_tail_i (app_old_tail),
      .walk_rd_en_i   (chase_rd_en),
      .walk_rd_addr_i (chase_rd_addr),
      .next_rd_data_o (next_rd_data),
      .unlink_valid_i (unlink_valid_i),
      .unlink_qpn_i   (unlink_qpn_i),
      .busy_o         (unlink_busy),
      .ends_rd_o      (ul_ends_rd),
      .ends_rd_where_o(ul_ends_where),
      .ends_land_o    (ul_ends_land),
      .ends_valid_i   (ul_old.valid),
      .ends_head_i    (ul_old.head.qpn),
      .ends_tail_i    (ul_old.tail),
      .fix_o          (ul_fix),
      .fix_where_o    (ul_where),
      .fix_empty_o    (ul_empty),
      .fix_head_o     (ul_head),
      .fix_tail_o     (ul_tail),
      .fix_next_o     (ul_next),
      .fix_prev_o     (ul_prev),
      .done_o         (unlink_done_o)
  );

  always_ff @(posedge clk_i) begin
    if (ul_ends_land) begin
      ul_word <= word_a_data;
    end
  end

  assign ul_old = ul_word.sub[ul_where.sub&SUB_MASK];
  assign ul_word_wr = ul_empty || ul_head || ul_tail;
  assign unlink_dec = ul_fix;

  always_comb begin
    ul_word_new = ul_word;
    if (ul_empty) begin
      ul_word_new.sub[ul_where.sub&SUB_MASK].valid = 1'b0;
    end else if (ul_head) begin
      ul_word_new.sub[ul_where.sub&SUB_MASK].head = ul_next;
    end else if (ul_tail) begin
      ul_word_new.sub[ul_where.sub&SUB_MASK].tail = ul_prev;
    end
  end

  // Port sharing: the unlink runs only while the appends and the walk are stopped
  assign word_a_rd_en   = unlink_busy ? ul_ends_rd : app_s0.valid;
  assign word_a_rd_addr = unlink_busy ? ul_ends_where.slot : app_s0.item.slot[FI-1:0];

  logic unused_ends_sub;

  assign unused_ends_sub = ^ul_ends_where.sub;
  assign word_wr_en = ul_word_wr || app_write;
  assign word_wr_addr = ul_word_wr ? ul_where.slot : app_index;
  assign word_wr_data = ul_word_wr ? ul_word_new : app_new;

  assign idle_o = !app_s1.valid && !app_s2.valid && !divert_valid && !walk_out_valid &&
                  !chase_busy && (words_pending == '0);

  // Checks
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

  property p_unlink_frozen;
    @(posedge clk_i) disable iff (!rst_ni) unlink_valid_i |-> freeze_i && idle_o;
  endproperty
  assert property (p_unlink_frozen)
  else $error("vg_pacer_fine: unlink while the calendar moves");

  property p_snap_quiet;
    @(posedge clk_i) disable iff (!rst_ni) snap |-> !word_wr_en;
  endproperty
  assert property (p_snap_quiet)
  else $error("vg_pacer_fine: pointer snap while a slot word is written");

  property p_count_known;
    @(posedge clk_i) disable iff (!rst_ni) walk_pop |-> fine_count != '0;
  endproperty
  assert property (p_count_known)
  else $error("vg_pacer_fine: walk handed out more entries than were appended");
`endif

endmodule
