// Nanosecond timebase with a fractional step, and the whole microseconds used by the wheel.
// Microseconds follow the nanoseconds through a running remainder, so no divide is needed per
// cycle. A load divides the new value by 1,000 once, one quotient bit per cycle, while the
// remainder keeps collecting the time that passes. The count then catches up in a few cycles.
module vg_twheel_timebase
  import vg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [TB_INC_W-1:0] inc_i,
    input logic                load_i,
    input logic [    TS_W-1:0] value_i,

    output logic [     TS_W-1:0] now_ns_o,
    output logic [TS_FRAC_W-1:0] now_frac_o,
    output logic [     US_W-1:0] now_us_o,
    output logic                 resync_o
);

  localparam int unsigned NS_PER_US = 1000;
  localparam int unsigned TIME_W = TS_W + TS_FRAC_W;
  // Enough for the time collected during a division at the largest step, plus one remainder
  localparam int unsigned REM_INT_W = 15;
  localparam int unsigned REM_W = REM_INT_W + TS_FRAC_W;
  localparam int unsigned DIV_REM_W = 10;
  localparam int unsigned STEP_W = $clog2(TS_W);

  logic [TS_W-1:0] ns_q;
  logic [TS_FRAC_W-1:0] frac_q;
  logic [US_W-1:0] us_q;
  logic [REM_W-1:0] rem_q;
  logic resync_q;

  logic div_busy_q;
  logic [STEP_W-1:0] div_step_q;
  logic [TS_W-1:0] div_dividend_q;
  logic [DIV_REM_W-1:0] div_rem_q;
  logic [US_W-2:0] div_quot_q;

  // Nanoseconds and fraction
  // The step reaches only the low 32 bits, so the nanoseconds above them take its carry
  // through an increment of their own and a select. Written as one 72-bit sum, synthesis of the
  // full top has built it as a ripple chain that misses the clock.
  localparam int unsigned LOW_W = TB_INC_W;
  localparam int unsigned HIGH_W = TIME_W - LOW_W;

  logic [LOW_W:0] low_next;
  logic [HIGH_W-1:0] high_now;
  logic [HIGH_W-1:0] high_next;
  logic [TIME_W-1:0] time_next;

  assign low_next  = {1'b0, ns_q[LOW_W-TS_FRAC_W-1:0], frac_q} + {1'b0, inc_i};
  assign high_now  = ns_q[TS_W-1:LOW_W-TS_FRAC_W];
  assign high_next = low_next[LOW_W] ? high_now + HIGH_W'(1) : high_now;
  assign time_next = {high_next, low_next[LOW_W-1:0]};

  // Remainder within the microsecond
  // The step and the microsecond are taken off in one three-input sum and the carry is its
  // sign, so no compare or subtract follows an add on the path from the step register.
  localparam logic [REM_W:0] US_FIXED = {1'b0, REM_INT_W'(NS_PER_US), TS_FRAC_W'(0)};

  logic [REM_W-1:0] rem_sum;
  logic [REM_W:0] rem_less;
  logic rem_carry;

  assign rem_sum   = rem_q + REM_W'(inc_i);
  assign rem_less  = {1'b0, rem_q} + (REM_W + 1)'(inc_i) - US_FIXED;
  assign rem_carry = !rem_less[REM_W];

  // Long division by 1,000
  logic [DIV_REM_W:0] div_trial;
  logic div_bit;
  logic [DIV_REM_W-1:0] div_rem_next;
  logic div_last;

  assign div_trial = {div_rem_q, div_dividend_q[TS_W-1]};
  assign div_bit = (div_trial >= (DIV_REM_W + 1)'(NS_PER_US));
  assign div_rem_next = div_bit ? DIV_REM_W'(div_trial - (DIV_REM_W + 1)'(NS_PER_US)) :
                                  div_trial[DIV_REM_W-1:0];
  assign div_last = (div_step_q == STEP_W'(TS_W - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ns_q <= '0;
      frac_q <= '0;
      us_q <= '0;
      rem_q <= '0;
      resync_q <= 1'b0;
      div_busy_q <= 1'b0;
      div_step_q <= '0;
      div_dividend_q <= '0;
      div_rem_q <= '0;
      div_quot_q <= '0;
    end else begin
      resync_q <= 1'b0;

      if (load_i) begin
        ns_q <= value_i;
        frac_q <= '0;
        rem_q <= '0;
        div_busy_q <= 1'b1;
        div_step_q <= '0;
        div_dividend_q <= value_i;
        div_rem_q <= '0;
        div_quot_q <= '0;
      end else begin
        {ns_q, frac_q} <= time_next;

        if (div_busy_q) begin
          div_step_q <= div_step_q + STEP_W'(1);
          div_dividend_q <= {div_dividend_q[TS_W-2:0], 1'b0};
          div_rem_q <= div_rem_next;
          div_quot_q <= {div_quot_q[US_W-3:0], div_bit};
          if (div_last) begin
            // Time that passed during the division stays in the remainder and drains below
            div_busy_q <= 1'b0;
            us_q <= {div_quot_q[US_W-2:0], div_bit};
            rem_q <= rem_q + REM_W'(inc_i) + {REM_INT_W'(div_rem_next), TS_FRAC_W'(0)};
            resync_q <= 1'b1;
          end else begin
            rem_q <= rem_sum;
          end
        end else if (rem_carry) begin
          us_q  <= us_q + US_W'(1);
          rem_q <= rem_less[REM_W-1:0];
        end else begin
          rem_q <= rem_sum;
        end
      end
    end
  end

  assign now_ns_o   = ns_q;
  assign now_frac_o = frac_q;
  assign now_us_o   = us_q;
  assign resync_o   = resync_q;

  // Checks
`ifndef SYNTHESIS
  property p_rem_bound;
    @(posedge clk_i) disable iff (!rst_ni)
      rem_q[REM_W-1:TS_FRAC_W] < REM_INT_W'(2 ** REM_INT_W - 2 ** (TB_INC_W - TS_FRAC_W));
  endproperty
  assert property (p_rem_bound)
  else $error("vg_twheel_timebase: microsecond remainder out of range");

  property p_us_step;
    @(posedge clk_i) disable iff (!rst_ni) !div_busy_q && !resync_q && !$past(
        load_i
    ) |=> (us_q - $past(
        us_q
    )) <= US_W'(1);
  endproperty
  assert property (p_us_step)
  else $error("vg_twheel_timebase: microseconds moved by more than one");
`endif

endmodule
