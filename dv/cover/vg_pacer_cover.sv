// Destroy cover points of the pacer's lists, bound into vg_pacer_destroy
module vg_pacer_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic unlink_fine_i,
    input logic unlink_coarse_i,
    input logic unlink_elig_i
);

  cp_destroy_pacer_fine_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) unlink_fine_i);

  cp_destroy_pacer_coarse_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) unlink_coarse_i);

  cp_destroy_pacer_eligible_list :
  cover property (@(posedge clk_i) disable iff (!rst_ni) unlink_elig_i);

endmodule

bind vg_pacer_destroy vg_pacer_cover u_pacer_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .unlink_fine_i  (unlink_fine_o),
    .unlink_coarse_i(unlink_coarse_o),
    .unlink_elig_i  (unlink_elig_o)
);
