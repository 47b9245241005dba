// Cover point of the reaction datapath, bound into vg_rpalu
module vg_rpalu_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic cut_at_min_i
);

  cp_decrease_at_min_rate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cut_at_min_i);

endmodule

bind vg_rpalu vg_rpalu_cover u_rpalu_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cut_at_min_i(in_valid_i && in_i.op.cnp && (in_i.rc == in_i.prm.min_rate))
);
