module vg_twheel
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type arm_t = vg_arm_t,
    parameter type timer_ev_t = vg_timer_ev_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Timebase
    input  vg_glob_param_t                 glob_i,
    input  logic                           tb_load_i,
    input  logic           [     TS_W-1:0] tb_value_i,
    output logic           [     TS_W-1:0] now_ns_o,
    output logic           [TS_FRAC_W-1:0] now_frac_o,
    output logic           [     US_W-1:0] now_us_o,

    // Arms from the event pipeline, ahead of the walk
    input  logic arm_valid_i,
    output logic arm_ready_o,
    input  arm_t arm_i,

    // Timer events
    output logic      timer_valid_o,
    input  logic      timer_ready_i,
    output timer_ev_t timer_o
);

endmodule
