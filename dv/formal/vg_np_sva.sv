// Notification point rules as concurrent assertions, bound into vg_np
module vg_np_sva
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter int unsigned DRAIN_CYCLES = 10
) (
    input logic clk_i,
    input logic rst_ni,
    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input vg_glob_param_t glob_i,
    input logic [TS_W-1:0] now_ns_i,
    input logic rx_valid_i,
    input vg_rxmeta_t rx_i,
    input logic qpctl_valid_i,
    input logic qpctl_ready_o,
    input vg_qp_ctl_t qpctl_i,
    input logic cnp_valid_o,
    input logic cnp_shown_i,
    input logic cnp_ready_i,
    input vg_cnpreq_t cnp_o,
    input logic err_queue_full_o
);

  localparam int unsigned NQ = CFG.num_qp;

  // Per-QP history seen at the ports
  logic accept;
  logic accept_q;
  logic mark;
  logic [NQ-1:0] created;
  logic [NQ-1:0] destroyed;
  logic [NQ-1:0] mark_since;
  logic [NQ-1:0] sent_before;
  logic [NQ-1:0][TS_W-1:0] sent_at;
  logic [NQ-1:0] waiting;
  logic [NQ-1:0][15:0] waiting_age;
  logic drain_mode;
  logic shown_before;
  logic [QPN_W-1:0] shown_qpn;
  logic [TC_W-1:0] shown_tc;

  assign accept = cnp_valid_o && cnp_ready_i;
  assign mark = rx_valid_i && rx_i.ce && !rx_i.cnp && rx_i.qpn < QPN_W'(NQ);

  // The drain bound applies while the packet builder is always ready and the cap is off
  assign drain_mode = cnp_ready_i && glob_i.cap_interval == '0;

  // Request and class at the first cycle at the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_before <= 1'b0;
      shown_qpn <= '0;
      shown_tc <= '0;
    end else begin
      if (cnp_shown_i && !shown_before) begin
        shown_qpn <= cnp_o.qpn;
        shown_tc  <= cnp_o.tc;
      end
      shown_before <= shown_before ? !accept : cnp_shown_i && !accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
      created <= '0;
      destroyed <= '0;
      mark_since <= '0;
      sent_before <= '0;
      sent_at <= '0;
      waiting <= '0;
      waiting_age <= '0;
    end else begin
      accept_q <= accept;
      for (int q = 0; q < NQ; q++) begin
        if (waiting[q]) waiting_age[q] <= waiting_age[q] + 16'd1;
        if (mark && rx_i.qpn == QPN_W'(q)) begin
          mark_since[q] <= 1'b1;
          if (!waiting[q] && created[q] && drain_mode && prm_i[rx_i.tc].n_ns == '0) begin
            waiting[q] <= 1'b1;
            waiting_age[q] <= '0;
          end
        end
        if (accept && cnp_o.qpn == QPN_W'(q)) begin
          waiting[q] <= 1'b0;
          mark_since[q] <= 1'b0;
          sent_before[q] <= 1'b1;
          sent_at[q] <= now_ns_i;
        end
        if (!drain_mode) waiting[q] <= 1'b0;
      end
      if (qpctl_valid_i && qpctl_ready_o && qpctl_i.qpn < QPN_W'(NQ)) begin
        created[qpctl_i.qpn] <= qpctl_i.create;
        if (!qpctl_i.create) destroyed[qpctl_i.qpn] <= 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); request_fields :
  assert property (cnp_valid_o |-> cnp_o.qpn < QPN_W'(NQ))
  else $error("vg_np_sva: CNP request with a bad QPN");

  request_class :
  assert property (cnp_valid_o |-> shown_before ? cnp_o.qpn == shown_qpn && cnp_o.tc == shown_tc :
                   cnp_o.tc == glob_i.cnp_tc)
  else $error("vg_np_sva: CNP request changed since its first cycle at the port");

  request_kept :
  assert property (shown_before |-> cnp_valid_o)
  else $error("vg_np_sva: CNP request dropped after its first cycle at the port");

  request_has_mark :
  assert property (accept |-> mark_since[cnp_o.qpn])
  else $error("vg_np_sva: CNP request without a mark since the last one");

  one_per_two_cycles :
  assert property (accept_q |-> !cnp_valid_o)
  else $error("vg_np_sva: CNP requests in consecutive cycles");

  queue_never_full :
  assert property (destroyed == '0 && NQ <= CFG.np_queue_depth |-> !err_queue_full_o)
  else $error("vg_np_sva: CNP queue full with at most one request per QP");

  window_kept :
  assert property (accept && sent_before[cnp_o.qpn] && destroyed[cnp_o.qpn] == 1'b0 |->
                   now_ns_i - sent_at[cnp_o.qpn] >= TS_W'(prm_i[cnp_o.tc].n_ns))
  else $error("vg_np_sva: two CNP requests for one QP closer than N");

  for (genvar q = 0; q < NQ; q++) begin : g_drain
    drained_in_time :
    assert property (waiting[q] |-> waiting_age[q] < 16'(DRAIN_CYCLES))
    else $error("vg_np_sva: CNP request for QP %0d not sent in time", q);
  end

endmodule
