// Calendar rules as concurrent assertions, on the ports of the pacer and the arbiter
module vg_calendar_sva
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_PROOF,
    parameter int unsigned WAIT_BOUND = 40,
    parameter int unsigned DONE_BOUND = 32,
    // A create of a QPN whose old calendar entry is still linked waits until the walk or the
    // cascade drops it, at most the span of the coarse calendar (512 ns at the proof size)
    parameter int unsigned CREATE_BOUND = 200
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
    input vg_grant_t gnt_i
);

  localparam int unsigned NQ = CFG.num_qp;
  localparam int unsigned QW = $clog2(NQ);
  localparam int unsigned WAIT_W = 8;

  logic [DEP_W-1:0] now_dep;
  logic [NUM_TC-1:0] paced;
  logic [NUM_TC-1:0] pause_q;
  logic [NUM_TC-1:0] head_new;
  logic [NUM_TC-1:0] head_kept;
  logic [NUM_TC-1:0] head_flushed;
  vg_head_t [NUM_TC-1:0] head_q;
  logic [NQ-1:0] live;
  logic [NQ-1:0] present_ok;
  logic [NQ-1:0][TC_W-1:0] cls;
  logic [NQ-1:0][LEN_W-1:0] len_cur;
  logic [NQ-1:0][LEN_W-1:0] len_prev;
  logic [NQ-1:0] len_settled;
  logic [NQ-1:0][DEP_W-1:0] earliest;
  logic [NQ-1:0] pending;
  logic [NQ-1:0][WAIT_W-1:0] pending_age;
  logic [NQ-1:0] pending_create;
  logic [NQ-1:0][WAIT_W-1:0] wait_count;
  logic [NQ-1:0] due;

  fv_calendar_model #(
      .CFG(CFG)
  ) u_model (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .prm_i           (prm_i),
      .now_ns_i        (now_ns_i),
      .now_frac_i      (now_frac_i),
      .bl_valid_i      (bl_valid_i),
      .bl_ready_i      (bl_ready_i),
      .bl_i            (bl_i),
      .ivl_valid_i     (ivl_valid_i),
      .ivl_i           (ivl_i),
      .head_valid_i    (head_valid_i),
      .head_i          (head_i),
      .take_i          (take_i),
      .take_tc_i       (take_tc_i),
      .qp_done_i       (qp_done_i),
      .qp_done_qpn_i   (qp_done_qpn_i),
      .pfc_i           (pfc_i),
      .gnt_valid_i     (gnt_valid_i),
      .gnt_i           (gnt_i),
      .now_dep_o       (now_dep),
      .paced_o         (paced),
      .pause_q_o       (pause_q),
      .head_new_o      (head_new),
      .head_kept_o     (head_kept),
      .head_flushed_o  (head_flushed),
      .head_q_o        (head_q),
      .live_o          (live),
      .present_ok_o    (present_ok),
      .cls_o           (cls),
      .len_cur_o       (len_cur),
      .len_prev_o      (len_prev),
      .len_settled_o   (len_settled),
      .earliest_o      (earliest),
      .pending_o       (pending),
      .pending_age_o   (pending_age),
      .pending_create_o(pending_create),
      .wait_o          (wait_count),
      .due_o           (due)
  );

  logic up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) up <= 1'b0;
    else up <= 1'b1;
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || !up);

  for (genvar c = 0; c < NUM_TC; c++) begin : g_class
    logic [QW-1:0] q;

    assign q = head_i[c].qpn[QW-1:0];

    head_owner :
    assert property (head_valid_i[c] |->
                     head_i[c].qpn < QPN_W'(NQ) && present_ok[q] && cls[q] == TC_W'(c))
    else $error("vg_calendar_sva: class %0d presents a QP that is not its own and live", c);

    head_length :
    assert property (head_new[c] |-> head_i[c].len != '0 &&
                     (head_i[c].len == len_cur[q] || (!len_settled[q] && head_i[c].len == len_prev[q])))
    else $error("vg_calendar_sva: class %0d presents a length not in force", c);

    head_not_early :
    assert property (head_new[c] && paced[c] |->
                     now_dep[DEP_W-1:SLOT_LSB] > earliest[q][DEP_W-1:SLOT_LSB])
    else $error("vg_calendar_sva: class %0d presents QP %0d before its slot has passed", c, q);

    head_held :
    assert property (head_kept[c] && !head_flushed[c] |-> head_valid_i[c] && head_i[c] == head_q[c])
    else $error("vg_calendar_sva: class %0d changed or dropped a presented head", c);
  end

  grant_allowed :
  assert property (gnt_valid_i |-> !pause_q[gnt_i.tc] && head_valid_i[gnt_i.tc] &&
                   head_i[gnt_i.tc].qpn == gnt_i.qpn && gnt_i.qpn < QPN_W'(NQ) &&
                   present_ok[gnt_i.qpn[QW-1:0]] && cls[gnt_i.qpn[QW-1:0]] == gnt_i.tc)
  else $error("vg_calendar_sva: grant to a paused class or an ineligible QP");

  done_expected :
  assert property (qp_done_i |-> qp_done_qpn_i < QPN_W'(NQ) && pending[qp_done_qpn_i[QW-1:0]])
  else $error("vg_calendar_sva: completion without a create or destroy");

  for (genvar q = 0; q < NQ; q++) begin : g_qp
    done_in_time :
    assert property (pending_age[q] <= WAIT_W'(pending_create[q] ? CREATE_BOUND : DONE_BOUND))
    else $error("vg_calendar_sva: create or destroy of QP %0d not complete in time", q);

    due_in_time :
    assert property (wait_count[q] <= WAIT_W'(WAIT_BOUND))
    else $error("vg_calendar_sva: due QP %0d not presented in time", q);
  end

  logic unused;

  assign unused = ^{live, due};

endmodule
