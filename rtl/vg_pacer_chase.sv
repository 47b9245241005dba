// Walks a set of linked sub-lists in rotation and hands out one entry per cycle.
// Each sub-list has its own cursor, so while one waits for its two-cycle next-pointer read
// the others can go. The QPN must be the leading field of item_t. With OWN_WORD clear a
// list runs from its head to the tail given at the load, and each next word holds the
// following entry. With OWN_WORD set each entry's own next word holds its fields and the
// QPN that follows it, a word naming its own entry ends the list, and an entry is handed
// out once its word is back. Such a walk reads one word per entry, so the next table may be
// split into BANKS banks by the low QPN bits, each with its own read port.
module vg_pacer_chase
  import vg_pkg::*;
#(
    parameter type item_t = logic [15:0],
    parameter int unsigned SUBS = 4,
    parameter int unsigned QI = 13,
    parameter bit OWN_WORD = 1'b0,
    parameter int unsigned BANKS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Cursor loads, each taken while that cursor is free
    input  logic  [SUBS-1:0]            load_i,
    input  logic  [SUBS-1:0]            load_valid_i,
    input  item_t [SUBS-1:0]            load_head_i,
    input  logic  [SUBS-1:0][QPN_W-1:0] load_tail_i,
    output logic  [SUBS-1:0]            free_o,
    output logic                        busy_o,

    // Entries handed out
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output item_t out_o,

    // Next-pointer table read ports, one per bank
    output logic  [BANKS-1:0]         next_rd_en_o,
    output logic  [BANKS-1:0][QI-1:0] next_rd_addr_o,
    input  item_t [BANKS-1:0]         next_rd_data_i
);

  localparam int unsigned SUB_W = (SUBS > 1) ? $clog2(SUBS) : 1;
  localparam int unsigned ITEM_W = $bits(item_t);
  localparam int unsigned FIELD_W = ITEM_W - QPN_W;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  // SUBS is a power of two; the mask keeps a one-list walker from indexing past its array
  localparam logic [SUB_W-1:0] SUB_MASK = SUB_W'(SUBS - 1);

  logic [SUBS-1:0] active;
  logic [SUBS-1:0] waiting;
  logic [SUBS-1:0] starting;
  item_t [SUBS-1:0] cur;
  logic [SUBS-1:0][QPN_W-1:0] tail;
  logic [SUB_W-1:0] turn;
  logic [BANKS-1:0] rd_valid;
  logic [BANKS-1:0][SUB_W-1:0] rd_sub;

  function automatic logic [BANK_W-1:0] bank_of(input logic [BANK_W-1:0] low_bits);
    return (BANKS > 1) ? low_bits : '0;
  endfunction

  // A cursor is ready with its held entry, or with the word returning this cycle. Which
  // cursor a returning word belongs to is decoded a cycle early, in the read's first cycle,
  // to keep the compare off the path from the read data to the next read.
  logic [SUBS-1:0] returning;
  logic [SUBS-1:0][BANK_W-1:0] return_bank;
  logic [SUBS-1:0] ready;
  item_t [SUBS-1:0] returned;
  item_t [SUBS-1:0] word;
  item_t [SUBS-1:0] entry;
  logic [SUBS-1:0][QPN_W-1:0] follow;
  logic [SUBS-1:0] last;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      returned[sub] = next_rd_data_i[0];
      for (int bank = 1; bank < BANKS; bank++) begin
        if (return_bank[sub] == BANK_W'(bank)) begin
          returned[sub] = next_rd_data_i[bank];
        end
      end
      ready[sub]  = active[sub] && !starting[sub] && (!waiting[sub] || returning[sub]);
      word[sub]   = returning[sub] ? returned[sub] : cur[sub];
      follow[sub] = word[sub][ITEM_W-1-:QPN_W];
      last[sub]   = (follow[sub] == tail[sub]);
      if (OWN_WORD) begin
        entry[sub] = item_t'({tail[sub], word[sub][FIELD_W-1:0]});
      end else begin
        entry[sub] = word[sub];
      end
    end
  end

  // Pick a ready cursor in rotation, one that goes on first so that its next read starts
  // early. Lists of equal length then hand out an entry in every cycle to the end.
  logic pick_valid;
  logic [SUB_W-1:0] pick;
  logic fire;
  logic fire_read;
  logic [BANK_W-1:0] fire_bank;

  logic [(1<<SUB_W)-1:0] ready_padded;
  logic [(1<<SUB_W)-1:0] going_padded;

  assign ready_padded = (1 << SUB_W)'(ready);
  assign going_padded = (1 << SUB_W)'(ready & ~last);

  always_comb begin
    pick_valid = 1'b0;
    pick = turn;
    for (int step = SUBS - 1; step >= 0; step--) begin
      logic [SUB_W-1:0] index;
      index = SUB_W'((32'(turn) + 32'(step)) % SUBS) & SUB_MASK;
      if (ready_padded[index]) begin
        pick_valid = 1'b1;
        pick = index;
      end
    end
    for (int step = SUBS - 1; step >= 0; step--) begin
      logic [SUB_W-1:0] index;
      index = SUB_W'((32'(turn) + 32'(step)) % SUBS) & SUB_MASK;
      if (going_padded[index]) begin
        pick = index;
      end
    end
  end

  assign out_valid_o = pick_valid;
  assign out_o = entry[pick&SUB_MASK];
  assign fire = pick_valid && out_ready_i;
  assign fire_read = fire && !last[pick&SUB_MASK];
  assign fire_bank = bank_of(follow[pick&SUB_MASK][BANK_W-1:0]);
  assign busy_o = (active != '0);

  // A loaded cursor of an own-word list first reads the word of its head, on a bank the
  // handed-out entry leaves free. Cursors waiting from an earlier load go first, then one
  // loaded in this cycle.
  logic start_read;
  logic [SUB_W-1:0] start;
  logic start_loading;
  logic [QPN_W-1:0] start_qpn;
  logic [SUBS-1:0][QPN_W-1:0] load_qpn;

  always_comb begin
    start_read = 1'b0;
    start = '0;
    start_loading = 1'b0;
    for (int sub = SUBS - 1; sub >= 0; sub--) begin
      load_qpn[sub] = load_head_i[sub][ITEM_W-1-:QPN_W];
      if (OWN_WORD && load_i[sub] && load_valid_i[sub] && !(fire_read && bank_of(
              load_qpn[sub][BANK_W-1:0]
          ) == fire_bank)) begin
        start_read = 1'b1;
        start = SUB_W'(sub);
        start_loading = 1'b1;
      end
    end
    for (int sub = SUBS - 1; sub >= 0; sub--) begin
      if (OWN_WORD && active[sub] && starting[sub] && !(fire_read && bank_of(
              tail[sub][BANK_W-1:0]
          ) == fire_bank)) begin
        start_read = 1'b1;
        start = SUB_W'(sub);
        start_loading = 1'b0;
      end
    end
  end

  assign start_qpn = start_loading ? load_qpn[start&SUB_MASK] : tail[start&SUB_MASK];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      next_rd_en_o[bank] = (fire_read && fire_bank == BANK_W'(bank)) ||
          (start_read && bank_of(start_qpn[BANK_W-1:0]) == BANK_W'(bank));
      next_rd_addr_o[bank] = (fire_read && fire_bank == BANK_W'(bank)) ?
          follow[pick&SUB_MASK][QI-1:0] : start_qpn[QI-1:0];
    end
  end

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      free_o[sub] = !active[sub] || (fire && pick == SUB_W'(sub) && last[sub]);
    end
  end

  // With own words, tail holds the QPN whose word is being read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active <= '0;
      waiting <= '0;
      starting <= '0;
      turn <= '0;
      rd_valid <= '0;
      returning <= '0;
    end else begin
      rd_valid <= next_rd_en_o;
      for (int sub = 0; sub < SUBS; sub++) begin
        returning[sub] <= 1'b0;
        for (int bank = 0; bank < BANKS; bank++) begin
          if (rd_valid[bank] && (rd_sub[bank] == SUB_W'(sub))) begin
            returning[sub] <= 1'b1;
          end
        end
      end
      if (fire) begin
        turn <= (32'(pick) == SUBS - 1) ? '0 : pick + SUB_W'(1);
      end
      for (int sub = 0; sub < SUBS; sub++) begin
        if (load_i[sub]) begin
          active[sub]   <= load_valid_i[sub];
          waiting[sub]  <= start_read && start_loading && start == SUB_W'(sub);
          starting[sub] <= OWN_WORD && !(start_read && start_loading && start == SUB_W'(sub));
        end else if (fire && pick == SUB_W'(sub)) begin
          active[sub]  <= !last[sub];
          waiting[sub] <= !last[sub];
        end else if (start_read && !start_loading && start == SUB_W'(sub)) begin
          starting[sub] <= 1'b0;
          waiting[sub]  <= 1'b1;
        end else if (returning[sub]) begin
          waiting[sub] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      rd_sub[bank] <= (fire_read && fire_bank == BANK_W'(bank)) ? pick : start;
    end
    for (int sub = 0; sub < SUBS; sub++) begin
      return_bank[sub] <= '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (rd_valid[bank] && (rd_sub[bank] == SUB_W'(sub))) begin
          return_bank[sub] <= BANK_W'(bank);
        end
      end
    end
    for (int sub = 0; sub < SUBS; sub++) begin
      if (load_i[sub]) begin
        cur[sub]  <= load_head_i[sub];
        tail[sub] <= OWN_WORD ? load_qpn[sub] : load_tail_i[sub];
      end else begin
        if (returning[sub]) begin
          cur[sub] <= returned[sub];
        end
        if (OWN_WORD && fire && pick == SUB_W'(sub)) begin
          tail[sub] <= follow[sub];
        end
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  initial begin
    assert ((SUBS & (SUBS - 1)) == 0)
    else $error("vg_pacer_chase: SUBS must be a power of two");
    assert (BANKS == 1 || (OWN_WORD && BANKS == 2))
    else $error("vg_pacer_chase: only an own-word walk reads two banks");
  end

  property p_load_free;
    @(posedge clk_i) disable iff (!rst_ni) (load_i & ~free_o) == '0;
  endproperty
  assert property (p_load_free)
  else $error("vg_pacer_chase: cursor loaded while it is still walking");
`endif

endmodule
