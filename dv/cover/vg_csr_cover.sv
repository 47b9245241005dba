// Cover points of every cause of an AXI error response, bound into vg_csr and vg_csr_axil
module vg_csr_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic write_unmapped_i,
    input logic write_read_only_i,
    input logic write_command_busy_i,
    input logic write_commit_busy_i,
    input logic read_unmapped_i
);

  cp_axi_slverr_write_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_unmapped_i);

  cp_axi_slverr_write_read_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_read_only_i);

  cp_axi_slverr_write_command_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_command_busy_i);

  cp_axi_slverr_write_commit_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_commit_busy_i);

  cp_axi_slverr_read_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_unmapped_i);

endmodule

bind vg_csr vg_csr_cover u_csr_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .write_unmapped_i(wr_en && wr_sel.name == REG_NONE),
    .write_read_only_i(wr_en && !wr_ok && !(wr_sel.name inside {REG_NONE, REG_CMD, REG_CMD_QPN,
                                                                   REG_CMD_DATA, REG_COMMIT,
                                                                   REG_GLOB_SHADOW,
                                                                   REG_CLASS_SHADOW})),
    .write_command_busy_i(wr_en && !wr_ok && (wr_sel.name inside {REG_CMD, REG_CMD_QPN,
                                                                   REG_CMD_DATA})),
    .write_commit_busy_i(wr_en && !wr_ok && (wr_sel.name inside {REG_COMMIT, REG_GLOB_SHADOW,
                                                                  REG_CLASS_SHADOW})),
    .read_unmapped_i(rd_en && rd_sel.name == REG_NONE)
);
