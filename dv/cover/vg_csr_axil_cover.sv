// Cover point of a write refused for its strobes, bound into vg_csr_axil
module vg_csr_axil_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic write_strobe_i
);

  cp_axi_slverr_write_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_strobe_i);

endmodule

bind vg_csr_axil vg_csr_axil_cover u_axil_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .write_strobe_i(wr_go && !w_strb_ok_q)
);
