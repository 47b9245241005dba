// Slot lists of one wheel bank. Heads, tails and valid bits are flops, so the bank finds out
// whether a node is at a list end by comparing, and the placement reads the append tail of
// every slot at once. The bank's last stage drives one unlink and one link per cycle, and the
// unlink's result is what the link sees.
module vg_twheel_lists
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter int unsigned NUM_NODES = 2048,
    localparam int unsigned IDX_W = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1,
    localparam int unsigned SLOT_W = $clog2(CFG.wheel_slots),
    localparam int unsigned GROUP_W = SLOT_W + 1,
    localparam int unsigned SUBS = CFG.wheel_sublists,
    localparam int unsigned LIST_W = $clog2(2 * CFG.wheel_slots * SUBS),
    localparam int unsigned PICK_W = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk position (slot bits of both levels) and the current slot's sub-lists
    input  logic [2*SLOT_W-1:0] cur_i,
    input  logic [ GROUP_W-1:0] cur_group_i,
    output logic [   IDX_W-1:0] cur_head_o [SUBS],
    output logic [    SUBS-1:0] cur_valid_o,
    output logic                cur_empty_o,

    // Node of the op in the last stage, and the list of its pop
    input  logic [ IDX_W-1:0] node_i,
    input  logic              pop_i,
    input  logic [LIST_W-1:0] pop_list_i,
    output logic              pop_head_o,

    // Unlink, with the node's neighbours from the next and prev tables
    input  logic              unlink_i,
    input  logic [LIST_W-1:0] unlink_list_i,
    input  logic [ IDX_W-1:0] next_i,
    input  logic [ IDX_W-1:0] prev_i,
    output logic              unlink_head_o,
    output logic              unlink_tail_o,

    // Link at the placement's pick, with the slot bits of its deadline
    input  logic                link_i,
    input  logic [2*SLOT_W-1:0] link_dl_i,
    input  logic [  PICK_W-1:0] pick_i,
    output logic [ GROUP_W-1:0] link_group_o,
    output logic [  LIST_W-1:0] link_list_o,
    output logic                link_empty_o,
    output logic [   IDX_W-1:0] link_tail_o
);

  localparam int unsigned SLOTS = CFG.wheel_slots;
  localparam int unsigned SUB_W = (SUBS > 1) ? $clog2(SUBS) : 1;
  localparam int unsigned SUB_SHIFT = (SUBS > 1) ? $clog2(SUBS) : 0;
  localparam int unsigned NUM_LISTS = 2 * SLOTS * SUBS;
  localparam int unsigned PICK_NOW = 0;
  localparam int unsigned PICK_NEAR = 1;
  localparam int unsigned PICK_FAR = 2;
  localparam int unsigned PICK_LAST = 3;
  localparam int unsigned NUM_PICKS = 4;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [LIST_W-1:0] list_t;
  typedef logic [GROUP_W-1:0] group_t;

  function automatic list_t list_of(input group_t group, input logic [SUB_W-1:0] sub);
    return LIST_W'((32'(group) << SUB_SHIFT) | 32'(sub));
  endfunction

  // List flops
  idx_t list_head_q[NUM_LISTS];
  idx_t list_tail_q[NUM_LISTS];
  logic [NUM_LISTS-1:0] list_valid_q;
  logic [SUB_W-1:0] append_sub_q[2*SLOTS];

  // Current slot
  always_comb begin
    for (int s = 0; s < SUBS; s++) begin
      cur_head_o[s]  = list_head_q[list_of(cur_group_i, SUB_W'(s))];
      cur_valid_o[s] = list_valid_q[list_of(cur_group_i, SUB_W'(s))];
    end
  end

  assign cur_empty_o = (list_valid_q[list_of(cur_group_i, '0)+:SUBS] == '0);

  // A pop whose head moved under it since issue finds no match here
  assign pop_head_o  = list_valid_q[pop_list_i] && (list_head_q[pop_list_i] == node_i);

  // Unlink
  logic unlink_clear;
  logic unlink_set_head;
  logic unlink_set_tail;

  assign unlink_head_o = (list_head_q[unlink_list_i] == node_i);
  assign unlink_tail_o = (list_tail_q[unlink_list_i] == node_i);
  assign unlink_clear = unlink_i && unlink_head_o && unlink_tail_o;
  assign unlink_set_head = unlink_i && unlink_head_o && !unlink_tail_o;
  assign unlink_set_tail = unlink_i && unlink_tail_o && !unlink_head_o;

  // Placement. Every candidate slot is indexed by flops or by deadline bits, and the deadline
  // arithmetic only picks one, to keep it off the select of the wide muxes below.
  group_t pick_group[NUM_PICKS];

  always_comb begin
    pick_group[PICK_NOW]  = {1'b0, cur_i[SLOT_W-1:0]};
    pick_group[PICK_NEAR] = {1'b0, link_dl_i[SLOT_W-1:0]};
    pick_group[PICK_FAR]  = {1'b1, link_dl_i[2*SLOT_W-1:SLOT_W]};
    // Never the level-1 slot of the current block, which has already cascaded
    pick_group[PICK_LAST] = {1'b1, cur_i[2*SLOT_W-1:SLOT_W] - SLOT_W'(1)};
  end

  assign link_group_o = pick_group[pick_i];

  // Each slot's append tail and valid come straight from flops, so the placement only picks a slot
  idx_t append_tail[2*SLOTS];
  logic [2*SLOTS-1:0] append_valid;

  // The slot's own valid bits are picked first, so that the read never indexes past the flops
  always_comb begin
    for (int g = 0; g < 2 * SLOTS; g++) begin
      logic [SUBS-1:0] slot_valid;
      slot_valid = list_valid_q[g*SUBS+:SUBS];
      append_tail[g] = list_tail_q[list_of(group_t'(g), append_sub_q[g])];
      append_valid[g] = slot_valid[append_sub_q[g]];
    end
  end

  assign link_list_o = list_of(link_group_o, append_sub_q[link_group_o]);

  // Write decode per slot and sub-list. Each candidate slot is decoded on its own and the pick
  // comes last, for the same reason as the tail mux.
  logic [  2*SLOTS-1:0] link_slot;
  logic [NUM_LISTS-1:0] link_at;

  always_comb begin
    link_at = '0;
    for (int g = 0; g < 2 * SLOTS; g++) begin
      link_slot[g] = 1'b0;
      for (int c = 0; c < NUM_PICKS; c++) begin
        link_slot[g] = link_slot[g] || ((pick_i == 2'(c)) && (pick_group[c] == group_t'(g)));
      end
      link_slot[g] = link_slot[g] && link_i;
      for (int sub = 0; sub < SUBS; sub++) begin
        link_at[list_of(group_t'(g), SUB_W'(sub))] = link_slot[g] &&
            (append_sub_q[g] == SUB_W'(sub));
      end
    end
  end

  // Only a pop unlinks and links in one op, and it takes the head, so the tail it links behind is
  // never the one it unlinks. Whether it empties the list is found from its own list, a flop, to
  // keep the unlink of an arm off this path.
  logic pop_tail;

  assign pop_tail = (list_tail_q[pop_list_i] == node_i);

  idx_t pick_tail[NUM_PICKS];
  logic [NUM_PICKS-1:0] pick_valid;
  list_t pick_list[NUM_PICKS];
  logic [NUM_PICKS-1:0] pick_empty;

  always_comb begin
    for (int c = 0; c < NUM_PICKS; c++) begin
      pick_tail[c]  = append_tail[pick_group[c]];
      pick_valid[c] = append_valid[pick_group[c]];
      pick_list[c]  = list_of(pick_group[c], append_sub_q[pick_group[c]]);
      pick_empty[c] = !pick_valid[c] || (pop_i && pop_tail && (pick_list[c] == pop_list_i));
    end
  end

  always_comb begin
    link_empty_o = pick_empty[pick_i];
    link_tail_o  = pick_tail[pick_i];
  end

  // Heads and tails
  always_ff @(posedge clk_i) begin
    if (unlink_set_head) begin
      list_head_q[unlink_list_i] <= next_i;
    end
    if (unlink_set_tail) begin
      list_tail_q[unlink_list_i] <= prev_i;
    end
    for (int l = 0; l < NUM_LISTS; l++) begin
      if (link_at[l] && link_empty_o) begin
        list_head_q[l] <= node_i;
      end
      if (link_at[l]) begin
        list_tail_q[l] <= node_i;
      end
    end
  end

  // Valid bits and append rotation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q <= '0;
      for (int g = 0; g < 2 * SLOTS; g++) begin
        append_sub_q[g] <= '0;
      end
    end else begin
      if (unlink_clear) begin
        list_valid_q[unlink_list_i] <= 1'b0;
      end
      for (int l = 0; l < NUM_LISTS; l++) begin
        if (link_at[l]) begin
          list_valid_q[l] <= 1'b1;
        end
      end
      for (int g = 0; g < 2 * SLOTS; g++) begin
        if (link_slot[g]) begin
          append_sub_q[g] <= (32'(append_sub_q[g]) == SUBS - 1) ? '0 : append_sub_q[g] + SUB_W'(1);
        end
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  property p_unlink_is_linked;
    @(posedge clk_i) disable iff (!rst_ni) unlink_i |-> list_valid_q[unlink_list_i];
  endproperty
  assert property (p_unlink_is_linked)
  else $error("vg_twheel_lists: unlink from an empty list");
`endif

endmodule
