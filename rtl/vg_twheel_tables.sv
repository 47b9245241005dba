// Node, next and prev tables of one wheel bank, with the node table's reset sweep. The bank
// reads at its node in stage 0 and writes from stage 2, and the writes land one cycle later,
// so the op in stage 2 gets the table data with the three writes that its read missed.
module vg_twheel_tables
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter int unsigned NUM_NODES = 2048,
    parameter type node_t = logic,
    localparam int unsigned IDX_W = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,

    // Read of the op in stage 0
    input logic             rd_en_i,
    input logic [IDX_W-1:0] rd_node_i,

    // Nodes of the ops in stages 1 and 2
    input logic [IDX_W-1:0] s1_node_i,
    input logic [IDX_W-1:0] s2_node_i,

    // Writes decided in stage 2, the node write at the node of the op
    input logic              node_we_i,
    input node_t             node_data_i,
    input logic              next_we_i,
    input logic  [IDX_W-1:0] next_addr_i,
    input logic  [IDX_W-1:0] next_data_i,
    input logic              prev_we_i,
    input logic  [IDX_W-1:0] prev_addr_i,
    input logic  [IDX_W-1:0] prev_data_i,

    // Contents for the op in stage 2
    output node_t             node_o,
    output logic  [IDX_W-1:0] next_o,
    output logic  [IDX_W-1:0] prev_o,

    // The node candidates behind node_o and their selects, for tests run before the select
    output node_t node_new_o,
    output node_t node_old_o,
    output node_t node_rd_o,
    output logic  node_new_hit_o,
    output logic  node_old_hit_o
);

  localparam int unsigned SWEEP_W = $clog2(NUM_NODES + 1);

  typedef logic [IDX_W-1:0] idx_t;

  typedef struct packed {
    logic  en;
    idx_t  addr;
    node_t data;
  } node_wr_t;

  typedef struct packed {
    logic en;
    idx_t addr;
    idx_t data;
  } ptr_wr_t;

  // Reset sweep of the node table
  logic [SWEEP_W-1:0] sweep_ptr_q;
  logic init_done;

  assign init_done   = (sweep_ptr_q == SWEEP_W'(NUM_NODES));
  assign init_done_o = init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_ptr_q <= '0;
    end else if (!init_done) begin
      sweep_ptr_q <= sweep_ptr_q + SWEEP_W'(1);
    end
  end

  // Writes in flight
  node_wr_t node_wr1_q;
  node_wr_t node_wr2_q;
  ptr_wr_t  next_wr1_q;
  ptr_wr_t  next_wr2_q;
  ptr_wr_t  next_wr3_q;
  ptr_wr_t  prev_wr1_q;
  ptr_wr_t  prev_wr2_q;
  ptr_wr_t  prev_wr3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_wr1_q <= '0;
      node_wr2_q <= '0;
      next_wr1_q <= '0;
      next_wr2_q <= '0;
      next_wr3_q <= '0;
      prev_wr1_q <= '0;
      prev_wr2_q <= '0;
      prev_wr3_q <= '0;
    end else begin
      node_wr1_q <= '{en: node_we_i, addr: s2_node_i, data: node_data_i};
      node_wr2_q <= node_wr1_q;
      next_wr1_q <= '{en: next_we_i, addr: next_addr_i, data: next_data_i};
      next_wr2_q <= next_wr1_q;
      next_wr3_q <= next_wr2_q;
      prev_wr1_q <= '{en: prev_we_i, addr: prev_addr_i, data: prev_data_i};
      prev_wr2_q <= prev_wr1_q;
      prev_wr3_q <= prev_wr2_q;
    end
  end

  // Tables
  node_t node_rd;
  idx_t  next_rd;
  idx_t  prev_rd;
  logic  node_ram_we;
  idx_t  node_ram_addr;
  node_t node_ram_data;

  assign node_ram_we   = !init_done || node_wr1_q.en;
  assign node_ram_addr = init_done ? node_wr1_q.addr : IDX_W'(sweep_ptr_q);
  assign node_ram_data = init_done ? node_wr1_q.data : '0;

  vg_ram_1r1w #(
      .DEPTH    (NUM_NODES),
      .WIDTH    ($bits(node_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_node_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_node_i),
      .rd_data_o(node_rd),
      .wr_en_i  (node_ram_we),
      .wr_addr_i(node_ram_addr),
      .wr_data_i(node_ram_data)
  );

  // Next and prev need no sweep: the list ends are found by comparing with head and tail
  vg_ram_1r1w #(
      .DEPTH    (NUM_NODES),
      .WIDTH    (IDX_W),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_next_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_node_i),
      .rd_data_o(next_rd),
      .wr_en_i  (next_wr1_q.en),
      .wr_addr_i(next_wr1_q.addr),
      .wr_data_i(next_wr1_q.data)
  );

  vg_ram_1r1w #(
      .DEPTH    (NUM_NODES),
      .WIDTH    (IDX_W),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_prev_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_node_i),
      .rd_data_o(prev_rd),
      .wr_en_i  (prev_wr1_q.en),
      .wr_addr_i(prev_wr1_q.addr),
      .wr_data_i(prev_wr1_q.data)
  );

  // Forward the three writes that the table read missed. A node write always goes to the node of
  // its op, so every match is known a cycle ahead. The newest write's select is one flop,
  // because it fans out to every bit of the node ahead of the deadline arithmetic.
  logic  node_new_hit_q;
  logic  node_old_hit_q;
  node_t node_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_new_hit_q <= 1'b0;
      node_old_hit_q <= 1'b0;
      node_old_q <= '0;
    end else begin
      node_new_hit_q <= node_we_i && (s2_node_i == s1_node_i);
      if (node_wr1_q.en && node_wr1_q.addr == s1_node_i) begin
        node_old_hit_q <= 1'b1;
        node_old_q <= node_wr1_q.data;
      end else begin
        node_old_hit_q <= node_wr2_q.en && (node_wr2_q.addr == s1_node_i);
        node_old_q <= node_wr2_q.data;
      end
    end
  end

  assign node_new_o = node_wr1_q.data;
  assign node_old_o = node_old_q;
  assign node_rd_o = node_rd;
  assign node_new_hit_o = node_new_hit_q;
  assign node_old_hit_o = node_old_hit_q;

  always_comb begin
    if (node_new_hit_q) begin
      node_o = node_wr1_q.data;
    end else if (node_old_hit_q) begin
      node_o = node_old_q;
    end else begin
      node_o = node_rd;
    end

    if (next_wr1_q.en && next_wr1_q.addr == s2_node_i) begin
      next_o = next_wr1_q.data;
    end else if (next_wr2_q.en && next_wr2_q.addr == s2_node_i) begin
      next_o = next_wr2_q.data;
    end else if (next_wr3_q.en && next_wr3_q.addr == s2_node_i) begin
      next_o = next_wr3_q.data;
    end else begin
      next_o = next_rd;
    end

    if (prev_wr1_q.en && prev_wr1_q.addr == s2_node_i) begin
      prev_o = prev_wr1_q.data;
    end else if (prev_wr2_q.en && prev_wr2_q.addr == s2_node_i) begin
      prev_o = prev_wr2_q.data;
    end else if (prev_wr3_q.en && prev_wr3_q.addr == s2_node_i) begin
      prev_o = prev_wr3_q.data;
    end else begin
      prev_o = prev_rd;
    end
  end

  // Checks
`ifndef SYNTHESIS
  property p_sweep_quiet;
    @(posedge clk_i) disable iff (!rst_ni) !init_done |-> !node_wr1_q.en;
  endproperty
  assert property (p_sweep_quiet)
  else $error("vg_twheel_tables: node write during the reset sweep");
`endif

endmodule
