// Walks a set of linked sub-lists in rotation and hands out one entry per cycle.
// Each sub-list has its own cursor, so while one waits for its two-cycle next-pointer read
// the others can go, and a cursor takes its next sub-list as soon as it has handed out the
// tail it was loaded with. An entry returning from the table can be handed out in the
// cycle it arrives. The QPN must be the leading field of item_t.
module vg_pacer_chase
  import vg_pkg::*;
#(
    parameter type item_t = logic [15:0],
    parameter int unsigned SUBS = 4,
    parameter int unsigned QI = 13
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

    // Next-pointer table read port
    output logic           next_rd_en_o,
    output logic  [QI-1:0] next_rd_addr_o,
    input  item_t          next_rd_data_i
);

  localparam int unsigned SUB_W = (SUBS > 1) ? $clog2(SUBS) : 1;
  localparam int unsigned ITEM_W = $bits(item_t);

  // SUBS is a power of two; the mask keeps a one-list walker from indexing past its array
  localparam logic [SUB_W-1:0] SUB_MASK = SUB_W'(SUBS - 1);

  logic [SUBS-1:0] active;
  logic [SUBS-1:0] waiting;
  item_t [SUBS-1:0] cur;
  logic [SUBS-1:0][QPN_W-1:0] tail;
  logic [SUB_W-1:0] turn;
  logic [1:0] rd_valid;
  logic [1:0][SUB_W-1:0] rd_sub;

  // A cursor is ready with its held entry, or with the entry returning this cycle
  logic [SUBS-1:0] returning;
  logic [SUBS-1:0] ready;
  item_t [SUBS-1:0] entry;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      returning[sub] = rd_valid[1] && (rd_sub[1] == SUB_W'(sub));
      ready[sub] = active[sub] && (!waiting[sub] || returning[sub]);
      entry[sub] = returning[sub] ? next_rd_data_i : cur[sub];
    end
  end

  // Pick a ready cursor in rotation
  logic pick_valid;
  logic [SUB_W-1:0] pick;
  logic [QPN_W-1:0] pick_qpn;
  logic pick_last;
  logic fire;

  logic [(1<<SUB_W)-1:0] ready_padded;

  assign ready_padded = (1 << SUB_W)'(ready);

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
  end

  assign out_valid_o = pick_valid;
  assign out_o = entry[pick&SUB_MASK];
  assign pick_qpn = entry[pick&SUB_MASK][ITEM_W-1-:QPN_W];
  assign pick_last = (pick_qpn == tail[pick&SUB_MASK]);
  assign fire = pick_valid && out_ready_i;
  assign next_rd_en_o = fire && !pick_last;
  assign next_rd_addr_o = pick_qpn[QI-1:0];
  assign busy_o = (active != '0);

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      free_o[sub] = !active[sub] || (fire && pick == SUB_W'(sub) && pick_last);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active <= '0;
      waiting <= '0;
      turn <= '0;
      rd_valid <= '0;
    end else begin
      rd_valid <= {rd_valid[0], next_rd_en_o};
      if (fire) begin
        turn <= (32'(pick) == SUBS - 1) ? '0 : pick + SUB_W'(1);
      end
      for (int sub = 0; sub < SUBS; sub++) begin
        if (load_i[sub]) begin
          active[sub]  <= load_valid_i[sub];
          waiting[sub] <= 1'b0;
        end else if (fire && pick == SUB_W'(sub)) begin
          active[sub]  <= !pick_last;
          waiting[sub] <= !pick_last;
        end else if (returning[sub]) begin
          waiting[sub] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rd_sub <= {rd_sub[0], pick};
    for (int sub = 0; sub < SUBS; sub++) begin
      if (load_i[sub]) begin
        cur[sub]  <= load_head_i[sub];
        tail[sub] <= load_tail_i[sub];
      end else if (returning[sub]) begin
        cur[sub] <= next_rd_data_i;
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  initial begin
    assert ((SUBS & (SUBS - 1)) == 0)
    else $error("vg_pacer_chase: SUBS must be a power of two");
  end

  property p_load_free;
    @(posedge clk_i) disable iff (!rst_ni) (load_i & ~free_o) == '0;
  endproperty
  assert property (p_load_free)
  else $error("vg_pacer_chase: cursor loaded while it is still walking");
`endif

endmodule
