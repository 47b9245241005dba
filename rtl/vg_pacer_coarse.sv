// Coarse calendar level of the pacer. Each coarse slot spans half the fine ring and holds
// several linked sub-lists, with tails in flops and heads in a table. A coarse slot is
// cascaded into the fine level once the fine ring covers all of it, which leaves half a ring
// of lead time for the cascade. Entries beyond the coarse horizon go to its last slot and
// come round again.
module vg_pacer_coarse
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

    input logic [SLOT_W-$clog2(CFG.cal_fine_slots):0] claim_coarse_i,

    // Appends from the fine level's router
    input logic       app_valid_i,
    input vg_pc_ins_t app_i,

    // Cascade into the fine level
    output logic       casc_valid_o,
    input  logic       casc_ready_i,
    output vg_pc_ins_t casc_o,
    output logic       empty_o
);

  localparam int unsigned SLOTS = CFG.cal_coarse_slots;
  localparam int unsigned CI = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned SHIFT = FI - 1;
  localparam int unsigned CW = SLOT_W - SHIFT;
  localparam int unsigned OUT_DEPTH = 4;
  localparam logic [SUB_W-1:0] SUB_MASK = SUB_W'(SUBS - 1);
  localparam int unsigned HEAD_DEPTH = SLOTS << SUB_W;
  localparam int unsigned HEAD_AW = CI + SUB_W;

  logic [SLOTS-1:0][SUBS-1:0] list_valid;
  logic [SLOTS-1:0][SUBS-1:0][QPN_W-1:0] list_tail;
  logic [SLOTS-1:0][SUB_W-1:0] slot_sub;
  logic [CW-1:0] casc_next;
  logic [CW-1:0] claim_coarse;

  assign claim_coarse = claim_coarse_i;

  // Append target, clamped to the last slot of the horizon
  logic [CW-1:0] app_coarse;
  logic [CW-1:0] app_ahead;
  logic [CI-1:0] app_index;
  logic [SUB_W-1:0] app_sub;
  logic app_old_valid;
  logic [QPN_W-1:0] app_old_tail;

  assign app_coarse = app_i.slot[SLOT_W-1:SHIFT];
  assign app_ahead = app_coarse - casc_next;
  assign app_index = (app_ahead >= CW'(SLOTS)) ? CI'(casc_next + CW'(SLOTS - 1)) : CI'(app_coarse);
  assign app_sub = slot_sub[app_index];
  assign app_old_valid = list_valid[app_index][app_sub&SUB_MASK];
  assign app_old_tail = list_tail[app_index][app_sub&SUB_MASK];

  // Each slot turns its own sub-lists, so their lengths differ by at most one and the
  // cascade's cursors stay busy together to the end of the slot

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_sub <= '0;
    end else if (app_valid_i) begin
      slot_sub[app_index] <= (32'(app_sub) == SUBS - 1) ? '0 : app_sub + SUB_W'(1);
    end
  end

  // Cascade once the fine ring covers the whole coarse slot
  logic chase_busy;
  logic prep_start;
  logic prep_busy;
  logic casc_start;
  logic casc_skip;
  logic [CI-1:0] casc_index;
  logic [CW-1:0] casc_lead;
  logic [SUBS-1:0] load_valid;
  vg_pc_ins_t [SUBS-1:0] load_head;
  logic [SUBS-1:0][QPN_W-1:0] load_tail;
  logic coarse_empty;
  vg_pc_ins_t next_rd_data;

  assign casc_index = casc_next[CI-1:0];
  assign casc_lead  = claim_coarse + CW'(1) - casc_next;
  assign prep_start = !prep_busy && !chase_busy && !casc_lead[CW-1] && !coarse_empty;

  // With nothing queued the pointer jumps to the claim pointer, in either direction, so a
  // timebase load costs no walk over empty slots. In steady state it sits at claim + 2.
  assign casc_skip  = coarse_empty && !chase_busy && (casc_next != claim_coarse + CW'(2));

  // Sub-list heads of the slot, read one per cycle before the cursors start. No append can
  // reach this slot meanwhile: an entry in it lies inside the fine ring once the cascade may
  // begin, and entries beyond the horizon go to the slot before it.
  localparam int unsigned PREP_W = SUB_W + 2;
  localparam logic [PREP_W-1:0] PREP_LAST = PREP_W'(SUBS + 2);

  logic [PREP_W-1:0] prep_step;
  logic prep_read;
  logic [SUB_W-1:0] prep_sub;
  logic [2:1] land_valid;
  logic [2:1][SUB_W-1:0] land_sub;
  vg_pc_ins_t head_rd_data;
  vg_pc_ins_t [SUBS-1:0] staged_head;

  assign prep_read  = prep_start || (prep_busy && (prep_step < PREP_W'(SUBS)));
  assign prep_sub   = prep_start ? '0 : SUB_W'(prep_step);
  assign casc_start = prep_busy && (prep_step == PREP_LAST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_busy  <= 1'b0;
      prep_step  <= '0;
      land_valid <= '0;
    end else begin
      land_valid <= {land_valid[1], prep_read};
      // One assignment under one enable each, so that no select arm is left without a value
      if (prep_start || casc_start) begin
        prep_busy <= prep_start;
      end
      if (prep_start || (prep_busy && !casc_start)) begin
        prep_step <= prep_start ? PREP_W'(1) : prep_step + PREP_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    land_sub <= {land_sub[1], prep_sub};
    for (int sub = 0; sub < SUBS; sub++) begin
      if (land_valid[2] && land_sub[2] == SUB_W'(sub)) begin
        staged_head[sub] <= head_rd_data;
      end
    end
  end

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      load_valid[sub] = list_valid[casc_index][sub];
      load_head[sub]  = staged_head[sub];
      load_tail[sub]  = list_tail[casc_index][sub];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid <= '0;
      casc_next  <= CW'(1);
    end else begin
      if (casc_start) begin
        casc_next <= casc_next + CW'(1);
        list_valid[casc_index] <= '0;
      end else if (casc_skip) begin
        casc_next <= claim_coarse + CW'(2);
      end
      if (app_valid_i) begin
        list_valid[app_index][app_sub&SUB_MASK] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (app_valid_i) begin
      list_tail[app_index][app_sub&SUB_MASK] <= app_i.qpn;
    end
  end

  // Head table, written when an append starts a sub-list
  logic head_rd_en;
  logic [HEAD_AW-1:0] head_rd_addr;
  logic head_wr_en;
  logic [HEAD_AW-1:0] head_wr_addr;

  assign head_rd_en   = prep_read;
  assign head_rd_addr = {casc_index, prep_sub & SUB_MASK};
  assign head_wr_en   = app_valid_i && !app_old_valid;
  assign head_wr_addr = {app_index, app_sub & SUB_MASK};

  vg_ram_1r1w #(
      .DEPTH    (HEAD_DEPTH),
      .WIDTH    ($bits(vg_pc_ins_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_head (
      .clk_i    (clk_i),
      .rd_en_i  (head_rd_en),
      .rd_addr_i(head_rd_addr),
      .rd_data_o(head_rd_data),
      .wr_en_i  (head_wr_en),
      .wr_addr_i(head_wr_addr),
      .wr_data_i(app_i)
  );

  logic chase_valid;
  logic chase_ready;
  vg_pc_ins_t chase_item;
  logic chase_rd_en;
  logic [QI-1:0] chase_rd_addr;
  logic [$clog2(OUT_DEPTH+1)-1:0] unused_casc_count;
  logic [SUBS-1:0] unused_chase_free;

  vg_pacer_chase #(
      .item_t(vg_pc_ins_t),
      .SUBS  (SUBS),
      .QI    (QI)
  ) u_cascade (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        ({SUBS{casc_start}}),
      .load_valid_i  (load_valid),
      .load_head_i   (load_head),
      .load_tail_i   (load_tail),
      .free_o        (unused_chase_free),
      .busy_o        (chase_busy),
      .out_valid_o   (chase_valid),
      .out_ready_i   (chase_ready),
      .out_o         (chase_item),
      .next_rd_en_o  (chase_rd_en),
      .next_rd_addr_o(chase_rd_addr),
      .next_rd_data_i(next_rd_data)
  );

  vg_fifo #(
      .T    (vg_pc_ins_t),
      .DEPTH(OUT_DEPTH)
  ) u_casc_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(chase_valid),
      .push_ready_o(chase_ready),
      .push_data_i (chase_item),
      .pop_valid_o (casc_valid_o),
      .pop_ready_i (casc_ready_i),
      .pop_data_o  (casc_o),
      .count_o     (unused_casc_count)
  );

  // Entry count
  localparam int unsigned COUNT_W = QI + 1;
  logic [COUNT_W-1:0] count;

  assign coarse_empty = (count == '0);
  assign empty_o = coarse_empty && !casc_valid_o && !chase_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count <= '0;
    end else begin
      count <= count + COUNT_W'(app_valid_i) - COUNT_W'(chase_valid && chase_ready);
    end
  end

  // Link tables
  logic unused_busy;
  logic unused_walk_hold;
  logic unused_list_hold;
  logic unused_fix;
  logic unused_fix_empty;
  logic unused_fix_head;
  logic unused_fix_tail;
  logic [1:0] unused_fix_where;
  vg_pc_ins_t unused_fix_next;
  logic [QPN_W-1:0] unused_fix_prev;
  logic unused_done;

  vg_pacer_list #(
      .item_t   (vg_pc_ins_t),
      .NUM_QP   (CFG.num_qp),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .app_i          (app_valid_i),
      .app_item_i     (app_i),
      .app_where_i    ('0),
      .app_old_valid_i(app_old_valid),
      .app_old_tail_i (app_old_tail),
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

  // Checks
`ifndef SYNTHESIS
  property p_append_ahead;
    @(posedge clk_i) disable iff (!rst_ni) app_valid_i |-> !app_ahead[CW-1];
  endproperty
  assert property (p_append_ahead)
  else $error("vg_pacer_coarse: append behind the cascade pointer");

  property p_append_not_cascading;
    @(posedge clk_i) disable iff (!rst_ni)
      app_valid_i && (prep_start || prep_busy) |-> app_index != casc_index;
  endproperty
  assert property (p_append_not_cascading)
  else $error("vg_pacer_coarse: append to the slot being cascaded");

`ifndef FORMAL
  // A cascade hands its n entries to the fine level within n + 8 cycles, counted from the
  // cycle it starts, unless the fine level held it up. One sub-list hands out an entry every
  // other cycle, so the bound needs two or more.
  localparam int unsigned CASC_SLACK = 8;

  int   casc_cycle;
  int   casc_last;
  int   casc_entries;
  logic casc_open;
  logic casc_disturbed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      casc_open <= 1'b0;
      casc_cycle <= 0;
      casc_last <= 0;
      casc_entries <= 0;
      casc_disturbed <= 1'b0;
    end else if (prep_start) begin
      casc_open <= 1'b1;
      casc_cycle <= 1;
      casc_entries <= 0;
      casc_last <= 0;
      casc_disturbed <= 1'b0;
    end else if (casc_open) begin
      casc_cycle <= casc_cycle + 1;
      if (casc_valid_o && !casc_ready_i) begin
        casc_disturbed <= 1'b1;
      end
      if (casc_valid_o && casc_ready_i) begin
        casc_entries <= casc_entries + 1;
        casc_last <= casc_cycle;
      end
      if (!prep_busy && !chase_busy && !casc_valid_o) begin
        casc_open <= 1'b0;
        assert (SUBS == 1 || casc_disturbed || casc_last + 1 <= casc_entries + int'(CASC_SLACK))
        else
          $error(
              "vg_pacer_coarse: cascade of %0d entries took %0d cycles", casc_entries, casc_last + 1
          );
      end
    end
  end
`endif

`endif

endmodule
