// Link tables of one family of doubly linked pacer lists, with the append links and the
// destroy unlink. The owner keeps the list ends (in flops or in a table) and says where a
// new entry goes; we write the next and prev words and, at an unlink, tell the owner how
// its ends change or mend both neighbours ourselves. Owners whose ends sit in a table set
// ENDS_READ and read them when we ask, once the links have named the list. With STACK set
// a new entry goes in front of the list, and its own next word carries its fields, the
// list it is in and the entry behind it, or itself at the back of the list. A stack's walk
// reads one next word per entry, so its next table can be split into BANKS banks by the low
// QPN bits, each read by the walk on its own port.
module vg_pacer_list
  import vg_pkg::*;
#(
    parameter type item_t = logic [QPN_W-1:0],
    parameter type where_t = logic [1:0],
    parameter int unsigned NUM_QP = 8192,
    parameter bit RAM_MACRO = 1'b0,
    parameter bit ENDS_READ = 1'b0,
    parameter bit STACK = 1'b0,
    parameter int unsigned BANKS = 1,
    localparam int unsigned QI = (NUM_QP > 1) ? $clog2(NUM_QP) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Append behind the old tail of the list named
    input logic               app_i,
    input item_t              app_item_i,
    input where_t             app_where_i,
    input logic               app_old_valid_i,
    input logic   [QPN_W-1:0] app_old_tail_i,

    // Next-pointer reads of the owner's walk or pop
    input  logic  [BANKS-1:0]         walk_rd_en_i,
    input  logic  [BANKS-1:0][QI-1:0] walk_rd_addr_i,
    output item_t [BANKS-1:0]         next_rd_data_o,

    // Unlink
    input  logic               unlink_valid_i,
    input  logic   [QPN_W-1:0] unlink_qpn_i,
    output logic               busy_o,
    output logic               ends_rd_o,
    output where_t             ends_rd_where_o,
    output logic               ends_land_o,
    input  logic               ends_valid_i,
    input  logic   [QPN_W-1:0] ends_head_i,
    input  logic   [QPN_W-1:0] ends_tail_i,
    output logic               fix_o,
    output where_t             fix_where_o,
    output logic               fix_empty_o,
    output logic               fix_head_o,
    output logic               fix_tail_o,
    output item_t              fix_next_o,
    output logic   [QPN_W-1:0] fix_prev_o,
    output logic               done_o
);

  localparam int unsigned ITEM_W = $bits(item_t);
  localparam int unsigned WHERE_W = $bits(where_t);
  localparam int unsigned NEXT_W = STACK ? ITEM_W + WHERE_W : ITEM_W;
  localparam int unsigned PREV_W = STACK ? QPN_W : QPN_W + WHERE_W;

  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned BANK_QI = (BANKS > 1) ? QI - BANK_W : QI;

  function automatic logic [BANK_W-1:0] bank_of(input logic [BANK_W-1:0] low_bits);
    return (BANKS > 1) ? low_bits : '0;
  endfunction

  // Tables
  logic [BANKS-1:0] next_rd_en;
  logic [BANKS-1:0][QI-1:0] next_rd_addr;
  logic [BANKS-1:0][NEXT_W-1:0] next_rd_word;
  logic next_wr_en;
  logic [QI-1:0] next_wr_addr;
  logic [NEXT_W-1:0] next_wr_data;
  logic prev_rd_en;
  logic [PREV_W-1:0] prev_rd_word;
  logic prev_wr_en;
  logic [QI-1:0] prev_wr_addr;
  logic [PREV_W-1:0] prev_wr_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [BANK_QI-1:0] rd_addr;
    logic [BANK_QI-1:0] wr_addr;

    assign rd_addr = BANK_QI'(next_rd_addr[bank] >> ((BANKS > 1) ? BANK_W : 0));
    assign wr_addr = BANK_QI'(next_wr_addr >> ((BANKS > 1) ? BANK_W : 0));

    vg_ram_1r1w #(
        .DEPTH    (NUM_QP / BANKS),
        .WIDTH    (NEXT_W),
        .RAM_MACRO(RAM_MACRO)
    ) u_next (
        .clk_i    (clk_i),
        .rd_en_i  (next_rd_en[bank]),
        .rd_addr_i(rd_addr),
        .rd_data_o(next_rd_word[bank]),
        .wr_en_i  (next_wr_en && bank_of(next_wr_addr[BANK_W-1:0]) == BANK_W'(bank)),
        .wr_addr_i(wr_addr),
        .wr_data_i(next_wr_data)
    );

    assign next_rd_data_o[bank] = next_rd_word[bank][NEXT_W-1-:ITEM_W];
  end

  vg_ram_1r1w #(
      .DEPTH    (NUM_QP),
      .WIDTH    (PREV_W),
      .RAM_MACRO(RAM_MACRO)
  ) u_prev (
      .clk_i    (clk_i),
      .rd_en_i  (prev_rd_en),
      .rd_addr_i(unlink_qpn_i[QI-1:0]),
      .rd_data_o(prev_rd_word),
      .wr_en_i  (prev_wr_en),
      .wr_addr_i(prev_wr_addr),
      .wr_data_i(prev_wr_data)
  );

  // Word fields. The unlink reads the QP's own words in step 1 and, in a stack, the next
  // word of the entry in front in step 3.
  logic [NEXT_W-1:0] unlink_word;
  item_t next_rd_item;
  where_t next_rd_where;
  logic [QPN_W-1:0] prev_rd_qpn;
  where_t prev_rd_where;

  assign next_rd_item = unlink_word[NEXT_W-1-:ITEM_W];
  assign prev_rd_qpn  = prev_rd_word[PREV_W-1-:QPN_W];

  if (STACK) begin : g_stack_fields
    assign next_rd_where = unlink_word[WHERE_W-1:0];
    assign prev_rd_where = '0;
  end else begin : g_queue_fields
    assign next_rd_where = '0;
    assign prev_rd_where = prev_rd_word[WHERE_W-1:0];
  end

  // Unlink steps, counted from the cycle that reads both links. The links land in step 3.
  // Ends held in a table are read in step 3 and land in step 5. A stack also reads the next
  // word of the entry in front in step 3, because mending it keeps that entry's fields.
  localparam logic [2:0] LINKS_STEP = 3'd3;
  localparam logic [2:0] ENDS_STEP = 3'd5;
  localparam logic [2:0] FIX_STEP = (ENDS_READ || STACK) ? 3'd6 : 3'd4;

  logic unlink_busy;
  logic [2:0] unlink_step;
  logic unlink_start;
  logic [QPN_W-1:0] unlink_qpn;
  logic [QPN_W-1:0] unlink_prev;
  where_t unlink_where;
  item_t unlink_next;
  logic front_read;
  logic is_head;
  logic is_tail;
  logic [QPN_W-1:0] app_qpn;
  logic [QPN_W-1:0] next_qpn;

  assign app_qpn = app_item_i[ITEM_W-1-:QPN_W];
  assign next_qpn = unlink_next[ITEM_W-1-:QPN_W];
  assign unlink_start = unlink_valid_i && !unlink_busy;
  assign fix_o = unlink_busy && (unlink_step == FIX_STEP);
  assign busy_o = unlink_busy;
  assign front_read = STACK && unlink_busy && (unlink_step == LINKS_STEP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlink_busy <= 1'b0;
      unlink_step <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= fix_o;
      // One assignment under one enable each, so that no select arm is left without a value
      if (unlink_start || fix_o) begin
        unlink_busy <= unlink_start;
      end
      if (unlink_start || (unlink_busy && !fix_o)) begin
        unlink_step <= unlink_start ? 3'd1 : unlink_step + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (unlink_start) begin
      unlink_qpn <= unlink_qpn_i;
    end
    if (unlink_busy && unlink_step == LINKS_STEP) begin
      unlink_prev  <= prev_rd_qpn;
      unlink_where <= STACK ? next_rd_where : prev_rd_where;
      unlink_next  <= next_rd_item;
    end
  end

  assign ends_rd_o = (ENDS_READ || STACK) && unlink_busy && (unlink_step == LINKS_STEP);
  assign ends_rd_where_o = STACK ? next_rd_where : prev_rd_where;
  assign ends_land_o = (ENDS_READ || STACK) && unlink_busy && (unlink_step == ENDS_STEP);

  // In a stack the owner's head is the front entry, and the back entry names itself
  assign is_head = ends_valid_i && (ends_head_i == unlink_qpn);
  assign is_tail = STACK ? (next_qpn == unlink_qpn) : ends_valid_i && (ends_tail_i == unlink_qpn);
  assign fix_where_o = unlink_where;
  assign fix_empty_o = fix_o && is_head && is_tail;
  assign fix_head_o = fix_o && is_head && !is_tail;
  assign fix_tail_o = !STACK && fix_o && is_tail && !is_head;
  assign fix_next_o = unlink_next;
  assign fix_prev_o = unlink_prev;

  // Port sharing: the unlink runs only while the owner's appends and walks are stopped
  logic [ QPN_W-1:0] unlink_rd_qpn;
  logic [BANK_W-1:0] unlink_word_bank;

  assign unlink_rd_qpn = unlink_start ? unlink_qpn_i : prev_rd_qpn;
  assign unlink_word_bank = (unlink_busy && unlink_step == ENDS_STEP) ?
      unlink_prev[BANK_W-1:0] : unlink_qpn[BANK_W-1:0];
  assign unlink_word = next_rd_word[bank_of(unlink_word_bank)];
  assign prev_rd_en = unlink_start;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if ((unlink_start || front_read) && bank_of(unlink_rd_qpn[BANK_W-1:0]) == BANK_W'(bank)) begin
        next_rd_en[bank]   = 1'b1;
        next_rd_addr[bank] = unlink_rd_qpn[QI-1:0];
      end else begin
        next_rd_en[bank]   = walk_rd_en_i[bank];
        next_rd_addr[bank] = walk_rd_addr_i[bank];
      end
    end
  end

  if (STACK) begin : g_stack_writes
    logic [ITEM_W-QPN_W-1:0] front_fields;
    logic [QPN_W-1:0] front_follow;

    always_ff @(posedge clk_i) begin
      if (unlink_busy && unlink_step == ENDS_STEP) begin
        front_fields <= next_rd_item[ITEM_W-QPN_W-1:0];
      end
    end

    assign front_follow = is_tail ? unlink_prev : next_qpn;

    always_comb begin
      // The new entry goes in front of the old head
      next_wr_en = app_i;
      next_wr_addr = app_qpn[QI-1:0];
      next_wr_data = {
        app_old_valid_i ? app_old_tail_i : app_qpn, app_item_i[ITEM_W-QPN_W-1:0], app_where_i
      };
      prev_wr_en = app_i && app_old_valid_i;
      prev_wr_addr = app_old_tail_i[QI-1:0];
      prev_wr_data = app_qpn;

      // Behind the head, the entry in front takes the unlinked QP's follower, or becomes
      // the back
      if (fix_o && !is_head) begin
        next_wr_en   = 1'b1;
        next_wr_addr = unlink_prev[QI-1:0];
        next_wr_data = {front_follow, front_fields, unlink_where};
        prev_wr_en   = !is_tail;
        prev_wr_addr = next_qpn[QI-1:0];
        prev_wr_data = unlink_prev;
      end
    end
  end else begin : g_queue_writes
    always_comb begin
      next_wr_en   = app_i && app_old_valid_i;
      next_wr_addr = app_old_tail_i[QI-1:0];
      next_wr_data = app_item_i;
      prev_wr_en   = app_i;
      prev_wr_addr = app_qpn[QI-1:0];
      prev_wr_data = {app_old_tail_i, app_where_i};

      // A QP inside its list: both neighbours are mended
      if (fix_o && !is_head && !is_tail) begin
        next_wr_en   = 1'b1;
        next_wr_addr = unlink_prev[QI-1:0];
        next_wr_data = unlink_next;
        prev_wr_en   = 1'b1;
        prev_wr_addr = next_qpn[QI-1:0];
        prev_wr_data = {unlink_prev, unlink_where};
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  property p_unlink_listed;
    @(posedge clk_i) disable iff (!rst_ni) fix_o |-> ends_valid_i;
  endproperty
  assert property (p_unlink_listed)
  else $error("vg_pacer_list: unlinked QP is not in the list it names");

  property p_unlink_alone;
    @(posedge clk_i) disable iff (!rst_ni) unlink_busy |-> !app_i && (walk_rd_en_i == '0);
  endproperty
  assert property (p_unlink_alone)
  else $error("vg_pacer_list: append or walk during an unlink");
`endif

endmodule
