// Top-level port bundle shared by the testbench models
`timescale 1ns / 1ps
interface vg_tb_if (
    input logic clk
);
  import vg_pkg::*;

  logic rst_n;
  logic blk_rst_n;
  longint unsigned cycle;

  // AXI4-Lite
  logic awvalid;
  logic awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;

  // Transport
  logic bl_valid;
  logic bl_ready;
  vg_backlog_t bl;
  logic gnt_valid;
  logic gnt_ready;
  vg_grant_t gnt;
  logic cpl_valid;
  logic cpl_ready;
  vg_compl_t cpl;

  // Receive pipeline, packet builder, MAC
  logic rx_valid;
  vg_rxmeta_t rx;
  logic cnp_valid;
  logic cnp_ready;
  vg_cnpreq_t cnp;
  logic [NUM_TC-1:0] pfc_pause;

  // Interrupt and trace
  logic irq;
  logic trace_valid;
  vg_trace_t trace;
endinterface
