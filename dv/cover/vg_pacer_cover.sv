// Destroy cover points of the pacer's lists, bound into vg_pacer_destroy
module vg_pacer_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic app_stale_i,
    input logic casc_stale_i,
    input logic unlink_elig_i
);

  cp_destroy_pacer_fine_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) app_stale_i);

  cp_destroy_pacer_coarse_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) casc_stale_i);

  cp_destroy_pacer_eligible_list :
  cover property (@(posedge clk_i) disable iff (!rst_ni) unlink_elig_i);

endmodule

bind vg_pacer_destroy vg_pacer_cover u_pacer_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .app_stale_i  (app_take_i && !busy && place[app_qpn_i] == AT_STALE),
    .casc_stale_i (casc_valid_i && casc_drop_o),
    .unlink_elig_i(unlink_elig_o)
);
