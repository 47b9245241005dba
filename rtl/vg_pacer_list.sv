// Link tables of one family of doubly linked pacer lists, with the append links and the
// destroy unlink. The owner keeps the list ends (in flops or in a table) and says where a
// new entry goes; we write the next and prev words and, at an unlink, tell the owner how
// its ends change or mend both neighbours ourselves. Owners whose ends sit in a table set
// ENDS_READ and read them when we ask, once the prev word has named the list.
module vg_pacer_list
  import vg_pkg::*;
#(
    parameter type item_t = logic [QPN_W-1:0],
    parameter type where_t = logic [1:0],
    parameter int unsigned NUM_QP = 8192,
    parameter bit RAM_MACRO = 1'b0,
    parameter bit ENDS_READ = 1'b0,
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
    input  logic           walk_rd_en_i,
    input  logic  [QI-1:0] walk_rd_addr_i,
    output item_t          next_rd_data_o,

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

  typedef struct packed {
    logic [QPN_W-1:0] prev;
    where_t where;
  } prev_t;

  // Tables
  logic next_rd_en;
  logic [QI-1:0] next_rd_addr;
  logic next_wr_en;
  logic [QI-1:0] next_wr_addr;
  item_t next_wr_data;
  logic prev_rd_en;
  prev_t prev_rd_data;
  logic prev_wr_en;
  logic [QI-1:0] prev_wr_addr;
  prev_t prev_wr_data;

  vg_ram_1r1w #(
      .DEPTH    (NUM_QP),
      .WIDTH    (ITEM_W),
      .RAM_MACRO(RAM_MACRO)
  ) u_next (
      .clk_i    (clk_i),
      .rd_en_i  (next_rd_en),
      .rd_addr_i(next_rd_addr),
      .rd_data_o(next_rd_data_o),
      .wr_en_i  (next_wr_en),
      .wr_addr_i(next_wr_addr),
      .wr_data_i(next_wr_data)
  );

  vg_ram_1r1w #(
      .DEPTH    (NUM_QP),
      .WIDTH    ($bits(prev_t)),
      .RAM_MACRO(RAM_MACRO)
  ) u_prev (
      .clk_i    (clk_i),
      .rd_en_i  (prev_rd_en),
      .rd_addr_i(unlink_qpn_i[QI-1:0]),
      .rd_data_o(prev_rd_data),
      .wr_en_i  (prev_wr_en),
      .wr_addr_i(prev_wr_addr),
      .wr_data_i(prev_wr_data)
  );

  // Unlink steps, counted from the cycle that reads both links. The links land in step 3.
  // Ends held in a table are read in step 3 and land in step 5.
  localparam logic [2:0] LINKS_STEP = 3'd3;
  localparam logic [2:0] ENDS_STEP = 3'd5;
  localparam logic [2:0] FIX_STEP = ENDS_READ ? 3'd6 : 3'd4;

  logic unlink_busy;
  logic [2:0] unlink_step;
  logic unlink_start;
  logic [QPN_W-1:0] unlink_qpn;
  prev_t unlink_prev;
  item_t unlink_next;
  logic is_head;
  logic is_tail;
  logic [QPN_W-1:0] app_qpn;
  logic [QPN_W-1:0] next_qpn;

  assign app_qpn = app_item_i[ITEM_W-1-:QPN_W];
  assign next_qpn = unlink_next[ITEM_W-1-:QPN_W];
  assign unlink_start = unlink_valid_i && !unlink_busy;
  assign fix_o = unlink_busy && (unlink_step == FIX_STEP);
  assign busy_o = unlink_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlink_busy <= 1'b0;
      unlink_step <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= fix_o;
      if (unlink_start) begin
        unlink_busy <= 1'b1;
        unlink_step <= 3'd1;
      end else if (fix_o) begin
        unlink_busy <= 1'b0;
      end else if (unlink_busy) begin
        unlink_step <= unlink_step + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (unlink_start) begin
      unlink_qpn <= unlink_qpn_i;
    end
    if (unlink_busy && unlink_step == LINKS_STEP) begin
      unlink_prev <= prev_rd_data;
      unlink_next <= next_rd_data_o;
    end
  end

  assign ends_rd_o = ENDS_READ && unlink_busy && (unlink_step == LINKS_STEP);
  assign ends_rd_where_o = prev_rd_data.where;
  assign ends_land_o = ENDS_READ && unlink_busy && (unlink_step == ENDS_STEP);

  assign is_head = ends_valid_i && (ends_head_i == unlink_qpn);
  assign is_tail = ends_valid_i && (ends_tail_i == unlink_qpn);
  assign fix_where_o = unlink_prev.where;
  assign fix_empty_o = fix_o && is_head && is_tail;
  assign fix_head_o = fix_o && is_head && !is_tail;
  assign fix_tail_o = fix_o && is_tail && !is_head;
  assign fix_next_o = unlink_next;
  assign fix_prev_o = unlink_prev.prev;

  // Port sharing: the unlink runs only while the owner's appends and walks are stopped
  assign next_rd_en = unlink_start || walk_rd_en_i;
  assign next_rd_addr = unlink_start ? unlink_qpn_i[QI-1:0] : walk_rd_addr_i;
  assign prev_rd_en = unlink_start;

  always_comb begin
    next_wr_en   = app_i && app_old_valid_i;
    next_wr_addr = app_old_tail_i[QI-1:0];
    next_wr_data = app_item_i;
    prev_wr_en   = app_i;
    prev_wr_addr = app_qpn[QI-1:0];
    prev_wr_data = '{prev: app_old_tail_i, where: app_where_i};

    // A QP inside its list: both neighbours are mended
    if (fix_o && !is_head && !is_tail) begin
      next_wr_en   = 1'b1;
      next_wr_addr = unlink_prev.prev[QI-1:0];
      next_wr_data = unlink_next;
      prev_wr_en   = 1'b1;
      prev_wr_addr = next_qpn[QI-1:0];
      prev_wr_data = unlink_prev;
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
    @(posedge clk_i) disable iff (!rst_ni) unlink_busy |-> !app_i && !walk_rd_en_i;
  endproperty
  assert property (p_unlink_alone)
  else $error("vg_pacer_list: append or walk during an unlink");
`endif

endmodule
