// Timing wheel rules as concurrent assertions, bound into vg_twheel
module vg_twheel_sva
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter int unsigned LATE_US = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tb_load_i,
    input logic [US_W-1:0] now_us_o,
    input logic arm_valid_i,
    input logic arm_ready_o,
    input vg_arm_t arm_i,
    input logic timer_valid_o,
    input logic timer_ready_i,
    input vg_timer_ev_t timer_o
);

  localparam int unsigned NQ = CFG.num_qp;
  localparam logic [DL_W-1:0] DL_HALF = DL_W'(1) << (DL_W - 1);

  // Node model from the arms and the events taken. A node armed again while it may already
  // have fired is marked unsure, and its next event is not checked for lateness or timing.
  logic [NQ-1:0] armed;
  logic [NQ-1:0] unsure;
  logic [NQ-1:0][DL_W-1:0] deadline;
  logic [NQ-1:0][GEN_W-1:0] gen;
  logic loaded;
  logic ready_always;
  logic seen_ready;
  logic [4:0] stall;
  logic [DL_W-1:0] now_dl;

  assign now_dl = now_us_o[DL_W-1:0];

  function automatic logic passed(input logic [DL_W-1:0] dl, input logic [DL_W-1:0] now);
    return DL_W'(now - dl) < DL_HALF;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= '0;
      unsure <= '0;
      deadline <= '0;
      gen <= '0;
      loaded <= 1'b0;
      ready_always <= 1'b1;
      seen_ready <= 1'b0;
      stall <= '0;
    end else begin
      if (tb_load_i) loaded <= 1'b1;
      if (!timer_ready_i) ready_always <= 1'b0;
      if (arm_ready_o) seen_ready <= 1'b1;
      if (arm_ready_o || !seen_ready) stall <= '0;
      else if (stall != 5'h1f) stall <= stall + 5'd1;
      if (timer_valid_o && timer_ready_i && timer_o.qpn < QPN_W'(NQ)) begin
        armed[timer_o.qpn]  <= 1'b0;
        unsure[timer_o.qpn] <= 1'b0;
      end
      if (arm_valid_i && arm_ready_o && arm_i.qpn < QPN_W'(NQ)) begin
        armed[arm_i.qpn] <= !arm_i.disarm;
        if (armed[arm_i.qpn] && DL_W'(deadline[arm_i.qpn] - now_dl) < DL_W'(3)) begin
          unsure[arm_i.qpn] <= 1'b1;
        end
        if (!arm_i.disarm) begin
          deadline[arm_i.qpn] <= arm_i.deadline;
          gen[arm_i.qpn] <= arm_i.gen;
        end
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); arm_stall :
  assert property (stall <= 5'd8)
  else $error("vg_twheel_sva: arm_ready_o low for more than 8 cycles");

  event_expected :
  assert property (timer_valid_o && !unsure[timer_o.qpn] |->
                   timer_o.qpn < QPN_W'(NQ) && armed[timer_o.qpn] &&
                   timer_o.gen == gen[timer_o.qpn])
  else $error("vg_twheel_sva: timer event for a node that is not armed");

  event_not_early :
  assert property (timer_valid_o && !unsure[timer_o.qpn] && !loaded |-> passed(
      deadline[timer_o.qpn], now_dl
  ))
  else $error("vg_twheel_sva: timer event before its deadline");

  for (genvar q = 0; q < NQ; q++) begin : g_late
    event_in_time :
    assert property (ready_always && !loaded && armed[q] && !unsure[q] && passed(
        deadline[q], now_dl
    ) |-> DL_W'(now_dl - deadline[q]) <= DL_W'(LATE_US))
    else $error("vg_twheel_sva: timer event for QP %0d more than %0d us late", q, LATE_US);
  end

endmodule
