module vg_ctx
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type ctx_t = vg_rp_ctx_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             rd_en_i,
    input  logic [QPN_W-1:0] rd_qpn_i,
    output ctx_t             rd_data_o,

    input logic             wr_en_i,
    input logic [QPN_W-1:0] wr_qpn_i,
    input ctx_t             wr_data_i,

    output logic           init_done_o,
    output logic [QPN_W:0] sweep_ptr_o
);

endmodule
