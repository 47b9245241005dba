// Charge of a class head register: the gap L x ivl of the head's length, and the charge that
// the next take adds, which is the gap plus the positive correction waiting for the QP. Both
// are registers, worked out a cycle ahead for every outcome of the cycle, so the take only
// picks among them. A second multiply follows a new length from its snoop on, so the take
// that switches the head to that length also has its gap.
module vg_pacer_charge
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter int unsigned FIT_LSB = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Head
    input logic    [LEN_W-1:0] head_len_i,
    input vg_ivl_t             head_ivl_i,
    input logic    [LEN_W-1:0] len_next_i,
    input logic                len_snoop_i,
    input logic    [LEN_W-1:0] len_snoop_len_i,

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
    input logic apply_i,
    input logic len_switch_i,

    // Correction snooped for the head's QP
    input logic                     adj_hit_i,
    input logic signed [PEND_W-1:0] adj_amount_i,

    output logic        [ DEP_W-1:0] gap_o,
    output logic                     gap_ok_o,
    output logic        [ DEP_W-1:0] charge_o,
    output logic                     charge_fits_o,
    output logic signed [PEND_W-1:0] charge_used_o,
    output logic signed [PEND_W-1:0] pend_o,
    output logic                     pend_live_o,
    output logic                     used_live_o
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
  logic [LEN_W+MANT_HIGH_W-1:0] product_new_high;
  logic [LEN_W+MANT_LOW_W-1:0] product_new_low;
  logic [LEN_W-1:0] product_new_len;
  vg_ivl_t product_new_ivl;
  logic [LEN_W-1:0] new_len;
  logic [31:0] product_new;
  logic [DEP_W-1:0] gap_new;

  assign new_len = len_snoop_i ? len_snoop_len_i : len_next_i;

  always_ff @(posedge clk_i) begin
    product_new_high <= (LEN_W + MANT_HIGH_W)'(new_len) *
        (LEN_W + MANT_HIGH_W)'(head_ivl_i.mant[IVL_MANT_W-1:MANT_LOW_W]);
    product_new_low <= (LEN_W + MANT_LOW_W)'(new_len) *
        (LEN_W + MANT_LOW_W)'(head_ivl_i.mant[MANT_LOW_W-1:0]);
    product_new_len <= new_len;
    product_new_ivl <= head_ivl_i;
  end

  assign product_new = (32'(product_new_high) << MANT_LOW_W) + 32'(product_new_low);
  assign gap_new = scale_product(product_new, product_new_ivl.exp);

  always_ff @(posedge clk_i) begin
    if (load_i && load_gap_valid_i) begin
      gap <= load_gap_i;
      gap_len <= load_len_i;
      gap_ivl <= load_ivl_i;
    end else if (len_switch_i) begin
      gap <= gap_new;
      gap_len <= product_new_len;
      gap_ivl <= product_new_ivl;
    end else if (!gap_ok || (product_len == head_len_i && product_ivl == head_ivl_i)) begin
      gap <= scale_product(product, product_ivl.exp);
      gap_len <= product_len;
      gap_ivl <= product_ivl;
    end
  end

  // Charge candidates
  // Each holds the gap the register will hold next cycle plus the positive part of what will
  // be pending, and the part it used. Only the positive part is charged, because a negative
  // correction moves the departure at once.
  typedef struct packed {
    logic fits;
    logic [DEP_W-1:0] amount;
    logic signed [PEND_W-1:0] used;
  } charge_t;

  function automatic charge_t charge_of(input logic [DEP_W-1:0] gap_value,
                                        input logic signed [PEND_W-1:0] part);
    charge_t result;
    logic signed [PEND_W-1:0] positive;
    positive = part[PEND_W-1] ? '0 : part;
    result.amount = tree_add(gap_value, widen(positive), 1'b0);
    result.used = positive;
    result.fits = (result.amount[DEP_W-1:FIT_LSB] == '0);
    return result;
  endfunction

  logic signed [PEND_W-1:0] pend;
  logic signed [PEND_W-1:0] charge_used;
  logic pend_live;
  logic [DEP_W-1:0] gap_hold;
  logic signed [PEND_W-1:0] pend_rest;
  charge_t charge_rest;
  charge_t charge_keep;
  charge_t charge_rest_new;
  charge_t charge_keep_new;
  charge_t charge_plain;
  charge_t charge_load;
  charge_t charge_next;

  assign gap_hold = gap_ok ? gap : scale_product(product, product_ivl.exp);
  assign pend_rest = PEND_W'(tree_add(widen(pend), ~widen(charge_used), 1'b1));
  assign charge_rest = charge_of(gap_hold, pend_rest);
  assign charge_keep = charge_of(gap_hold, pend);
  assign charge_rest_new = charge_of(gap_new, pend_rest);
  assign charge_keep_new = charge_of(gap_new, pend);
  assign charge_plain = '{fits: (gap_hold[DEP_W-1:FIT_LSB] == '0), amount: gap_hold, used: '0};
  assign charge_load = load_gap_valid_i ?
      '{fits: (load_gap_i[DEP_W-1:FIT_LSB] == '0), amount: load_gap_i, used: '0}
      : charge_plain;

  // Pending amount and its candidates
  // The zero tests are taken before the choice, so the take only drives multiplexers.
  logic signed [PEND_W-1:0] pend_rest_hit;
  logic signed [PEND_W-1:0] pend_keep_hit;
  logic signed [PEND_W-1:0] pend_next;
  logic pend_live_next;
  logic used_live_next;
  logic load_live;
  logic rest_live;
  logic keep_live;
  logic apply_live;

  assign pend_rest_hit = fast_pend(pend_rest, adj_amount_i);
  assign pend_keep_hit = fast_pend(pend, adj_amount_i);
  assign load_live = (load_pend_i != '0);
  assign rest_live = adj_hit_i ? (pend_rest_hit != '0) : (pend_rest != '0);
  assign keep_live = adj_hit_i ? (pend_keep_hit != '0) : pend_live;
  assign apply_live = adj_hit_i && (adj_amount_i != '0);

  always_comb begin
    if (load_i) begin
      charge_next = charge_load;
      pend_next = load_pend_i;
      pend_live_next = load_live;
      used_live_next = 1'b0;
    end else if (!stays_i) begin
      charge_next = charge_plain;
      pend_next = '0;
      pend_live_next = 1'b0;
      used_live_next = 1'b0;
    end else if (consume_i) begin
      charge_next = len_switch_i ? charge_rest_new : charge_rest;
      pend_next = adj_hit_i ? pend_rest_hit : pend_rest;
      pend_live_next = rest_live;
      used_live_next = (charge_rest.used != '0);
    end else if (apply_i) begin
      charge_next = charge_plain;
      pend_next = adj_hit_i ? adj_amount_i : '0;
      pend_live_next = apply_live;
      used_live_next = 1'b0;
    end else begin
      charge_next = len_switch_i ? charge_keep_new : charge_keep;
      pend_next = adj_hit_i ? pend_keep_hit : pend;
      pend_live_next = keep_live;
      used_live_next = (charge_keep.used != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_live <= 1'b0;
      used_live_o <= 1'b0;
      pend <= '0;
      charge_used <= '0;
      charge_o <= '0;
      charge_fits_o <= 1'b0;
    end else begin
      pend_live <= pend_live_next;
      used_live_o <= used_live_next;
      pend <= pend_next;
      charge_used <= charge_next.used;
      charge_o <= charge_next.amount;
      charge_fits_o <= charge_next.fits;
    end
  end

  assign gap_o = gap;
  assign gap_ok_o = gap_ok;
  assign charge_used_o = charge_used;
  assign pend_o = pend;
  assign pend_live_o = pend_live;

`ifndef SYNTHESIS
`ifndef FORMAL
  // The charge is built on the gap the register holds, from the first cycle after reset on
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

  property p_charge_gap;
    @(posedge clk_i) disable iff (!rst_ni) armed |-> charge_base == gap;
  endproperty
  assert property (p_charge_gap)
  else $error("vg_pacer_charge: charge not built on the gap in use");
`endif
`endif

endmodule
