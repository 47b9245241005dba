// Coarse calendar level of the pacer. Each coarse slot spans half the fine ring and keeps
// its sub-list heads and tails in flops. A coarse slot is cascaded into the fine level once
// the fine ring covers all of it, which leaves half a ring of lead time for the cascade.
// Entries beyond the coarse horizon go to its last slot and come round again.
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
    output logic       empty_o,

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

  localparam int unsigned SLOTS = CFG.cal_coarse_slots;
  localparam int unsigned CI = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned SHIFT = FI - 1;
  localparam int unsigned CW = SLOT_W - SHIFT;
  localparam int unsigned OUT_DEPTH = 4;
  localparam logic [SUB_W-1:0] SUB_MASK = SUB_W'(SUBS - 1);

  typedef struct packed {
    logic [QPN_W-1:0] prev;
    logic [CI-1:0] slot;
    logic [SUB_W-1:0] sub;
  } prev_t;

  logic [SLOTS-1:0][SUBS-1:0] list_valid;
  vg_pc_ins_t [SLOTS-1:0][SUBS-1:0] list_head;
  logic [SLOTS-1:0][SUBS-1:0][QPN_W-1:0] list_tail;
  logic [CW-1:0] casc_next;
  logic [CW-1:0] claim_coarse;

  assign claim_coarse = claim_coarse_i;

  // Tables
  logic next_rd_en;
  logic [QI-1:0] next_rd_addr;
  vg_pc_ins_t next_rd_data;
  logic next_wr_en;
  logic [QI-1:0] next_wr_addr;
  vg_pc_ins_t next_wr_data;
  prev_t prev_rd_data;
  logic prev_wr_en;
  logic [QI-1:0] prev_wr_addr;
  prev_t prev_wr_data;
  logic ul_start;

  vg_ram_1r1w #(
      .DEPTH    (CFG.num_qp),
      .WIDTH    ($bits(vg_pc_ins_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_next (
      .clk_i    (clk_i),
      .rd_en_i  (next_rd_en),
      .rd_addr_i(next_rd_addr),
      .rd_data_o(next_rd_data),
      .wr_en_i  (next_wr_en),
      .wr_addr_i(next_wr_addr),
      .wr_data_i(next_wr_data)
  );

  vg_ram_1r1w #(
      .DEPTH    (CFG.num_qp),
      .WIDTH    ($bits(prev_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_prev (
      .clk_i    (clk_i),
      .rd_en_i  (ul_start),
      .rd_addr_i(unlink_qpn_i[QI-1:0]),
      .rd_data_o(prev_rd_data),
      .wr_en_i  (prev_wr_en),
      .wr_addr_i(prev_wr_addr),
      .wr_data_i(prev_wr_data)
  );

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
  assign app_old_valid = list_valid[app_index][app_sub&SUB_MASK];
  assign app_old_tail = list_tail[app_index][app_sub&SUB_MASK];

  assign loc_wr_en_o = app_valid_i;
  assign loc_wr_qpn_o = app_i.qpn[QI-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_sub <= '0;
    end else if (app_valid_i) begin
      app_sub <= (32'(app_sub) == SUBS - 1) ? '0 : app_sub + SUB_W'(1);
    end
  end

  // Cascade once the fine ring covers the whole coarse slot
  logic chase_busy;
  logic casc_start;
  logic casc_skip;
  logic [CI-1:0] casc_index;
  logic [CW-1:0] casc_lead;
  logic [SUBS-1:0] load_valid;
  vg_pc_ins_t [SUBS-1:0] load_head;
  logic [SUBS-1:0][QPN_W-1:0] load_tail;
  logic coarse_empty;
  logic ul_busy;
  logic ul_fix_valid;
  logic [1:0] ul_wait;
  logic [QPN_W-1:0] ul_qpn;
  prev_t ul_prev;
  vg_pc_ins_t ul_next;
  logic ul_is_head;
  logic ul_is_tail;

  assign casc_index = casc_next[CI-1:0];
  assign casc_lead = claim_coarse + CW'(1) - casc_next;
  assign casc_start = !freeze_i && !ul_busy && !chase_busy && !casc_lead[CW-1] && !coarse_empty;

  // With nothing queued the pointer jumps to the claim pointer, in either direction, so a
  // timebase load costs no walk over empty slots. In steady state it sits at claim + 2.
  assign casc_skip  = coarse_empty && !chase_busy && !ul_busy &&
                      (casc_next != claim_coarse + CW'(2));

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      load_valid[sub] = list_valid[casc_index][sub];
      load_head[sub]  = list_head[casc_index][sub];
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
      if (ul_fix_valid) begin
        list_valid[ul_prev.slot][ul_prev.sub&SUB_MASK] <= !(ul_is_head && ul_is_tail);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (app_valid_i) begin
      list_tail[app_index][app_sub&SUB_MASK] <= app_i.qpn;
      if (!app_old_valid) begin
        list_head[app_index][app_sub&SUB_MASK] <= app_i;
      end
    end
    if (ul_fix_valid) begin
      if (ul_is_head && !ul_is_tail) begin
        list_head[ul_prev.slot][ul_prev.sub&SUB_MASK] <= ul_next;
      end
      if (ul_is_tail && !ul_is_head) begin
        list_tail[ul_prev.slot][ul_prev.sub&SUB_MASK] <= ul_prev.prev;
      end
    end
  end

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
      count <= count + COUNT_W'(app_valid_i) - COUNT_W'(chase_valid && chase_ready) -
               COUNT_W'(ul_fix_valid);
    end
  end

  // Destroy unlink

  assign ul_start = unlink_valid_i && !ul_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ul_busy <= 1'b0;
      ul_wait <= '0;
      ul_fix_valid <= 1'b0;
      unlink_done_o <= 1'b0;
    end else begin
      ul_fix_valid  <= 1'b0;
      unlink_done_o <= ul_fix_valid;
      if (ul_start) begin
        ul_busy <= 1'b1;
        ul_wait <= 2'd2;
      end else if (ul_busy && !ul_fix_valid) begin
        ul_wait <= ul_wait - 2'd1;
        if (ul_wait == 2'd0) begin
          ul_fix_valid <= 1'b1;
        end
      end else if (ul_fix_valid) begin
        ul_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ul_start) begin
      ul_qpn <= unlink_qpn_i;
    end
    if (ul_busy && ul_wait == 2'd0 && !ul_fix_valid) begin
      ul_prev <= prev_rd_data;
      ul_next <= next_rd_data;
    end
  end

  assign ul_is_head = list_valid[ul_prev.slot][ul_prev.sub&SUB_MASK] &&
                      (list_head[ul_prev.slot][ul_prev.sub&SUB_MASK].qpn == ul_qpn);
  assign ul_is_tail = list_valid[ul_prev.slot][ul_prev.sub&SUB_MASK] &&
                      (list_tail[ul_prev.slot][ul_prev.sub&SUB_MASK] == ul_qpn);

  // Port sharing
  assign next_rd_en = ul_start || chase_rd_en;
  assign next_rd_addr = ul_start ? unlink_qpn_i[QI-1:0] : chase_rd_addr;

  always_comb begin
    next_wr_en   = app_valid_i && app_old_valid;
    next_wr_addr = app_old_tail[QI-1:0];
    next_wr_data = app_i;
    prev_wr_en   = app_valid_i;
    prev_wr_addr = app_i.qpn[QI-1:0];
    prev_wr_data = '{prev: app_old_tail, slot: app_index, sub: app_sub};
    if (ul_fix_valid && !ul_is_head && !ul_is_tail) begin
      next_wr_en   = 1'b1;
      next_wr_addr = ul_prev.prev[QI-1:0];
      next_wr_data = ul_next;
      prev_wr_en   = 1'b1;
      prev_wr_addr = ul_next.qpn[QI-1:0];
      prev_wr_data = '{prev: ul_prev.prev, slot: ul_prev.slot, sub: ul_prev.sub};
    end
  end

  assign idle_o = !chase_busy && !casc_valid_o;

  // Checks
`ifndef SYNTHESIS
  property p_append_ahead;
    @(posedge clk_i) disable iff (!rst_ni) app_valid_i |-> !app_ahead[CW-1];
  endproperty
  assert property (p_append_ahead)
  else $error("vg_pacer_coarse: append behind the cascade pointer");

  property p_append_not_cascading;
    @(posedge clk_i) disable iff (!rst_ni) app_valid_i && casc_start |-> app_index != casc_index;
  endproperty
  assert property (p_append_not_cascading)
  else $error("vg_pacer_coarse: append to the slot being cascaded");

  property p_unlink_frozen;
    @(posedge clk_i) disable iff (!rst_ni) unlink_valid_i |-> freeze_i && idle_o && !app_valid_i;
  endproperty
  assert property (p_unlink_frozen)
  else $error("vg_pacer_coarse: unlink while the calendar moves");

  property p_unlink_listed;
    @(posedge clk_i) disable iff (!rst_ni) ul_fix_valid |-> list_valid[ul_prev.slot][ul_prev.sub&SUB_MASK];
  endproperty
  assert property (p_unlink_listed)
  else $error("vg_pacer_coarse: unlinked QP is not in the slot it names");
`endif

endmodule
