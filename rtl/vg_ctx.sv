// Reaction-point context table. After reset a sweep writes every entry to zero, one per
// cycle, taking the write port only in cycles the event pipeline leaves it free. Reads of
// entries the sweep has not reached return zero, which is a QP that is not created.
module vg_ctx
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type ctx_t = vg_rp_ctx_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             rd_en_i,
    input  logic [QPN_W-1:0] rd_qpn_i,
    output ctx_t             rd_data_o,

    input logic             wr_en_i,
    input logic [QPN_W-1:0] wr_qpn_i,
    input ctx_t             wr_data_i,

    output logic           init_done_o,
    output logic [QPN_W:0] sweep_ptr_o
);

  localparam int unsigned DEPTH = CFG.num_qp;
  localparam int unsigned WIDTH = $bits(ctx_t);
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [QPN_W:0] SWEEP_END = (QPN_W + 1)'(DEPTH);

  logic [QPN_W:0] sweep_ptr;
  logic sweeping;
  logic sweep_step;
  logic ram_wr_en;
  logic [ADDR_W-1:0] ram_wr_addr;
  logic [WIDTH-1:0] ram_wr_data;
  logic [WIDTH-1:0] ram_rd_data;
  logic rd_unswept;
  logic unswept_stage;
  logic unswept_out;

  assign sweeping   = (sweep_ptr != SWEEP_END);
  assign sweep_step = sweeping && !wr_en_i;

  // Sweep pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_ptr <= '0;
    end else if (sweep_step) begin
      sweep_ptr <= sweep_ptr + (QPN_W + 1)'(1);
    end
  end

  assign sweep_ptr_o = sweep_ptr;
  assign init_done_o = !sweeping;

  // Write port, pipeline ahead of the sweep
  assign ram_wr_en   = wr_en_i || sweeping;
  assign ram_wr_addr = wr_en_i ? ADDR_W'(wr_qpn_i) : ADDR_W'(sweep_ptr);
  assign ram_wr_data = wr_en_i ? WIDTH'(wr_data_i) : '0;

  vg_ram_1r1w #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(ADDR_W'(rd_qpn_i)),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data)
  );

  // Unswept reads
  // The flag follows the RAM's own two read stages, holding in the first one like the RAM
  // does when no read is issued. An entry swept in the same cycle as its read still counts
  // as unswept, because the RAM returns the old contents then.
  assign rd_unswept = ({1'b0, rd_qpn_i} >= sweep_ptr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unswept_stage <= 1'b0;
      unswept_out   <= 1'b0;
    end else begin
      if (rd_en_i) begin
        unswept_stage <= rd_unswept;
      end
      unswept_out <= unswept_stage;
    end
  end

  assign rd_data_o = unswept_out ? '0 : ctx_t'(ram_rd_data);

  // Checks
`ifndef SYNTHESIS
  property p_rd_qpn_range;
    @(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> ({1'b0, rd_qpn_i} < SWEEP_END);
  endproperty
  assert property (p_rd_qpn_range)
  else $error("vg_ctx: read QPN out of range");

  property p_wr_qpn_range;
    @(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> ({1'b0, wr_qpn_i} < SWEEP_END);
  endproperty
  assert property (p_wr_qpn_range)
  else $error("vg_ctx: write QPN out of range");

  property p_init_done_holds;
    @(posedge clk_i) disable iff (!rst_ni) init_done_o |=> init_done_o;
  endproperty
  assert property (p_init_done_holds)
  else $error("vg_ctx: init done fell");

  // Only created contexts are written by the pipeline, and a create waits for the sweep
  property p_no_write_ahead;
    @(posedge clk_i) disable iff (!rst_ni)
      (wr_en_i && wr_data_i.created) |-> ({1'b0, wr_qpn_i} < sweep_ptr);
  endproperty
  assert property (p_no_write_ahead)
  else $error("vg_ctx: created context written ahead of the sweep");
`endif

endmodule
