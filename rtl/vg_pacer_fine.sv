// Fine calendar level of the pacer: a ring of 16 ns slots with two families of linked
// sub-lists (vg_pacer_fine_family), one for the schedule pipeline's inserts and one for the
// coarse level's cascades. This level routes each entry to its family, to the coarse level or
// straight to the eligible lists, and runs the walk's claim pointer. The walk claims a slot
// once it has fully passed, and both families read their words and chase their sub-lists
// into four queues, which are merged toward the eligible lists in rotation.
module vg_pacer_fine
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    localparam int unsigned FI = $clog2(CFG.cal_fine_slots)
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
    input  logic       casc_drop_i,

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
    output logic             elig_prompt_o
);

  localparam int unsigned FAMILIES = 2;
  localparam int unsigned INSERT = 0;
  localparam int unsigned CASCADE = 1;
  localparam int unsigned WORDS_AHEAD = 2;
  localparam int unsigned FETCH_CNT_W = $clog2(WORDS_AHEAD + 1);

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0]  cls;
  } item_t;

  // Claim pointer
  logic [SLOT_W-1:0] claim_slot;
  logic snap;
  logic claim;
  logic claim_q;
  logic [FI-1:0] claim_index;
  logic [2:1] word_rd_valid;

  assign claim_coarse_o = claim_slot[SLOT_W-1:FI-1];

  // The walk is more than two slots behind, so due QPs may be waiting in passed slots. The lag
  // is subtracted over two cycles, low half first, so that neither the timebase's long wire
  // nor a full-width carry chain has to fit in one cycle. The flag therefore follows the lag
  // one cycle late.
  localparam int unsigned LAG_LOW_W = SLOT_W / 2;
  localparam int unsigned LAG_HIGH_W = SLOT_W - LAG_LOW_W;

  logic [LAG_LOW_W:0] lag_low_next;
  logic [LAG_LOW_W:0] lag_low;
  logic [LAG_HIGH_W-1:0] lag_now_high;
  logic [LAG_HIGH_W-1:0] lag_claim_high;
  logic [LAG_HIGH_W-1:0] lag_high;
  logic [SLOT_W-1:0] walk_lag;

  assign lag_low_next = {1'b0, now_slot_i[LAG_LOW_W-1:0]} - {1'b0, claim_slot[LAG_LOW_W-1:0]};
  assign lag_high = lag_now_high - lag_claim_high - LAG_HIGH_W'(lag_low[LAG_LOW_W]);
  assign walk_lag = {lag_high, lag_low[LAG_LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_low <= '0;
      lag_now_high <= '0;
      lag_claim_high <= '0;
      lagging_o <= 1'b0;
    end else begin
      lag_low <= lag_low_next;
      lag_now_high <= now_slot_i[SLOT_W-1:LAG_LOW_W];
      lag_claim_high <= claim_slot[SLOT_W-1:LAG_LOW_W];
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
  logic [FAMILIES-1:0] app_write;
  logic [FAMILIES-1:0] divert_valid;
  logic [FAMILIES-1:0] divert_pop;
  item_t [FAMILIES-1:0] divert_head;
  logic [FAMILIES-1:0] walk_valid;
  logic [FAMILIES-1:0] walk_pop;
  item_t [FAMILIES-1:0] walk_head;
  logic [FAMILIES-1:0] chase_busy;
  logic [FAMILIES-1:0][FETCH_CNT_W-1:0] fetch_count;
  logic [FAMILIES-1:0] family_empty;

  assign in_valid = {casc_valid_i && !casc_drop_i, ins_valid_i};
  assign in_item = {casc_i, ins_i};

  // The coarse level takes one entry per cycle. A schedule insert goes first, and a cascaded
  // entry that must go back to the coarse level waits.
  assign in_take[INSERT] = in_valid[INSERT] && in_room[INSERT];
  assign in_take[CASCADE] = in_valid[CASCADE] && in_room[CASCADE] &&
                            !(in_coarse[CASCADE] && in_take[INSERT] && in_coarse[INSERT]);
  assign ins_ready_o = in_room[INSERT];
  assign casc_ready_o = casc_drop_i || (in_room[CASCADE] &&
                        !(in_coarse[CASCADE] && in_take[INSERT] && in_coarse[INSERT]));
  assign coarse_valid_o = (in_take[INSERT] && in_coarse[INSERT]) ||
                          (in_take[CASCADE] && in_coarse[CASCADE]);
  assign coarse_o = (in_take[INSERT] && in_coarse[INSERT]) ? in_item[INSERT] : in_item[CASCADE];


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

  assign claim = claim_ahead[SLOT_W-1] && (words_pending < 3'(WORDS_AHEAD)) && !snap;

  // Nothing is queued anywhere, so the pointer can follow a timebase load
  assign snap = (family_empty == '1) && coarse_empty_i && (words_pending == '0) &&
                (chase_busy == '0) && (app_busy == '0) && (app_entering == '0) &&
                (claim_slot != now_slot_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_slot <= '0;
      claim_q <= 1'b0;
      word_rd_valid <= '0;
    end else begin
      claim_q <= claim;
      word_rd_valid <= {word_rd_valid[1], claim_q};
      // One assignment under one enable, so that no select arm is left without a value
      if (snap || claim) begin
        claim_slot <= snap ? now_slot_i : claim_slot + SLOT_W'(1);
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
    vg_pacer_fine_family #(
        .CFG        (CFG),
        .item_t     (item_t),
        .WORDS_AHEAD(WORDS_AHEAD)
    ) u_family (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .prm_i         (prm_i),
        .now_slot_i    (now_slot_i),
        .claim_slot_i  (claim_slot),
        .claim_i       (claim),
        .snap_i        (snap),
        .claim_q_i     (claim_q),
        .claim_index_i (claim_index),
        .word_valid_i  (word_rd_valid[2]),
        .fetch_count_o (fetch_count[family]),
        .chase_busy_o  (chase_busy[family]),
        .empty_o       (family_empty[family]),
        .in_take_i     (in_take[family]),
        .in_item_i     (in_item[family]),
        .in_room_o     (in_room[family]),
        .in_coarse_o   (in_coarse[family]),
        .app_busy_o    (app_busy[family]),
        .app_entering_o(app_entering[family]),
        .app_write_o   (app_write[family]),
        .divert_valid_o(divert_valid[family]),
        .divert_pop_i  (divert_pop[family]),
        .divert_head_o (divert_head[family]),
        .walk_valid_o  (walk_valid[family]),
        .walk_pop_i    (walk_pop[family]),
        .walk_head_o   (walk_head[family])
    );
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
  assign elig_qpn_o   = out_item[out_pick].qpn;
  assign elig_cls_o   = out_item[out_pick].cls;

  // Only the insert family's straight path carries QPs that never waited in a slot. Everything
  // the coarse level cascades was placed there ahead of its departure, even when it arrives late.
  localparam logic [1:0] STRAIGHT = 2'd1;

  assign elig_prompt_o = (out_pick != STRAIGHT);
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

  // Checks
`ifndef SYNTHESIS
  property p_snap_quiet;
    @(posedge clk_i) disable iff (!rst_ni) snap |-> (app_write == '0);
  endproperty
  assert property (p_snap_quiet)
  else $error("vg_pacer_fine: pointer snap while a slot word is written");

`endif

endmodule
