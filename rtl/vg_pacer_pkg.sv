// Pacer-internal types and arithmetic
package vg_pacer_pkg;

  import vg_pkg::*;

  // Departure times: 48-bit ns with a 16-bit fraction, 16 ns slots
  localparam int unsigned DEP_W = TS_W + DEP_FRAC_W;
  localparam int unsigned SLOT_LSB = DEP_FRAC_W + 4;
  localparam int unsigned SLOT_W = DEP_W - SLOT_LSB;

  // Corrections not yet folded into a departure, in departure units. One correction at the
  // longest interval (16,383 bytes at 31.25 kb/s, about 4.3 s) needs 49 bits with its sign, and
  // the rest leaves room for many of them to add up while the QP is queued.
  localparam int unsigned PEND_W = 56;

  // Insert into the calendar
  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [TC_W-1:0]   cls;
    logic [SLOT_W-1:0] slot;
  } vg_pc_ins_t;

  // QP leaving a head register
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [DEP_W-1:0] dep;
    logic signed [PEND_W-1:0] seen;
  } vg_pc_ret_t;

  // Wait buffer of the return path
  // A report 40 cycles late passes the check 43 cycles after the take, and the wait leaves
  // room for 60 cycles and some queueing. A wait also ends WAIT_LATE_SLOTS after the QP's
  // departure, or earlier when the class allowance less WAIT_SPARE_SLOTS is shorter, so that
  // a QP placed at the end of its wait is still presented inside its allowance.
  localparam int unsigned WAIT_DEPTH = 64;
  localparam int unsigned WAIT_CYCLES = 96;
  localparam int unsigned WAIT_LATE_SLOTS = 11;
  localparam int unsigned WAIT_SPARE_SLOTS = 4;

  // A report accepted for a waiting QP keeps it waiting until the report is checked, for at
  // most WAIT_QUEUED_CYCLES. The cycle stamp must hold the longest wait.
  localparam int unsigned WAIT_QUEUED_CYCLES = 64;
  localparam int unsigned WAIT_STAMP_W = 8;

  // Reports owed to a QP on its way back, and the sum of the corrections folded into it.
  // Folds stop at the sum's range and the rest take the schedule pipeline.
  localparam int unsigned OWED_W = 3;
  localparam int unsigned ADJ_SUM_W = ADJ_W + 1;

  // Returns between the wait buffer's read and the schedule pipeline, at most 18
  localparam int unsigned RET_AHEAD_W = 5;

  // QP on its way from a head register to the charge stages, with what its return needs.
  // owed counts the grants of the QP whose reports have not yet passed the report check, and
  // adj sums the corrections of those that have. taken is the wait buffer's cycle stamp of
  // the QP's last take.
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [WAIT_STAMP_W-1:0] taken;
    logic [DEP_W-1:0] base;
    logic [LEN_W-1:0] len;
    vg_ivl_t ivl;
    logic signed [PEND_W-1:0] seen;
    logic [OWED_W-1:0] owed;
    logic signed [ADJ_SUM_W-1:0] adj;
  } vg_pc_rel_t;

  // QP leaving the wait buffer. The charge is len + adj bytes, which a report can make
  // negative, so it is kept as a sign and the bits below it, inverted when negative. A
  // negative charge is then one byte short in len, and the multiply adds that byte back.
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [DEP_W-1:0] base;
    logic negative;
    logic [LEN_W+1:0] len;
    vg_ivl_t ivl;
    logic signed [PEND_W-1:0] seen;
  } vg_pc_leave_t;

  // Fold of one correction into a sum, refused when the sum would leave its range
  function automatic logic adj_fits(input logic signed [ADJ_SUM_W-1:0] sum,
                                    input logic signed [ADJ_W-1:0] adj);
    logic signed [ADJ_SUM_W:0] wide;
    wide = $signed({sum[ADJ_SUM_W-1], sum}) + (ADJ_SUM_W + 1)'(adj);
    return wide[ADJ_SUM_W] == wide[ADJ_SUM_W-1];
  endfunction

  function automatic logic [OWED_W-1:0] owed_after(input logic [OWED_W-1:0] owed,
                                                   input logic empty);
    return (empty || owed == '0) ? '0 : owed - OWED_W'(1);
  endfunction

  // A report folded into a returning QP
  function automatic vg_pc_rel_t fold_into(input vg_pc_rel_t rel,
                                           input logic signed [ADJ_W-1:0] adj, input logic empty);
    fold_into = rel;
    fold_into.owed = owed_after(rel.owed, empty);
    fold_into.adj = rel.adj + ADJ_SUM_W'(adj);
  endfunction

  // Report path to the schedule pipeline
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic activate;
    logic adjust;
    logic signed [ADJ_W-1:0] adj;
    vg_ivl_t ivl;
  } vg_pc_rep_t;

  // Prefetch, ring and head entries
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [LEN_W-1:0] len;
    vg_ivl_t ivl;
    logic [DEP_W-1:0] dep;
    logic signed [PEND_W-1:0] seen;
  } vg_pc_entry_t;

  // Field updates snooped into queued entries
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0]  cls;
    logic [LEN_W-1:0] len;
  } vg_pc_snoop_t;

  // Reports that have waited long enough in the report path that a class head must hold their
  // QP while its length differs: the input queue, report stages 1 and 2 and the length update
  localparam int unsigned REPORT_QUEUE = 8;
  localparam int unsigned LATE_SLOTS = REPORT_QUEUE + 3;

  // Positive corrections on their way to the schedule pipeline: a ring of those past the
  // report check and the two report stages ahead of it, with their bytes
  localparam int unsigned LATER_RING = 16;
  localparam int unsigned LATER_SLOTS = LATER_RING + 2;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0]  cls;
    logic [LEN_W-1:0] adj;
  } vg_pc_later_t;

  // The report leaving the input queue, with its length and its positive correction (zero
  // when it has none), so a class head can register its holds a cycle ahead
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [TC_W-1:0]  cls;
    logic [LEN_W-1:0] len;
    logic [LEN_W-1:0] rise;
  } vg_pc_issue_t;

  // Interval in force for a class mode
  function automatic vg_ivl_t mode_ivl(input vg_mode_e mode, input vg_ivl_t qp_ivl,
                                       input vg_ivl_t class_ivl);
    vg_ivl_t result;
    case (mode)
      MODE_STATIC: result = class_ivl;
      MODE_UNLIMITED: result = '0;
      default: result = qp_ivl;
    endcase
    return result;
  endfunction

  // Scale a product of bytes and mantissa into departure units. The interval is
  // mant x 2^(exp - 40) ns and departures keep 16 fraction bits, so the shift is exp - 24.
  // Results that would pass 2^62 saturate.
  function automatic logic [DEP_W-1:0] scale_product(input logic [31:0] product,
                                                     input logic [IVL_EXP_W-1:0] exp);
    logic [DEP_W-1:0] wide;
    logic [DEP_W-1:0] result;
    wide = DEP_W'(product);
    if (exp >= IVL_EXP_W'(24)) begin
      if (exp - IVL_EXP_W'(24) > IVL_EXP_W'(30)) begin
        result = (product == '0) ? '0 : {2'b00, {(DEP_W - 2) {1'b1}}};
      end else begin
        result = wide << (exp - IVL_EXP_W'(24));
      end
    end else begin
      result = wide >> (IVL_EXP_W'(24) - exp);
    end
    return result;
  endfunction

  // Gap of one packet: len x interval
  function automatic logic [DEP_W-1:0] packet_gap(input logic [LEN_W-1:0] len, input vg_ivl_t ivl);
    logic [31:0] product;
    product = 32'(len) * 32'(ivl.mant);
    return scale_product(product, ivl.exp);
  endfunction

  // Correction widened to a departure
  function automatic logic [DEP_W-1:0] widen(input logic signed [PEND_W-1:0] amount);
    return {{(DEP_W - PEND_W) {amount[PEND_W-1]}}, amount};
  endfunction

  // Departure sums with a prefix carry tree
  // Synthesis builds a plain 64-bit add as a ripple chain, which takes the whole cycle at the
  // slow corner, and it merges a carry-select split back into one chain. The departure adds
  // and compares of the take path, and the correction totals beside them, therefore build
  // their carries by hand, as a Brent-Kung tree of about ten levels. A compare is the sign
  // of a - b.
  function automatic logic [DEP_W-1:0] tree_add(input logic [DEP_W-1:0] a,
                                                input logic [DEP_W-1:0] b, input logic carry_in);
    logic [DEP_W-1:0] propagate;
    logic [DEP_W-1:0] group_generate;
    logic [DEP_W-1:0] group_propagate;
    logic [DEP_W-1:0] carry;

    propagate = a ^ b;
    group_generate = a & b;
    group_generate[0] = group_generate[0] | (propagate[0] & carry_in);
    group_propagate = propagate;

    // Up-sweep
    for (int span = 1; span < DEP_W; span = span * 2) begin
      for (int bit_index = 2 * span - 1; bit_index < DEP_W; bit_index += 2 * span) begin
        group_generate[bit_index] = group_generate[bit_index] |
            (group_propagate[bit_index] & group_generate[bit_index-span]);
        group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
    end

    // Down-sweep
    for (int span = DEP_W / 4; span >= 1; span = span / 2) begin
      for (int bit_index = 3 * span - 1; bit_index < DEP_W; bit_index += 2 * span) begin
        group_generate[bit_index] = group_generate[bit_index] |
            (group_propagate[bit_index] & group_generate[bit_index-span]);
        group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
    end

    carry = {group_generate[DEP_W-2:0], carry_in};
    return propagate ^ carry;
  endfunction

  function automatic logic tree_below(input logic [DEP_W-1:0] a, input logic [DEP_W-1:0] b);
    logic [DEP_W-1:0] difference;
    difference = tree_add(a, ~b, 1'b1);
    return difference[DEP_W-1];
  endfunction

  // Sum of two correction totals, on the carry tree
  function automatic logic signed [PEND_W-1:0] pend_add(input logic signed [PEND_W-1:0] a,
                                                        input logic signed [PEND_W-1:0] b);
    return PEND_W'(tree_add(widen(a), widen(b), 1'b0));
  endfunction

  // Correction sums on a Kogge-Stone carry tree
  // The correction adds into queued entries and the head's hold register came out of
  // synthesis as ripple chains of full adders, from the plain operator and from the
  // Brent-Kung tree of tree_add alike. Six levels of wide prefix cells keep them inside the
  // cycle.
  function automatic logic [DEP_W-1:0] fast_sum(input logic [DEP_W-1:0] a,
                                                input logic [DEP_W-1:0] b);
    logic [DEP_W-1:0] propagate;
    logic [DEP_W-1:0] group_generate;
    logic [DEP_W-1:0] group_propagate;
    logic [DEP_W-1:0] next_generate;
    logic [DEP_W-1:0] next_propagate;

    propagate = a ^ b;
    group_generate = a & b;
    group_propagate = propagate;
    for (int span = 1; span < DEP_W; span = span * 2) begin
      next_generate  = group_generate;
      next_propagate = group_propagate;
      for (int bit_index = span; bit_index < DEP_W; bit_index++) begin
        next_generate[bit_index] = group_generate[bit_index] |
            (group_propagate[bit_index] & group_generate[bit_index-span]);
        next_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
      group_generate  = next_generate;
      group_propagate = next_propagate;
    end
    return propagate ^ {group_generate[DEP_W-2:0], 1'b0};
  endfunction

  function automatic logic signed [PEND_W-1:0] fast_pend(input logic signed [PEND_W-1:0] a,
                                                         input logic signed [PEND_W-1:0] b);
    return PEND_W'(fast_sum(widen(a), widen(b)));
  endfunction

endpackage
