// Command engine of the register block.
// A write to CMD starts one command, which is checked here and then either done at once
// (timebase load, snapshot, errors) or sent to the event pipeline as a config event, whose
// one response ends it. A destroy also waits for the pacer to report the QP removed.
module vg_csr_cmd
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type cfg_ev_t = vg_cfg_ev_t,
    parameter type cfg_rsp_t = vg_cfg_rsp_t,
    localparam int unsigned DATA_WORDS = 5,
    localparam int unsigned DATA_W = DATA_WORDS * AXI_DATA_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Register writes, taken only while idle
    input logic                  start_i,
    input logic                  qpn_wr_i,
    input logic [DATA_WORDS-1:0] data_wr_i,
    input logic [AXI_DATA_W-1:0] wr_data_i,

    // Command registers
    output logic                    busy_o,
    output logic                    done_o,
    output logic       [ QPN_W-1:0] qpn_o,
    output logic       [DATA_W-1:0] data_o,
    output logic       [       3:0] last_opcode_o,
    output vg_status_e              last_status_o,

    // Config events and responses
    output logic                 cfg_valid_o,
    input  logic                 cfg_ready_i,
    output cfg_ev_t              cfg_o,
    input  logic                 cfg_rsp_valid_i,
    input  cfg_rsp_t             cfg_rsp_i,
    input  logic                 qp_done_i,
    input  logic     [QPN_W-1:0] qp_done_qpn_i,
    input  logic     [  QPN_W:0] sweep_ptr_i,

    // Timebase load and statistics snapshot
    output logic            tb_load_o,
    output logic [TS_W-1:0] tb_value_o,
    output logic            snap_o
);

  localparam logic [3:0] OP_CREATE = 4'd1;
  localparam logic [3:0] OP_DESTROY = 4'd2;
  localparam logic [3:0] OP_CTX_READ = 4'd3;
  localparam logic [3:0] OP_CTX_WRITE = 4'd4;
  localparam logic [3:0] OP_TB_LOAD = 4'd5;
  localparam logic [3:0] OP_SNAPSHOT = 4'd6;

  localparam int unsigned LIVE_W = QPN_W + 1;
  localparam logic [LIVE_W-1:0] NUM_QP = LIVE_W'(CFG.num_qp);
  localparam int unsigned CTX_BITS = $bits(cfg_rsp_i.ctx);
  localparam int unsigned TS_HI_W = TS_W - AXI_DATA_W;

  typedef enum logic [2:0] {
    S_IDLE,
    S_DECODE,
    S_SWEEP_WAIT,
    S_SEND,
    S_RESPONSE,
    S_PACER_WAIT,
    S_SNAPSHOT
  } state_e;

  state_e                  state_q;
  logic       [       3:0] opcode_q;
  logic       [  TC_W-1:0] class_q;
  logic       [ QPN_W-1:0] qpn_q;
  logic       [DATA_W-1:0] data_q;
  logic       [       3:0] last_opcode_q;
  vg_status_e              last_status_q;
  logic       [LIVE_W-1:0] live_q;
  logic                    pacer_seen_q;
  logic                    tb_load_q;
  logic                    snap_q;

  logic                    qpn_bad;
  logic                    swept;
  logic                    pacer_hit;
  logic                    pacer_op;
  logic                    finish;
  vg_status_e              finish_status;
  vg_cfg_op_e              cfg_op;
  logic                    rsp_ok;

  assign qpn_bad = {1'b0, qpn_q} >= NUM_QP;
  assign swept = sweep_ptr_i > {1'b0, qpn_q};
  assign pacer_hit = qp_done_i && (qp_done_qpn_i == qpn_q);

  // A create or destroy completes once the pacer has applied it, so every port sees the
  // QP's new state from the cycle the busy bit falls
  assign pacer_op = (opcode_q == OP_CREATE) || (opcode_q == OP_DESTROY);
  assign rsp_ok = (cfg_rsp_i.status == ST_OK);

  always_comb begin
    unique case (opcode_q)
      OP_CREATE: cfg_op = CFG_CREATE;
      OP_DESTROY: cfg_op = CFG_DESTROY;
      OP_CTX_READ: cfg_op = CFG_CTX_READ;
      default: cfg_op = CFG_CTX_WRITE;
    endcase
  end

  // Completion of the current command
  always_comb begin
    finish = 1'b0;
    finish_status = ST_OK;
    unique case (state_q)
      S_DECODE: begin
        unique case (opcode_q)
          OP_CREATE, OP_DESTROY, OP_CTX_READ, OP_CTX_WRITE: begin
            finish = qpn_bad;
            finish_status = ST_BAD_QPN;
          end
          OP_TB_LOAD: begin
            finish = 1'b1;
            finish_status = (live_q != '0) ? ST_QPS_EXIST : ST_OK;
          end
          OP_SNAPSHOT: ;
          default: begin
            finish = 1'b1;
            finish_status = ST_BAD_OP;
          end
        endcase
      end
      S_RESPONSE: begin
        if (cfg_rsp_valid_i) begin
          finish = !(rsp_ok && pacer_op && !pacer_seen_q && !pacer_hit);
          finish_status = cfg_rsp_i.status;
        end
      end
      S_PACER_WAIT: finish = pacer_seen_q || pacer_hit;
      S_SNAPSHOT: finish = 1'b1;
      default: ;
    endcase
  end

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      opcode_q <= '0;
      class_q <= '0;
      last_opcode_q <= '0;
      last_status_q <= ST_OK;
      tb_load_q <= 1'b0;
      snap_q <= 1'b0;
      pacer_seen_q <= 1'b0;
    end else begin
      tb_load_q <= 1'b0;
      snap_q <= 1'b0;

      if (finish) begin
        last_opcode_q <= opcode_q;
        last_status_q <= finish_status;
      end

      if (pacer_hit && pacer_op && ((state_q == S_SEND) || (state_q == S_RESPONSE))) begin
        pacer_seen_q <= 1'b1;
      end

      unique case (state_q)
        S_IDLE: begin
          if (start_i) begin
            opcode_q <= wr_data_i[3:0];
            class_q <= wr_data_i[8+:TC_W];
            pacer_seen_q <= 1'b0;
            state_q <= S_DECODE;
          end
        end
        S_DECODE: begin
          if (finish) begin
            tb_load_q <= (opcode_q == OP_TB_LOAD) && (finish_status == ST_OK);
            state_q   <= S_IDLE;
          end else if (opcode_q == OP_SNAPSHOT) begin
            snap_q  <= 1'b1;
            state_q <= S_SNAPSHOT;
          end else if (opcode_q == OP_CREATE) begin
            state_q <= S_SWEEP_WAIT;
          end else begin
            state_q <= S_SEND;
          end
        end
        S_SWEEP_WAIT: begin
          if (swept) begin
            state_q <= S_SEND;
          end
        end
        S_SEND: begin
          if (cfg_ready_i) begin
            state_q <= S_RESPONSE;
          end
        end
        S_RESPONSE: begin
          if (cfg_rsp_valid_i) begin
            state_q <= finish ? S_IDLE : S_PACER_WAIT;
          end
        end
        S_PACER_WAIT, S_SNAPSHOT: begin
          if (finish) begin
            state_q <= S_IDLE;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Live QP count for the timebase-load check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if ((state_q == S_RESPONSE) && cfg_rsp_valid_i && rsp_ok && pacer_op) begin
      // One assignment, so that no select arm in front of the count is left without a value
      live_q <= (opcode_q == OP_CREATE) ? live_q + LIVE_W'(1) : live_q - LIVE_W'(1);
    end
  end

  // QPN and data words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qpn_q  <= '0;
      data_q <= '0;
    end else begin
      if (qpn_wr_i) begin
        qpn_q <= wr_data_i[QPN_W-1:0];
      end
      for (int w = 0; w < DATA_WORDS; w++) begin
        if (data_wr_i[w]) begin
          data_q[w*AXI_DATA_W+:AXI_DATA_W] <= wr_data_i;
        end
      end
      if ((state_q == S_RESPONSE) && cfg_rsp_valid_i && rsp_ok && (opcode_q == OP_CTX_READ)) begin
        data_q <= DATA_W'(cfg_rsp_i.ctx);
      end
    end
  end

  // Outputs
  assign busy_o = (state_q != S_IDLE);
  assign done_o = finish;
  assign qpn_o = qpn_q;
  assign data_o = data_q;
  assign last_opcode_o = last_opcode_q;
  assign last_status_o = last_status_q;

  assign cfg_valid_o = (state_q == S_SEND);

  always_comb begin
    cfg_o = '0;
    cfg_o.op = cfg_op;
    cfg_o.qpn = qpn_q;
    cfg_o.tc = class_q;
    cfg_o.ctx = data_q[CTX_BITS-1:0];
  end

  assign tb_load_o = tb_load_q;
  assign tb_value_o = {data_q[AXI_DATA_W+:TS_HI_W], data_q[AXI_DATA_W-1:0]};
  assign snap_o = snap_q;

  // Checks
`ifndef SYNTHESIS
  property p_cfg_held;
    @(posedge clk_i) disable iff (!rst_ni) cfg_valid_o && !cfg_ready_i |=> cfg_valid_o && $stable(
        cfg_o
    );
  endproperty
  assert property (p_cfg_held)
  else $error("vg_csr_cmd: config event changed before it was taken");

  property p_rsp_expected;
    @(posedge clk_i) disable iff (!rst_ni) cfg_rsp_valid_i |-> (state_q == S_RESPONSE);
  endproperty
  assert property (p_rsp_expected)
  else $error("vg_csr_cmd: config response with no event outstanding");

  property p_rsp_matches;
    @(posedge clk_i) disable iff (!rst_ni)
      cfg_rsp_valid_i |-> (cfg_rsp_i.qpn == qpn_q) && (cfg_rsp_i.op == cfg_op);
  endproperty
  assert property (p_rsp_matches)
  else $error("vg_csr_cmd: config response for another command");

  property p_live_bound;
    @(posedge clk_i) disable iff (!rst_ni)
      (state_q == S_RESPONSE) && cfg_rsp_valid_i && rsp_ok |->
        ((opcode_q != OP_CREATE) || (live_q < NUM_QP)) &&
        ((opcode_q != OP_DESTROY) || (live_q != '0));
  endproperty
  assert property (p_live_bound)
  else $error("vg_csr_cmd: live QP count out of range");

  property p_no_write_while_busy;
    @(posedge clk_i) disable iff (!rst_ni) busy_o |-> !start_i && !qpn_wr_i && (data_wr_i == '0);
  endproperty
  assert property (p_no_write_while_busy)
  else $error("vg_csr_cmd: command register written while busy");

  property p_snap_pulse;
    @(posedge clk_i) disable iff (!rst_ni) snap_o |=> !snap_o;
  endproperty
  assert property (p_snap_pulse)
  else $error("vg_csr_cmd: snapshot longer than one cycle");

  property p_tb_load_pulse;
    @(posedge clk_i) disable iff (!rst_ni) tb_load_o |=> !tb_load_o;
  endproperty
  assert property (p_tb_load_pulse)
  else $error("vg_csr_cmd: timebase load longer than one cycle");
`endif

endmodule
