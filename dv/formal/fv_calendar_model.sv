// Per-QP view of the pacer and arbiter ports, shared by the calendar proof and its checker
module fv_calendar_model
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_PROOF,
    localparam int unsigned NQ = CFG.num_qp,
    localparam int unsigned QW = $clog2(CFG.num_qp),
    localparam int unsigned WAIT_W = 8,
    localparam int unsigned AGE_W = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input logic [TS_W-1:0] now_ns_i,
    input logic [TS_FRAC_W-1:0] now_frac_i,
    input logic bl_valid_i,
    input logic bl_ready_i,
    input vg_backlog_t bl_i,
    input logic ivl_valid_i,
    input vg_ivl_upd_t ivl_i,
    input logic [NUM_TC-1:0] head_valid_i,
    input vg_head_t [NUM_TC-1:0] head_i,
    input logic take_i,
    input logic [TC_W-1:0] take_tc_i,
    input logic qp_done_i,
    input logic [QPN_W-1:0] qp_done_qpn_i,
    input logic [NUM_TC-1:0] pfc_i,
    input logic gnt_valid_i,
    input vg_grant_t gnt_i,

    output logic [DEP_W-1:0] now_dep_o,
    output logic [NUM_TC-1:0] paced_o,
    output logic [NUM_TC-1:0] pause_q_o,
    output logic [NUM_TC-1:0] head_new_o,
    output logic [NUM_TC-1:0] head_kept_o,
    output logic [NUM_TC-1:0] head_flushed_o,
    output vg_head_t [NUM_TC-1:0] head_q_o,
    output logic [NQ-1:0] live_o,
    output logic [NQ-1:0] present_ok_o,
    output logic [NQ-1:0][TC_W-1:0] cls_o,
    output logic [NQ-1:0][LEN_W-1:0] len_cur_o,
    output logic [NQ-1:0][LEN_W-1:0] len_prev_o,
    output logic [NQ-1:0] len_settled_o,
    output logic [NQ-1:0][DEP_W-1:0] earliest_o,
    output logic [NQ-1:0] pending_o,
    output logic [NQ-1:0][WAIT_W-1:0] pending_age_o,
    output logic [NQ-1:0] pending_create_o,
    output logic [NQ-1:0][WAIT_W-1:0] wait_o,
    output logic [NQ-1:0] due_o
);

  // Time in departure units, registered as the pacer registers it where it enters
  logic [DEP_W-1:0] now_dep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_dep <= '0;
    end else begin
      now_dep <= {now_ns_i, now_frac_i[TS_FRAC_W-1-:DEP_FRAC_W]};
    end
  end

  assign now_dep_o = now_dep;

  for (genvar c = 0; c < NUM_TC; c++) begin : g_paced
    assign paced_o[c] = (prm_i[c].mode != MODE_UNLIMITED);
  end

  // Head history
  vg_head_t [NUM_TC-1:0] head_q;
  logic [NUM_TC-1:0] took;
  logic [NUM_TC-1:0] took_q;
  logic [NUM_TC-1:0] shown;
  logic [NUM_TC-1:0] shown_q;

  always_comb begin
    took  = '0;
    shown = '0;
    if (take_i) took[take_tc_i] = 1'b1;
    if (gnt_valid_i) shown[gnt_i.tc] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      took_q <= '0;
      shown_q <= '0;
      pause_q_o <= '0;
    end else begin
      head_q <= head_i;
      took_q <= took;
      shown_q <= shown;
      pause_q_o <= pfc_i;
    end
  end

  assign head_q_o = head_q;

  // A head is held only after the arbiter showed it at the port without a take. Any other
  // valid head is new and is checked again in every cycle.
  logic [NQ-1:0] destroying;

  for (genvar c = 0; c < NUM_TC; c++) begin : g_head
    logic [QW-1:0] prev_q;

    assign prev_q = head_q[c].qpn[QW-1:0];
    assign head_kept_o[c] = shown_q[c] && !took_q[c];
    assign head_new_o[c] = head_valid_i[c] && !head_kept_o[c];
    assign head_flushed_o[c] = head_kept_o[c] && (32'(head_q[c].qpn) < NQ) && destroying[prev_q];
  end

  // Creates and destroys in flight: at most one per QP under the stimulus rules
  logic [NQ-1:0] pending;
  logic [NQ-1:0] pending_create;
  logic [NQ-1:0][WAIT_W-1:0] pending_age;
  logic [NQ-1:0] live;
  logic [NQ-1:0][TC_W-1:0] cls;
  logic [NQ-1:0][IVL_EXP_W-1:0] ivl_exp;
  logic [NQ-1:0][IVL_MANT_W-1:0] ivl_mant;
  logic [NQ-1:0][LEN_W-1:0] len_cur;
  logic [NQ-1:0][LEN_W-1:0] len_prev;
  logic [NQ-1:0][AGE_W-1:0] len_age;
  logic [NQ-1:0][DEP_W-1:0] earliest;
  logic [NQ-1:0][WAIT_W-1:0] wait_count;
  logic [NQ-1:0] due;

  logic [QW-1:0] ivl_q;
  logic [QW-1:0] bl_q;
  logic [QW-1:0] done_q;
  logic [QW-1:0] gnt_q;
  logic ivl_ctl;
  logic bl_in;

  assign ivl_q = ivl_i.qpn[QW-1:0];
  assign bl_q = bl_i.qpn[QW-1:0];
  assign done_q = qp_done_qpn_i[QW-1:0];
  assign gnt_q = gnt_i.qpn[QW-1:0];
  assign ivl_ctl = ivl_valid_i && (ivl_i.op == RU_CREATE || ivl_i.op == RU_DESTROY) &&
                   (32'(ivl_i.qpn) < NQ);
  assign bl_in = bl_valid_i && bl_ready_i && (32'(bl_i.qpn) < NQ) && live[bl_q] &&
                 bl_i.tc == cls[bl_q];

  // A take moves the QP's departure to at least max(d, now - allowance) + L x ivl, in
  // departure units with the product truncated, as the interface specification gives it
  logic [DEP_W-1:0] take_floor;
  logic [DEP_W-1:0] take_base;
  logic [LEN_W+IVL_MANT_W-1:0] take_product;
  logic [DEP_W-1:0] take_gap;
  logic [IVL_EXP_W-1:0] take_exp;

  logic [DEP_W-1:0] allowance_dep;

  assign allowance_dep = DEP_W'({prm_i[gnt_i.tc].allowance_ns, DEP_FRAC_W'(0)});
  assign take_floor = (now_dep > allowance_dep) ? now_dep - allowance_dep : '0;
  assign take_base = (earliest[gnt_q] > take_floor) ? earliest[gnt_q] : take_floor;
  assign take_exp = ivl_exp[gnt_q];
  assign take_product = (LEN_W + IVL_MANT_W)'(gnt_i.len) * (LEN_W + IVL_MANT_W)'(ivl_mant[gnt_q]);
  assign take_gap = (take_exp >= IVL_EXP_W'(IVL_BIAS - DEP_FRAC_W)) ?
      DEP_W'(take_product) << (take_exp - IVL_EXP_W'(IVL_BIAS - DEP_FRAC_W)) :
      DEP_W'(take_product >> (IVL_EXP_W'(IVL_BIAS - DEP_FRAC_W) - take_exp));

  // The head of a QP's class does not move while it waits on the arbiter
  logic [NUM_TC-1:0] class_blocked;
  logic [NQ-1:0] len_settled;

  logic destroy_busy;

  assign class_blocked = head_valid_i & ~took;
  assign destroy_busy  = (destroying != '0);

  // A report settles six cycles after its acceptance
  for (genvar q = 0; q < NQ; q++) begin : g_settled
    assign len_settled[q] = (len_age[q] >= AGE_W'(5));
  end

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      due[q] = live[q] && len_cur[q] != '0 && len_settled[q] &&
               (!paced_o[cls[q]] || now_dep[DEP_W-1:SLOT_LSB] > earliest[q][DEP_W-1:SLOT_LSB]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending <= '0;
      pending_create <= '0;
      pending_age <= '0;
      live <= '0;
      destroying <= '0;
      cls <= '0;
      ivl_exp <= '0;
      ivl_mant <= '0;
      len_cur <= '0;
      len_prev <= '0;
      len_age <= '1;
      earliest <= '0;
      wait_count <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (pending[q] && pending_age[q] != '1) pending_age[q] <= pending_age[q] + WAIT_W'(1);
        if (len_age[q] != '1) len_age[q] <= len_age[q] + AGE_W'(1);

        // Due and not shown, counted only while its class head moves and no destroy stops
        // the calendar
        if (head_valid_i[cls[q]] && head_i[cls[q]].qpn == QPN_W'(q)) begin
          wait_count[q] <= '0;
        end else if (!due[q]) begin
          wait_count[q] <= '0;
        end else if (!class_blocked[cls[q]] && !destroy_busy && wait_count[q] != '1) begin
          wait_count[q] <= wait_count[q] + WAIT_W'(1);
        end
      end

      if (ivl_ctl) begin
        pending[ivl_q] <= 1'b1;
        pending_create[ivl_q] <= (ivl_i.op == RU_CREATE);
        pending_age[ivl_q] <= '0;
        if (ivl_i.op == RU_CREATE) begin
          cls[ivl_q] <= ivl_i.tc;
          ivl_exp[ivl_q] <= ivl_i.ivl.exp;
          ivl_mant[ivl_q] <= ivl_i.ivl.mant;
        end else begin
          live[ivl_q] <= 1'b0;
          destroying[ivl_q] <= 1'b1;
        end
      end

      if (qp_done_i && 32'(qp_done_qpn_i) < NQ && pending[done_q]) begin
        pending[done_q] <= 1'b0;
        if (pending_create[done_q]) begin
          live[done_q] <= 1'b1;
          len_cur[done_q] <= '0;
          len_prev[done_q] <= '0;
          len_age[done_q] <= '1;
          earliest[done_q] <= '0;
        end else begin
          destroying[done_q] <= 1'b0;
        end
      end

      if (bl_in) begin
        len_prev[bl_q] <= len_cur[bl_q];
        len_cur[bl_q]  <= bl_i.len;
        len_age[bl_q]  <= '0;
      end

      if (take_i && 32'(gnt_i.qpn) < NQ) earliest[gnt_q] <= take_base + take_gap;
    end
  end

  assign live_o = live;
  assign present_ok_o = live | destroying;
  assign cls_o = cls;
  assign len_cur_o = len_cur;
  assign len_prev_o = len_prev;
  assign earliest_o = earliest;
  assign pending_o = pending;
  assign pending_age_o = pending_age;
  assign pending_create_o = pending_create;
  assign wait_o = wait_count;
  assign due_o = due;

  assign len_settled_o = len_settled;

endmodule
