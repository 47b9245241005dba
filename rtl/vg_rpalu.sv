module vg_rpalu
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type rpalu_in_t = vg_rpalu_in_t,
    parameter type rpalu_out_t = vg_rpalu_out_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       in_valid_i,
    input  rpalu_in_t  in_i,
    output logic       out_valid_o,
    output rpalu_out_t out_o
);

endmodule
