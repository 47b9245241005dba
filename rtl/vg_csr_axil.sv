// AXI4-Lite slave front end of the register block.
// It holds one write and one read and turns each into a register access. A write is
// performed in the cycle after its later address or data handshake, and a read one cycle
// after that, so a write and a read accepted together come out write first.
module vg_csr_axil
  import vg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [AXI_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    input  logic [AXI_DATA_W-1:0] s_axil_wdata_i,
    input  logic [           3:0] s_axil_wstrb_i,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    output logic [           1:0] s_axil_bresp_o,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    input  logic [AXI_ADDR_W-1:0] s_axil_araddr_i,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,
    output logic [AXI_DATA_W-1:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,

    // Register accesses
    output logic                  wr_en_o,
    output logic [AXI_ADDR_W-3:0] wr_word_o,
    output logic [AXI_DATA_W-1:0] wr_data_o,
    input  logic                  wr_err_i,
    output logic                  rd_en_o,
    output logic [AXI_ADDR_W-3:0] rd_word_o,
    input  logic [AXI_DATA_W-1:0] rd_data_i,
    input  logic                  rd_err_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [3:0] STRB_FULL = 4'hF;

  typedef enum logic [2:0] {
    RD_IDLE,
    RD_HOLD,
    RD_ACCESS,
    RD_RETURN,
    RD_RESP
  } rd_state_e;

  // Write channel state
  logic                       aw_full_q;
  logic      [AXI_ADDR_W-3:0] aw_word_q;
  logic                       w_full_q;
  logic      [AXI_DATA_W-1:0] w_data_q;
  logic                       w_strb_ok_q;
  logic                       b_valid_q;
  logic      [           1:0] b_resp_q;
  logic                       aw_take;
  logic                       w_take;
  logic                       wr_go;

  // Read channel state
  rd_state_e                  rd_state_q;
  logic      [AXI_ADDR_W-3:0] ar_word_q;
  logic      [AXI_DATA_W-1:0] r_data_q;
  logic      [           1:0] r_resp_q;
  logic                       ar_take;

  // The top gates every port handshake with the synchronized reset, so the readies here come
  // straight from state and rise in the first cycle after reset ends
  assign s_axil_awready_o = !aw_full_q && !b_valid_q;
  assign s_axil_wready_o = !w_full_q && !b_valid_q;
  assign s_axil_arready_o = (rd_state_q == RD_IDLE);

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;

  // Accesses are whole words
  logic unused_addr_lsb;
  assign unused_addr_lsb = ^{s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // Write access
  assign wr_go = aw_full_q && w_full_q;
  assign wr_en_o = wr_go && w_strb_ok_q;
  assign wr_word_o = aw_word_q;
  assign wr_data_o = w_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      aw_word_q <= '0;
      w_full_q <= 1'b0;
      w_data_q <= '0;
      w_strb_ok_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q <= RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
        aw_word_q <= s_axil_awaddr_i[AXI_ADDR_W-1:2];
      end
      if (w_take) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_ok_q <= (s_axil_wstrb_i == STRB_FULL);
      end

      if (wr_go) begin
        aw_full_q <= 1'b0;
        w_full_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= (w_strb_ok_q && !wr_err_i) ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;

  // Read access
  assign rd_en_o = (rd_state_q == RD_ACCESS);
  assign rd_word_o = ar_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RD_IDLE;
      ar_word_q  <= '0;
      r_data_q   <= '0;
      r_resp_q   <= RESP_OKAY;
    end else begin
      unique case (rd_state_q)
        RD_IDLE: begin
          if (ar_take) begin
            ar_word_q  <= s_axil_araddr_i[AXI_ADDR_W-1:2];
            rd_state_q <= RD_HOLD;
          end
        end
        RD_HOLD:   rd_state_q <= RD_ACCESS;
        RD_ACCESS: rd_state_q <= RD_RETURN;
        RD_RETURN: begin
          r_data_q   <= rd_err_i ? '0 : rd_data_i;
          r_resp_q   <= rd_err_i ? RESP_SLVERR : RESP_OKAY;
          rd_state_q <= RD_RESP;
        end
        RD_RESP: begin
          if (s_axil_rready_i) begin
            rd_state_q <= RD_IDLE;
          end
        end
        default:   rd_state_q <= RD_IDLE;
      endcase
    end
  end

  assign s_axil_rvalid_o = (rd_state_q == RD_RESP);
  assign s_axil_rdata_o  = r_data_q;
  assign s_axil_rresp_o  = r_resp_q;

  // Checks
`ifndef SYNTHESIS
  property p_b_held;
    @(posedge clk_i) disable iff (!rst_ni)
      s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(
        s_axil_bresp_o
    );
  endproperty
  assert property (p_b_held)
  else $error("vg_csr_axil: write response dropped before bready");

  property p_r_held;
    @(posedge clk_i) disable iff (!rst_ni)
      s_axil_rvalid_o && !s_axil_rready_i |=>
        s_axil_rvalid_o && $stable(
        s_axil_rdata_o
    ) && $stable(
        s_axil_rresp_o
    );
  endproperty
  assert property (p_r_held)
  else $error("vg_csr_axil: read response changed before rready");

  property p_one_write;
    @(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> !aw_full_q && !w_full_q;
  endproperty
  assert property (p_one_write)
  else $error("vg_csr_axil: second write taken while a response waits");

  property p_aw_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i;
  endproperty
  assert property (p_aw_stable)
  else $error("vg_csr_axil: awvalid withdrawn before awready");

  property p_w_stable;
    @(posedge clk_i) disable iff (!rst_ni) s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i;
  endproperty
  assert property (p_w_stable)
  else $error("vg_csr_axil: wvalid withdrawn before wready");

  property p_ar_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i;
  endproperty
  assert property (p_ar_stable)
  else $error("vg_csr_axil: arvalid withdrawn before arready");

  property p_b_known;
    @(posedge clk_i) disable iff (!rst_ni) s_axil_bvalid_o |-> !$isunknown(
        s_axil_bresp_o
    );
  endproperty
  assert property (p_b_known)
  else $error("vg_csr_axil: write response unknown");

  property p_r_known;
    @(posedge clk_i) disable iff (!rst_ni) s_axil_rvalid_o |-> !$isunknown(
        {s_axil_rresp_o, s_axil_rdata_o}
    );
  endproperty
  assert property (p_r_known)
  else $error("vg_csr_axil: read response unknown");
`endif

endmodule
