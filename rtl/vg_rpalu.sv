// Fixed-point DCQCN update for one reaction-point event per cycle, on Rc and Rt with their 8
// fraction bits (32-bit R and T). A CNP cuts R by alpha/2 and raises alpha, a K expiry decays
// alpha, and a T expiry or byte event bumps its stage counter and moves R halfway towards a target
// that grows once the counters pass F. Stage 1 only forms small partial products and shifts,
// stage 2 sums them and prepares every operand the increase needs, and stage 3 is one add deep,
// so the same-QP recurrence closes in three cycles with margin.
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
  localparam int unsigned RATE_SLICE_W = 16;
  localparam int unsigned RATE_SLICES = FULL_W / RATE_SLICE_W;
  localparam int unsigned ALPHA_SLICE_W = 4;
  localparam int unsigned ALPHA_SLICES = (ALPHA_W + ALPHA_SLICE_W - 1) / ALPHA_SLICE_W;
  localparam int unsigned PART_W = RATE_SLICE_W + ALPHA_SLICE_W;
  localparam int unsigned PROD_W = FULL_W + ALPHA_W;
  localparam int unsigned CUT_SHIFT = ALPHA_FRAC_W + 1;
  localparam logic [PROD_W-1:0] CUT_ROUND = (PROD_W'(1) << (CUT_SHIFT - 1)) - PROD_W'(1);
  localparam int unsigned STEP_W = STAGE_W + RATE_W;
  localparam int unsigned HAI_SPLIT = STAGE_W / 2;
  localparam int unsigned HAI_PART_W = HAI_SPLIT + RATE_W;
  localparam int unsigned HAI_DIGIT_W = 2;
  localparam int unsigned HAI_MULTIPLE_W = RATE_W + HAI_DIGIT_W;
  localparam int unsigned STEP_FULL_W = STEP_W + RATE_FRAC_W;
  localparam int unsigned SUM_W = STEP_FULL_W + 2;
  localparam int unsigned CMP_W = SUM_W + 1;
  localparam logic [STAGE_W-1:0] STAGE_MAX = '1;

  typedef struct packed {
    logic cnp;
    logic alpha_decay;
    logic increase;
    logic [RATE_SLICES-1:0][ALPHA_SLICES-1:0][PART_W-1:0] partial;
    logic [FULL_W-1:0] rate;
    logic [FULL_W-1:0] target;
    logic [ALPHA_W-1:0] alpha;
    logic [ALPHA_W-1:0] alpha_shifted;
    logic [ALPHA_W-1:0] one_shifted;
    logic alpha_lost;
    logic [STAGE_W-1:0] tstage;
    logic [STAGE_W-1:0] bstage;
    logic inc_flag;
    logic [STAGE_W-1:0] hai_steps;
    logic hyper;
    logic additive;
    logic [RATE_W-1:0] r_ai;
    logic [RATE_W-1:0] r_hai;
    logic [HAI_MULTIPLE_W-1:0] r_hai_triple;
    logic [FULL_W-1:0] min_full;
    logic [FULL_W-1:0] max_full;
    logic bounds_inverted;
    logic [FULL_W:0] capped_sum;
  } stage1_t;

  typedef struct packed {
    logic cnp;
    logic increase;
    logic [FULL_W-1:0] rate_cut;
    logic [FULL_W-1:0] rate;
    logic [FULL_W-1:0] target;
    logic [ALPHA_W-1:0] alpha;
    logic [STAGE_W-1:0] tstage;
    logic [STAGE_W-1:0] bstage;
    logic inc_flag;
    logic [HAI_PART_W-1:0] step_low;
    logic [HAI_PART_W-1:0] step_high;
    logic clamp_target;
    logic [FULL_W-1:0] min_full;
    logic [FULL_W-1:0] max_full;
    logic bounds_inverted;
    logic [FULL_W-1:0] capped_rate;
    logic [SUM_W-1:0] avg_base;
    logic [CMP_W-1:0] excess_base;
    logic [CMP_W-1:0] below_min_base;
    logic [CMP_W-1:0] above_max_base;
  } stage2_t;

  logic valid_q1;
  logic valid_q2;
  stage1_t stage1_d;
  stage1_t stage1_q;
  stage2_t stage2_d;
  stage2_t stage2_q;
  rpalu_out_t out_d;

  // Stage 1: partial products, alpha shifts, stage counters

  logic [FULL_W-1:0] rate_in;
  logic [FULL_W-1:0] target_in;
  logic [ALPHA_W-1:0] alpha_inv;
  logic [ALPHA_SLICES-1:0][ALPHA_SLICE_W-1:0] alpha_slice;
  logic [ALPHA_W-1:0] alpha_lost_mask;
  logic increase;
  logic [STAGE_W-1:0] tstage_inc;
  logic [STAGE_W-1:0] bstage_inc;
  logic [STAGE_W-1:0] stage_low_timer;
  logic [STAGE_W-1:0] stage_low_byte;
  logic fast_timer;
  logic fast_byte;
  logic hyper_timer;
  logic hyper_byte;
  logic [STAGE_W-1:0] hai_steps_timer;
  logic [STAGE_W-1:0] hai_steps_byte;

  assign rate_in   = {in_i.rc, in_i.rc_frac};
  assign target_in = {in_i.rt, in_i.rt_frac};

  // The cut is taken as R x (2^25 - alpha) = R x ~alpha + R, so stage 2 ends on the cut rate
  // itself and no subtract follows the product
  assign alpha_inv = ~in_i.alpha;
  for (genvar j = 0; j < ALPHA_SLICES; j++) begin : g_alpha_slice
    localparam int unsigned LOW = j * ALPHA_SLICE_W;
    localparam int unsigned TOP = (j == ALPHA_SLICES - 1) ? ALPHA_W : LOW + ALPHA_SLICE_W;
    assign alpha_slice[j] = ALPHA_SLICE_W'(alpha_inv[TOP-1:LOW]);
  end

  // The K decrement rounds up, so one more is taken off when any bit was shifted out.
  assign alpha_lost_mask = ~({ALPHA_W{1'b1}} << in_i.prm.g_shift);

  // Stage counters and increase kind. The operation flags are decided late in the event
  // pipeline, so we work out a timer and a byte increase from the old counters and let the
  // flags only pick one.
  assign increase = in_i.op.inc_timer | in_i.op.inc_byte;
  assign tstage_inc = (in_i.tstage != STAGE_MAX) ? in_i.tstage + 1'b1 : in_i.tstage;
  assign bstage_inc = (in_i.bstage != STAGE_MAX) ? in_i.bstage + 1'b1 : in_i.bstage;

  assign stage_low_timer = (tstage_inc > in_i.bstage) ? in_i.bstage : tstage_inc;
  assign fast_timer = (tstage_inc <= in_i.prm.f_rounds) && (in_i.bstage <= in_i.prm.f_rounds);
  assign hyper_timer = in_i.prm.hai_en && stage_low_timer > in_i.prm.f_rounds;
  assign hai_steps_timer = stage_low_timer - in_i.prm.f_rounds;

  assign stage_low_byte = (in_i.tstage > bstage_inc) ? bstage_inc : in_i.tstage;
  assign fast_byte = (in_i.tstage <= in_i.prm.f_rounds) && (bstage_inc <= in_i.prm.f_rounds);
  assign hyper_byte = in_i.prm.hai_en && stage_low_byte > in_i.prm.f_rounds;
  assign hai_steps_byte = stage_low_byte - in_i.prm.f_rounds;

  always_comb begin
    stage1_d = '0;
    stage1_d.cnp = in_i.op.cnp;
    stage1_d.alpha_decay = in_i.op.alpha_decay;
    stage1_d.increase = !in_i.op.cnp && increase;

    for (int i = 0; i < RATE_SLICES; i++) begin
      for (int j = 0; j < ALPHA_SLICES; j++) begin
        stage1_d.partial[i][j] = rate_in[i*RATE_SLICE_W+:RATE_SLICE_W] * alpha_slice[j];
      end
    end

    stage1_d.rate = rate_in;
    stage1_d.target = target_in;
    stage1_d.alpha = in_i.alpha;
    stage1_d.alpha_shifted = in_i.alpha >> in_i.prm.g_shift;
    stage1_d.one_shifted = ALPHA_ONE >> in_i.prm.g_shift;
    stage1_d.alpha_lost = |(in_i.alpha & alpha_lost_mask);
    stage1_d.tstage = in_i.op.inc_timer ? tstage_inc : in_i.tstage;
    stage1_d.bstage = in_i.op.inc_byte ? bstage_inc : in_i.bstage;
    stage1_d.inc_flag = in_i.inc_flag;
    if (in_i.op.cnp) begin
      if (in_i.prm.tgt_clamp || in_i.inc_flag) begin
        stage1_d.target = rate_in;
      end
      stage1_d.tstage   = '0;
      stage1_d.bstage   = '0;
      stage1_d.inc_flag = 1'b0;
    end else if (increase) begin
      stage1_d.inc_flag = 1'b1;
    end

    // A byte increase is only sent alone, so the flag picks the byte case over the timer case
    if (in_i.op.inc_byte) begin
      stage1_d.hai_steps = hai_steps_byte;
      stage1_d.hyper = hyper_byte;
      stage1_d.additive = !fast_byte && !hyper_byte;
    end else begin
      stage1_d.hai_steps = hai_steps_timer;
      stage1_d.hyper = hyper_timer;
      stage1_d.additive = !fast_timer && !hyper_timer;
    end
    stage1_d.r_ai = in_i.prm.r_ai;
    stage1_d.r_hai = in_i.prm.r_hai;
    stage1_d.r_hai_triple = HAI_MULTIPLE_W'(in_i.prm.r_hai) +
        (HAI_MULTIPLE_W'(in_i.prm.r_hai) << 1);
    // Bounds in units of R and T
    stage1_d.min_full = {in_i.prm.min_rate, RATE_FRAC_W'(0)};
    stage1_d.max_full = {in_i.prm.max_rate, RATE_FRAC_W'(0)};
    stage1_d.bounds_inverted = in_i.prm.min_rate > in_i.prm.max_rate;
    stage1_d.capped_sum = (FULL_W + 1)'(stage1_d.max_full) + (FULL_W + 1)'(rate_in) + 1'b1;
  end

  // Stage 2: cut rate, alpha, increase step and the operands of the increase

  logic [PROD_W-1:0] product;
  logic [ALPHA_W-1:0] alpha_decayed;
  logic [ALPHA_W:0] alpha_raised_sum;
  logic [ALPHA_W-1:0] alpha_raised;
  logic [HAI_PART_W-1:0] hai_step_low;
  logic [HAI_PART_W-1:0] hai_step_high;
  logic [FULL_W-1:0] capped_avg;
  logic [FULL_W-1:0] capped_floor;

  // R - ((R x alpha + 2^24) >> 25) is (R x (2^25 - alpha) + 2^24 - 1) >> 25, the same value
  // with the rounding folded into the sum
  always_comb begin
    product = PROD_W'(stage1_q.rate) + CUT_ROUND;
    for (int i = 0; i < RATE_SLICES; i++) begin
      for (int j = 0; j < ALPHA_SLICES; j++) begin
        product = product + (PROD_W'(stage1_q.partial[i][j]) <<
                             (i * RATE_SLICE_W + j * ALPHA_SLICE_W));
      end
    end
  end

  assign alpha_decayed = stage1_q.alpha - stage1_q.alpha_shifted - ALPHA_W'(stage1_q.alpha_lost);
  assign alpha_raised_sum = {1'b0, stage1_q.alpha} - {1'b0, stage1_q.alpha_shifted} +
      {1'b0, stage1_q.one_shifted};
  assign alpha_raised = (alpha_raised_sum > {1'b0, ALPHA_ONE}) ?
      ALPHA_ONE : alpha_raised_sum[ALPHA_W-1:0];

  // The hyper step leaves here as two partial products, and stage 3 adds both into its sums.
  // Each product is taken in two-bit digits, whose multiples of R_HAI are picked from
  // 0, 1, 2 and 3 times R_HAI (the triple formed in stage 1), so only one add follows the
  // selects. A plain four-row multiply here came out as one long carry chain.
  function automatic logic [HAI_PART_W-1:0] hai_product(
      input logic [HAI_SPLIT-1:0] steps, input logic [RATE_W-1:0] r_hai,
      input logic [HAI_MULTIPLE_W-1:0] r_hai_triple);
    logic [HAI_PART_W-1:0] sum;
    logic [HAI_MULTIPLE_W-1:0] multiple;
    sum = '0;
    for (int digit = 0; digit < HAI_SPLIT / HAI_DIGIT_W; digit++) begin
      case (steps[digit*HAI_DIGIT_W+:HAI_DIGIT_W])
        2'd1: multiple = HAI_MULTIPLE_W'(r_hai);
        2'd2: multiple = HAI_MULTIPLE_W'(r_hai) << 1;
        2'd3: multiple = r_hai_triple;
        default: multiple = '0;
      endcase
      sum = sum + (HAI_PART_W'(multiple) << (digit * HAI_DIGIT_W));
    end
    return sum;
  endfunction

  assign hai_step_low = hai_product(
      stage1_q.hai_steps[HAI_SPLIT-1:0], stage1_q.r_hai, stage1_q.r_hai_triple
  );
  assign hai_step_high = hai_product(
      stage1_q.hai_steps[STAGE_W-1:HAI_SPLIT], stage1_q.r_hai, stage1_q.r_hai_triple
  );

  assign capped_avg = stage1_q.capped_sum[FULL_W:1];
  assign capped_floor = (capped_avg < stage1_q.min_full) ? stage1_q.min_full : capped_avg;

  always_comb begin
    stage2_d = '0;
    stage2_d.cnp = stage1_q.cnp;
    stage2_d.increase = stage1_q.increase;
    stage2_d.rate_cut = product[CUT_SHIFT+:FULL_W];
    stage2_d.rate = stage1_q.rate;
    stage2_d.target = stage1_q.target;
    if (stage1_q.cnp) begin
      stage2_d.alpha = alpha_raised;
    end else if (stage1_q.alpha_decay) begin
      stage2_d.alpha = alpha_decayed;
    end else begin
      stage2_d.alpha = stage1_q.alpha;
    end
    stage2_d.tstage   = stage1_q.tstage;
    stage2_d.bstage   = stage1_q.bstage;
    stage2_d.inc_flag = stage1_q.inc_flag;
    if (stage1_q.hyper) begin
      stage2_d.step_low  = hai_step_low;
      stage2_d.step_high = hai_step_high;
    end else if (stage1_q.additive) begin
      stage2_d.step_low = HAI_PART_W'(stage1_q.r_ai);
    end
    stage2_d.clamp_target = stage1_q.hyper || stage1_q.additive;
    stage2_d.min_full = stage1_q.min_full;
    stage2_d.max_full = stage1_q.max_full;
    stage2_d.bounds_inverted = stage1_q.bounds_inverted;
    stage2_d.capped_rate = (capped_floor > stage1_q.max_full) ? stage1_q.max_full : capped_floor;

    // Everything of the stage 3 sums but the step
    stage2_d.avg_base = SUM_W'(stage1_q.target) + SUM_W'(stage1_q.rate) + 1'b1;
    stage2_d.excess_base = CMP_W'(stage1_q.target) - CMP_W'(stage1_q.max_full) - 1'b1;
    stage2_d.below_min_base = CMP_W'(stage1_q.target) + CMP_W'(stage1_q.rate) + 1'b1 -
        (CMP_W'(stage1_q.min_full) << 1);
    stage2_d.above_max_base = CMP_W'(stage1_q.target) + CMP_W'(stage1_q.rate) -
        (CMP_W'(stage1_q.max_full) << 1) - 1'b1;
  end

  // Stage 3: new target and rates, clamps

  logic [FULL_W-1:0] rate_after_cnp;
  logic [STEP_FULL_W-1:0] step_low_full;
  logic [STEP_FULL_W-1:0] step_high_full;
  logic [STEP_FULL_W:0] target_sum;
  logic [SUM_W-1:0] avg_sum;
  logic signed [CMP_W-1:0] target_excess;
  logic signed [CMP_W-1:0] avg_below_min;
  logic signed [CMP_W-1:0] avg_above_max;
  logic cut_floored;
  logic target_capped;
  logic avg_capped;
  logic avg_floored;
  logic [FULL_W-1:0] target;
  logic [FULL_W-1:0] avg_rate;
  logic [FULL_W-1:0] rate_after_increase;
  logic [FULL_W-1:0] rate_out;
  logic [FULL_W-1:0] target_out;
  logic [RATE_W-1:0] rc_old;
  logic changed_by_cnp;
  logic changed_by_increase;

  assign cut_floored = stage2_q.rate_cut < stage2_q.min_full;
  assign rate_after_cnp = cut_floored ? stage2_q.min_full : stage2_q.rate_cut;

  // Clamp tests compare the doubled sum against the doubled bounds with adders of their own, so
  // they run beside the averaging add instead of after it.
  assign step_low_full = STEP_FULL_W'({stage2_q.step_low, RATE_FRAC_W'(0)});
  assign step_high_full = STEP_FULL_W'({stage2_q.step_high, (HAI_SPLIT + RATE_FRAC_W)'(0)});
  assign target_sum = (STEP_FULL_W + 1)'(stage2_q.target) + (STEP_FULL_W + 1)'(step_low_full) +
      (STEP_FULL_W + 1)'(step_high_full);
  assign avg_sum = stage2_q.avg_base + SUM_W'(step_low_full) + SUM_W'(step_high_full);
  assign target_excess = stage2_q.excess_base + CMP_W'(step_low_full) + CMP_W'(step_high_full);
  assign avg_below_min = stage2_q.below_min_base + CMP_W'(step_low_full) + CMP_W'(step_high_full);
  assign avg_above_max = stage2_q.above_max_base + CMP_W'(step_low_full) + CMP_W'(step_high_full);

  assign target_capped = stage2_q.clamp_target && target_excess >= 0;
  assign avg_capped = stage2_q.bounds_inverted || avg_above_max >= 0;
  assign avg_floored = avg_below_min < 0;
  assign target = target_capped ? stage2_q.max_full : target_sum[FULL_W-1:0];
  assign avg_rate = avg_sum[FULL_W:1];

  always_comb begin
    if (target_capped) begin
      rate_after_increase = stage2_q.capped_rate;
    end else if (avg_capped) begin
      rate_after_increase = stage2_q.max_full;
    end else if (avg_floored) begin
      rate_after_increase = stage2_q.min_full;
    end else begin
      rate_after_increase = avg_rate;
    end
  end

  // Rate change of the integer part, compared per candidate beside the selects
  assign rc_old = stage2_q.rate[FULL_W-1:RATE_FRAC_W];
  assign changed_by_cnp = cut_floored ? (stage2_q.min_full[FULL_W-1:RATE_FRAC_W] != rc_old) :
      (stage2_q.rate_cut[FULL_W-1:RATE_FRAC_W] != rc_old);

  always_comb begin
    if (target_capped) begin
      changed_by_increase = stage2_q.capped_rate[FULL_W-1:RATE_FRAC_W] != rc_old;
    end else if (avg_capped) begin
      changed_by_increase = stage2_q.max_full[FULL_W-1:RATE_FRAC_W] != rc_old;
    end else if (avg_floored) begin
      changed_by_increase = stage2_q.min_full[FULL_W-1:RATE_FRAC_W] != rc_old;
    end else begin
      changed_by_increase = avg_rate[FULL_W-1:RATE_FRAC_W] != rc_old;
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
    out_d.rate_changed = (stage2_q.cnp && changed_by_cnp) ||
        (!stage2_q.cnp && stage2_q.increase && changed_by_increase);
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
