// AXI4-Lite master with random valid and ready delays

class vg_axil_driver;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  vg_tb_state st;
  virtual vg_tb_if vif;

  // 0 gives back-to-back transfers
  int unsigned max_delay;

  bit write_busy;
  bit read_busy;

  // Edges of the last handshakes, for same-cycle ordering checks
  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  longint unsigned ar_cycle;
  longint unsigned b_cycle;
  longint unsigned r_cycle;

  function new(vg_tb_state st);
    this.st = st;
    vif = st.vif;
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awprot  <= 3'b000;
    vif.arprot  <= 3'b000;
    write_busy = 1'b0;
    read_busy  = 1'b0;
  endfunction

  function int unsigned delay();
    return (max_delay == 0) ? 0 : $urandom_range(max_delay, 0);
  endfunction

  // Raw accesses; ok is 0 if a reset cut the transfer short
  task automatic write_raw(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp, output bit ok);
    int unsigned epoch = st.reset_epoch;
    resp = 2'bxx;
    ok   = 1'b0;
    while (write_busy) @(posedge vif.clk);
    if (epoch != st.reset_epoch) return;
    write_busy = 1'b1;

    fork
      begin
        repeat (delay()) @(posedge vif.clk);
        if (epoch == st.reset_epoch) begin
          vif.awaddr  <= addr;
          vif.awprot  <= 3'($urandom);
          vif.awvalid <= 1'b1;
          do @(posedge vif.clk); while (!vif.awready && epoch == st.reset_epoch);
          aw_cycle = vif.cycle;
          vif.awvalid <= 1'b0;
        end
      end
      begin
        repeat (delay()) @(posedge vif.clk);
        if (epoch == st.reset_epoch) begin
          vif.wdata  <= data;
          vif.wstrb  <= strb;
          vif.wvalid <= 1'b1;
          do @(posedge vif.clk); while (!vif.wready && epoch == st.reset_epoch);
          w_cycle = vif.cycle;
          vif.wvalid <= 1'b0;
        end
      end
    join

    if (epoch == st.reset_epoch) repeat (delay()) @(posedge vif.clk);
    if (epoch == st.reset_epoch) begin
      vif.bready <= 1'b1;
      do @(posedge vif.clk); while (!vif.bvalid && epoch == st.reset_epoch);
      resp = vif.bresp;
      b_cycle = vif.cycle;
      vif.bready <= 1'b0;
      st.progress();
    end
    ok = (epoch == st.reset_epoch);
    if (ok) write_busy = 1'b0;
  endtask

  task automatic read_raw(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp, output bit ok);
    int unsigned epoch = st.reset_epoch;
    resp = 2'bxx;
    data = 'x;
    ok   = 1'b0;
    while (read_busy) @(posedge vif.clk);
    if (epoch != st.reset_epoch) return;
    read_busy = 1'b1;

    repeat (delay()) @(posedge vif.clk);
    if (epoch == st.reset_epoch) begin
      vif.araddr  <= addr;
      vif.arprot  <= 3'($urandom);
      vif.arvalid <= 1'b1;
      do @(posedge vif.clk); while (!vif.arready && epoch == st.reset_epoch);
      ar_cycle = vif.cycle;
      vif.arvalid <= 1'b0;
    end

    if (epoch == st.reset_epoch) repeat (delay()) @(posedge vif.clk);
    if (epoch == st.reset_epoch) begin
      vif.rready <= 1'b1;
      do @(posedge vif.clk); while (!vif.rvalid && epoch == st.reset_epoch);
      data = vif.rdata;
      resp = vif.rresp;
      r_cycle = vif.cycle;
      vif.rready <= 1'b0;
      st.progress();
    end
    ok = (epoch == st.reset_epoch);
    if (ok) read_busy = 1'b0;
  endtask

  // Checked accesses
  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       input logic [1:0] expect_resp = OKAY, input logic [3:0] strb = 4'hf);
    logic [1:0] resp;
    bit ok;
    write_raw(addr, data, strb, resp, ok);
    if (ok && resp !== expect_resp)
      st.error($sformatf(
               "write 0x%04h = 0x%08h strb %b: response %b, expected %b",
               addr,
               data,
               strb,
               resp,
               expect_resp
               ));
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data,
                      input logic [1:0] expect_resp = OKAY);
    logic [1:0] resp;
    bit ok;
    read_raw(addr, data, resp, ok);
    if (ok && resp !== expect_resp)
      st.error($sformatf("read 0x%04h: response %b, expected %b", addr, resp, expect_resp));
  endtask

  task automatic check(input logic [15:0] addr, input logic [31:0] expected,
                       input logic [31:0] mask = '1, input string what = "");
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      st.error(
          $sformatf(
          "read 0x%04h %s: 0x%08h, expected 0x%08h (mask 0x%08h)", addr, what, data, expected, mask
          ));
  endtask

  task automatic read64(input logic [15:0] addr, output logic [63:0] value);
    logic [31:0] low, high;
    read(addr, low);
    read(addr + 16'd4, high);
    value = {high, low};
  endtask
endclass
