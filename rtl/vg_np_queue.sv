// CNP request queue of the notification point, with the rate cap and the one presented
// request. A destroy marks the QP's queued requests dead, and the queue drops them at its head.
// A request is loaded only while a token and a stamp slot are free, and the presented register
// is reloaded at the earliest in the cycle after an accept. The presented register counts
// toward the depth, and its class and destroy follow the request's first cycle at the port.
module vg_np_queue
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    localparam int unsigned ADDR_W = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1,
    localparam int unsigned TICK_W = 16,
    localparam int unsigned TOKEN_W = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Rate cap and class of the requests
    input logic [ TICK_W-1:0] cap_interval_i,
    input logic [TOKEN_W-1:0] cap_burst_i,
    input logic [   TC_W-1:0] cnp_tc_i,

    // Requests from the decision, and destroys
    input  logic              enqueue_i,
    input  logic [ADDR_W-1:0] enqueue_addr_i,
    input  logic              destroy_i,
    input  logic [ADDR_W-1:0] destroy_addr_i,
    input  logic              slot_free_i,
    output logic              queue_room_o,
    output logic              queue_empty_o,

    // Presented request
    output logic              cnp_valid_o,
    input  logic              cnp_shown_i,
    input  logic              cnp_ready_i,
    output logic [ADDR_W-1:0] cnp_addr_o,
    output logic [  TC_W-1:0] cnp_tc_o,
    output logic              accept_o,
    output logic              accept_live_o
);

  localparam int unsigned QUEUE_DEPTH = CFG.np_queue_depth;
  localparam int unsigned QPTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int unsigned QCNT_W = $clog2(QUEUE_DEPTH + 1);

  // Queue, with a live bit per entry for destroys
  logic [QUEUE_DEPTH-1:0][ADDR_W-1:0] queue_addr_q;
  logic [QUEUE_DEPTH-1:0] queue_live_q;
  logic [QPTR_W-1:0] queue_wr_ptr_q;
  logic [QPTR_W-1:0] queue_rd_ptr_q;
  logic [QCNT_W-1:0] queue_count_q;
  logic queue_pop;
  logic head_live;
  logic pres_valid_q;

  assign queue_room_o = (queue_count_q + QCNT_W'(pres_valid_q)) < QCNT_W'(QUEUE_DEPTH);
  assign queue_empty_o = (queue_count_q == '0);
  assign head_live = queue_live_q[queue_rd_ptr_q];

  function automatic logic [QPTR_W-1:0] queue_next(input logic [QPTR_W-1:0] ptr);
    return (ptr == QPTR_W'(QUEUE_DEPTH - 1)) ? '0 : ptr + QPTR_W'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_ptr_q <= '0;
      queue_rd_ptr_q <= '0;
      queue_count_q  <= '0;
    end else begin
      if (enqueue_i) begin
        queue_wr_ptr_q <= queue_next(queue_wr_ptr_q);
      end
      if (queue_pop) begin
        queue_rd_ptr_q <= queue_next(queue_rd_ptr_q);
      end
      if (enqueue_i != queue_pop) begin
        queue_count_q <= enqueue_i ? queue_count_q + QCNT_W'(1) : queue_count_q - QCNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_live_q <= '0;
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (destroy_i && queue_addr_q[i] == destroy_addr_i) begin
          queue_live_q[i] <= 1'b0;
        end
      end
      if (enqueue_i) begin
        queue_live_q[queue_wr_ptr_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enqueue_i) begin
      queue_addr_q[queue_wr_ptr_q] <= enqueue_addr_i;
    end
  end

  // Rate cap
  logic cap_on;
  logic [TICK_W-1:0] tick_q;
  logic tick_token;
  logic [TOKEN_W-1:0] tokens_q;
  logic [TOKEN_W:0] tokens_sum;
  logic token_ok;

  assign cap_on = (cap_interval_i != '0);
  assign tick_token = cap_on && (TICK_W'(tick_q + TICK_W'(1)) >= cap_interval_i);
  assign token_ok = !cap_on || (tokens_q != '0);
  assign tokens_sum = (TOKEN_W + 1)'(tokens_q) + (TOKEN_W + 1)'(tick_token) -
      (TOKEN_W + 1)'(accept_o && tokens_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q   <= '0;
      tokens_q <= GLOB_PARAM_RESET.cap_burst;
    end else if (!cap_on) begin
      tick_q   <= '0;
      tokens_q <= cap_burst_i;
    end else begin
      tick_q <= tick_token ? '0 : tick_q + TICK_W'(1);
      tokens_q <= (tokens_sum > (TOKEN_W + 1)'(cap_burst_i)) ? cap_burst_i :
          tokens_sum[TOKEN_W-1:0];
    end
  end

  // Presented request, reloaded at most every other cycle
  logic pres_live_q;
  logic pres_shown_q;
  logic [ADDR_W-1:0] pres_addr_q;
  logic [TC_W-1:0] pres_tc_q;
  logic pres_load;
  logic pres_hit;
  logic pres_drop;

  assign pres_load = !pres_valid_q && (queue_count_q != '0) && head_live && token_ok && slot_free_i;
  assign queue_pop = (queue_count_q != '0) && (!head_live || pres_load);
  assign accept_o = cnp_valid_o && cnp_ready_i;
  assign pres_hit = destroy_i && pres_addr_q == destroy_addr_i;
  assign accept_live_o = accept_o && pres_live_q && !pres_hit;

  // A destroy drops the request until the arbiter has shown it at the port once. A request
  // loaded dead (destroyed in the load cycle) is kept from the arbiter and dropped at the next
  // edge.
  assign pres_drop = pres_valid_q && !pres_shown_q && !cnp_shown_i && (!pres_live_q || pres_hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pres_valid_q <= 1'b0;
      pres_live_q  <= 1'b0;
      pres_addr_q  <= '0;
      pres_shown_q <= 1'b0;
      pres_tc_q    <= '0;
    end else begin
      if (pres_load) begin
        pres_valid_q <= 1'b1;
        pres_live_q  <= !(destroy_i && queue_addr_q[queue_rd_ptr_q] == destroy_addr_i);
        pres_shown_q <= 1'b0;
        pres_addr_q  <= queue_addr_q[queue_rd_ptr_q];
      end else begin
        if (accept_o || pres_drop) begin
          pres_valid_q <= 1'b0;
          pres_shown_q <= 1'b0;
        end else if (cnp_shown_i) begin
          pres_shown_q <= 1'b1;
        end
        if (pres_hit) begin
          pres_live_q <= 1'b0;
        end
      end
      if (cnp_shown_i && !pres_shown_q) begin
        pres_tc_q <= cnp_tc_i;
      end
    end
  end

  // Until its first cycle at the port the request takes the CNP class in force
  assign cnp_valid_o = pres_valid_q && (pres_live_q || pres_shown_q);
  assign cnp_addr_o  = pres_addr_q;
  assign cnp_tc_o    = pres_shown_q ? pres_tc_q : cnp_tc_i;

  // Checks
`ifndef SYNTHESIS
  property p_queue_bound;
    @(posedge clk_i) disable iff (!rst_ni) queue_count_q <= QCNT_W'(QUEUE_DEPTH);
  endproperty
  assert property (p_queue_bound)
  else $error("vg_np_queue: queue count above depth");

  property p_depth_bound;
    @(posedge clk_i) disable iff (!rst_ni)
      queue_count_q + QCNT_W'(pres_valid_q) <= QCNT_W'(QUEUE_DEPTH);
  endproperty
  assert property (p_depth_bound)
  else $error("vg_np_queue: queued and presented requests above depth");

  property p_shown_valid;
    @(posedge clk_i) disable iff (!rst_ni) cnp_shown_i |-> cnp_valid_o;
  endproperty
  assert property (p_shown_valid)
  else $error("vg_np_queue: request shown at the port without one presented");

  property p_accept_shown;
    @(posedge clk_i) disable iff (!rst_ni) accept_o |-> cnp_shown_i;
  endproperty
  assert property (p_accept_shown)
  else $error("vg_np_queue: request accepted without being shown at the port");

  property p_shown_kept;
    @(posedge clk_i) disable iff (!rst_ni) cnp_shown_i && !cnp_ready_i |=> cnp_valid_o && $stable(
        cnp_addr_o
    ) && $stable(
        cnp_tc_o
    );
  endproperty
  assert property (p_shown_kept)
  else $error("vg_np_queue: request shown at the port changed before it was accepted");
`endif

endmodule
