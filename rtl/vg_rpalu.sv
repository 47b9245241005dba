// Fixed-point DCQCN update for one reaction-point event per cycle, on Rc and Rt with their 8
// fraction bits (32-bit R and T). A CNP cuts R by alpha/2 and raises alpha, a K expiry decays
// alpha, and a T expiry or byte event bumps its stage counter and moves R halfway towards a target
// that grows once the counters pass F. We split R x alpha into 16-bit partial products and keep the
// hyper-increase product in its own stage, so every stage holds at most one multiply.
module vg_rpalu
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type rpalu_in_t = vg_rpalu_in_t,
    parameter type rpalu_out_t = vg_rpalu_out_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       in_valid_i,
    input  rpalu_in_t  in_i,
    output logic       out_valid_o,
    output rpalu_out_t out_o
);

  // Operand splits and result widths
  localparam int unsigned FULL_W = RATE_W + RATE_FRAC_W;
  localparam int unsigned PART_W = 16;
  localparam int unsigned RATE_HI_W = FULL_W - PART_W;
  localparam int unsigned ALPHA_HI_W = ALPHA_W - PART_W;
  localparam int unsigned PROD_W = FULL_W + ALPHA_W;
  localparam int unsigned CUT_SHIFT = ALPHA_FRAC_W + 1;
  localparam logic [PROD_W-1:0] CUT_HALF = PROD_W'(1) << (CUT_SHIFT - 1);
  localparam int unsigned STEP_W = STAGE_W + RATE_W;
  localparam int unsigned STEP_FULL_W = STEP_W + RATE_FRAC_W;
  localparam int unsigned SUM_W = STEP_FULL_W + 2;
  localparam int unsigned CMP_W = SUM_W + 1;
  localparam logic [STAGE_W-1:0] STAGE_MAX = '1;

  typedef struct packed {
    logic cnp;
    logic increase;
    logic [2*PART_W-1:0] partial_low;
    logic [PART_W+ALPHA_HI_W-1:0] partial_alpha_high;
    logic [RATE_HI_W+PART_W-1:0] partial_rate_high;
    logic [RATE_HI_W+ALPHA_HI_W-1:0] partial_high;
    logic [FULL_W-1:0] rate;
    logic [FULL_W-1:0] target;
    logic [ALPHA_W-1:0] alpha;
    logic [STAGE_W-1:0] tstage;
    logic [STAGE_W-1:0] bstage;
    logic inc_flag;
    logic [STAGE_W-1:0] hai_steps;
    logic hyper;
    logic additive;
    logic [RATE_W-1:0] r_ai;
    logic [RATE_W-1:0] r_hai;
    logic [FULL_W-1:0] min_full;
    logic [FULL_W-1:0] max_full;
    logic bounds_inverted;
    logic [FULL_W:0] capped_sum;
  } stage1_t;

  typedef struct packed {
    logic cnp;
    logic increase;
    logic [FULL_W-1:0] cut;
    logic [FULL_W-1:0] rate;
    logic [FULL_W-1:0] target;
    logic [ALPHA_W-1:0] alpha;
    logic [STAGE_W-1:0] tstage;
    logic [STAGE_W-1:0] bstage;
    logic inc_flag;
    logic [STEP_W-1:0] step;
    logic clamp_target;
    logic [FULL_W-1:0] min_full;
    logic [FULL_W-1:0] max_full;
    logic bounds_inverted;
    logic [FULL_W-1:0] capped_rate;
  } stage2_t;

  logic valid_q1;
  logic valid_q2;
  stage1_t stage1_d;
  stage1_t stage1_q;
  stage2_t stage2_d;
  stage2_t stage2_q;
  rpalu_out_t out_d;

  // Stage 1: partial products, alpha, stage counters

  logic [FULL_W-1:0] rate_in;
  logic [FULL_W-1:0] target_in;
  logic [RATE_HI_W-1:0] rate_high;
  logic [PART_W-1:0] rate_low;
  logic [ALPHA_HI_W-1:0] alpha_high;
  logic [PART_W-1:0] alpha_low;
  logic [ALPHA_W-1:0] alpha_shifted;
  logic [ALPHA_W-1:0] alpha_lost_mask;
  logic alpha_lost;
  logic [ALPHA_W-1:0] alpha_decayed;
  logic [ALPHA_W:0] alpha_raised_sum;
  logic [ALPHA_W-1:0] alpha_raised;
  logic increase;
  logic [STAGE_W-1:0] tstage_next;
  logic [STAGE_W-1:0] bstage_next;
  logic [STAGE_W-1:0] stage_high;
  logic [STAGE_W-1:0] stage_low;
  logic fast_recovery;
  logic hyper;

  assign rate_in = {in_i.rc, in_i.rc_frac};
  assign target_in = {in_i.rt, in_i.rt_frac};
  assign rate_high = rate_in[FULL_W-1:PART_W];
  assign rate_low = rate_in[PART_W-1:0];
  assign alpha_high = in_i.alpha[ALPHA_W-1:PART_W];
  assign alpha_low = in_i.alpha[PART_W-1:0];

  // Alpha after a CNP and after a K expiry
  assign alpha_shifted = in_i.alpha >> in_i.prm.g_shift;

  // The K decrement rounds up, so one more is taken off when any bit was shifted out.
  assign alpha_lost_mask = ~({ALPHA_W{1'b1}} << in_i.prm.g_shift);
  assign alpha_lost = |(in_i.alpha & alpha_lost_mask);
  assign alpha_decayed = in_i.alpha - alpha_shifted - ALPHA_W'(alpha_lost);
  assign alpha_raised_sum = {1'b0, in_i.alpha} - {1'b0, alpha_shifted} +
      {1'b0, ALPHA_ONE >> in_i.prm.g_shift};
  assign alpha_raised = (alpha_raised_sum > {1'b0, ALPHA_ONE}) ?
      ALPHA_ONE : alpha_raised_sum[ALPHA_W-1:0];

  // Stage counters and increase kind
  assign increase = in_i.op.inc_timer | in_i.op.inc_byte;
  assign tstage_next = (in_i.op.inc_timer && in_i.tstage != STAGE_MAX) ?
      in_i.tstage + 1'b1 : in_i.tstage;
  assign bstage_next = (in_i.op.inc_byte && in_i.bstage != STAGE_MAX) ?
      in_i.bstage + 1'b1 : in_i.bstage;
  assign stage_high = (tstage_next > bstage_next) ? tstage_next : bstage_next;
  assign stage_low = (tstage_next > bstage_next) ? bstage_next : tstage_next;
  assign fast_recovery = stage_high <= in_i.prm.f_rounds;
  assign hyper = in_i.prm.hai_en && stage_low > in_i.prm.f_rounds;

  always_comb begin
    stage1_d = '0;
    stage1_d.cnp = in_i.op.cnp;
    stage1_d.increase = !in_i.op.cnp && increase;

    stage1_d.partial_low = rate_low * alpha_low;
    stage1_d.partial_alpha_high = rate_low * alpha_high;
    stage1_d.partial_rate_high = rate_high * alpha_low;
    stage1_d.partial_high = rate_high * alpha_high;

    stage1_d.rate = rate_in;
    stage1_d.target = target_in;
    stage1_d.alpha = in_i.alpha;
    stage1_d.tstage = tstage_next;
    stage1_d.bstage = bstage_next;
    stage1_d.inc_flag = in_i.inc_flag;
    if (in_i.op.cnp) begin
      if (in_i.prm.tgt_clamp || in_i.inc_flag) begin
        stage1_d.target = rate_in;
      end
      stage1_d.alpha = alpha_raised;
      stage1_d.tstage = '0;
      stage1_d.bstage = '0;
      stage1_d.inc_flag = 1'b0;
    end else begin
      if (in_i.op.alpha_decay) begin
        stage1_d.alpha = alpha_decayed;
      end
      if (increase) begin
        stage1_d.inc_flag = 1'b1;
      end
    end

    stage1_d.hai_steps = stage_low - in_i.prm.f_rounds;
    stage1_d.hyper = hyper;
    stage1_d.additive = !fast_recovery && !hyper;
    stage1_d.r_ai = in_i.prm.r_ai;
    stage1_d.r_hai = in_i.prm.r_hai;
    // Bounds in units of R and T
    stage1_d.min_full = {in_i.prm.min_rate, RATE_FRAC_W'(0)};
    stage1_d.max_full = {in_i.prm.max_rate, RATE_FRAC_W'(0)};
    stage1_d.bounds_inverted = in_i.prm.min_rate > in_i.prm.max_rate;
    stage1_d.capped_sum = (FULL_W + 1)'(stage1_d.max_full) + (FULL_W + 1)'(rate_in) + 1'b1;
  end

  // Stage 2: rate cut, increase step, R for a target capped at max_rate

  logic [PROD_W-1:0] product;
  logic [STEP_W-1:0] hai_step;
  logic [FULL_W-1:0] capped_avg;
  logic [FULL_W-1:0] capped_floor;

  // The half for rounding the cut to nearest goes into the same sum as the partial products
  assign product = PROD_W'(stage1_q.partial_low) +
      (PROD_W'(stage1_q.partial_alpha_high) << PART_W) +
      (PROD_W'(stage1_q.partial_rate_high) << PART_W) +
      (PROD_W'(stage1_q.partial_high) << (2 * PART_W)) + CUT_HALF;
  assign hai_step = stage1_q.hai_steps * stage1_q.r_hai;

  assign capped_avg = stage1_q.capped_sum[FULL_W:1];
  assign capped_floor = (capped_avg < stage1_q.min_full) ? stage1_q.min_full : capped_avg;

  always_comb begin
    stage2_d = '0;
    stage2_d.cnp = stage1_q.cnp;
    stage2_d.increase = stage1_q.increase;
    stage2_d.cut = product[PROD_W-1:CUT_SHIFT];
    stage2_d.rate = stage1_q.rate;
    stage2_d.target = stage1_q.target;
    stage2_d.alpha = stage1_q.alpha;
    stage2_d.tstage = stage1_q.tstage;
    stage2_d.bstage = stage1_q.bstage;
    stage2_d.inc_flag = stage1_q.inc_flag;
    if (stage1_q.hyper) begin
      stage2_d.step = hai_step;
    end else if (stage1_q.additive) begin
      stage2_d.step = STEP_W'(stage1_q.r_ai);
    end
    stage2_d.clamp_target = stage1_q.hyper || stage1_q.additive;
    stage2_d.min_full = stage1_q.min_full;
    stage2_d.max_full = stage1_q.max_full;
    stage2_d.bounds_inverted = stage1_q.bounds_inverted;
    stage2_d.capped_rate = (capped_floor > stage1_q.max_full) ? stage1_q.max_full : capped_floor;
  end

  // Stage 3: new target and rates, clamps

  logic [FULL_W-1:0] rate_cut;
  logic [FULL_W-1:0] rate_after_cnp;
  logic [STEP_FULL_W-1:0] step_full;
  logic [STEP_FULL_W:0] target_sum;
  logic [SUM_W-1:0] avg_sum;
  logic signed [CMP_W-1:0] target_excess;
  logic signed [CMP_W-1:0] avg_below_min;
  logic signed [CMP_W-1:0] avg_above_max;
  logic target_capped;
  logic [FULL_W-1:0] target;
  logic [FULL_W-1:0] rate_after_increase;
  logic [FULL_W-1:0] rate_out;
  logic [FULL_W-1:0] target_out;

  // Alpha is below 2.0, so the rounded cut is at most R and the difference never wraps.
  assign rate_cut = stage2_q.rate - stage2_q.cut;
  assign rate_after_cnp = (rate_cut < stage2_q.min_full) ? stage2_q.min_full : rate_cut;

  assign step_full = {stage2_q.step, RATE_FRAC_W'(0)};
  assign target_sum = (STEP_FULL_W + 1)'(stage2_q.target) + (STEP_FULL_W + 1)'(step_full);
  assign avg_sum = SUM_W'(stage2_q.target) + SUM_W'(step_full) + SUM_W'(stage2_q.rate) + 1'b1;

  // Clamp tests compare the doubled sum against the doubled bounds with adders of their own, so
  // they run beside the averaging add instead of after it.
  assign target_excess = CMP_W'(stage2_q.target) + CMP_W'(step_full) -
      CMP_W'(stage2_q.max_full) - 1'b1;
  assign avg_below_min = CMP_W'(stage2_q.target) + CMP_W'(step_full) + CMP_W'(stage2_q.rate) +
      1'b1 - (CMP_W'(stage2_q.min_full) << 1);
  assign avg_above_max = CMP_W'(stage2_q.target) + CMP_W'(step_full) + CMP_W'(stage2_q.rate) -
      (CMP_W'(stage2_q.max_full) << 1) - 1'b1;

  assign target_capped = stage2_q.clamp_target && target_excess >= 0;
  assign target = target_capped ? stage2_q.max_full : target_sum[FULL_W-1:0];

  always_comb begin
    if (target_capped) begin
      rate_after_increase = stage2_q.capped_rate;
    end else if (stage2_q.bounds_inverted || avg_above_max >= 0) begin
      rate_after_increase = stage2_q.max_full;
    end else if (avg_below_min < 0) begin
      rate_after_increase = stage2_q.min_full;
    end else begin
      rate_after_increase = avg_sum[FULL_W:1];
    end
  end

  always_comb begin
    rate_out   = stage2_q.rate;
    target_out = stage2_q.target;
    if (stage2_q.cnp) begin
      rate_out = rate_after_cnp;
    end else if (stage2_q.increase) begin
      rate_out   = rate_after_increase;
      target_out = target;
    end

    out_d = '0;
    {out_d.rc, out_d.rc_frac} = rate_out;
    {out_d.rt, out_d.rt_frac} = target_out;
    out_d.alpha = stage2_q.alpha;
    out_d.tstage = stage2_q.tstage;
    out_d.bstage = stage2_q.bstage;
    out_d.inc_flag = stage2_q.inc_flag;
    out_d.rate_changed = out_d.rc != stage2_q.rate[FULL_W-1:RATE_FRAC_W];
  end

  // Pipeline registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      valid_q1 <= in_valid_i;
      valid_q2 <= valid_q1;
      out_valid_o <= valid_q2;
    end
  end

  always_ff @(posedge clk_i) begin
    stage1_q <= stage1_d;
    stage2_q <= stage2_d;
    out_o <= out_d;
  end

  // Fields that the datapath does not use
  logic unused_prm;
  assign unused_prm = ^{
      in_i.prm.mode,
      in_i.prm.rp_en,
      in_i.prm.np_en,
      in_i.prm.k_us,
      in_i.prm.t_us,
      in_i.prm.b_bytes,
      in_i.prm.static_rate,
      in_i.prm.n_ns,
      in_i.prm.allowance_ns,
      in_i.prm.weight,
      product[CUT_SHIFT-1:0],
      target_sum[STEP_FULL_W:FULL_W],
      avg_sum[0],
      avg_sum[SUM_W-1:FULL_W+1],
      stage1_q.capped_sum[0]
  };

`ifndef SYNTHESIS
  // The event pipeline never merges a CNP with a timer or byte operation
  property p_cnp_alone;
    @(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_i.op.cnp |-> !(in_i.op.alpha_decay || in_i.op.inc_timer || in_i.op.inc_byte);
  endproperty
  assert property (p_cnp_alone)
  else $error("vg_rpalu: CNP combined with another operation");

  property p_alpha_bound;
    @(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_i.alpha <= ALPHA_ONE |-> ##RPALU_LAT out_o.alpha <= ALPHA_ONE;
  endproperty
  assert property (p_alpha_bound)
  else $error("vg_rpalu: alpha above 1.0");

  property p_latency;
    @(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##RPALU_LAT out_valid_o;
  endproperty
  assert property (p_latency)
  else $error("vg_rpalu: result missing after RPALU_LAT cycles");

  property p_valid_known;
    @(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        out_valid_o
    );
  endproperty
  assert property (p_valid_known)
  else $error("vg_rpalu: unknown valid");

  property p_out_known;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(
        out_o
    );
  endproperty
  assert property (p_out_known)
  else $error("vg_rpalu: unknown result");
`endif

endmodule
