// Link tables of one family of pacer lists. The owner keeps the list ends in flops and says
// where a new entry goes, and we write the links. With STACK set a new entry goes in front of
// the list and its next word names the entry behind it, or itself at the back. A stack's
// walk reads one next word per entry, so its next table can be split into BANKS banks by the
// low QPN bits, each read on its own port. With UNLINK set the lists are doubly linked and a
// destroy can take a QP out of the middle of its list.
module vg_pacer_list
  import vg_pkg::*;
#(
    parameter type item_t = logic [QPN_W-1:0],
    parameter type where_t = logic [1:0],
    parameter int unsigned NUM_QP = 8192,
    parameter bit RAM_MACRO = 1'b0,
    parameter bit STACK = 1'b0,
    parameter bit UNLINK = 1'b0,
    parameter int unsigned BANKS = 1,
    localparam int unsigned QI = (NUM_QP > 1) ? $clog2(NUM_QP) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Append behind the old tail of the list named, or in front of its head in a stack
    input logic               app_i,
    input item_t              app_item_i,
    input where_t             app_where_i,
    input logic               app_old_valid_i,
    input logic   [QPN_W-1:0] app_old_tail_i,

    // Next-pointer reads of the owner's walk or pop
    input  logic  [BANKS-1:0]         walk_rd_en_i,
    input  logic  [BANKS-1:0][QI-1:0] walk_rd_addr_i,
    output item_t [BANKS-1:0]         next_rd_data_o,

    // Unlink, with the ends of the list the QP is in
    input  logic               unlink_valid_i,
    input  logic   [QPN_W-1:0] unlink_qpn_i,
    output logic               busy_o,
    output logic               walk_hold_o,
    output logic               list_hold_o,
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
  localparam int unsigned PREV_W = QPN_W + WHERE_W;

  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned BANK_QI = (BANKS > 1) ? QI - BANK_W : QI;

  function automatic logic [BANK_W-1:0] bank_of(input logic [BANK_W-1:0] low_bits);
    return (BANKS > 1) ? low_bits : '0;
  endfunction

  // Next tables
  logic [BANKS-1:0] next_rd_en;
  logic [BANKS-1:0][QI-1:0] next_rd_addr;
  logic next_wr_en;
  logic [QI-1:0] next_wr_addr;
  item_t next_wr_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [BANK_QI-1:0] rd_addr;
    logic [BANK_QI-1:0] wr_addr;

    assign rd_addr = BANK_QI'(next_rd_addr[bank] >> ((BANKS > 1) ? BANK_W : 0));
    assign wr_addr = BANK_QI'(next_wr_addr >> ((BANKS > 1) ? BANK_W : 0));

    vg_ram_1r1w #(
        .DEPTH    (NUM_QP / BANKS),
        .WIDTH    (ITEM_W),
        .RAM_MACRO(RAM_MACRO)
    ) u_next (
        .clk_i    (clk_i),
        .rd_en_i  (next_rd_en[bank]),
        .rd_addr_i(rd_addr),
        .rd_data_o(next_rd_data_o[bank]),
        .wr_en_i  (next_wr_en && bank_of(next_wr_addr[BANK_W-1:0]) == BANK_W'(bank)),
        .wr_addr_i(wr_addr),
        .wr_data_i(next_wr_data)
    );
  end

  logic [QPN_W-1:0] app_qpn;

  assign app_qpn = app_item_i[ITEM_W-1-:QPN_W];

  if (STACK) begin : g_stack
    // The new entry goes in front of the old head and keeps its own fields
    assign next_wr_en = app_i;
    assign next_wr_addr = app_qpn[QI-1:0];
    assign next_wr_data = {
      app_old_valid_i ? app_old_tail_i : app_qpn, app_item_i[ITEM_W-QPN_W-1:0]
    };
    assign next_rd_en = walk_rd_en_i;
    assign next_rd_addr = walk_rd_addr_i;

    assign busy_o = 1'b0;
    assign walk_hold_o = 1'b0;
    assign list_hold_o = 1'b0;
    assign fix_o = 1'b0;
    assign fix_where_o = '0;
    assign fix_empty_o = 1'b0;
    assign fix_head_o = 1'b0;
    assign fix_tail_o = 1'b0;
    assign fix_next_o = '0;
    assign fix_prev_o = '0;
    assign done_o = 1'b0;

    logic unused_stack;

    assign unused_stack = ^{rst_ni, app_where_i, unlink_valid_i, unlink_qpn_i, ends_valid_i, ends_head_i,
                            ends_tail_i};
  end else if (!UNLINK) begin : g_queue
    assign next_wr_en = app_i && app_old_valid_i;
    assign next_wr_addr = app_old_tail_i[QI-1:0];
    assign next_wr_data = app_item_i;
    assign next_rd_en = walk_rd_en_i;
    assign next_rd_addr = walk_rd_addr_i;

    assign busy_o = 1'b0;
    assign walk_hold_o = 1'b0;
    assign list_hold_o = 1'b0;
    assign fix_o = 1'b0;
    assign fix_where_o = '0;
    assign fix_empty_o = 1'b0;
    assign fix_head_o = 1'b0;
    assign fix_tail_o = 1'b0;
    assign fix_next_o = '0;
    assign fix_prev_o = '0;
    assign done_o = 1'b0;

    logic unused_queue;

    assign unused_queue = ^{rst_ni, app_qpn, app_where_i, unlink_valid_i, unlink_qpn_i, ends_valid_i, ends_head_i,
                            ends_tail_i};
  end else begin : g_unlink
    // Prev table, which names the entry in front and the list
    logic prev_rd_en;
    logic [PREV_W-1:0] prev_rd_word;
    logic prev_wr_en;
    logic [QI-1:0] prev_wr_addr;
    logic [PREV_W-1:0] prev_wr_data;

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

    // Unlink steps, counted from the cycle that reads both links. The links land in step 2
    // and the neighbours are mended in step 4. The owner's walk may read the next table in
    // steps 1 and 3, because a read in step 2 would replace the links before they are taken.
    // From step 3 the list being mended is known, and only that list is held. A pop of it
    // issued in step 1 lands its new head in step 3, where the mend in step 4 still sees it.
    localparam logic [2:0] LINKS_STEP = 3'd2;
    localparam logic [2:0] FIX_STEP = 3'd4;

    logic unlink_busy;
    logic [2:0] unlink_step;
    logic unlink_start;
    logic [QPN_W-1:0] unlink_qpn;
    logic [QPN_W-1:0] unlink_prev;
    where_t unlink_where;
    item_t unlink_next;
    logic [QPN_W-1:0] next_qpn;
    logic is_head;
    logic is_tail;

    assign unlink_start = unlink_valid_i && !unlink_busy;
    assign next_qpn = unlink_next[ITEM_W-1-:QPN_W];
    assign fix_o = unlink_busy && (unlink_step == FIX_STEP);
    assign busy_o = unlink_busy;
    assign walk_hold_o = unlink_start || (unlink_busy && unlink_step == LINKS_STEP);
    assign list_hold_o = unlink_busy && (unlink_step > LINKS_STEP);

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
        unlink_prev  <= prev_rd_word[PREV_W-1-:QPN_W];
        unlink_where <= prev_rd_word[WHERE_W-1:0];
        unlink_next  <= next_rd_data_o[0];
      end
    end

    assign is_head = ends_valid_i && (ends_head_i == unlink_qpn);
    assign is_tail = ends_valid_i && (ends_tail_i == unlink_qpn);
    assign fix_where_o = unlink_where;
    assign fix_empty_o = fix_o && is_head && is_tail;
    assign fix_head_o = fix_o && is_head && !is_tail;
    assign fix_tail_o = fix_o && is_tail && !is_head;
    assign fix_next_o = unlink_next;
    assign fix_prev_o = unlink_prev;

    // Port sharing: the owner holds its appends while an unlink runs
    assign prev_rd_en = unlink_start;
    assign next_rd_en = unlink_start ? '1 : walk_rd_en_i;
    assign next_rd_addr = unlink_start ? {BANKS{unlink_qpn_i[QI-1:0]}} : walk_rd_addr_i;

    // A QP inside its list: both neighbours are mended
    always_comb begin
      next_wr_en   = app_i && app_old_valid_i;
      next_wr_addr = app_old_tail_i[QI-1:0];
      next_wr_data = app_item_i;
      prev_wr_en   = app_i;
      prev_wr_addr = app_qpn[QI-1:0];
      prev_wr_data = {app_old_tail_i, app_where_i};
      if (fix_o && !is_head && !is_tail) begin
        next_wr_en   = 1'b1;
        next_wr_addr = unlink_prev[QI-1:0];
        next_wr_data = unlink_next;
        prev_wr_en   = 1'b1;
        prev_wr_addr = next_qpn[QI-1:0];
        prev_wr_data = {unlink_prev, unlink_where};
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
      @(posedge clk_i) disable iff (!rst_ni)
        unlink_valid_i || unlink_busy |-> !app_i && (!walk_hold_o || walk_rd_en_i == '0);
    endproperty
    assert property (p_unlink_alone)
    else $error("vg_pacer_list: append or walk read in a step of the unlink that forbids it");

`endif
  end

endmodule
