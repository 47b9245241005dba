// Transmit arbiter. Each cycle either the CNP request passes to the packet builder or one
// class head is offered as a grant. Classes are served by deficit round robin in bytes, and
// the selected class is kept in a register so a class can be granted on consecutive cycles.
module vg_txarb
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type head_t = vg_head_t,
    parameter type cnpreq_t = vg_cnpreq_t,
    parameter type grant_t = vg_grant_t,
    parameter type stat_inc_t = vg_stat_inc_t
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input vg_glob_param_t               glob_i,
    input logic            [NUM_TC-1:0] pfc_i,

    // Class heads from the pacer
    input  logic  [NUM_TC-1:0] head_valid_i,
    input  head_t [NUM_TC-1:0] head_i,
    output logic               take_o,
    output logic  [  TC_W-1:0] take_tc_o,

    // CNP requests from the notification point and to the packet builder
    input  logic    cnp_valid_i,
    output logic    cnp_ready_o,
    input  cnpreq_t cnp_i,
    output logic    cnp_valid_o,
    input  logic    cnp_ready_i,
    output cnpreq_t cnp_o,

    // Grants to the transport
    output logic   gnt_valid_o,
    input  logic   gnt_ready_i,
    output grant_t gnt_o,

    // Statistics
    output stat_inc_t stat_grants_o,
    output stat_inc_t stat_grant_bytes_o
);

  // Deficits stay within -16,383 and 255 x 4,096, so 22 signed bits hold them
  localparam int unsigned DEFICIT_W = 22;
  localparam int unsigned QUANTUM_SHIFT = 12;
  localparam int unsigned MAX_ROUNDS = 4;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic [2:0] rounds_t;

  // Registered inputs
  logic [NUM_TC-1:0] pause_q;
  logic builder_ready_q;
  logic grant_wait_q;

  // Selection and deficits
  logic sel_valid_q;
  logic [TC_W-1:0] sel_q;
  deficit_t [NUM_TC-1:0] deficit_q;

  // CNP pass-through
  logic cnp_allow;
  logic cnp_go;

  assign cnp_allow = !pause_q[cnp_i.tc] && builder_ready_q && !grant_wait_q;
  assign cnp_go = cnp_valid_i && cnp_allow;
  assign cnp_valid_o = cnp_go;
  assign cnp_o = cnp_i;
  assign cnp_ready_o = cnp_allow && cnp_ready_i;

  // Grant
  logic  grant_valid;
  logic  take;
  head_t sel_head;

  assign sel_head = head_i[sel_q];
  assign grant_valid = sel_valid_q && head_valid_i[sel_q] && !pause_q[sel_q] && !cnp_go;
  assign take = grant_valid && gnt_ready_i;

  assign gnt_valid_o = grant_valid;
  assign gnt_o.qpn = sel_head.qpn;
  assign gnt_o.tc = sel_q;
  assign gnt_o.len = sel_head.len;
  assign take_o = take;
  assign take_tc_o = sel_q;

  // Quantum multiples
  deficit_t [NUM_TC-1:0][MAX_ROUNDS:0] quantum;

  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      for (int k = 0; k <= MAX_ROUNDS; k++) begin
        quantum[c][k] = (DEFICIT_W'(prm_i[c].weight) * DEFICIT_W'(k)) << QUANTUM_SHIFT;
      end
    end
  end

  // Deficit plus k visits, without and with the selected grant charged
  logic [NUM_TC-1:0] eligible;
  deficit_t [NUM_TC-1:0][MAX_ROUNDS:0] credit_idle;
  deficit_t [MAX_ROUNDS:0] credit_taken;

  assign eligible = head_valid_i & ~pause_q;

  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      for (int k = 0; k <= MAX_ROUNDS; k++) begin
        credit_idle[c][k] = deficit_q[c] + quantum[c][k];
      end
    end
    for (int k = 0; k <= MAX_ROUNDS; k++) begin
      credit_taken[k] = deficit_q[sel_q] + quantum[sel_q][k] - DEFICIT_W'(sel_head.len);
    end
  end

  typedef struct packed {
    logic sel_valid;
    logic [TC_W-1:0] sel;
    deficit_t [NUM_TC-1:0] deficit;
  } arb_state_t;

  // One decision. A class that has run out is visited again after every other class, and a
  // class whose deficit needs several visits to turn positive gets them all in this cycle,
  // so a round of negative deficits never leaves a cycle without a grant.
  function automatic arb_state_t decide(
      input logic sel_valid, input logic [TC_W-1:0] sel, input logic [NUM_TC-1:0] has_head,
      input logic [NUM_TC-1:0] ready, input deficit_t [NUM_TC-1:0][MAX_ROUNDS:0] credit);
    arb_state_t next;
    rounds_t [NUM_TC-1:0] rounds;
    rounds_t fewest;
    logic found;
    logic [TC_W-1:0] cls;

    next.sel_valid = 1'b0;
    next.sel = sel;
    for (int c = 0; c < NUM_TC; c++) begin
      next.deficit[c] = has_head[c] ? credit[c][0] : '0;
    end

    if (sel_valid && ready[sel] && credit[sel][0] > 0) begin
      next.sel_valid = 1'b1;
    end else begin
      fewest = rounds_t'(MAX_ROUNDS);
      for (int c = 0; c < NUM_TC; c++) begin
        rounds[c] = rounds_t'(MAX_ROUNDS);
        for (int k = MAX_ROUNDS - 1; k >= 1; k--) begin
          if (credit[c][k] > 0) begin
            rounds[c] = rounds_t'(k);
          end
        end
        if (ready[c] && rounds[c] < fewest) begin
          fewest = rounds[c];
        end
      end

      found = 1'b0;
      for (int i = 1; i <= NUM_TC; i++) begin
        cls = sel + TC_W'(i);
        if (ready[cls]) begin
          if (!found && rounds[cls] == fewest) begin
            found = 1'b1;
            next.sel_valid = 1'b1;
            next.sel = cls;
            next.deficit[cls] = credit[cls][fewest];
          end else if (!found) begin
            next.deficit[cls] = credit[cls][fewest];
          end else begin
            next.deficit[cls] = credit[cls][fewest-1];
          end
        end
      end
    end
    return next;
  endfunction

  // The transport's ready only picks between two finished decisions
  arb_state_t hold_state;
  arb_state_t idle_state;
  arb_state_t taken_state;
  arb_state_t next_state;
  deficit_t [NUM_TC-1:0][MAX_ROUNDS:0] credit_after_take;

  always_comb begin
    credit_after_take = credit_idle;
    credit_after_take[sel_q] = credit_taken;
  end

  always_comb begin
    hold_state.sel_valid = sel_valid_q;
    hold_state.sel = sel_q;
    for (int c = 0; c < NUM_TC; c++) begin
      hold_state.deficit[c] = head_valid_i[c] ? deficit_q[c] : '0;
    end
  end

  assign idle_state  = decide(sel_valid_q, sel_q, head_valid_i, eligible, credit_idle);
  assign taken_state = decide(sel_valid_q, sel_q, head_valid_i, eligible, credit_after_take);

  always_comb begin
    if (!grant_valid) begin
      next_state = idle_state;
    end else if (gnt_ready_i) begin
      next_state = taken_state;
    end else begin
      next_state = hold_state;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_q <= TC_W'(NUM_TC - 1);
      deficit_q <= '0;
    end else begin
      sel_valid_q <= next_state.sel_valid;
      sel_q <= next_state.sel;
      deficit_q <= next_state.deficit;
    end
  end

  // Pause, builder ready and waiting grant, one cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_q <= '0;
      builder_ready_q <= 1'b0;
      grant_wait_q <= 1'b0;
    end else begin
      pause_q <= pfc_i;
      builder_ready_q <= cnp_ready_i;
      grant_wait_q <= grant_valid && !gnt_ready_i;
    end
  end

  // Statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_grants_o <= '0;
      stat_grant_bytes_o <= '0;
    end else begin
      stat_grants_o.valid <= take;
      stat_grants_o.tc <= sel_q;
      stat_grants_o.amount <= BYTES_W'(1);
      stat_grant_bytes_o.valid <= take;
      stat_grant_bytes_o.tc <= sel_q;
      stat_grant_bytes_o.amount <= BYTES_W'(sel_head.len);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{prm_i, glob_i};

  // Checks
`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_qp <= (1 << QPN_W))
    else $error("vg_txarb: QPN field too narrow for the configuration");
  end

  property p_grant_held;
    @(posedge clk_i) disable iff (!rst_ni)
      gnt_valid_o && !gnt_ready_i
      |=> !head_valid_i[sel_q] || pause_q[sel_q] || (gnt_valid_o && $stable(
        gnt_o
    ));
  endproperty
  assert property (p_grant_held)
  else $error("vg_txarb: presented grant dropped without a pause or flush");

  property p_one_port;
    @(posedge clk_i) disable iff (!rst_ni) !(gnt_valid_o && cnp_valid_o);
  endproperty
  assert property (p_one_port)
  else $error("vg_txarb: grant and CNP request presented together");

  property p_no_paused_grant;
    @(posedge clk_i) disable iff (!rst_ni) gnt_valid_o |-> !pause_q[gnt_o.tc];
  endproperty
  assert property (p_no_paused_grant)
  else $error("vg_txarb: grant for a paused class");

  property p_no_paused_cnp;
    @(posedge clk_i) disable iff (!rst_ni) cnp_valid_o |-> !pause_q[cnp_o.tc];
  endproperty
  assert property (p_no_paused_cnp)
  else $error("vg_txarb: CNP request for a paused class");

  property p_selected_positive;
    @(posedge clk_i) disable iff (!rst_ni) gnt_valid_o |-> deficit_q[sel_q] > 0;
  endproperty
  assert property (p_selected_positive)
  else $error("vg_txarb: grant from a class without deficit");

  property p_deficit_bound;
    @(posedge clk_i) disable iff (!rst_ni)
      deficit_q[sel_q] > -deficit_t'(1 << LEN_W) &&
      deficit_q[sel_q] <= deficit_t'(256 << QUANTUM_SHIFT);
  endproperty
  assert property (p_deficit_bound)
  else $error("vg_txarb: deficit out of range");

  property p_weight_set;
    @(posedge clk_i) disable iff (!rst_ni) prm_i[sel_q].weight != '0;
  endproperty
  assert property (p_weight_set)
  else $error("vg_txarb: class weight of zero");

  property p_take_known;
    @(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {take_o, gnt_valid_o, cnp_valid_o}
    );
  endproperty
  assert property (p_take_known)
  else $error("vg_txarb: unknown handshake");
`endif

endmodule
