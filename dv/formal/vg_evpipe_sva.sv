// Event pipeline flow rules as concurrent assertions, bound into vg_evpipe. The expected
// outcome of each event is known only under the stimulus rules of the formal harness (every
// class active, no destroy or context write, byte events sent with a settled epoch), which
// this checker asserts as well. The latency bound leaves out cycles that only the issue stage
// sees, so the bind connects its take, open and urgent signals too.
module vg_evpipe_sva
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rx_valid_i,
    input vg_rxmeta_t rx_i,
    input logic cfg_valid_i,
    input logic cfg_ready_o,
    input vg_cfg_ev_t cfg_i,
    input logic cfg_rsp_valid_o,
    input vg_cfg_rsp_t cfg_rsp_o,
    input logic timer_valid_i,
    input logic timer_ready_o,
    input vg_timer_ev_t timer_i,
    input logic byte_valid_i,
    input logic byte_ready_o,
    input vg_byte_ev_t byte_i,
    input logic [QPN_W:0] sweep_ptr_i,
    input vg_stat_inc_t stat_cnp_ignored_o,
    input vg_stat_inc_t stat_byte_o,
    input logic drop_bad_qpn_o,
    input logic drop_not_created_o,
    input logic drop_overflow_o,
    input logic trace_valid_o,
    input vg_trace_t trace_o,
    input logic [3:0] issue_take_i,
    input logic issue_open_i,
    input logic timer_urgent_i,
    input logic byte_urgent_i
);

  localparam int unsigned NQ = CFG.num_qp;
  localparam int unsigned H_CNP = 0;
  localparam int unsigned H_CFG = 1;
  localparam int unsigned H_BYTE = 2;
  localparam int unsigned H_TIMER = 3;

  // Issue bounds in counted cycles, and the fixed time from issue to write-back
  localparam int unsigned COMMIT = 8;
  localparam int unsigned CNP_BOUND = 3 * CFG.cnp_fifo_depth;
  localparam int unsigned CFG_BOUND = 6;
  localparam int unsigned BYTE_BOUND = 14;
  localparam int unsigned TIMER_BOUND = 22;
  localparam int unsigned TIMER_PATIENT_BOUND = 2054;

  typedef struct {
    logic applies;
    int unsigned waited;
    logic patient;
  } waiting_t;

  typedef struct {
    logic [QPN_W-1:0] qpn;
    longint unsigned  cycle;
  } expect_t;

  typedef struct {
    vg_cfg_op_e op;
    vg_status_e status;
    logic [QPN_W-1:0] qpn;
    longint unsigned cycle;
  } response_t;

  // Per-input expected records and per-QP state
  expect_t cnp_expect[$];
  expect_t cfg_expect[$];
  expect_t byte_expect[$];
  expect_t timer_expect[$];
  response_t rsp_expect[$];
  logic [NQ-1:0] create_sent;
  logic [NQ-1:0] live;
  int cnp_open[NQ];
  int byte_open[NQ];
  logic [NQ-1:0][EPOCH_W-1:0] epoch_seen;
  longint unsigned last_cnp[NQ];
  longint unsigned cycle;
  logic accepted_last;
  waiting_t waiting[4][$];
  logic [COMMIT:1] flow[4];
  logic [COMMIT:1] flow_applies[4];
  logic [1:0] urgent_timer_hist;
  logic [1:0] urgent_hist;
  logic [1:0] cnp_hist;
  int unsigned worst_wait[4] = '{default: 0};
  int byte_count_open;
  int bad_qpn_open;
  int not_created_open;

  // Checker outcomes, sampled by the assertions below
  logic record_matched;
  logic response_matched;
  logic stimulus_ok;
  logic nothing_late;
  logic counts_ok;

  logic cnp_in;
  logic cfg_in;
  logic timer_in;
  logic byte_in;

  assign cnp_in   = rx_valid_i && rx_i.cnp;
  assign cfg_in   = cfg_valid_i && cfg_ready_o;
  assign timer_in = timer_valid_i && timer_ready_o;
  assign byte_in  = byte_valid_i && byte_ready_o;

  // Counted cycles per input
  logic urgent_timer_issue;
  logic urgent_issue;
  logic [3:0] counted;

  assign urgent_timer_issue = issue_take_i[H_TIMER] && timer_urgent_i;
  assign urgent_issue = urgent_timer_issue || (issue_take_i[H_BYTE] && byte_urgent_i);
  assign counted[H_TIMER] = issue_open_i;
  assign counted[H_BYTE] = issue_open_i && !urgent_timer_issue && (urgent_timer_hist == '0);
  assign counted[H_CNP] = issue_open_i && !urgent_issue && !byte_urgent_i && (urgent_hist == '0);
  assign counted[H_CFG] = counted[H_CNP] && !issue_take_i[H_CNP] && (cnp_hist == '0);

  function automatic int unsigned bound(input int h, input logic patient);
    case (h)
      H_CNP:   return CNP_BOUND;
      H_CFG:   return CFG_BOUND;
      H_BYTE:  return BYTE_BOUND;
      default: return patient ? TIMER_PATIENT_BOUND : TIMER_BOUND;
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnp_expect.delete();
      cfg_expect.delete();
      byte_expect.delete();
      timer_expect.delete();
      rsp_expect.delete();
      create_sent <= '0;
      live <= '0;
      epoch_seen <= '0;
      for (int q = 0; q < NQ; q++) begin
        cnp_open[q]  <= 0;
        byte_open[q] <= 0;
        last_cnp[q]  <= 0;
      end
      cycle <= 64'd1000;
      accepted_last <= 1'b0;
      for (int h = 0; h < 4; h++) begin
        waiting[h].delete();
        flow[h] <= '0;
        flow_applies[h] <= '0;
      end
      urgent_timer_hist <= '0;
      urgent_hist <= '0;
      cnp_hist <= '0;
      byte_count_open <= 0;
      bad_qpn_open <= 0;
      not_created_open <= 0;
      record_matched <= 1'b1;
      response_matched <= 1'b1;
      stimulus_ok <= 1'b1;
      nothing_late <= 1'b1;
      counts_ok <= 1'b1;
    end else begin
      automatic logic stim = 1'b1;
      automatic logic match = 1'b1;
      automatic logic rsp_ok = 1'b1;
      automatic int cnp_delta[NQ] = '{default: 0};
      automatic int byte_delta[NQ] = '{default: 0};
      automatic logic in_time = 1'b1;
      automatic logic [3:0] head_applies = '0;
      automatic logic [3:0] committed;
      automatic logic cnp_backlog = waiting[H_CNP].size() >= CFG.cnp_fifo_depth / 2;
      cycle <= cycle + 1;

      // Events waiting at issue take this cycle if it counts for their input, and each head
      // must be issued within its bound
      for (int h = 0; h < 4; h++) begin
        for (int e = 0; e < waiting[h].size(); e++) begin
          if (counted[h]) waiting[h][e].waited++;
          if (h == H_TIMER && cnp_backlog) waiting[h][e].patient = 1'b1;
        end
        if (waiting[h].size() != 0) begin
          in_time &= waiting[h][0].waited <= bound(h, waiting[h][0].patient);
          if (waiting[h][0].waited > worst_wait[h]) worst_wait[h] = waiting[h][0].waited;
          head_applies[h] = waiting[h][0].applies;
        end
        in_time &= !issue_take_i[h] || waiting[h].size() != 0;
        if (issue_take_i[h] && waiting[h].size() != 0) void'(waiting[h].pop_front());
        flow[h] <= {flow[h][COMMIT-1:1], issue_take_i[h]};
        flow_applies[h] <= {flow_applies[h][COMMIT-1:1], head_applies[h]};
      end
      urgent_timer_hist <= {urgent_timer_hist[0], urgent_timer_issue};
      urgent_hist <= {urgent_hist[0], urgent_issue};
      cnp_hist <= {cnp_hist[0], issue_take_i[H_CNP]};

      // Every issued event is written back COMMIT cycles later, with a record when it applies
      committed[H_CNP] = !flow[H_CNP][COMMIT] ||
          (flow_applies[H_CNP][COMMIT] ? trace_valid_o && !trace_o.cfg && trace_o.op.cnp :
                                         drop_not_created_o);
      committed[H_CFG] = !flow[H_CFG][COMMIT] || (cfg_rsp_valid_o &&
          ((trace_valid_o && trace_o.cfg) == flow_applies[H_CFG][COMMIT]));
      committed[H_BYTE] = !flow[H_BYTE][COMMIT] || (stat_byte_o.valid &&
          ((trace_valid_o && !trace_o.cfg && !trace_o.op.cnp && trace_o.op.inc_byte) ==
           flow_applies[H_BYTE][COMMIT]));
      committed[H_TIMER] = !flow[H_TIMER][COMMIT] ||
          ((trace_valid_o && !trace_o.cfg && !trace_o.op.cnp && !trace_o.op.inc_byte) ==
           flow_applies[H_TIMER][COMMIT]);

      // At most one event accepted in any two cycles, which the proof size's pipeline can
      // issue
      stim &= int'(cnp_in) + int'(cfg_in) + int'(timer_in) + int'(byte_in) <= 1;
      stim &= !(accepted_last && (cnp_in || cfg_in || timer_in || byte_in));
      accepted_last <= cnp_in || cfg_in || timer_in || byte_in;

      // Inputs
      if (cnp_in) begin
        if (rx_i.qpn >= QPN_W'(NQ)) begin
          bad_qpn_open <= bad_qpn_open + 1;
        end else begin
          stim &= live[rx_i.qpn] || !create_sent[rx_i.qpn];
          stim &= byte_open[rx_i.qpn] == 0 && cycle - last_cnp[rx_i.qpn] >= 16;
          last_cnp[rx_i.qpn] <= cycle;
          waiting[H_CNP].push_back('{live[rx_i.qpn], 0, 1'b0});
          if (live[rx_i.qpn]) begin
            cnp_expect.push_back('{rx_i.qpn, cycle});
            cnp_delta[rx_i.qpn] += 1;
          end else begin
            not_created_open <= not_created_open + 1;
          end
        end
      end
      if (cfg_in) begin
        automatic logic ok;
        stim &= cfg_i.qpn < QPN_W'(NQ) && (cfg_i.op == CFG_CREATE || cfg_i.op == CFG_CTX_READ);
        ok = (cfg_i.op == CFG_CREATE) ? !create_sent[cfg_i.qpn] : create_sent[cfg_i.qpn];
        waiting[H_CFG].push_back('{ok, 0, 1'b0});
        if (ok) cfg_expect.push_back('{cfg_i.qpn, cycle});
        rsp_expect.push_back('{cfg_i.op,
                             ok ? ST_OK : (cfg_i.op == CFG_CREATE ? ST_EXISTS : ST_MISSING),
                             cfg_i.qpn, cycle});
        if (cfg_i.op == CFG_CREATE) create_sent[cfg_i.qpn] <= 1'b1;
      end
      if (timer_in) begin
        stim &= timer_i.qpn < QPN_W'(NQ);
        stim &= live[timer_i.qpn] || !create_sent[timer_i.qpn];
        waiting[H_TIMER].push_back('{live[timer_i.qpn] && timer_i.gen == '0, 0, 1'b0});
        if (live[timer_i.qpn] && timer_i.gen == '0) begin
          timer_expect.push_back('{timer_i.qpn, cycle});
        end
      end
      if (byte_in) begin
        stim &= byte_i.qpn < QPN_W'(NQ);
        stim &= live[byte_i.qpn] || !create_sent[byte_i.qpn];
        stim &= !live[byte_i.qpn] || (cnp_open[byte_i.qpn] == 0 &&
                                      byte_i.epoch <= epoch_seen[byte_i.qpn]);
        waiting[H_BYTE].push_back('{live[byte_i.qpn] && byte_i.epoch == epoch_seen[byte_i.qpn], 0,
                                  1'b0});
        if (live[byte_i.qpn] && byte_i.epoch == epoch_seen[byte_i.qpn]) begin
          byte_expect.push_back('{byte_i.qpn, cycle});
          byte_delta[byte_i.qpn] += 1;
        end
      end

      // Trace records, matched against the head of their input's queue
      if (trace_valid_o) begin
        if (trace_o.cfg) begin
          match = cfg_expect.size() != 0 && cfg_expect[0].qpn == trace_o.qpn;
          if (cfg_expect.size() != 0) void'(cfg_expect.pop_front());
        end else if (trace_o.op.cnp) begin
          match = cnp_expect.size() != 0 && cnp_expect[0].qpn == trace_o.qpn;
          if (cnp_expect.size() != 0) void'(cnp_expect.pop_front());
          if (trace_o.qpn < QPN_W'(NQ)) cnp_delta[trace_o.qpn] -= 1;
        end else if (trace_o.op.inc_byte) begin
          match = byte_expect.size() != 0 && byte_expect[0].qpn == trace_o.qpn;
          if (byte_expect.size() != 0) void'(byte_expect.pop_front());
          if (trace_o.qpn < QPN_W'(NQ)) byte_delta[trace_o.qpn] -= 1;
        end else begin
          match = timer_expect.size() != 0 && timer_expect[0].qpn == trace_o.qpn;
          if (timer_expect.size() != 0) void'(timer_expect.pop_front());
        end
        if (trace_o.qpn < QPN_W'(NQ)) epoch_seen[trace_o.qpn] <= trace_o.ctx.epoch;
      end

      // Config responses, in order
      if (cfg_rsp_valid_o) begin
        rsp_ok = rsp_expect.size() != 0 && rsp_expect[0].op == cfg_rsp_o.op &&
                 rsp_expect[0].status == cfg_rsp_o.status && rsp_expect[0].qpn == cfg_rsp_o.qpn;
        if (rsp_expect.size() != 0) void'(rsp_expect.pop_front());
        if (cfg_rsp_o.op == CFG_CREATE && cfg_rsp_o.status == ST_OK &&
            cfg_rsp_o.qpn < QPN_W'(NQ)) begin
          live[cfg_rsp_o.qpn] <= 1'b1;
        end
      end

      // Counted outcomes
      byte_count_open <= byte_count_open + int'(byte_in) - int'(stat_byte_o.valid);
      bad_qpn_open <= bad_qpn_open + int'(cnp_in && rx_i.qpn >= QPN_W'(NQ)) - int'(drop_bad_qpn_o);
      not_created_open <= not_created_open + int'(cnp_in && rx_i.qpn < QPN_W'(NQ) &&
                                                  !live[rx_i.qpn]) - int'(drop_not_created_o);
      counts_ok <= !(stat_byte_o.valid && byte_count_open == 0) &&
                   !(drop_bad_qpn_o && bad_qpn_open == 0) &&
                   !(drop_not_created_o && not_created_open == 0) &&
                   !drop_overflow_o && !stat_cnp_ignored_o.valid;

      // An event and a record of the same QP can meet in one cycle
      for (int q = 0; q < NQ; q++) begin
        cnp_open[q]  <= cnp_open[q] + cnp_delta[q];
        byte_open[q] <= byte_open[q] + byte_delta[q];
      end

      stimulus_ok <= stim;
      record_matched <= match;
      response_matched <= rsp_ok;
      nothing_late <= in_time && (committed == '1);
    end
  end

  final
    $display(
        "MEASURED: event pipeline longest wait at issue in counted cycles: CNP %0d, config %0d, byte %0d, timer %0d",
        worst_wait[H_CNP],
        worst_wait[H_CFG],
        worst_wait[H_BYTE],
        worst_wait[H_TIMER]
    );

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); stimulus_in_scope :
  assert property (stimulus_ok)
  else $error("vg_evpipe_sva: stimulus outside the checker's rules");

  record_expected :
  assert property (stimulus_ok |-> record_matched)
  else $error("vg_evpipe_sva: trace record out of order, duplicated or unexpected");

  response_expected :
  assert property (stimulus_ok |-> response_matched)
  else $error("vg_evpipe_sva: config response out of order or with a wrong status");

  nothing_lost :
  assert property (stimulus_ok |-> nothing_late)
  else $error("vg_evpipe_sva: event not issued within its bound or not written back in time");

  counts_expected :
  assert property (stimulus_ok |-> counts_ok)
  else $error("vg_evpipe_sva: unexpected drop, overflow, ignore or byte count");

endmodule
