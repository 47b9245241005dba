// Notification point under CE marks in every cycle, across the wrap of the last-CNP time, and
// under an arbiter that holds requests back
module tb_np;
  import vg_pkg::*;

`ifdef VG_TB_PROOF
  localparam vg_cfg_t CFG = VG_CFG_PROOF;
`else
  localparam vg_cfg_t CFG = VG_CFG_FULL;
`endif
  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned N_NS = 50_000;
  localparam int unsigned N_NS_RANDOM = 1 << 23;
  localparam longint unsigned STAMP_WRAP = 64'd1 << NP_TS_W;
  localparam int unsigned NS_PER_CYCLE = 255;
  localparam int unsigned NS_PER_CYCLE_RANDOM = 1 << 16;
  localparam int unsigned LATENCY_MAX = 64;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned VICTIM = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  vg_class_param_t [NUM_TC-1:0] prm;
  vg_glob_param_t glob;
  logic [TS_W-1:0] now_ns;
  logic rx_valid;
  vg_rxmeta_t rx;
  logic qpctl_valid;
  logic qpctl_ready;
  vg_qp_ctl_t qpctl;
  logic cnp_valid;
  logic cnp_ready;
  logic cnp_allow;
  logic cnp_shown;
  logic cnp_port_ready;
  vg_cnpreq_t cnp;
  vg_stat_inc_t stat_ce_marked;
  vg_stat_inc_t stat_ce_ignored;
  vg_stat_inc_t stat_cnp_sent;
  vg_stat_inc_t stat_cnp_dropped;
  logic drop_bad_qpn;
  logic drop_not_created;
  logic err_queue_full;

  vg_np #(
      .CFG       (CFG),
      .rxmeta_t  (vg_rxmeta_t),
      .qp_ctl_t  (vg_qp_ctl_t),
      .cnpreq_t  (vg_cnpreq_t),
      .stat_inc_t(vg_stat_inc_t)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .prm_i             (prm),
      .glob_i            (glob),
      .now_ns_i          (now_ns),
      .rx_valid_i        (rx_valid),
      .rx_i              (rx),
      .qpctl_valid_i     (qpctl_valid),
      .qpctl_ready_o     (qpctl_ready),
      .qpctl_i           (qpctl),
      .cnp_valid_o       (cnp_valid),
      .cnp_shown_i       (cnp_shown),
      .cnp_ready_i       (cnp_port_ready),
      .cnp_o             (cnp),
      .stat_ce_marked_o  (stat_ce_marked),
      .stat_ce_ignored_o (stat_ce_ignored),
      .stat_cnp_sent_o   (stat_cnp_sent),
      .stat_cnp_dropped_o(stat_cnp_dropped),
      .drop_bad_qpn_o    (drop_bad_qpn),
      .drop_not_created_o(drop_not_created),
      .err_queue_full_o  (err_queue_full)
  );

  // The arbiter shows the request and passes the builder's ready while it allows it
  assign cnp_shown = cnp_valid && cnp_allow;
  assign cnp_port_ready = cnp_ready && cnp_allow;

  int errors = 0;
  int cycle = 0;
  int accepts = 0;
  longint unsigned full_ns = 0;
  longint unsigned last_accept_ns[NUM_QP];
  bit accepted_once[NUM_QP];
  int victim_accepts = 0;
  int rare_accepts = 0;
  int expiries = 0;
  int refusals = 0;
  int unsigned ns_per_cycle = NS_PER_CYCLE;
  int unsigned n_ns = N_NS;
  int random_cycles;
  string phase;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: cycle %0d: %s", cycle, msg);
  endtask

  // The timebase runs fast, and the testbench keeps the whole time beside the port's bits
  always @(posedge clk) begin
    cycle   <= cycle + 1;
    full_ns <= full_ns + ns_per_cycle;
    now_ns  <= TS_W'(full_ns + ns_per_cycle);
    if (rst_n && u_dut.expire) expiries++;
    if (rst_n && u_dut.scrub_want && u_dut.enqueue) refusals++;
  end

  // N rule on every accepted request, in whole time
  always @(posedge clk) begin
    if (rst_n && cnp_shown && cnp_port_ready) begin
      accepts++;
      if (cnp.qpn == VICTIM) victim_accepts++;
      if (cnp.qpn == NUM_QP - 1) rare_accepts++;
      if (accepted_once[cnp.qpn] && full_ns - last_accept_ns[cnp.qpn] < n_ns) begin
        fail($sformatf(
             "QP %0d accepted %0d ns after its last request",
             cnp.qpn,
             full_ns - last_accept_ns[cnp.qpn]
             ));
      end
      accepted_once[cnp.qpn]  = 1'b1;
      last_accept_ns[cnp.qpn] = full_ns;
    end
  end

  // Port rules under an arbiter that holds requests back. A request carries the CNP class in
  // force until its first cycle at the port, and from then on keeps its QP and class until it
  // is accepted. A destroy drops every request of its QP not shown by then, and every other
  // request is sent.
  bit port_check = 1'b0;
  bit shown_before = 1'b0;
  vg_cnpreq_t shown_request;
  int unsigned unshown[NUM_QP];
  int shown_requests = 0;
  int destroy_drops = 0;
  int class_moves = 0;
  logic [TC_W-1:0] class_before;

  always @(posedge clk) begin
    if (rst_n && port_check) begin
      if (shown_before && !(cnp_valid && cnp == shown_request)) begin
        fail($sformatf(
             "request for QP %0d changed or dropped after its first cycle at the port",
             shown_request.qpn
             ));
      end
      if (cnp_shown && !shown_before) begin
        shown_requests++;
        shown_request = cnp;
        if (cnp.tc != glob.cnp_tc) begin
          fail($sformatf(
               "request for QP %0d first shown with class %0d, CNP_CLASS %0d",
               cnp.qpn,
               cnp.tc,
               glob.cnp_tc
               ));
        end
        if (unshown[cnp.qpn] == 0) begin
          fail($sformatf("request for QP %0d shown with none queued since its destroy", cnp.qpn));
        end else begin
          unshown[cnp.qpn]--;
        end
      end
      shown_before = (shown_before || cnp_shown) && !(cnp_shown && cnp_port_ready);
      if (cnp_valid && !shown_before && glob.cnp_tc != class_before) class_moves++;
      class_before = glob.cnp_tc;
      if (u_dut.destroy_go) begin
        destroy_drops += unshown[u_dut.ctl_addr_q];
        unshown[u_dut.ctl_addr_q] = 0;
      end
      if (u_dut.enqueue) unshown[u_dut.decide_q.visit.addr]++;
    end
  end

  task automatic mark(input int qpn);
    rx_valid <= 1'b1;
    rx <= '{qpn: QPN_W'(qpn), tc: '0, ce: 1'b1, cnp: 1'b0};
  endtask

  // Marks for every QP but the victim in every cycle until the whole time reaches the target
  task automatic busy_until(input longint unsigned target_ns);
    int qpn;
    qpn = 0;
    while (full_ns < target_ns) begin
      qpn = (qpn % (NUM_QP - 1)) + 1;
      mark(qpn);
      @(negedge clk);
    end
  endtask

  // Marks the victim once among the others and returns whether it got a request
  task automatic probe_victim(output bit sent);
    int victim_before;
    victim_before = victim_accepts;
    mark(VICTIM);
    @(negedge clk);
    for (int i = 0; i < LATENCY_MAX; i++) begin
      mark((i % (NUM_QP - 1)) + 1);
      @(negedge clk);
    end
    sent = (victim_accepts != victim_before);
  endtask

  // With 2^16 ns per cycle a stamp is 2^25 ns old after 512 cycles, so QPs marked every few
  // hundred to few thousand cycles keep meeting the scrub. They are marked in bursts, so a mark
  // that queues beside a scrub visit is followed by marks that would find a wrong state. A
  // packet builder that is often not ready fills the queue, and queueing marks meet scrub
  // writes. Stalls of the packet builder keep requests queued for a while, so that a pending
  // state lost to a scrub write would let a second request in.
  task automatic run_random(input int cycles);
    int burst_qpn;
    int burst_left;
    bit stalled;
    burst_qpn = 0;
    burst_left = 0;
    stalled = 1'b0;
    for (int c = 0; c < cycles; c++) begin
      int pick;
      pick = $urandom_range(3999);
      if (burst_left == 0 && pick < 8) begin
        burst_qpn  = $urandom_range(NUM_QP - 1, 1);
        burst_left = $urandom_range(40, 2);
      end
      if (burst_left != 0 && pick < 3000) begin
        mark(burst_qpn);
        burst_left--;
      end else if (pick < 1000) mark(0);
      else if (pick < 1040) mark(1);
      else if (pick < 3800) mark(0);
      else rx_valid <= 1'b0;
      if ($urandom_range(99) == 0) stalled = !stalled;
      cnp_ready <= !stalled && ($urandom_range(9) < 6);
      @(negedge clk);
    end
    rx_valid  <= 1'b0;
    cnp_ready <= 1'b1;
  endtask

  // Random marks, destroys and creates, CNP_CLASS commits, and an arbiter that allows the
  // request and a builder that is ready half of the time each
  bit ctl_taken;

  always @(posedge clk) ctl_taken <= qpctl_valid && qpctl_ready;

  task automatic run_port(input int cycles);
    bit live[NUM_QP];
    int qpn;
    for (int q = 0; q < NUM_QP; q++) live[q] = 1'b1;
    port_check = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      if ($urandom_range(99) < 30) mark($urandom_range(NUM_QP - 1));
      else rx_valid <= 1'b0;
      cnp_allow <= ($urandom_range(99) < 50);
      cnp_ready <= ($urandom_range(99) < 50);
      if ($urandom_range(99) < 2) glob.cnp_tc <= TC_W'($urandom);
      if (qpctl_valid && ctl_taken) begin
        qpctl_valid <= 1'b0;
      end else if (!qpctl_valid && $urandom_range(99) < 3) begin
        qpn = $urandom_range(NUM_QP - 1);
        qpctl_valid <= 1'b1;
        qpctl <= '{create: !live[qpn], qpn: QPN_W'(qpn), tc: '0};
        live[qpn] = !live[qpn];
      end
      @(negedge clk);
    end
    rx_valid  <= 1'b0;
    cnp_allow <= 1'b1;
    cnp_ready <= 1'b1;
    do @(negedge clk); while (qpctl_valid && !ctl_taken);
    qpctl_valid <= 1'b0;
    repeat (200) @(negedge clk);
  endtask

  initial begin
    bit sent;
    longint unsigned stamp_ns;
    if (!$value$plusargs("phase=%s", phase)) phase = "wrap";
    if (phase == "random") begin
      ns_per_cycle = NS_PER_CYCLE_RANDOM;
      n_ns = N_NS_RANDOM;
    end
    if (phase == "port") n_ns = 0;
    for (int c = 0; c < NUM_TC; c++) begin
      prm[c] = CLASS_PARAM_RESET;
      prm[c].n_ns = NWIN_W'(n_ns);
    end
    glob = GLOB_PARAM_RESET;
    now_ns = '0;
    rx_valid = 1'b0;
    rx = '0;
    qpctl_valid = 1'b0;
    qpctl = '0;
    cnp_ready = 1'b1;
    cnp_allow = 1'b1;

    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    for (int q = 0; q < NUM_QP; q++) begin
      qpctl_valid <= 1'b1;
      qpctl <= '{create: 1'b1, qpn: QPN_W'(q), tc: '0};
      do @(negedge clk); while (!qpctl_ready);
      @(negedge clk);
    end
    qpctl_valid <= 1'b0;
    repeat (20) @(negedge clk);

    if (phase == "random") begin
      if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 2_000_000;
      run_random(random_cycles);
      repeat (200) @(negedge clk);
      $display("np random: %0d cycles, %0d requests, rarely marked QP %0d", cycle, accepts,
               rare_accepts);
      $display("MEASURED: scrub forgot %0d last-CNP times, %0d visits refused the write port",
               expiries, refusals);
      if (rare_accepts == 0) fail("the rarely marked QP got no request");
      if (expiries == 0) fail("the scrub forgot no last-CNP time");
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end

    if (phase == "port") begin
      if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 200_000;
      run_port(random_cycles);
      $display(
          "MEASURED: %0d requests shown at the port, %0d dropped by a destroy before it, %0d cycles with CNP_CLASS moved under a request not yet shown",
          shown_requests, destroy_drops, class_moves);
      for (int q = 0; q < NUM_QP; q++) begin
        if (unshown[q] != 0) fail($sformatf("%0d requests for QP %0d never sent", unshown[q], q));
      end
      if (shown_before) fail("a request shown at the port was never accepted");
      if (destroy_drops == 0) fail("no destroy met a request not yet shown");
      if (class_moves == 0) fail("no CNP_CLASS commit met a request not yet shown");
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end

    // The victim's first request sets its last-CNP time
    probe_victim(sent);
    if (!sent) fail("first mark of the victim sent no request");
    stamp_ns = last_accept_ns[VICTIM];

    // Inside N nothing may be sent
    busy_until(stamp_ns + N_NS / 2);
    probe_victim(sent);
    if (sent) fail("the victim got a request inside N");

    // Marks of the other QPs in every cycle across the wrap, then the victim at a time whose
    // low bits fall inside its old window
    busy_until(stamp_ns + STAMP_WRAP + N_NS / 4);
    probe_victim(sent);
    if (!sent) fail("the victim's mark after the stamp wrap sent no request");

    rx_valid <= 1'b0;
    repeat (20) @(negedge clk);
    $display("np wrap: %0d cycles, %0d requests, victim %0d", cycle, accepts, victim_accepts);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
