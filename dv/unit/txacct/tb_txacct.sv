// Byte accounting against a model of the byte counter rules
module tb_txacct;
  import vg_pkg::*;

  localparam vg_cfg_t CFG = VG_CFG_DEFAULT;
  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned B_BYTES = 1000;
  localparam int unsigned RANDOM_QPS = 6;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned COUNT_MAX = (1 << BCNT_W) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  vg_class_param_t [NUM_TC-1:0] prm;
  logic cpl_valid;
  logic cpl_ready;
  vg_compl_t cpl;
  logic epoch_valid;
  logic epoch_ready;
  vg_epoch_wr_t epoch_wr;
  logic byte_valid;
  logic byte_ready;
  vg_byte_ev_t byte_ev;
  vg_stat_inc_t stat_compl;
  vg_stat_inc_t stat_bytes;
  logic drop_bad_qpn;
  logic drop_not_created;

  vg_txacct #(
      .CFG       (CFG),
      .compl_t   (vg_compl_t),
      .epoch_wr_t(vg_epoch_wr_t),
      .byte_ev_t (vg_byte_ev_t),
      .stat_inc_t(vg_stat_inc_t)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .prm_i             (prm),
      .cpl_valid_i       (cpl_valid),
      .cpl_ready_o       (cpl_ready),
      .cpl_i             (cpl),
      .epoch_valid_i     (epoch_valid),
      .epoch_ready_o     (epoch_ready),
      .epoch_i           (epoch_wr),
      .byte_valid_o      (byte_valid),
      .byte_ready_i      (byte_ready),
      .byte_o            (byte_ev),
      .stat_compl_o      (stat_compl),
      .stat_compl_bytes_o(stat_bytes),
      .drop_bad_qpn_o    (drop_bad_qpn),
      .drop_not_created_o(drop_not_created)
  );

  // Model: every epoch write restarts the count, and an epoch write goes before a completion
  // accepted in the same cycle
  int unsigned model_count[int];
  bit model_created[int];
  logic [EPOCH_W-1:0] model_epoch[int];
  vg_byte_ev_t expected[$];

  int errors = 0;
  int events_seen = 0;
  int completions = 0;
  int advances = 0;
  int cycle = 0;
  bit cpl_taken = 1'b0;
  bit epoch_taken = 1'b0;
  string phase;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    cpl_taken   = cpl_valid && cpl_ready;
    epoch_taken = epoch_valid && epoch_ready;
    if (rst_n) begin
      if (epoch_valid && epoch_ready) begin
        model_created[epoch_wr.qpn] = epoch_wr.created;
        model_epoch[epoch_wr.qpn]   = epoch_wr.epoch;
        model_count[epoch_wr.qpn]   = 0;
        advances++;
      end
      if (cpl_valid && cpl_ready) begin
        completions++;
        if (model_created.exists(cpl.qpn) && model_created[cpl.qpn]) begin
          int unsigned sum;
          sum = model_count[cpl.qpn] + cpl.bytes;
          if (sum >= B_BYTES) begin
            expected.push_back('{qpn: cpl.qpn, epoch: model_epoch[cpl.qpn]});
            sum -= B_BYTES;
          end
          model_count[cpl.qpn] = (sum > COUNT_MAX) ? COUNT_MAX : sum;
        end
      end
      if (byte_valid && byte_ready) begin
        events_seen++;
        if (expected.size() == 0) begin
          fail($sformatf("unexpected byte event qpn %0d epoch %0d", byte_ev.qpn, byte_ev.epoch));
        end else begin
          vg_byte_ev_t want;
          want = expected.pop_front();
          if (byte_ev !== want) begin
            fail($sformatf(
                 "byte event qpn %0d epoch %0d, expected qpn %0d epoch %0d",
                 byte_ev.qpn,
                 byte_ev.epoch,
                 want.qpn,
                 want.epoch
                 ));
          end
        end
      end
    end
  end

  // Drivers change inputs at the falling edge and learn of a transfer from the monitor
  task automatic idle();
    cpl_valid   <= 1'b0;
    epoch_valid <= 1'b0;
  endtask

  task automatic send_epoch(input int qpn, input bit created, input logic [EPOCH_W-1:0] epoch);
    @(negedge clk);
    epoch_valid <= 1'b1;
    epoch_wr <= '{qpn: QPN_W'(qpn), created: created, tc: '0, epoch: epoch};
    do @(negedge clk); while (!epoch_taken);
    epoch_valid <= 1'b0;
  endtask

  task automatic send_completion(input int qpn, input int bytes);
    @(negedge clk);
    cpl_valid <= 1'b1;
    cpl <= '{qpn: QPN_W'(qpn), bytes: BYTES_W'(bytes)};
    do @(negedge clk); while (!cpl_taken);
    cpl_valid <= 1'b0;
  endtask

  // One QP created, part of a count kept, then many epoch advances with no completion between
  task automatic run_advances(input int qpn, input int count);
    logic [EPOCH_W-1:0] epoch;
    epoch = 1;
    send_epoch(qpn, 1'b1, epoch);
    repeat (3) send_completion(qpn, 300);
    for (int i = 0; i < count; i++) begin
      epoch = epoch + 1'b1;
      send_epoch(qpn, 1'b1, epoch);
      @(posedge clk);
    end
    repeat (3) @(posedge clk);
    for (int i = 0; i < 7; i++) send_completion(qpn, 300);
  endtask

  // Completions in most cycles over a few QPs, with runs of epoch writes to one QP and none of
  // its completions between them
  task automatic run_random(input int cycles);
    logic [EPOCH_W-1:0] epoch[RANDOM_QPS];
    int run_qp;
    int run_left;
    for (int q = 0; q < RANDOM_QPS; q++) begin
      epoch[q] = 1;
      send_epoch(q * 1000 + 3, 1'b1, epoch[q]);
    end
    run_qp   = 0;
    run_left = 0;
    @(negedge clk);
    for (int c = 0; c < cycles; c++) begin
      int q;
      if (run_left == 0 && $urandom_range(99) == 0) begin
        run_qp   = $urandom_range(RANDOM_QPS - 1);
        run_left = $urandom_range(40, 1);
      end
      if (cpl_valid && !cpl_taken) begin
        // hold the completion until it is taken
      end else if ($urandom_range(9) < 9) begin
        do q = $urandom_range(RANDOM_QPS - 1); while (run_left != 0 && q == run_qp);
        cpl_valid <= 1'b1;
        cpl <= '{qpn: QPN_W'(q * 1000 + 3), bytes: BYTES_W'($urandom_range(700, 1))};
      end else begin
        cpl_valid <= 1'b0;
      end
      if (run_left != 0 && $urandom_range(3) == 0) begin
        epoch[run_qp] = epoch[run_qp] + 1'b1;
        epoch_valid <= 1'b1;
        epoch_wr <= '{
            qpn: QPN_W'(run_qp * 1000 + 3),
            created: 1'b1,
            tc: '0,
            epoch: epoch[run_qp]
        };
        run_left--;
      end else if ($urandom_range(199) == 0) begin
        q = $urandom_range(RANDOM_QPS - 1);
        epoch[q] = epoch[q] + 1'b1;
        epoch_valid <= 1'b1;
        epoch_wr <= '{qpn: QPN_W'(q * 1000 + 3), created: 1'b1, tc: '0, epoch: epoch[q]};
      end else begin
        epoch_valid <= 1'b0;
      end
      byte_ready <= ($urandom_range(3) != 0);
      @(negedge clk);
    end
    while (cpl_valid && !cpl_taken) @(negedge clk);
    idle();
    byte_ready <= 1'b1;
  endtask

  initial begin
    for (int c = 0; c < NUM_TC; c++) begin
      prm[c] = CLASS_PARAM_RESET;
      prm[c].b_bytes = BCNT_W'(B_BYTES);
    end
    idle();
    cpl = '0;
    epoch_wr = '0;
    byte_ready = 1'b1;
    if (!$value$plusargs("phase=%s", phase)) phase = "advances";

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!epoch_ready) @(posedge clk);

    case (phase)
      "advances": begin
        run_advances(5, 16);
        run_advances(6, 20);
        run_advances(7, 100);
        run_advances(8, 32);
      end
      "random": run_random(200000);
      default:  fail($sformatf("unknown phase %s", phase));
    endcase

    repeat (40) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d byte events missing", expected.size()));
    if (events_seen == 0) fail("no byte event seen");
    $display("txacct %s: %0d completions, %0d epoch writes, %0d byte events", phase, completions,
             advances, events_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
