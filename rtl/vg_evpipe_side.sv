// Side-effect queues of the event pipeline. The pipeline cannot stall between read and
// write-back, so it only issues an event when every queue has room for all events in flight.
module vg_evpipe_side
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type rate_upd_t = vg_rate_upd_t,
    parameter type arm_t = vg_arm_t,
    parameter type epoch_wr_t = vg_epoch_wr_t,
    parameter type qp_ctl_t = vg_qp_ctl_t,
    parameter int unsigned FLIGHT_W = 4,
    localparam int unsigned DEPTH = (CFG.side_fifo_depth > 1) ? CFG.side_fifo_depth : 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Write-back
    input logic      rate_push_i,
    input rate_upd_t rate_i,
    input logic      arm_push_i,
    input arm_t      arm_i,
    input logic      epoch_push_i,
    input epoch_wr_t epoch_i,
    input logic      qpctl_push_i,
    input qp_ctl_t   qpctl_i,

    // Room for the events in flight, and nothing left to hand off
    input  logic [FLIGHT_W-1:0] in_flight_i,
    output logic                room_o,
    output logic                empty_o,

    // Receivers
    output logic      rate_valid_o,
    input  logic      rate_ready_i,
    output rate_upd_t rate_o,
    output logic      arm_valid_o,
    input  logic      arm_ready_i,
    output arm_t      arm_o,
    output logic      epoch_valid_o,
    input  logic      epoch_ready_i,
    output epoch_wr_t epoch_o,
    output logic      qpctl_valid_o,
    input  logic      qpctl_ready_i,
    output qp_ctl_t   qpctl_o
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SUM_W = ((CNT_W > FLIGHT_W) ? CNT_W : FLIGHT_W) + 1;

  logic [CNT_W-1:0] rate_count;
  logic [CNT_W-1:0] arm_count;
  logic [CNT_W-1:0] epoch_count;
  logic [CNT_W-1:0] qpctl_count;
  logic rate_push_ready;
  logic arm_push_ready;
  logic epoch_push_ready;
  logic qpctl_push_ready;

  function automatic logic fits(input logic [CNT_W-1:0] count, input logic [FLIGHT_W-1:0] flight);
    return (SUM_W'(count) + SUM_W'(flight)) < SUM_W'(DEPTH);
  endfunction

  assign room_o = fits(
      rate_count, in_flight_i
  ) && fits(
      arm_count, in_flight_i
  ) && fits(
      epoch_count, in_flight_i
  ) && fits(
      qpctl_count, in_flight_i
  );
  assign empty_o = (rate_count == '0) && (arm_count == '0) && (epoch_count == '0) &&
      (qpctl_count == '0);

  vg_fifo #(
      .T    (rate_upd_t),
      .DEPTH(DEPTH)
  ) u_rate_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rate_push_i),
      .push_ready_o(rate_push_ready),
      .push_data_i (rate_i),
      .pop_valid_o (rate_valid_o),
      .pop_ready_i (rate_ready_i),
      .pop_data_o  (rate_o),
      .count_o     (rate_count)
  );

  vg_fifo #(
      .T    (arm_t),
      .DEPTH(DEPTH)
  ) u_arm_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(arm_push_i),
      .push_ready_o(arm_push_ready),
      .push_data_i (arm_i),
      .pop_valid_o (arm_valid_o),
      .pop_ready_i (arm_ready_i),
      .pop_data_o  (arm_o),
      .count_o     (arm_count)
  );

  vg_fifo #(
      .T    (epoch_wr_t),
      .DEPTH(DEPTH)
  ) u_epoch_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(epoch_push_i),
      .push_ready_o(epoch_push_ready),
      .push_data_i (epoch_i),
      .pop_valid_o (epoch_valid_o),
      .pop_ready_i (epoch_ready_i),
      .pop_data_o  (epoch_o),
      .count_o     (epoch_count)
  );

  vg_fifo #(
      .T    (qp_ctl_t),
      .DEPTH(DEPTH)
  ) u_qpctl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(qpctl_push_i),
      .push_ready_o(qpctl_push_ready),
      .push_data_i (qpctl_i),
      .pop_valid_o (qpctl_valid_o),
      .pop_ready_i (qpctl_ready_i),
      .pop_data_o  (qpctl_o),
      .count_o     (qpctl_count)
  );

  // Ready is only read by the checks
  logic unused_ready;
  assign unused_ready = ^{rate_push_ready, arm_push_ready, epoch_push_ready, qpctl_push_ready};

  // Checks
`ifndef SYNTHESIS
  property p_rate_room;
    @(posedge clk_i) disable iff (!rst_ni) rate_push_i |-> rate_push_ready;
  endproperty
  assert property (p_rate_room)
  else $error("vg_evpipe_side: rate queue full at write-back");

  property p_arm_room;
    @(posedge clk_i) disable iff (!rst_ni) arm_push_i |-> arm_push_ready;
  endproperty
  assert property (p_arm_room)
  else $error("vg_evpipe_side: arm queue full at write-back");

  property p_epoch_room;
    @(posedge clk_i) disable iff (!rst_ni) epoch_push_i |-> epoch_push_ready;
  endproperty
  assert property (p_epoch_room)
  else $error("vg_evpipe_side: epoch queue full at write-back");

  property p_qpctl_room;
    @(posedge clk_i) disable iff (!rst_ni) qpctl_push_i |-> qpctl_push_ready;
  endproperty
  assert property (p_qpctl_room)
  else $error("vg_evpipe_side: QP control queue full at write-back");
`endif

endmodule
