// Destroy sequencer of the pacer and the table of where each QP is linked. A destroy stops
// the walks and pops, lets every move in flight land, unlinks the QP from the one list the
// location table names, flushes it from the head unit, and lets the QPs already on their
// way back to the schedule pipeline drain before it reports completion.
module vg_pacer_destroy
  import vg_pkg::*;
  import vg_pacer_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    localparam int unsigned QI = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests
    input logic             req_valid_i,
    input logic [QPN_W-1:0] req_qpn_i,

    // Location writes from every list that takes or hands out a QP
    input logic          fine_app_i,
    input logic [QI-1:0] fine_app_qpn_i,
    input logic          casc_app_i,
    input logic [QI-1:0] casc_app_qpn_i,
    input logic          coarse_app_i,
    input logic [QI-1:0] coarse_app_qpn_i,
    input logic          elig_app_i,
    input logic [QI-1:0] elig_app_qpn_i,
    input logic          elig_pop_i,
    input logic [QI-1:0] elig_pop_qpn_i,

    // Stop and drain
    output logic freeze_o,
    output logic sched_freeze_o,
    input  logic sched_idle_i,
    input  logic fine_idle_i,
    input  logic coarse_idle_i,
    input  logic elig_idle_i,
    input  logic ret_empty_i,

    // Unlink and flush
    output logic             unlink_fine_o,
    output logic             unlink_cascade_o,
    output logic             unlink_coarse_o,
    output logic             unlink_elig_o,
    output logic [QPN_W-1:0] unlink_qpn_o,
    input  logic             unlink_done_i,
    output logic             flush_o,

    output logic             done_o,
    output logic [QPN_W-1:0] done_qpn_o
);

  // Location table. Five movers write it, a QP being in one place at a time.
  vg_pc_loc_e loc[CFG.num_qp];

  logic clear_loc;
  logic [QI-1:0] clear_qpn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < CFG.num_qp; index++) begin
        loc[index] <= LOC_NONE;
      end
    end else begin
      if (fine_app_i) begin
        loc[fine_app_qpn_i] <= LOC_FINE;
      end
      if (casc_app_i) begin
        loc[casc_app_qpn_i] <= LOC_CASCADE;
      end
      if (coarse_app_i) begin
        loc[coarse_app_qpn_i] <= LOC_COARSE;
      end
      if (elig_app_i) begin
        loc[elig_app_qpn_i] <= LOC_ELIG;
      end
      if (elig_pop_i) begin
        loc[elig_pop_qpn_i] <= LOC_NONE;
      end
      if (clear_loc) begin
        loc[clear_qpn] <= LOC_NONE;
      end
    end
  end

  // Requests wait here; the command interface keeps at most one in flight
  localparam int unsigned REQ_DEPTH = 2;

  logic req_pending;
  logic req_pop;
  logic req_push_ready;
  logic [QPN_W-1:0] req_head;
  logic [$clog2(REQ_DEPTH+1)-1:0] unused_req_count;

  vg_fifo #(
      .T    (logic [QPN_W-1:0]),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(req_valid_i),
      .push_ready_o(req_push_ready),
      .push_data_i (req_qpn_i),
      .pop_valid_o (req_pending),
      .pop_ready_i (req_pop),
      .pop_data_o  (req_head),
      .count_o     (unused_req_count)
  );

  // Sequencer
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DRAIN,
    ST_UNLINK,
    ST_WAIT,
    ST_FLUSH,
    ST_SETTLE
  } state_e;

  state_e state;
  logic [QPN_W-1:0] qpn;
  vg_pc_loc_e where;
  logic drained;

  assign drained = sched_idle_i && fine_idle_i && coarse_idle_i && elig_idle_i;
  assign req_pop = (state == ST_IDLE) && req_pending;
  assign where   = loc[qpn[QI-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state  <= ST_IDLE;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (req_pending) begin
            state <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (drained) begin
            state <= (where == LOC_NONE) ? ST_FLUSH : ST_UNLINK;
          end
        end
        ST_UNLINK: begin
          state <= ST_WAIT;
        end
        ST_WAIT: begin
          if (unlink_done_i) begin
            state <= ST_FLUSH;
          end
        end
        ST_FLUSH: begin
          state <= ST_SETTLE;
        end
        default: begin
          if (ret_empty_i && sched_idle_i) begin
            state  <= ST_IDLE;
            done_o <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_pop) begin
      qpn <= req_head;
    end
  end

  assign freeze_o = (state != ST_IDLE);
  assign sched_freeze_o = (state != ST_IDLE) && (state != ST_SETTLE);
  assign unlink_fine_o = (state == ST_UNLINK) && (where == LOC_FINE);
  assign unlink_cascade_o = (state == ST_UNLINK) && (where == LOC_CASCADE);
  assign unlink_coarse_o = (state == ST_UNLINK) && (where == LOC_COARSE);
  assign unlink_elig_o = (state == ST_UNLINK) && (where == LOC_ELIG);
  assign unlink_qpn_o = qpn;
  assign clear_loc = (state == ST_UNLINK);
  assign clear_qpn = qpn[QI-1:0];
  assign flush_o = (state == ST_FLUSH);
  assign done_qpn_o = qpn;

  // Checks
`ifndef SYNTHESIS
  property p_req_room;
    @(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> req_push_ready;
  endproperty
  assert property (p_req_room)
  else $error("vg_pacer_destroy: request queue overflow");

  function automatic logic clash(input logic a_en, input logic [QI-1:0] a_qpn, input logic b_en,
                                 input logic [QI-1:0] b_qpn);
    return a_en && b_en && (a_qpn == b_qpn);
  endfunction

  property p_one_mover;
    @(posedge clk_i) disable iff (!rst_ni) !clash(
        fine_app_i, fine_app_qpn_i, coarse_app_i, coarse_app_qpn_i
    ) && !clash(
        fine_app_i, fine_app_qpn_i, casc_app_i, casc_app_qpn_i
    ) && !clash(
        casc_app_i, casc_app_qpn_i, coarse_app_i, coarse_app_qpn_i
    ) && !clash(
        casc_app_i, casc_app_qpn_i, elig_app_i, elig_app_qpn_i
    ) && !clash(
        casc_app_i, casc_app_qpn_i, elig_pop_i, elig_pop_qpn_i
    ) && !clash(
        fine_app_i, fine_app_qpn_i, elig_app_i, elig_app_qpn_i
    ) && !clash(
        fine_app_i, fine_app_qpn_i, elig_pop_i, elig_pop_qpn_i
    ) && !clash(
        coarse_app_i, coarse_app_qpn_i, elig_app_i, elig_app_qpn_i
    ) && !clash(
        coarse_app_i, coarse_app_qpn_i, elig_pop_i, elig_pop_qpn_i
    ) && !clash(
        elig_app_i, elig_app_qpn_i, elig_pop_i, elig_pop_qpn_i
    );
  endproperty
  assert property (p_one_mover)
  else $error("vg_pacer_destroy: two moves of one QP in a cycle");

  property p_no_moves_while_unlinking;
    @(posedge clk_i) disable iff (!rst_ni)
      state == ST_UNLINK || state == ST_WAIT |->
        !fine_app_i && !casc_app_i && !coarse_app_i && !elig_pop_i;
  endproperty
  assert property (p_no_moves_while_unlinking)
  else $error("vg_pacer_destroy: a list moved during an unlink");
`endif

endmodule
