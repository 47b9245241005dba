// Destroy cover points of a class's head register, prefetch queue and ring, bound into
// vg_pacer_class and reaching into its vg_pacer_queue. A flush clears the live bit of every
// queued entry of the QP, so a live bit that falls inside the occupied part of a queue is a
// destroy that found the QP there.
module vg_pacer_class_cover #(
    parameter  int unsigned PF_DEPTH   = 4,
    parameter  int unsigned RING_DEPTH = 4,
    localparam int unsigned PF_PTR_W   = (PF_DEPTH > 1) ? $clog2(PF_DEPTH) : 1,
    localparam int unsigned PF_CNT_W   = $clog2(PF_DEPTH + 1),
    localparam int unsigned RING_PTR_W = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1,
    localparam int unsigned RING_CNT_W = $clog2(RING_DEPTH + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  head_killed_i,
    input logic [  PF_DEPTH-1:0] pf_live_i,
    input logic [  PF_PTR_W-1:0] pf_rd_i,
    input logic [  PF_CNT_W-1:0] pf_count_i,
    input logic [RING_DEPTH-1:0] ring_live_i,
    input logic [RING_PTR_W-1:0] ring_rd_i,
    input logic [RING_CNT_W-1:0] ring_count_i
);

  function automatic logic [31:0] occupied(input int unsigned depth, input int unsigned rd,
                                           input int unsigned count);
    logic [31:0] mask = '0;
    for (int k = 0; k < count; k++) mask[(rd+k)%depth] = 1'b1;
    return mask;
  endfunction

  logic [PF_DEPTH-1:0] pf_before;
  logic [RING_DEPTH-1:0] ring_before;
  logic pf_killed;
  logic ring_killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_before   <= '0;
      ring_before <= '0;
    end else begin
      pf_before   <= pf_live_i & PF_DEPTH'(occupied(PF_DEPTH, pf_rd_i, pf_count_i));
      ring_before <= ring_live_i & RING_DEPTH'(occupied(RING_DEPTH, ring_rd_i, ring_count_i));
    end
  end

  assign pf_killed   = (pf_before & ~pf_live_i) != '0;
  assign ring_killed = (ring_before & ~ring_live_i) != '0;

  cp_destroy_pacer_head_register :
  cover property (@(posedge clk_i) disable iff (!rst_ni) head_killed_i);

  cp_destroy_pacer_prefetch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pf_killed);

  cp_destroy_pacer_ring :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ring_killed);

endmodule

bind vg_pacer_class vg_pacer_class_cover #(
    .PF_DEPTH  (CFG.prefetch_depth),
    .RING_DEPTH(RING_DEPTH)
) u_class_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .head_killed_i(head_killed),
    .pf_live_i    (u_queue.pf_live),
    .pf_rd_i      (u_queue.pf_rd),
    .pf_count_i   (u_queue.pf_count),
    .ring_live_i  (u_queue.ring_live),
    .ring_rd_i    (u_queue.ring_rd),
    .ring_count_i (u_queue.ring_count)
);
