// Pipelined reciprocal that turns a rate into its per-byte interval of 256,000 / rate ns. We
// normalize the rate, take a seed of its inverse from a table, refine it with one Newton step
// scaled by 1,000, and then correct the truncated quotient by one LSB using the low bits of a
// check product, so the mantissa is the quotient rounded to nearest.
module vg_recip
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type rate_upd_t = vg_rate_upd_t,
    parameter type ivl_upd_t = vg_ivl_upd_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Rate updates from the event pipeline, ahead of static conversions
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  rate_upd_t in_i,
    input  logic      static_valid_i,
    output logic      static_ready_o,
    input  rate_upd_t static_i,

    // Intervals to the pacer, always accepted
    output logic     out_valid_o,
    output ivl_upd_t out_o
);

  `include "vg_recip_table.svh"

  // Fixed-point layout
  localparam int unsigned SHIFT_W = $clog2(RATE_W);
  localparam int unsigned PART_W = 16;
  localparam int unsigned NORMALIZED_HI_W = RATE_W - PART_W;
  localparam int unsigned SEED_PROD_W = RATE_W + RECIP_SEED_W;
  localparam int unsigned ONE_POS = RATE_W - 1 + RECIP_SEED_W;
  localparam int unsigned ERR_LSB = 13;
  localparam int unsigned ERR_W = 15;
  localparam int unsigned SCALED_W = RECIP_SEED_W + 10;
  localparam int unsigned SCALED_HI_W = SCALED_W - PART_W;
  localparam int unsigned NEWTON_FRAC_W = ONE_POS - ERR_LSB;
  localparam int unsigned QUOT_W = SCALED_W + NEWTON_FRAC_W + 1;
  localparam int unsigned QUOT_LSB = 27;
  localparam int unsigned CHECK_W = RATE_W + 2;
  localparam int unsigned CROSS_W = CHECK_W - PART_W;
  localparam int unsigned LATENCY = 8;
  localparam logic [SEED_PROD_W:0] NEWTON_ONE = (SEED_PROD_W + 1)'(1) << ONE_POS;

  // Normalized rates above this give a quotient under 2^15 at the 2^21 scale and take 2^22
  localparam logic [RATE_W-1:0] NORMALIZED_SPLIT = RATE_W'(16_384_000);
  localparam logic [IVL_EXP_W-1:0] EXP_OFFSET = IVL_EXP_W'(19);
  localparam logic [IVL_MANT_W-1:0] MANT_ONE = IVL_MANT_W'(1) << (IVL_MANT_W - 1);

  logic [LATENCY-1:0] valid_q;
  ivl_upd_t tag_d;
  ivl_upd_t tag_q[1:7];

  // Stage 1: input select and normalization

  rate_upd_t update;
  logic [RATE_W-1:0] rate;
  logic [SHIFT_W-1:0] lead_zeros;
  logic [RATE_W-1:0] normalized_d;
  logic [RATE_W-1:0] normalized_q[1:6];
  logic [SHIFT_W-1:0] lead_zeros_q;

  assign in_ready_o = 1'b1;
  assign static_ready_o = !in_valid_i;
  assign update = in_valid_i ? in_i : static_i;

  // A rate of zero is converted as one LSB
  assign rate = (update.rate == '0) ? RATE_W'(1) : update.rate;

  always_comb begin
    lead_zeros = '0;
    for (int i = 0; i < RATE_W; i++) begin
      if (rate[i]) begin
        lead_zeros = SHIFT_W'(RATE_W - 1 - i);
      end
    end
  end

  assign normalized_d = rate << lead_zeros;

  always_comb begin
    tag_d = '0;
    tag_d.op = update.op;
    tag_d.qpn = update.qpn;
    tag_d.tc = update.tc;
    tag_d.gen = update.gen;
  end

  // Stage 2: seed lookup and exponent

  logic [RECIP_SEED_W-1:0] seed_d;
  logic [RECIP_SEED_W-1:0] seed_q;
  logic upper_d;
  logic upper_q[2:5];
  logic [IVL_EXP_W-1:0] exp_d;
  logic [IVL_EXP_W-1:0] exp_q[2:7];

  assign seed_d  = recip_seed(normalized_q[1][RATE_W-2-:RECIP_INDEX_W]);
  assign upper_d = normalized_q[1] > NORMALIZED_SPLIT;
  assign exp_d   = EXP_OFFSET + IVL_EXP_W'(lead_zeros_q) - IVL_EXP_W'(upper_d);

  // Stage 3: rate x seed partial products, seed x 1,000

  logic [PART_W+RECIP_SEED_W-1:0] seed_prod_low_d;
  logic [NORMALIZED_HI_W+RECIP_SEED_W-1:0] seed_prod_high_d;
  logic [PART_W+RECIP_SEED_W-1:0] seed_prod_low_q;
  logic [NORMALIZED_HI_W+RECIP_SEED_W-1:0] seed_prod_high_q;
  logic [SCALED_W-1:0] scaled_d;
  logic [SCALED_W-1:0] scaled_q[3:5];

  assign seed_prod_low_d = normalized_q[2][PART_W-1:0] * seed_q;
  assign seed_prod_high_d = normalized_q[2][RATE_W-1:PART_W] * seed_q;

  // 1,000 = 1,024 - 16 - 8
  assign scaled_d = (SCALED_W'(seed_q) << 10) - (SCALED_W'(seed_q) << 4) - (SCALED_W'(seed_q) << 3);

  // Stage 4: Newton error term 1 - m x seed

  logic signed [ERR_W-1:0] newton_err_d;
  logic signed [ERR_W-1:0] newton_err_q;

  assign newton_err_d = ERR_W'(signed'(NEWTON_ONE - (SEED_PROD_W + 1)'(seed_prod_low_q) -
      ((SEED_PROD_W + 1)'(seed_prod_high_q) << PART_W)) >>> ERR_LSB);

  // Stage 5: scaled seed x error partial products

  logic signed [PART_W+ERR_W:0] correction_low_d;
  logic signed [SCALED_HI_W+ERR_W:0] correction_high_d;
  logic signed [PART_W+ERR_W:0] correction_low_q;
  logic signed [SCALED_HI_W+ERR_W:0] correction_high_q;

  assign correction_low_d  = signed'({1'b0, scaled_q[4][PART_W-1:0]}) * newton_err_q;
  assign correction_high_d = signed'({1'b0, scaled_q[4][SCALED_W-1:PART_W]}) * newton_err_q;

  // Stage 6: refined quotient, truncated to the mantissa

  logic signed [QUOT_W-1:0] quotient;
  logic [IVL_MANT_W-1:0] truncated_d;
  logic [IVL_MANT_W-1:0] truncated_q[6:7];

  assign quotient = (QUOT_W'(signed'({1'b0, scaled_q[5]})) <<< NEWTON_FRAC_W) +
      QUOT_W'(correction_low_q) + (QUOT_W'(correction_high_q) <<< PART_W);

  // The refined quotient stays below 2^16 at either scale for every rate, so 16 bits are enough.
  assign truncated_d = upper_q[5] ? quotient[QUOT_LSB+:IVL_MANT_W] : quotient[QUOT_LSB+1+:IVL_MANT_W];

  // Stage 7: check product (2 x trunc + 1) x rate, low bits only

  logic [IVL_MANT_W:0] check_mult;
  logic [ CHECK_W-1:0] check_low_d;
  logic [ CHECK_W-1:0] check_low_q;
  logic [ CROSS_W-1:0] check_cross_d;
  logic [ CROSS_W-1:0] check_cross_q;

  assign check_mult = {truncated_q[6], 1'b1};
  assign check_low_d = CHECK_W'(check_mult[PART_W-1:0]) * CHECK_W'(normalized_q[6][PART_W-1:0]);
  assign check_cross_d = CROSS_W'(check_mult[CROSS_W-1:0]) * CROSS_W'(normalized_q[6][RATE_W-1:PART_W]) +
      (check_mult[PART_W] ? normalized_q[6][CROSS_W-1:0] : '0);

  // Stage 8: round to nearest, renormalize

  logic [CHECK_W-1:0] check;
  logic [IVL_MANT_W:0] rounded;
  ivl_upd_t out_d;

  // The refined quotient is within half an LSB of the exact one, so the mantissa is trunc or
  // trunc + 1, and it is trunc + 1 when (2 trunc + 1) x rate is below 2 x 256,000 x 2^p. That
  // constant is a multiple of 2^26 and the difference is smaller than 2^25, so bit 25 of the
  // product alone decides.
  assign check   = check_low_q + {check_cross_q, PART_W'(0)};
  assign rounded = {1'b0, truncated_q[7]} + (IVL_MANT_W + 1)'(check[CHECK_W-1]);

  always_comb begin
    out_d = tag_q[7];
    out_d.ivl.mant = rounded[IVL_MANT_W-1:0];
    out_d.ivl.exp = exp_q[7];
    if (rounded[IVL_MANT_W]) begin
      out_d.ivl.mant = MANT_ONE;
      out_d.ivl.exp  = exp_q[7] + 1'b1;
    end
  end

  // Pipeline registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid_i || static_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[1] <= tag_d;
    for (int i = 2; i < LATENCY; i++) begin
      tag_q[i] <= tag_q[i-1];
    end
    normalized_q[1] <= normalized_d;
    for (int i = 2; i < 7; i++) begin
      normalized_q[i] <= normalized_q[i-1];
    end
    lead_zeros_q <= lead_zeros;

    seed_q <= seed_d;
    upper_q[2] <= upper_d;
    for (int i = 3; i < 6; i++) begin
      upper_q[i] <= upper_q[i-1];
    end
    exp_q[2] <= exp_d;
    for (int i = 3; i < 8; i++) begin
      exp_q[i] <= exp_q[i-1];
    end

    seed_prod_low_q <= seed_prod_low_d;
    seed_prod_high_q <= seed_prod_high_d;
    scaled_q[3] <= scaled_d;
    scaled_q[4] <= scaled_q[3];
    scaled_q[5] <= scaled_q[4];

    newton_err_q <= newton_err_d;

    correction_low_q <= correction_low_d;
    correction_high_q <= correction_high_d;

    truncated_q[6] <= truncated_d;
    truncated_q[7] <= truncated_q[6];

    check_low_q <= check_low_d;
    check_cross_q <= check_cross_d;

    out_o <= out_d;
  end

  assign out_valid_o = valid_q[LATENCY-1];

  // Bits that the datapath does not use
  logic unused_quotient;
  assign unused_quotient = ^{quotient[QUOT_W-1], quotient[QUOT_LSB-1:0]};

`ifndef SYNTHESIS
  property p_static_yields;
    @(posedge clk_i) disable iff (!rst_ni) static_ready_o == !in_valid_i;
  endproperty
  assert property (p_static_yields)
  else $error("vg_recip: static port not held off by a rate update");

  property p_latency;
    @(posedge clk_i) disable iff (!rst_ni) in_valid_i || static_valid_i |-> ##LATENCY out_valid_o;
  endproperty
  assert property (p_latency)
  else $error("vg_recip: result missing after LATENCY cycles");

  property p_normalized;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_o.ivl.mant[IVL_MANT_W-1];
  endproperty
  assert property (p_normalized)
  else $error("vg_recip: mantissa not normalized");

  property p_out_known;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(
        out_o
    );
  endproperty
  assert property (p_out_known)
  else $error("vg_recip: unknown output");

  property p_valid_known;
    @(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        out_valid_o
    );
  endproperty
  assert property (p_valid_known)
  else $error("vg_recip: unknown valid");
`endif

endmodule
