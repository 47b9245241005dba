// Charge of a class head register: the gap L x ivl of the head's length, and the charge that
// the next take adds, which is a gap plus the positive correction waiting for the QP. Both
// are registers, worked out a cycle ahead for every outcome of the cycle from registers only,
// so the take only picks among them. A second multiply follows a new length from its issue
// into the report path on, so the head has its gap by the time it switches to that length.
module vg_pacer_charge
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter int unsigned FIT_LSB = 32,
    parameter logic [DEP_W-1:0] SMALL_GAP = '1
) (
    input logic clk_i,
    input logic rst_ni,

    // Head
    input logic    [LEN_W-1:0] head_len_i,
    input vg_ivl_t             head_ivl_i,
    input logic                issue_i,
    input logic    [LEN_W-1:0] issue_len_i,

    // Load of a new head
    input logic                     load_i,
    input logic                     load_gap_valid_i,
    input logic        [ DEP_W-1:0] load_gap_i,
    input logic        [ LEN_W-1:0] load_len_i,
    input vg_ivl_t                  load_ivl_i,
    input logic signed [PEND_W-1:0] load_pend_i,

    // What the head does this cycle
    input logic stays_i,
    input logic consume_i,
    input logic apply_pend_i,
    input logic apply_neg_i,
    input logic len_switch_i,
    input logic snoop_switch_i,

    // Correction snooped for the head's QP
    input logic                     adj_hit_i,
    input logic signed [PEND_W-1:0] adj_amount_i,

    output logic        [ DEP_W-1:0] gap_o,
    output logic                     gap_small_o,
    output logic                     gap_ok_o,
    output logic                     charge_ok_o,
    output logic        [ DEP_W-1:0] charge_o,
    output logic                     charge_fits_o,
    output logic signed [PEND_W-1:0] charge_used_o,
    output logic signed [PEND_W-1:0] pend_o,
    output logic                     pend_live_o,
    output logic signed [PEND_W-1:0] neg_o,
    output logic                     neg_live_o,
    output logic signed [PEND_W-1:0] held_o
);

  localparam int unsigned MANT_LOW_W = IVL_MANT_W / 2;
  localparam int unsigned MANT_HIGH_W = IVL_MANT_W - MANT_LOW_W;

  // Gap of the head
  // The gap follows the head two cycles behind, because the multiply does not fit in one
  // cycle with the scale. The first stage forms two partial products, the second adds them
  // and scales. A load brings its own gap when it has one, and that gap is kept until the
  // pipeline has caught up with the new head. gap_len and gap_ivl say what the gap was
  // computed from.
  logic [LEN_W+MANT_HIGH_W-1:0] product_high;
  logic [LEN_W+MANT_LOW_W-1:0] product_low;
  logic [LEN_W-1:0] product_len;
  vg_ivl_t product_ivl;
  logic [31:0] product;
  logic [DEP_W-1:0] gap;
  logic gap_small;
  logic [LEN_W-1:0] gap_len;
  vg_ivl_t gap_ivl;
  logic gap_ok;

  always_ff @(posedge clk_i) begin
    product_high <= (LEN_W + MANT_HIGH_W)'(head_len_i) *
        (LEN_W + MANT_HIGH_W)'(head_ivl_i.mant[IVL_MANT_W-1:MANT_LOW_W]);
    product_low <= (LEN_W + MANT_LOW_W)'(head_len_i) *
        (LEN_W + MANT_LOW_W)'(head_ivl_i.mant[MANT_LOW_W-1:0]);
    product_len <= head_len_i;
    product_ivl <= head_ivl_i;
  end

  assign product = (32'(product_high) << MANT_LOW_W) + 32'(product_low);
  assign gap_ok  = (gap_len == head_len_i) && (gap_ivl == head_ivl_i);

  // Gap of a new length
  // The length of the newest report for the head's QP at its issue (report stage 0) is taken
  // into a register, multiplied in the next cycle and scaled into gap_snoop in the one after,
  // which is the cycle of its length update. gap_new holds the same gap a cycle later, when the
  // update has become pending in the head. Each stage is a register, so the QPN compare and
  // the scale stay out of the multiply and the charge.
  logic [LEN_W-1:0] new_len;
  logic [LEN_W+MANT_HIGH_W-1:0] product_new_high;
  logic [LEN_W+MANT_LOW_W-1:0] product_new_low;
  logic [LEN_W-1:0] product_new_len;
  vg_ivl_t product_new_ivl;
  logic [31:0] product_new;
  logic [DEP_W-1:0] gap_snoop;
  logic [LEN_W-1:0] gap_snoop_len;
  vg_ivl_t gap_snoop_ivl;
  logic [DEP_W-1:0] gap_new;
  logic [LEN_W-1:0] gap_new_len;
  vg_ivl_t gap_new_ivl;

  // These stages are reset because a head can switch to a length whose report this pipeline
  // never saw (a QP loaded after its report left stage 1). The charge is then built on
  // whatever the stages hold, and it must be a true gap of the length and interval they record.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_len <= '0;
      product_new_high <= '0;
      product_new_low <= '0;
      product_new_len <= '0;
      product_new_ivl <= '0;
      gap_snoop <= '0;
      gap_snoop_len <= '0;
      gap_snoop_ivl <= '0;
      gap_new <= '0;
      gap_new_len <= '0;
      gap_new_ivl <= '0;
    end else begin
      if (issue_i) begin
        new_len <= issue_len_i;
      end
      product_new_high <= (LEN_W + MANT_HIGH_W)'(new_len) *
          (LEN_W + MANT_HIGH_W)'(head_ivl_i.mant[IVL_MANT_W-1:MANT_LOW_W]);
      product_new_low <= (LEN_W + MANT_LOW_W)'(new_len) *
          (LEN_W + MANT_LOW_W)'(head_ivl_i.mant[MANT_LOW_W-1:0]);
      product_new_len <= new_len;
      product_new_ivl <= head_ivl_i;
      gap_snoop <= scale_product(product_new, product_new_ivl.exp);
      gap_snoop_len <= product_new_len;
      gap_snoop_ivl <= product_new_ivl;
      gap_new <= gap_snoop;
      gap_new_len <= gap_snoop_len;
      gap_new_ivl <= gap_snoop_ivl;
    end
  end

  assign product_new = (32'(product_new_high) << MANT_LOW_W) + 32'(product_new_low);

  // The head's ring test of the gap is registered beside it, from each source's own compare
  logic [DEP_W-1:0] gap_scaled;

  assign gap_scaled = scale_product(product, product_ivl.exp);

  always_ff @(posedge clk_i) begin
    if (load_i && load_gap_valid_i) begin
      gap <= load_gap_i;
      gap_small <= (load_gap_i < SMALL_GAP);
      gap_len <= load_len_i;
      gap_ivl <= load_ivl_i;
    end else if (snoop_switch_i) begin
      gap <= gap_snoop;
      gap_small <= (gap_snoop < SMALL_GAP);
      gap_len <= gap_snoop_len;
      gap_ivl <= gap_snoop_ivl;
    end else if (len_switch_i) begin
      gap <= gap_new;
      gap_small <= (gap_new < SMALL_GAP);
      gap_len <= gap_new_len;
      gap_ivl <= gap_new_ivl;
    end else if (!gap_ok || (product_len == head_len_i && product_ivl == head_ivl_i)) begin
      gap <= gap_scaled;
      gap_small <= (gap_scaled < SMALL_GAP);
      gap_len <= product_len;
      gap_ivl <= product_ivl;
    end
  end

  // Charge candidates
  // A snooped correction is kept by its sign: pend sums the positive ones, which the charge
  // takes, and neg the negative ones, which the head adds to its departure at once. Each
  // candidate holds a gap register plus what will be pending in pend, the part it used, and
  // the length and interval of the gap. pend never goes below the part the charge used, so
  // the rest after a take needs no sign. Whether the charge fits below 2^FIT_LSB is decided
  // from registers without the sum's carry: a gap alone fits exactly, and a gap with a
  // correction fits when both are below half of it, which leaves out only corrections for
  // QPs with gaps of 32 us or more.
  typedef struct packed {
    logic fits;
    logic [DEP_W-1:0] amount;
    logic signed [PEND_W-1:0] used;
    logic [LEN_W-1:0] len;
    vg_ivl_t ivl;
  } charge_t;

  logic signed [PEND_W-1:0] pend;
  logic signed [PEND_W-1:0] neg;
  logic signed [PEND_W-1:0] charge_used;
  logic [LEN_W-1:0] charge_len;
  vg_ivl_t charge_ivl;
  logic pend_live;
  logic neg_live;

  function automatic charge_t charge_of(
      input logic [DEP_W-1:0] gap_value, input logic [LEN_W-1:0] gap_len_value,
      input vg_ivl_t gap_ivl_value, input logic signed [PEND_W-1:0] part,
      input logic [DEP_W-1:0] gap_plus_part, input logic part_live, input logic part_half);
    charge_t result;
    logic gap_fits;
    logic gap_half;
    gap_fits = (gap_value[DEP_W-1:FIT_LSB] == '0);
    gap_half = gap_fits && !gap_value[FIT_LSB-1];
    result.amount = gap_plus_part;
    result.used = part;
    result.len = gap_len_value;
    result.ivl = gap_ivl_value;
    result.fits = part_live ? (gap_half && part_half) : gap_fits;
    return result;
  endfunction

  // Sum of three operands through one carry-save row, so a take's rest needs one carry tree.
  // The carry-in takes the free low bit of the carry word, and the tree is Kogge-Stone,
  // since synthesis turned the Brent-Kung tree back into a chain here.
  function automatic logic [DEP_W-1:0] sum3(input logic [DEP_W-1:0] a, input logic [DEP_W-1:0] b,
                                            input logic [DEP_W-1:0] c, input logic carry_in);
    logic [DEP_W-1:0] save;
    logic [DEP_W-2:0] carry;
    save = a ^ b ^ c;
    carry = (a[DEP_W-2:0] & b[DEP_W-2:0]) | (a[DEP_W-2:0] & c[DEP_W-2:0]) |
            (b[DEP_W-2:0] & c[DEP_W-2:0]);
    return fast_sum(save, {carry, carry_in});
  endfunction

  logic pend_half;
  logic rest_live;
  logic signed [PEND_W-1:0] pend_rest;
  charge_t charge_rest;
  charge_t charge_keep;
  charge_t charge_rest_new;
  charge_t charge_keep_new;
  charge_t charge_keep_snoop;
  charge_t charge_plain;
  charge_t charge_load;
  charge_t charge_next;

  // The rest after a take is at most pend, so pend's own tests stand for it
  assign pend_half = (pend[PEND_W-1:FIT_LSB-1] == '0);
  assign rest_live = (pend != charge_used);
  assign pend_rest = PEND_W'(sum3(widen(pend), ~widen(charge_used), '0, 1'b1));
  assign charge_rest = charge_of(
      gap,
      gap_len,
      gap_ivl,
      pend_rest,
      sum3(
          gap, widen(pend), ~widen(charge_used), 1'b1
      ),
      pend_live,
      pend_half
  );
  assign charge_keep = charge_of(
      gap, gap_len, gap_ivl, pend, fast_sum(gap, widen(pend)), pend_live, pend_half
  );
  assign charge_rest_new = charge_of(
      gap_new,
      gap_new_len,
      gap_new_ivl,
      pend_rest,
      sum3(
          gap_new, widen(pend), ~widen(charge_used), 1'b1
      ),
      pend_live,
      pend_half
  );
  assign charge_keep_new = charge_of(
      gap_new, gap_new_len, gap_new_ivl, pend, fast_sum(gap_new, widen(pend)), pend_live, pend_half
  );
  assign charge_keep_snoop = charge_of(
      gap_snoop,
      gap_snoop_len,
      gap_snoop_ivl,
      pend,
      fast_sum(
          gap_snoop, widen(pend)
      ),
      pend_live,
      pend_half
  );
  assign charge_plain = charge_of(gap, gap_len, gap_ivl, '0, gap, 1'b0, 1'b1);
  assign charge_load = load_gap_valid_i ? charge_of(
      load_gap_i, load_len_i, load_ivl_i, '0, load_gap_i, 1'b0, 1'b1
  ) : charge_plain;

  // Pending amounts and their candidates
  // The zero tests are taken before the choice, so the take only drives multiplexers.
  logic hit_positive;
  logic hit_negative;
  logic hit_live;
  logic signed [PEND_W-1:0] load_positive;
  logic signed [PEND_W-1:0] load_negative;
  logic signed [PEND_W-1:0] pend_rest_hit;
  logic signed [PEND_W-1:0] pend_keep_hit;
  logic signed [PEND_W-1:0] neg_keep_hit;
  logic signed [PEND_W-1:0] pend_next;
  logic signed [PEND_W-1:0] neg_next;
  logic pend_live_next;
  logic neg_live_next;

  assign hit_positive = adj_hit_i && !adj_amount_i[PEND_W-1];
  assign hit_negative = adj_hit_i && adj_amount_i[PEND_W-1];
  assign hit_live = hit_positive && (adj_amount_i != '0);
  assign load_positive = load_pend_i[PEND_W-1] ? '0 : load_pend_i;
  assign load_negative = load_pend_i[PEND_W-1] ? load_pend_i : '0;
  assign pend_rest_hit = PEND_W'(sum3(widen(pend), widen(adj_amount_i), ~widen(charge_used), 1'b1));
  assign pend_keep_hit = fast_pend(pend, adj_amount_i);
  assign neg_keep_hit = fast_pend(neg, adj_amount_i);

  always_comb begin
    if (load_i) begin
      charge_next = charge_load;
      pend_next = load_positive;
      pend_live_next = (load_positive != '0);
    end else if (!stays_i) begin
      charge_next = charge_plain;
      pend_next = '0;
      pend_live_next = 1'b0;
    end else if (consume_i) begin
      charge_next = len_switch_i ? charge_rest_new : charge_rest;
      pend_next = hit_positive ? pend_rest_hit : pend_rest;
      pend_live_next = rest_live || hit_live;
    end else if (apply_pend_i) begin
      charge_next = charge_plain;
      pend_next = hit_positive ? adj_amount_i : '0;
      pend_live_next = hit_live;
    end else if (snoop_switch_i) begin
      charge_next = charge_keep_snoop;
      pend_next = hit_positive ? pend_keep_hit : pend;
      pend_live_next = pend_live || hit_live;
    end else begin
      charge_next = len_switch_i ? charge_keep_new : charge_keep;
      pend_next = hit_positive ? pend_keep_hit : pend;
      pend_live_next = pend_live || hit_live;
    end
  end

  always_comb begin
    if (load_i) begin
      neg_next = load_negative;
      neg_live_next = load_pend_i[PEND_W-1];
    end else if (!stays_i) begin
      neg_next = '0;
      neg_live_next = 1'b0;
    end else if (apply_neg_i) begin
      neg_next = hit_negative ? adj_amount_i : '0;
      neg_live_next = hit_negative;
    end else begin
      neg_next = hit_negative ? neg_keep_hit : neg;
      neg_live_next = neg_live || hit_negative;
    end
  end

  // The amount a head adds into its departure, negative corrections first, is registered
  // from the next pending amounts, which keeps the sign select off the head's add.
  logic signed [PEND_W-1:0] held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_live <= 1'b0;
      neg_live <= 1'b0;
      pend <= '0;
      neg <= '0;
      held <= '0;
      charge_used <= '0;
      charge_o <= '0;
      charge_fits_o <= 1'b0;
      charge_len <= '0;
      charge_ivl <= '0;
    end else begin
      pend_live <= pend_live_next;
      neg_live <= neg_live_next;
      pend <= pend_next;
      neg <= neg_next;
      held <= neg_live_next ? neg_next : pend_next;
      charge_used <= charge_next.used;
      charge_o <= charge_next.amount;
      charge_fits_o <= charge_next.fits;
      charge_len <= charge_next.len;
      charge_ivl <= charge_next.ivl;
    end
  end

  assign gap_o = gap;
  assign gap_small_o = gap_small;
  assign held_o = held;
  assign gap_ok_o = gap_ok;
  assign charge_ok_o = (charge_len == head_len_i) && (charge_ivl == head_ivl_i);
  assign charge_used_o = charge_used;
  assign pend_o = pend;
  assign pend_live_o = pend_live;
  assign neg_o = neg;
  assign neg_live_o = neg_live;

`ifndef SYNTHESIS
`ifndef FORMAL
  // A charge in use is built on the gap in use, from the first cycle after reset on
  logic [DEP_W-1:0] charge_base;
  logic armed;

  assign charge_base = tree_add(charge_o, ~widen(charge_used), 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= 1'b0;
    end else begin
      armed <= 1'b1;
    end
  end

  property p_held;
    @(posedge clk_i) disable iff (!rst_ni) held == (neg_live ? neg : pend);
  endproperty
  assert property (p_held)
  else $error("vg_pacer_charge: registered held amount differs from the pending amounts");

  property p_gap_small;
    @(posedge clk_i) disable iff (!rst_ni) armed && gap_ok |-> gap_small == (gap < SMALL_GAP);
  endproperty
  assert property (p_gap_small)
  else $error("vg_pacer_charge: registered ring test differs from the gap");

  property p_charge_gap;
    @(posedge clk_i) disable iff (!rst_ni) armed && gap_ok && charge_ok_o |-> charge_base == gap;
  endproperty
  assert property (p_charge_gap)
  else $error("vg_pacer_charge: charge not built on the gap in use");
`endif
`endif

endmodule
