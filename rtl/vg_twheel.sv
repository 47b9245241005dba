// Timebase and banked two-level timing wheel with one node per QP.
// Arms are routed to a bank by the low QPN bits. Each bank has its own tables, lists and walk,
// so surfacings in one bank never wait on arms of another. The banks' timer events are merged
// round robin into an output register, which holds its event until the event pipeline takes
// it and reloads in the same cycle, so one event per cycle still leaves while ready stays high.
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

  localparam int unsigned NUM_BANKS = CFG.wheel_banks;
  localparam int unsigned SEL_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  // Timebase
  logic resync;
  logic unused_glob;

  assign unused_glob = ^{glob_i.cnp_tc, glob_i.cap_interval, glob_i.cap_burst};

  vg_twheel_timebase u_timebase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .inc_i     (glob_i.tb_inc),
      .load_i    (tb_load_i),
      .value_i   (tb_value_i),
      .now_ns_o  (now_ns_o),
      .now_frac_o(now_frac_o),
      .now_us_o  (now_us_o),
      .resync_o  (resync)
  );

  // Banks
  logic [NUM_BANKS-1:0] bank_arm_valid;
  logic [NUM_BANKS-1:0] bank_arm_ready;
  logic [NUM_BANKS-1:0] bank_init_done;
  logic [NUM_BANKS-1:0] bank_timer_valid;
  logic [NUM_BANKS-1:0] bank_timer_ready;
  timer_ev_t bank_timer[NUM_BANKS];

  // One ready for all banks, so that it does not depend on the arm's QPN
  assign arm_ready_o = (&bank_arm_ready) && (&bank_init_done);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_arm_valid[b] = arm_valid_i && arm_ready_o && ((32'(arm_i.qpn) % NUM_BANKS) == b);

    vg_twheel_bank #(
        .CFG       (CFG),
        .BANK      (b),
        .arm_t     (arm_t),
        .timer_ev_t(timer_ev_t)
    ) u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .now_i        (now_us_o[DL_W-1:0]),
        .resync_i     (resync),
        .arm_valid_i  (bank_arm_valid[b]),
        .arm_ready_o  (bank_arm_ready[b]),
        .arm_i        (arm_i),
        .timer_valid_o(bank_timer_valid[b]),
        .timer_ready_i(bank_timer_ready[b]),
        .timer_o      (bank_timer[b]),
        .init_done_o  (bank_init_done[b])
    );
  end

  // Merge, round robin, into the output register
  logic [SEL_W-1:0] rotate_q;
  logic [SEL_W-1:0] pick;
  logic pick_any;
  logic load;
  logic out_valid_q;
  timer_ev_t out_q;

  always_comb begin
    pick_any = 1'b0;
    pick = '0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      logic [SEL_W-1:0] b;
      b = SEL_W'((32'(rotate_q) + k) % NUM_BANKS);
      if (!pick_any && bank_timer_valid[b]) begin
        pick_any = 1'b1;
        pick = b;
      end
    end
  end

  assign load = pick_any && (!out_valid_q || timer_ready_i);

  always_comb begin
    bank_timer_ready = '0;
    bank_timer_ready[pick] = load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
    end else if (load) begin
      rotate_q <= (32'(pick) == NUM_BANKS - 1) ? '0 : pick + SEL_W'(1);
    end
  end

  // Output register
  // The timer ports come straight from flops. Through the bank select and the FIFO's read
  // select they missed the output budget once the clock tree's latency was added.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else begin
      if (load) begin
        out_valid_q <= 1'b1;
        out_q <= bank_timer[pick];
      end else if (timer_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign timer_valid_o = out_valid_q;
  assign timer_o = out_q;

  // Checks
`ifndef SYNTHESIS
  property p_timer_hold;
    @(posedge clk_i) disable iff (!rst_ni)
      timer_valid_o && !timer_ready_i |=> timer_valid_o && $stable(
        timer_o
    );
  endproperty
  assert property (p_timer_hold)
  else $error("vg_twheel: timer event changed before it was taken");

  property p_timer_no_bubble;
    @(posedge clk_i) disable iff (!rst_ni)
      (!timer_valid_o || timer_ready_i) && (|bank_timer_valid) |=> timer_valid_o;
  endproperty
  assert property (p_timer_no_bubble)
  else $error("vg_twheel: output register left empty while a bank had an event");

  property p_arm_hold;
    @(posedge clk_i) disable iff (!rst_ni) arm_valid_i && !arm_ready_o |=> arm_valid_i && $stable(
        arm_i
    );
  endproperty
  assume property (p_arm_hold);
`endif

endmodule
