module vg_stats
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type stat_inc_t = vg_stat_inc_t
) (
    input logic clk_i,
    input logic rst_ni,

    input stat_inc_t [NUM_CLASS_STATS-1:0] class_inc_i,
    input logic      [         NUM_TC-1:0] paused_i,
    input logic      [ NUM_PORT_DROPS-1:0] port_drop_i,

    input  logic        snap_i,
    input  logic        rd_en_i,
    input  logic [ 7:0] rd_addr_i,
    output logic [63:0] rd_data_o
);

endmodule
