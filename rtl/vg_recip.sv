module vg_recip
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type rate_upd_t = vg_rate_upd_t,
    parameter type ivl_upd_t = vg_ivl_upd_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Rate updates from the event pipeline, ahead of static conversions
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  rate_upd_t in_i,
    input  logic      static_valid_i,
    output logic      static_ready_o,
    input  rate_upd_t static_i,

    // Intervals to the pacer, always accepted
    output logic     out_valid_o,
    output ivl_upd_t out_o
);

endmodule
