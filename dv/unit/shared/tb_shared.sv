// Shared RTL: FIFO against a queue, both table builds against an array
module tb_shared;
  import vg_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int unsigned seed;

  // FIFO
  localparam int unsigned FDEPTH = 5;
  logic f_push_valid, f_push_ready, f_pop_valid, f_pop_ready, f_flush;
  logic [11:0] f_push_data, f_pop_data;
  logic [$clog2(FDEPTH+1)-1:0] f_count;

  vg_fifo #(
      .T    (logic [11:0]),
      .DEPTH(FDEPTH)
  ) u_fifo (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (f_flush),
      .push_valid_i(f_push_valid),
      .push_ready_o(f_push_ready),
      .push_data_i (f_push_data),
      .pop_valid_o (f_pop_valid),
      .pop_ready_i (f_pop_ready),
      .pop_data_o  (f_pop_data),
      .count_o     (f_count)
  );

  // Tables: a packed narrow table and a wide table, each in both builds
  localparam int unsigned NDEPTH = 1024;
  localparam int unsigned NWIDTH = 13;
  localparam int unsigned WDEPTH = 512;
  localparam int unsigned WWIDTH = 80;

  logic rd_en, wr_en;
  logic [9:0] rd_addr, wr_addr;
  logic [WWIDTH-1:0] wr_data;
  logic [NWIDTH-1:0] n_beh, n_mac;
  logic [WWIDTH-1:0] w_beh, w_mac;

  vg_ram_1r1w #(
      .DEPTH(NDEPTH),
      .WIDTH(NWIDTH),
      .RAM_MACRO(1'b0)
  ) u_n_beh (
      .clk_i(clk),
      .rd_en_i(rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(n_beh),
      .wr_en_i(wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data[NWIDTH-1:0])
  );
  vg_ram_1r1w #(
      .DEPTH(NDEPTH),
      .WIDTH(NWIDTH),
      .RAM_MACRO(1'b1)
  ) u_n_mac (
      .clk_i(clk),
      .rd_en_i(rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(n_mac),
      .wr_en_i(wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data[NWIDTH-1:0])
  );
  vg_ram_1r1w #(
      .DEPTH(WDEPTH),
      .WIDTH(WWIDTH),
      .RAM_MACRO(1'b0)
  ) u_w_beh (
      .clk_i(clk),
      .rd_en_i(rd_en),
      .rd_addr_i(rd_addr[8:0]),
      .rd_data_o(w_beh),
      .wr_en_i(wr_en),
      .wr_addr_i(wr_addr[8:0]),
      .wr_data_i(wr_data)
  );
  vg_ram_1r1w #(
      .DEPTH(WDEPTH),
      .WIDTH(WWIDTH),
      .RAM_MACRO(1'b1)
  ) u_w_mac (
      .clk_i(clk),
      .rd_en_i(rd_en),
      .rd_addr_i(rd_addr[8:0]),
      .rd_data_o(w_mac),
      .wr_en_i(wr_en),
      .wr_addr_i(wr_addr[8:0]),
      .wr_data_i(wr_data)
  );

  logic [NWIDTH-1:0] n_ref[NDEPTH];
  logic [WWIDTH-1:0] w_ref[WDEPTH];
  logic [NWIDTH-1:0] n_exp[2];
  logic [WWIDTH-1:0] w_exp[2];
  logic exp_valid[2];

  logic [11:0] queue[$];
  logic acc_push;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    f_push_valid = 0;
    f_pop_ready = 0;
    f_flush = 0;
    rd_en = 0;
    wr_en = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Fill every table entry so the random reads below are defined
    for (int i = 0; i < NDEPTH; i++) begin
      @(negedge clk);
      wr_en = 1;
      wr_addr = 10'(i);
      wr_data = {$urandom, $urandom, $urandom};
      n_ref[i] = wr_data[NWIDTH-1:0];
      w_ref[i%WDEPTH] = wr_data;
    end
    @(negedge clk);
    wr_en = 0;

    exp_valid[0] = 0;
    exp_valid[1] = 0;
    for (int cyc = 0; cyc < 20000; cyc++) begin
      @(negedge clk);
      // Outputs after the last edge
      if (exp_valid[1]) begin
        if (n_beh !== n_exp[1] || n_mac !== n_exp[1]) begin
          errors++;
          $display("narrow table mismatch: exp %h beh %h macro %h", n_exp[1], n_beh, n_mac);
        end
        if (w_beh !== w_exp[1] || w_mac !== w_exp[1]) begin
          errors++;
          $display("wide table mismatch: exp %h beh %h macro %h", w_exp[1], w_beh, w_mac);
        end
      end
      if (f_pop_valid !== (queue.size() != 0) || f_push_ready !== (queue.size() < FDEPTH) ||
          (queue.size() != 0 && f_pop_data !== queue[0]) || f_count !== queue.size()) begin
        errors++;
        $display("fifo mismatch: size %0d valid %b ready %b", queue.size(), f_pop_valid,
                 f_push_ready);
      end

      // New inputs, reads and writes often on the same entry
      rd_en = ($urandom % 4) != 0;
      wr_en = ($urandom % 2) != 0;
      rd_addr = 10'($urandom % 16);
      wr_addr = ($urandom % 2) ? rd_addr : 10'($urandom % 16);
      wr_data = {$urandom, $urandom, $urandom};
      f_push_valid = ($urandom % 3) != 0;
      f_pop_ready = ($urandom % 3) != 0;
      f_push_data = 12'($urandom);
      f_flush = ($urandom % 500) == 0;

      // Reference for the coming edge, old data on a same-entry write
      exp_valid[1] = exp_valid[0];
      n_exp[1] = n_exp[0];
      w_exp[1] = w_exp[0];
      exp_valid[0] = rd_en;
      if (rd_en) begin
        n_exp[0] = n_ref[rd_addr];
        w_exp[0] = w_ref[rd_addr[8:0]];
      end
      if (wr_en) begin
        n_ref[wr_addr] = wr_data[NWIDTH-1:0];
        w_ref[wr_addr[8:0]] = wr_data;
      end
      if (f_flush) begin
        queue.delete();
      end else begin
        acc_push = f_push_valid && queue.size() < FDEPTH;
        if (f_pop_ready && queue.size() != 0) void'(queue.pop_front());
        if (acc_push) queue.push_back(f_push_data);
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
