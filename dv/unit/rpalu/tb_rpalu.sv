// Reaction datapath against the reference model's vectors
module tb_rpalu;
  import vg_pkg::*;

  localparam int unsigned LAT = RPALU_LAT;
  localparam int unsigned MAX_REPORTS = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic in_valid;
  vg_rpalu_in_t in_data;
  logic out_valid;
  vg_rpalu_out_t out_data;

  vg_rpalu #(
      .CFG        (VG_CFG_DEFAULT),
      .rpalu_in_t (vg_rpalu_in_t),
      .rpalu_out_t(vg_rpalu_out_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_i       (in_data),
      .out_valid_o(out_valid),
      .out_o      (out_data)
  );

  // Inputs in flight, index 0 driven in this cycle
  logic hist_valid[LAT+1];
  vg_rpalu_out_t hist_exp[LAT+1];
  int hist_index[LAT+1];

  int errors = 0;
  int checked = 0;
  int cycle = 0;
  int cycle_limit = 1000;
  string wd;
  int out_fd;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: cycle %0d: %s", cycle, msg);
  endtask

  function automatic string fields(input vg_rpalu_out_t r);
    return $sformatf(
        "rc %0d+%0d/256 rt %0d+%0d/256 alpha %0d tstage %0d bstage %0d inc_flag %0d rate_changed %0d",
        r.rc,
        r.rc_frac,
        r.rt,
        r.rt_frac,
        r.alpha,
        r.tstage,
        r.bstage,
        r.inc_flag,
        r.rate_changed
    );
  endfunction

  function automatic string inputs(input vg_rpalu_in_t r);
    return $sformatf(
        {
          "op %b rc %0d+%0d/256 rt %0d+%0d/256 alpha %0d tstage %0d bstage %0d inc_flag %0d ",
          "g_shift %0d f_rounds %0d hai_en %0d tgt_clamp %0d r_ai %0d r_hai %0d min %0d max %0d"
        },
        r.op,
        r.rc,
        r.rc_frac,
        r.rt,
        r.rt_frac,
        r.alpha,
        r.tstage,
        r.bstage,
        r.inc_flag,
        r.prm.g_shift,
        r.prm.f_rounds,
        r.prm.hai_en,
        r.prm.tgt_clamp,
        r.prm.r_ai,
        r.prm.r_hai,
        r.prm.min_rate,
        r.prm.max_rate
    );
  endfunction

  vg_rpalu_in_t sent[$];

  // Output check against the input driven LAT cycles ago
  task automatic check_output();
    for (int i = LAT; i > 0; i--) begin
      hist_valid[i] = hist_valid[i-1];
      hist_exp[i]   = hist_exp[i-1];
      hist_index[i] = hist_index[i-1];
    end
    if ($isunknown(out_valid)) fail("out_valid_o unknown");
    else if (out_valid !== hist_valid[LAT])
      fail($sformatf("out_valid_o %b, expected %b", out_valid, hist_valid[LAT]));
    else if (hist_valid[LAT]) begin
      checked++;
      $fdisplay(out_fd, "%0d %h", hist_index[LAT], out_data);
      if (out_data !== hist_exp[LAT])
        fail($sformatf(
             "vector %0d\n  in   %s\n  exp  %s\n  seen %s",
             hist_index[LAT],
             inputs(
                 sent[hist_index[LAT]]
             ),
             fields(
                 hist_exp[LAT]
             ),
             fields(
                 out_data
             )
             ));
    end
  endtask

  initial begin
    int meta_fd, vec_fd, in_w, out_w, lines, vectors, n, valid, index;
    vg_rpalu_in_t  vec_in;
    vg_rpalu_out_t vec_exp;

    in_valid = 1'b0;
    in_data  = '0;
    for (int i = 0; i <= LAT; i++) hist_valid[i] = 1'b0;
    if (!$value$plusargs("wd=%s", wd)) wd = ".";

    meta_fd = $fopen({wd, "/rpalu_meta.txt"}, "r");
    vec_fd  = $fopen({wd, "/rpalu_vec.txt"}, "r");
    out_fd  = $fopen({wd, "/rpalu_out.txt"}, "w");
    if (meta_fd == 0 || vec_fd == 0 || out_fd == 0) begin
      $display("TEST FAILED: cannot open the vector files in %s", wd);
      $finish;
    end
    n = $fscanf(meta_fd, "%d %d %d %d", in_w, out_w, lines, vectors);
    if (n != 4 || in_w != $bits(vg_rpalu_in_t) || out_w != $bits(vg_rpalu_out_t)) begin
      $display("TEST FAILED: vectors are for %0d/%0d-bit structs, the package has %0d/%0d", in_w,
               out_w, $bits(vg_rpalu_in_t), $bits(vg_rpalu_out_t));
      $finish;
    end
    cycle_limit = lines + 100;
    $display("%0d vectors over %0d cycles, latency %0d", vectors, lines, LAT);

    // Reset: no valid output while it is held
    repeat (4) begin
      @(negedge clk);
      if (out_valid !== 1'b0) fail("out_valid_o not low in reset");
    end
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    index = 0;
    for (int line = 0; line < lines; line++) begin
      n = $fscanf(vec_fd, "%d %h %h\n", valid, vec_in, vec_exp);
      if (n != 3) begin
        $display("TEST FAILED: vector file ends at line %0d", line);
        $finish;
      end
      @(negedge clk);
      check_output();
      in_valid = valid[0];
      in_data = vec_in;
      hist_valid[0] = valid[0];
      hist_exp[0] = vec_exp;
      hist_index[0] = index;
      if (valid[0]) begin
        sent.push_back(vec_in);
        index++;
      end
    end
    repeat (LAT + 2) begin
      @(negedge clk);
      check_output();
      in_valid = 1'b0;
      in_data = '1;
      hist_valid[0] = 1'b0;
    end
    $fclose(out_fd);

    if (checked != vectors) fail($sformatf("%0d results checked of %0d", checked, vectors));
    $display("%0d results checked, %0d errors", checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
