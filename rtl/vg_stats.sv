// Statistics counters with a snapshot bank.
// Every counter is 64 bits, kept as a low word, a high word and a carry that reaches the high
// word one cycle after the low word overflows, so no stage holds a 64-bit add. The snapshot
// adds the pending carry in, so it is exact. Reads come from the snapshot bank only.
module vg_stats
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type stat_inc_t = vg_stat_inc_t
) (
    input logic clk_i,
    input logic rst_ni,

    input stat_inc_t [NUM_CLASS_STATS-1:0] class_inc_i,
    input logic      [         NUM_TC-1:0] paused_i,
    input logic      [ NUM_PORT_DROPS-1:0] port_drop_i,

    input  logic        snap_i,
    input  logic        rd_en_i,
    input  logic [ 7:0] rd_addr_i,
    output logic [63:0] rd_data_o
);

  localparam int unsigned HALF_W = 32;
  localparam int unsigned CNT_W = 2 * HALF_W;
  localparam int unsigned STAT_IDX_W = 4;

  typedef logic [HALF_W-1:0] half_t;

  // Registered increments
  logic  [        NUM_TC-1:0] inc_hit_q    [NUM_CLASS_STATS];
  logic  [       BYTES_W-1:0] inc_amount_q [NUM_CLASS_STATS];
  logic  [        NUM_TC-1:0] paused_q;
  logic  [NUM_PORT_DROPS-1:0] drop_q;
  logic                       snap_q;

  // Live counters
  half_t                      class_lo_q   [         NUM_TC] [NUM_CLASS_STATS];
  half_t                      class_hi_q   [         NUM_TC] [NUM_CLASS_STATS];
  logic                       class_carry_q[         NUM_TC] [NUM_CLASS_STATS];
  half_t                      class_hi_d   [         NUM_TC] [NUM_CLASS_STATS];
  half_t                      drop_lo_q    [ NUM_PORT_DROPS];
  half_t                      drop_hi_q    [ NUM_PORT_DROPS];
  logic                       drop_carry_q [ NUM_PORT_DROPS];
  half_t                      drop_hi_d    [ NUM_PORT_DROPS];

  // Snapshot bank
  logic  [         CNT_W-1:0] class_snap_q [         NUM_TC] [NUM_CLASS_STATS];
  logic  [         CNT_W-1:0] drop_snap_q  [ NUM_PORT_DROPS];

  // Shared low-word adders, one per class statistic since each carries one class per cycle
  half_t                      class_low_sel[NUM_CLASS_STATS];
  logic  [          HALF_W:0] class_sum    [NUM_CLASS_STATS];

  // Input register. The class is decoded to one-hot here, so the low-word select below is an
  // AND-OR and the write enables come straight from flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_CLASS_STATS; i++) begin
        inc_hit_q[i] <= '0;
        inc_amount_q[i] <= '0;
      end
      paused_q <= '0;
      drop_q   <= '0;
      snap_q   <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_CLASS_STATS; i++) begin
        for (int c = 0; c < NUM_TC; c++) begin
          inc_hit_q[i][c] <= class_inc_i[i].valid && (class_inc_i[i].tc == TC_W'(c));
        end
        inc_amount_q[i] <= class_inc_i[i].amount;
      end
      paused_q <= paused_i;
      drop_q   <= port_drop_i;
      snap_q   <= snap_i;
    end
  end

  // Low-word sums and high-word carries
  always_comb begin
    for (int i = 0; i < NUM_CLASS_STATS; i++) begin
      class_low_sel[i] = '0;
      for (int c = 0; c < NUM_TC; c++) begin
        class_low_sel[i] |= inc_hit_q[i][c] ? class_lo_q[c][i] : '0;
      end
      if (i == SC_PAUSED_CYCLES) begin
        class_sum[i] = '0;
      end else begin
        class_sum[i] = {1'b0, class_low_sel[i]} + (HALF_W + 1)'(inc_amount_q[i]);
      end
      for (int c = 0; c < NUM_TC; c++) begin
        class_hi_d[c][i] = class_hi_q[c][i] + HALF_W'(class_carry_q[c][i]);
      end
    end
    for (int k = 0; k < NUM_PORT_DROPS; k++) begin
      drop_hi_d[k] = drop_hi_q[k] + HALF_W'(drop_carry_q[k]);
    end
  end

  // Class counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_TC; c++) begin
        for (int i = 0; i < NUM_CLASS_STATS; i++) begin
          class_lo_q[c][i] <= '0;
          class_hi_q[c][i] <= '0;
          class_carry_q[c][i] <= 1'b0;
        end
      end
    end else begin
      for (int c = 0; c < NUM_TC; c++) begin
        for (int i = 0; i < NUM_CLASS_STATS; i++) begin
          class_hi_q[c][i] <= class_hi_d[c][i];
          if (i == SC_PAUSED_CYCLES) begin
            {class_carry_q[c][i], class_lo_q[c][i]} <=
                {1'b0, class_lo_q[c][i]} + (HALF_W + 1)'(paused_q[c]);
          end else if (inc_hit_q[i][c]) begin
            {class_carry_q[c][i], class_lo_q[c][i]} <= class_sum[i];
          end else begin
            class_carry_q[c][i] <= 1'b0;
          end
        end
      end
    end
  end

  // Port drop counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NUM_PORT_DROPS; k++) begin
        drop_lo_q[k] <= '0;
        drop_hi_q[k] <= '0;
        drop_carry_q[k] <= 1'b0;
      end
    end else begin
      for (int k = 0; k < NUM_PORT_DROPS; k++) begin
        drop_hi_q[k] <= drop_hi_d[k];
        {drop_carry_q[k], drop_lo_q[k]} <= {1'b0, drop_lo_q[k]} + (HALF_W + 1)'(drop_q[k]);
      end
    end
  end

  // Snapshot bank. The high word takes the carry that is still on its way, which is the
  // same sum the live high word gets at this edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_TC; c++) begin
        for (int i = 0; i < NUM_CLASS_STATS; i++) begin
          class_snap_q[c][i] <= '0;
        end
      end
      for (int k = 0; k < NUM_PORT_DROPS; k++) begin
        drop_snap_q[k] <= '0;
      end
    end else if (snap_q) begin
      for (int c = 0; c < NUM_TC; c++) begin
        for (int i = 0; i < NUM_CLASS_STATS; i++) begin
          class_snap_q[c][i] <= {class_hi_d[c][i], class_lo_q[c][i]};
        end
      end
      for (int k = 0; k < NUM_PORT_DROPS; k++) begin
        drop_snap_q[k] <= {drop_hi_d[k], drop_lo_q[k]};
      end
    end
  end

  // Read port, bit 7 selects the port drops
  logic [   TC_W-1:0] rd_class;
  logic [STAT_IDX_W-1:0] rd_index;
  logic [  CNT_W-1:0] rd_value;

  assign rd_class = rd_addr_i[6:4];
  assign rd_index = rd_addr_i[3:0];

  // Both tables padded with zeros to the reach of the index, so that no read goes past the end
  logic [CNT_W-1:0] drop_rd [2**STAT_IDX_W];
  logic [CNT_W-1:0] class_rd[2**STAT_IDX_W];

  always_comb begin
    drop_rd  = '{default: '0};
    class_rd = '{default: '0};
    for (int k = 0; k < NUM_PORT_DROPS; k++) begin
      drop_rd[k] = drop_snap_q[k];
    end
    for (int i = 0; i < NUM_CLASS_STATS; i++) begin
      class_rd[i] = class_snap_q[rd_class][i];
    end
    rd_value = '0;
    if (rd_addr_i[7]) begin
      if (rd_index < STAT_IDX_W'(NUM_PORT_DROPS)) begin
        rd_value = drop_rd[rd_index];
      end
    end else if (rd_index < STAT_IDX_W'(NUM_CLASS_STATS)) begin
      rd_value = class_rd[rd_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_o <= '0;
    end else if (rd_en_i) begin
      rd_data_o <= rd_value;
    end
  end

  // Checks
`ifndef SYNTHESIS
  property p_paused_by_vector;
    @(posedge clk_i) disable iff (!rst_ni) !class_inc_i[SC_PAUSED_CYCLES].valid;
  endproperty
  assert property (p_paused_by_vector)
  else $error("vg_stats: paused cycles are counted from paused_i, not an increment");

  logic [NUM_CLASS_STATS-1:0] inc_valid;

  always_comb begin
    for (int i = 0; i < NUM_CLASS_STATS; i++) begin
      inc_valid[i] = class_inc_i[i].valid;
    end
  end

  property p_inc_known;
    @(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {inc_valid, paused_i, port_drop_i, snap_i}
    );
  endproperty
  assert property (p_inc_known)
  else $error("vg_stats: unknown increment or snapshot");

  property p_rd_addr;
    @(posedge clk_i) disable iff (!rst_ni)
      rd_en_i |-> (rd_addr_i[7] ? (rd_index < STAT_IDX_W'(NUM_PORT_DROPS)) && (rd_addr_i[6:4] == '0) :
                                  (rd_index < STAT_IDX_W'(NUM_CLASS_STATS)));
  endproperty
  assert property (p_rd_addr)
  else $error("vg_stats: read outside the counter map");
`endif

  // Nothing here is sized by the configuration
  logic unused_cfg;
  assign unused_cfg = ^CFG;

endmodule
