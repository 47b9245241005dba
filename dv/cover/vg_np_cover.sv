// Cover point of the CNP rate cap, bound into vg_np_queue
module vg_np_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic cap_held_i
);

  cp_cnp_rate_cap_holds_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cap_held_i);

endmodule

bind vg_np_queue vg_np_cover u_np_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cap_held_i(!pres_valid_q && (queue_count_q != '0) && head_live && slot_free_i && !token_ok)
);
