// Narrow departure arithmetic of a class head register. The head keeps the low NEAR_W bits
// of its departure, close enough to the floor that a difference of low bits gives the true
// order. This block forms the next departure of a take, its compares with the floor, now and
// the ring threshold, and the full departures of a QP that leaves, whose upper bits are the
// floor's moved by the carry out of the low bits.
module vg_pacer_near
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter  int unsigned NEAR_W      = 35,
    parameter  int unsigned REACH_LSB   = 32,
    localparam int unsigned NEAR_SLOT_W = NEAR_W - SLOT_LSB,
    localparam int unsigned HIGH_W      = DEP_W - NEAR_W
) (
    input logic clk_i,

    input logic [      DEP_W-1:0] floor_i,
    input logic [NEAR_SLOT_W-1:0] now_slot_i,
    input logic [NEAR_SLOT_W-1:0] next_slot_i,
    input logic [     NEAR_W-1:0] gap_i,

    // Head
    input  logic [NEAR_W-1:0] head_near_i,
    input  logic [ DEP_W-1:0] head_dep_i,
    output logic              slot_passed_o,
    output logic              below_floor_o,
    output logic              ahead_o,
    output logic              schedule_o,
    output logic              far_below_o,
    output logic [NEAR_W-1:0] floor_near_o,
    output logic [NEAR_W-1:0] base_near_o,
    output logic [NEAR_W-1:0] next_near_o,
    output logic [NEAR_W-1:0] own_sum_o,
    input  logic [NEAR_W-1:0] adj_i,
    output logic [NEAR_W-1:0] adj_sum_o,
    output logic [ DEP_W-1:0] head_full_o,
    output logic [ DEP_W-1:0] next_full_o,

    // Slot tests of each next departure against next cycle's now
    output logic head_due_o,
    output logic floor_due_o,
    output logic base_due_o,
    output logic next_due_o,
    output logic own_due_o,
    output logic adj_due_o,

    // Load
    input  logic [ DEP_W-1:0] pf_dep_i,
    input  logic [ DEP_W-1:0] ring_dep_i,
    input  logic              load_ring_i,
    output logic [NEAR_W-1:0] load_near_o,
    output logic              load_far_o,
    output logic              load_behind_o
);

  // Narrow sum with its carry out, on a Kogge-Stone carry tree
  // Synthesis builds a plain add of this width as a ripple chain of full adders, which does
  // not fit the loop, so the carries are written out as a prefix tree of six levels.
  function automatic logic [NEAR_W:0] near_sum(input logic [NEAR_W-1:0] a,
                                               input logic [NEAR_W-1:0] b, input logic carry_in);
    logic [NEAR_W-1:0] propagate;
    logic [NEAR_W-1:0] group_generate;
    logic [NEAR_W-1:0] group_propagate;
    logic [NEAR_W-1:0] next_generate;
    logic [NEAR_W-1:0] next_propagate;
    logic [  NEAR_W:0] carry;

    propagate = a ^ b;
    group_generate = a & b;
    group_generate[0] = group_generate[0] | (propagate[0] & carry_in);
    group_propagate = propagate;
    for (int span = 1; span < NEAR_W; span = span * 2) begin
      next_generate  = group_generate;
      next_propagate = group_propagate;
      for (int bit_index = span; bit_index < NEAR_W; bit_index++) begin
        next_generate[bit_index] = group_generate[bit_index] |
            (group_propagate[bit_index] & group_generate[bit_index-span]);
        next_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
      group_generate  = next_generate;
      group_propagate = next_propagate;
    end
    carry = {group_generate, carry_in};
    return {carry[NEAR_W], propagate ^ carry[NEAR_W-1:0]};
  endfunction

  // Floor in parts
  logic [NEAR_W-1:0] floor_near;
  logic [HIGH_W-1:0] floor_high;
  logic [HIGH_W-1:0] floor_high_down;
  logic [HIGH_W-1:0] floor_high_up;
  logic [HIGH_W-1:0] floor_high_up_two;

  assign floor_near = floor_i[NEAR_W-1:0];
  assign floor_high = floor_i[DEP_W-1:NEAR_W];
  localparam logic [DEP_W-1:0] HIGH_ONE = DEP_W'(1) << NEAR_W;

  logic [DEP_W-1:0] floor_down;
  logic [DEP_W-1:0] floor_up;
  logic [DEP_W-1:0] floor_up_two;

  assign floor_down = tree_add(floor_i, ~HIGH_ONE, 1'b1);
  assign floor_up = tree_add(floor_i, HIGH_ONE, 1'b0);
  assign floor_up_two = tree_add(floor_i, HIGH_ONE << 1, 1'b0);
  assign floor_high_down = floor_down[DEP_W-1:NEAR_W];
  assign floor_high_up = floor_up[DEP_W-1:NEAR_W];
  assign floor_high_up_two = floor_up_two[DEP_W-1:NEAR_W];
  assign floor_near_o = floor_near;

  // Slot tests
  // A slot has passed once now is past its end, judged on now less the departure
  function automatic logic age_passed(input logic [NEAR_W:0] age);
    return !age[NEAR_W-1] && (age[NEAR_W-1:SLOT_LSB] != '0);
  endfunction

  function automatic logic near_slot_passed(input logic [NEAR_SLOT_W-1:0] slot,
                                            input logic [NEAR_SLOT_W-1:0] now_slot);
    return age_passed(near_sum({now_slot, SLOT_LSB'(0)}, ~{slot, SLOT_LSB'(0)}, 1'b1));
  endfunction

  // Slot of the head against now
  assign slot_passed_o = near_slot_passed(head_near_i[NEAR_W-1:SLOT_LSB], now_slot_i);

  // Ring threshold, now less the gap and the slack, a cycle behind now
  localparam logic [NEAR_W-1:0] RING_SLACK = NEAR_W'(64) << DEP_FRAC_W;

  logic [  NEAR_W:0] now_less_gap;
  logic [  NEAR_W:0] threshold_next;
  logic [NEAR_W-1:0] threshold;

  assign now_less_gap   = near_sum({now_slot_i, SLOT_LSB'(0)}, ~gap_i, 1'b1);
  assign threshold_next = near_sum(now_less_gap[NEAR_W-1:0], ~RING_SLACK, 1'b1);

  always_ff @(posedge clk_i) begin
    threshold <= threshold_next[NEAR_W-1:0];
  end

  // Next departure of a take
  // Both candidates, from the head's own departure and from the floor, are summed beside the
  // compare that picks between them, and so are both ring checks. The unsigned borrow of the
  // difference with the floor (wrap) is the carry into the upper bits.
  logic [NEAR_W:0] offset;
  logic below;
  logic wrap;
  logic [NEAR_W:0] own_sum;
  logic [NEAR_W:0] floor_sum;
  logic [NEAR_W:0] own_threshold;
  logic [NEAR_W:0] floor_threshold;
  logic [NEAR_W:0] adj_sum;

  assign offset = near_sum(head_near_i, ~floor_near, 1'b1);
  assign below = offset[NEAR_W-1];
  assign wrap = !offset[NEAR_W];
  assign own_sum = near_sum(head_near_i, gap_i, 1'b0);
  assign floor_sum = near_sum(floor_near, gap_i, 1'b0);
  assign own_threshold = near_sum(head_near_i, ~threshold, 1'b1);
  assign floor_threshold = near_sum(floor_near, ~threshold, 1'b1);
  // A held correction is added beside its compare with the floor, which takes the three
  // operands through one carry-save row, and a sum below the floor is clamped to it. Corrections
  // back to back then never walk the departure out of the narrow range.
  logic [NEAR_W-1:0] adj_save;
  logic [NEAR_W-1:0] adj_carry;
  logic [  NEAR_W:0] adj_offset;

  assign adj_sum = near_sum(head_near_i, adj_i, 1'b0);
  assign adj_save = head_near_i ^ adj_i ^ ~floor_near;
  assign adj_carry = (head_near_i & adj_i) | (head_near_i & ~floor_near) | (adj_i & ~floor_near);
  assign adj_offset = near_sum(adj_save, {adj_carry[NEAR_W-2:0], 1'b0}, 1'b1);
  assign adj_sum_o = adj_offset[NEAR_W-1] ? floor_near : adj_sum[NEAR_W-1:0];

  assign below_floor_o = below;
  assign ahead_o = !below && (offset[NEAR_W-2:REACH_LSB] != '0);
  assign schedule_o = below ? !floor_threshold[NEAR_W-1] : !own_threshold[NEAR_W-1];
  assign base_near_o = below ? floor_near : head_near_i;
  assign next_near_o = below ? floor_sum[NEAR_W-1:0] : own_sum[NEAR_W-1:0];
  assign own_sum_o = own_sum[NEAR_W-1:0];

  // Full departures
  logic [HIGH_W-1:0] head_high;
  logic [HIGH_W-1:0] next_high;

  always_comb begin
    head_high = floor_high;
    if (!below && wrap) begin
      head_high = floor_high_up;
    end else if (below && !wrap) begin
      head_high = floor_high_down;
    end
    if (below) begin
      next_high = floor_sum[NEAR_W] ? floor_high_up : floor_high;
    end else begin
      case ({
        wrap, own_sum[NEAR_W]
      })
        2'b00:   next_high = floor_high;
        2'b11:   next_high = floor_high_up_two;
        default: next_high = floor_high_up;
      endcase
    end
  end

  // Slots against next cycle's now
  // Every value the head register may take next is compared with the next now beside its own
  // sum, so the head registers its slot test and presents a QP from registers alone. A sum
  // a + b is tested in one carry tree as {now, ones} - a - b, whose upper bits are exactly
  // now less the slot of a + b.
  localparam logic [SLOT_LSB-1:0] LOW_ONES = '1;

  function automatic logic sum_passed(input logic [NEAR_W-1:0] a, input logic [NEAR_W-1:0] b,
                                      input logic [NEAR_SLOT_W-1:0] now_slot);
    logic [NEAR_W-1:0] now_ones;
    logic [NEAR_W-1:0] save;
    logic [NEAR_W-2:0] carry;
    now_ones = {now_slot, LOW_ONES};
    save = now_ones ^ ~a ^ ~b;
    carry = (now_ones[NEAR_W-2:0] & ~a[NEAR_W-2:0]) | (now_ones[NEAR_W-2:0] & ~b[NEAR_W-2:0]) |
        (~a[NEAR_W-2:0] & ~b[NEAR_W-2:0]);
    return age_passed(near_sum(save, {carry, 1'b1}, 1'b1));
  endfunction

  logic head_next_passed;
  logic floor_next_passed;
  logic own_next_passed;
  logic floor_sum_next_passed;
  logic adj_sum_next_passed;

  assign head_next_passed = near_slot_passed(head_near_i[NEAR_W-1:SLOT_LSB], next_slot_i);
  assign floor_next_passed = near_slot_passed(floor_near[NEAR_W-1:SLOT_LSB], next_slot_i);
  assign own_next_passed = sum_passed(head_near_i, gap_i, next_slot_i);
  assign floor_sum_next_passed = sum_passed(floor_near, gap_i, next_slot_i);
  assign adj_sum_next_passed = sum_passed(head_near_i, adj_i, next_slot_i);

  assign head_due_o = head_next_passed;
  assign floor_due_o = floor_next_passed;
  assign base_due_o = below ? floor_next_passed : head_next_passed;
  assign next_due_o = below ? floor_sum_next_passed : own_next_passed;
  assign own_due_o = own_next_passed;
  assign adj_due_o = adj_offset[NEAR_W-1] ? floor_next_passed : adj_sum_next_passed;

  assign head_full_o = {head_high, head_near_i};
  assign next_full_o = {next_high, next_near_o};

  // A far head compares its full departure with the floor. That compare feeds only the
  // release and the far flag, never the narrow loop.
  logic [DEP_W-1:0] far_offset;

  assign far_offset  = tree_add(head_dep_i, ~floor_i, 1'b1);
  assign far_below_o = far_offset[DEP_W-1];

  // Departure of a loaded QP
  // A departure more than 2^(REACH_LSB - 16) ns behind the floor is raised to it (behind),
  // and one that far past it makes the QP far. A departure closer behind keeps its own low
  // bits, because raising it could move it into a slot that has not passed. Both queue
  // fronts are compared beside the choice between them.
  logic [DEP_W-1:0] pf_offset;
  logic [DEP_W-1:0] ring_offset;
  logic [DEP_W-1:0] load_offset;
  logic [DEP_W-1:0] load_dep;
  logic load_below;
  logic load_behind;

  assign pf_offset = tree_add(pf_dep_i, ~floor_i, 1'b1);
  assign ring_offset = tree_add(ring_dep_i, ~floor_i, 1'b1);
  assign load_offset = load_ring_i ? ring_offset : pf_offset;
  assign load_dep = load_ring_i ? ring_dep_i : pf_dep_i;
  assign load_below = load_offset[DEP_W-1];
  assign load_behind = load_below && (load_offset[DEP_W-2:REACH_LSB] != '1);
  assign load_far_o = !load_below && (load_offset[DEP_W-2:REACH_LSB] != '0);
  assign load_near_o = load_behind ? floor_near : load_dep[NEAR_W-1:0];
  assign load_behind_o = load_behind;

  logic unused_bits;

  assign unused_bits = ^{
    load_dep[DEP_W-1:NEAR_W],
    floor_down[NEAR_W-1:0],
    floor_up[NEAR_W-1:0],
    floor_up_two[NEAR_W-1:0],
    now_less_gap[NEAR_W],
    threshold_next[NEAR_W],
    own_threshold[NEAR_W],
    floor_threshold[NEAR_W],
    adj_sum[NEAR_W],
    adj_offset[NEAR_W],
    adj_carry[NEAR_W-1]
  };

endmodule
