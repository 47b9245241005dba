// Reciprocal: every rate against the exact quotient, pass-through, static inputs, latency
module tb_recip;
  import vg_pkg::*;

  localparam int unsigned RING = 64;
  localparam int unsigned MAX_LAT = 48;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned STATIC_WAIT_MAX = 16;
  localparam int unsigned PORT_CYCLES = 1_000_000;

  // 256,000 ns per byte at one LSB, scaled by 2^40 to compare with mant x 2^exp
  localparam logic [127:0] QUOTIENT_SCALED = 128'(256_000) << IVL_BIAS;
  localparam logic [127:0] ERROR_BOUND = 128'(256_000) << (IVL_BIAS - 15);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic in_valid;
  logic in_ready;
  vg_rate_upd_t in_data;
  logic static_valid;
  logic static_ready;
  vg_rate_upd_t static_data;
  logic out_valid;
  vg_ivl_upd_t out_data;

  vg_recip #(
      .CFG       (VG_CFG_DEFAULT),
      .rate_upd_t(vg_rate_upd_t),
      .ivl_upd_t (vg_ivl_upd_t)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .in_valid_i    (in_valid),
      .in_ready_o    (in_ready),
      .in_i          (in_data),
      .static_valid_i(static_valid),
      .static_ready_o(static_ready),
      .static_i      (static_data),
      .out_valid_o   (out_valid),
      .out_o         (out_data)
  );

  int cycle = 0;
  longint cycle_limit = 100_000;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  int errors = 0;
  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: cycle %0d: %s", cycle, msg);
  endtask

  // Results due, by the cycle they must appear in
  logic ring_valid[RING];
  vg_rate_upd_t ring_req[RING];
  int ring_from[RING];
  int lat_event;
  int lat_static;
  longint accepted = 0;
  longint results = 0;

  // Worst interval error over everything checked
  logic [127:0] worst_diff = '0;
  logic [23:0] worst_rate = '0;
  vg_ivl_t worst_ivl;
  longint interval_checks = 0;

  function automatic logic [127:0] interval_diff(input logic [RATE_W-1:0] rate, input vg_ivl_t ivl);
    logic [127:0] product;
    logic [RATE_W-1:0] r;
    r = (rate == '0) ? RATE_W'(1) : rate;
    product = (128'(ivl.mant) * 128'(r)) << ivl.exp;
    return (product > QUOTIENT_SCALED) ? product - QUOTIENT_SCALED : QUOTIENT_SCALED - product;
  endfunction

  task automatic check_interval(input logic [RATE_W-1:0] rate, input vg_ivl_t ivl);
    logic [127:0] diff;
    interval_checks++;
    if (!ivl.mant[IVL_MANT_W-1]) begin
      fail($sformatf("rate %0d: mantissa %h not normalized (exp %0d)", rate, ivl.mant, ivl.exp));
      return;
    end
    diff = interval_diff(rate, ivl);
    if (diff > worst_diff) begin
      worst_diff = diff;
      worst_rate = rate;
      worst_ivl  = ivl;
    end
    if (diff > ERROR_BOUND)
      fail($sformatf(
           "rate %0d: mant %0d exp %0d, error %.3e above 2^-15",
           rate,
           ivl.mant,
           ivl.exp,
           real'(diff) / real'(QUOTIENT_SCALED)
           ));
  endtask

  task automatic expect_at(input int due, input vg_rate_upd_t req);
    int slot = due % RING;
    if (ring_valid[slot]) fail($sformatf("two results due in cycle %0d", due));
    ring_valid[slot] = 1'b1;
    ring_req[slot]   = req;
    ring_from[slot]  = cycle;
    accepted++;
  endtask

  // Output of this cycle against the result due in it
  task automatic check_output();
    int slot = cycle % RING;
    vg_rate_upd_t req;
    if ($isunknown(out_valid)) begin
      fail("out_valid_o unknown");
    end else if (out_valid && !ring_valid[slot]) begin
      fail($sformatf("unexpected result: op %0d qpn %0d", out_data.op, out_data.qpn));
    end else if (!out_valid && ring_valid[slot]) begin
      fail($sformatf(
           "no result for the input of cycle %0d (op %0d qpn %0d rate %0d)",
           ring_from[slot],
           ring_req[slot].op,
           ring_req[slot].qpn,
           ring_req[slot].rate
           ));
    end else if (out_valid) begin
      req = ring_req[slot];
      results++;
      if (out_data.op !== req.op || out_data.qpn !== req.qpn || out_data.tc !== req.tc ||
          out_data.gen !== req.gen)
        fail($sformatf(
             "pass-through: sent op %0d qpn %0d tc %0d gen %0d, got %0d %0d %0d %0d",
             req.op,
             req.qpn,
             req.tc,
             req.gen,
             out_data.op,
             out_data.qpn,
             out_data.tc,
             out_data.gen
             ));
      if (req.op != RU_DESTROY) check_interval(req.rate, out_data.ivl);
    end
    ring_valid[slot] = 1'b0;
  endtask

  // Acceptances in this cycle, sampled after the inputs settle
  task automatic settle_and_accept(output logic took_event, output logic took_static);
    #2;
    took_event  = in_valid && in_ready;
    took_static = static_valid && static_ready;
    if (took_static && in_valid) fail("static conversion taken while the event input is valid");
    if (took_event) expect_at(cycle + lat_event, in_data);
    if (took_static) expect_at(cycle + lat_static, static_data);
  endtask

  // Cycles from acceptance to result for one lone input
  task automatic measure(input logic use_static, output int latency);
    logic took;
    latency = -1;
    @(negedge clk);
    if (use_static) begin
      static_valid = 1'b1;
      static_data  = '{op: RU_STATIC, qpn: 13'd5, tc: 3'd2, gen: 4'd9, rate: RATE_400G};
    end else begin
      in_valid = 1'b1;
      in_data  = '{op: RU_RATE, qpn: 13'd7, tc: 3'd1, gen: 4'd3, rate: RATE_400G};
    end
    for (int wait_cycles = 0; wait_cycles < 16; wait_cycles++) begin
      #2;
      took = use_static ? static_ready : in_ready;
      if (took) break;
      @(negedge clk);
    end
    if (!took) begin
      fail($sformatf("%s input never accepted", use_static ? "static" : "event"));
      return;
    end
    begin
      int start = cycle;
      @(negedge clk);
      in_valid = 1'b0;
      static_valid = 1'b0;
      for (int i = 1; i <= MAX_LAT; i++) begin
        if (out_valid === 1'b1) begin
          latency = cycle - start;
          if (out_data.op !== (use_static ? RU_STATIC : RU_RATE))
            fail("wrong op on the first result");
          check_interval(RATE_400G, out_data.ivl);
          break;
        end
        @(negedge clk);
      end
    end
    if (latency < 0) fail($sformatf("no result within %0d cycles", MAX_LAT));
    repeat (MAX_LAT) begin
      @(negedge clk);
      if (out_valid !== 1'b0) fail("result after the only one expected");
    end
  endtask

  // Every 24-bit rate, one per cycle
  task automatic sweep();
    logic took_event, took_static;
    int unsigned next = 0;
    int unsigned stalls = 0;
    cycle_limit = cycle + (1 << 24) + 100_000;
    while (next < (1 << 24)) begin
      @(negedge clk);
      check_output();
      in_valid = 1'b1;
      in_data.op = next[0] ? RU_CREATE : RU_RATE;
      in_data.qpn = next[12:0];
      in_data.tc = next[15:13];
      in_data.gen = next[19:16] ^ next[23:20];
      in_data.rate = next[23:0];
      settle_and_accept(took_event, took_static);
      if (took_event) next++;
      else stalls++;
    end
    @(negedge clk);
    check_output();
    in_valid = 1'b0;
    repeat (MAX_LAT + 2) begin
      @(negedge clk);
      check_output();
    end
    if (stalls != 0) fail($sformatf("event input stalled for %0d cycles in the sweep", stalls));
  endtask

  function automatic logic [RATE_W-1:0] random_rate();
    case ($urandom % 4)
      0: return RATE_W'($urandom);
      1: return RATE_W'($urandom >> ($urandom % 32));
      2: return RATE_W'($urandom % 16);
      default: return RATE_W'(RATE_400G) + RATE_W'($urandom % 5) - RATE_W'(2);
    endcase
  endfunction

  // Event and static inputs together, in bursts, idle stretches and mixes
  task automatic ports();
    logic took_event;
    logic took_static = 1'b0;
    int unsigned mode_left = 0;
    int unsigned event_pct = 50;
    int unsigned static_idle = 0;
    longint statics = 0;
    cycle_limit = cycle + PORT_CYCLES + 10_000;
    for (int n = 0; n < PORT_CYCLES; n++) begin
      @(negedge clk);
      check_output();
      if (mode_left == 0) begin
        mode_left = 16 + $urandom % 240;
        case ($urandom % 4)
          0: event_pct = 100;
          1: event_pct = 0;
          2: event_pct = 10;
          default: event_pct = 50;
        endcase
      end
      mode_left--;

      // The request accepted at the last edge is dropped only now
      if (took_static) static_valid = 1'b0;
      in_valid = ($urandom % 100) < event_pct;
      in_data.op = vg_ru_op_e'($urandom % 3);
      in_data.qpn = QPN_W'($urandom);
      in_data.tc = TC_W'($urandom);
      in_data.gen = GEN_W'($urandom);
      in_data.rate = random_rate();
      if (!static_valid && ($urandom % 20) == 0) begin
        static_valid = 1'b1;
        static_data.op = RU_STATIC;
        static_data.qpn = QPN_W'($urandom);
        static_data.tc = TC_W'($urandom);
        static_data.gen = GEN_W'($urandom);
        static_data.rate = random_rate();
      end

      settle_and_accept(took_event, took_static);
      if (in_valid && !in_ready) fail("event input not ready");
      if (took_static) begin
        static_idle = 0;
        statics++;
      end else if (static_valid && !in_valid) begin
        static_idle++;
        if (static_idle == STATIC_WAIT_MAX)
          fail($sformatf("static conversion waited %0d idle cycles", STATIC_WAIT_MAX));
      end
    end
    @(negedge clk);
    check_output();
    in_valid = 1'b0;
    static_valid = 1'b0;
    repeat (MAX_LAT + 2) begin
      @(negedge clk);
      check_output();
    end
    $display("ports: %0d results, %0d static conversions", results, statics);
  endtask

  initial begin
    string phase;
    int unsigned seed;
    real rel;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("phase=%s", phase)) phase = "all";
    in_valid = 1'b0;
    static_valid = 1'b0;
    in_data = '0;
    static_data = '0;
    for (int i = 0; i < RING; i++) ring_valid[i] = 1'b0;

    repeat (4) begin
      @(negedge clk);
      if (out_valid !== 1'b0) fail("out_valid_o not low in reset");
    end
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    measure(1'b0, lat_event);
    measure(1'b1, lat_static);
    $display("MEASURED: reciprocal latency %0d cycles (event input), %0d cycles (static input)",
             lat_event, lat_static);
    if (lat_event < 1 || lat_static < 1) begin
      $display("TEST FAILED: latency not measured, %0d errors", errors);
      $finish;
    end

    if (phase == "all" || phase == "sweep") begin
      sweep();
      rel = real'(worst_diff) / real'(QUOTIENT_SCALED);
      $display("MEASURED: reciprocal worst relative error %.4e (2^%.2f) over all %0d rates", rel,
               (rel > 0.0) ? $ln(rel) / $ln(2.0) : -999.0, 1 << 24);
      $display("worst at rate %0d: mant %0d exp %0d, bound 2^-15", worst_rate, worst_ivl.mant,
               worst_ivl.exp);
    end
    if (phase == "all" || phase == "ports") ports();

    if (results != accepted) fail($sformatf("%0d results for %0d inputs", results, accepted));
    $display("%0d results, %0d intervals checked, %0d errors", results, interval_checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
