// Destroy sequencer of the pacer and the table of where each QP is linked. A destroy stops
// the walks, pops and the schedule pipeline, lets every move in flight land, unlinks the QP
// from the one list the location table names and flushes it from the head unit, which ends
// the stop. It reports completion once the returns that were past the wait buffer at the
// flush have entered the schedule pipeline, behind the destroy's own table write.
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

    // Returns toward the schedule pipeline
    input logic [RET_AHEAD_W-1:0] ret_ahead_i,
    input logic                   ret_issue_i,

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

  // Movers of the location table, one line each
  typedef struct packed {
    logic en;
    logic [QI-1:0] qpn;
    vg_pc_loc_e to;
  } move_t;

  localparam int unsigned MOVERS = 5;

  move_t [MOVERS-1:0] move;

  assign move[0] = '{en: fine_app_i, qpn: fine_app_qpn_i, to: LOC_FINE};
  assign move[1] = '{en: casc_app_i, qpn: casc_app_qpn_i, to: LOC_CASCADE};
  assign move[2] = '{en: coarse_app_i, qpn: coarse_app_qpn_i, to: LOC_COARSE};
  assign move[3] = '{en: elig_app_i, qpn: elig_app_qpn_i, to: LOC_ELIG};
  assign move[4] = '{en: elig_pop_i, qpn: elig_pop_qpn_i, to: LOC_NONE};

  // Location table, a QP being in one place at a time. The moves are written a cycle late,
  // because the decode of the whole table does not fit behind the movers' own logic, and the
  // sequencer does not read the table while one is still on its way.
  vg_pc_loc_e loc[CFG.num_qp];
  logic [MOVERS-1:0] move_pending;
  logic [MOVERS-1:0][QI-1:0] move_qpn;
  logic clear_loc;
  logic [QI-1:0] clear_qpn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_pending <= '0;
    end else begin
      for (int mover = 0; mover < MOVERS; mover++) begin
        move_pending[mover] <= move[mover].en;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int mover = 0; mover < MOVERS; mover++) begin
      move_qpn[mover] <= move[mover].qpn;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < CFG.num_qp; index++) begin
        loc[index] <= LOC_NONE;
      end
    end else begin
      for (int mover = 0; mover < MOVERS; mover++) begin
        if (move_pending[mover]) begin
          loc[move_qpn[mover]] <= move[mover].to;
        end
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
    ST_LOCATE,
    ST_UNLINK,
    ST_WAIT,
    ST_FLUSH,
    ST_SETTLE
  } state_e;

  state_e state;
  logic [QPN_W-1:0] qpn;
  vg_pc_loc_e where;
  logic drained;
  logic [RET_AHEAD_W-1:0] settle_count;
  logic settled;

  assign drained = sched_idle_i && fine_idle_i && coarse_idle_i && elig_idle_i &&
                   (move_pending == '0);
  assign req_pop = (state == ST_IDLE) && req_pending;

  // Settle
  // The flush takes the QP out of the release registers and the wait buffer. Only the returns
  // already past the buffer can still carry it, and they reach the schedule pipeline in order,
  // after the destroy, which goes first there. Later returns and corrections do not count.
  assign settled = (settle_count == '0) || ((settle_count == RET_AHEAD_W'(1)) && ret_issue_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_count <= '0;
    end else if (state == ST_FLUSH) begin
      settle_count <= ret_ahead_i;
    end else if (ret_issue_i && settle_count != '0) begin
      settle_count <= settle_count - RET_AHEAD_W'(1);
    end
  end

  // The location is read a cycle ahead, because the read of the whole table does not fit in
  // front of the unlink's paths into the lists. ST_LOCATE waits out that cycle.
  always_ff @(posedge clk_i) begin
    where <= loc[qpn[QI-1:0]];
  end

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
            state <= ST_LOCATE;
          end
        end
        ST_LOCATE: begin
          state <= (where == LOC_NONE) ? ST_FLUSH : ST_UNLINK;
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
          if (settled) begin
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

  assign freeze_o = (state != ST_IDLE) && (state != ST_SETTLE);
  assign sched_freeze_o = freeze_o;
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

  logic move_clash;

  always_comb begin
    move_clash = 1'b0;
    for (int first = 0; first < MOVERS; first++) begin
      for (int second = first + 1; second < MOVERS; second++) begin
        if (move[first].en && move[second].en && (move[first].qpn == move[second].qpn)) begin
          move_clash = 1'b1;
        end
      end
    end
  end

  property p_one_mover;
    @(posedge clk_i) disable iff (!rst_ni) !move_clash;
  endproperty
  assert property (p_one_mover)
  else $error("vg_pacer_destroy: two moves of one QP in a cycle");

  property p_no_moves_while_unlinking;
    @(posedge clk_i) disable iff (!rst_ni)
      state == ST_LOCATE || state == ST_UNLINK || state == ST_WAIT |->
        !fine_app_i && !casc_app_i && !coarse_app_i && !elig_pop_i;
  endproperty
  assert property (p_no_moves_while_unlinking)
  else $error("vg_pacer_destroy: a list moved during an unlink");

  // A move in the cycle the lists drained would land after the unlink has read the table
  logic move_now;

  always_comb begin
    move_now = 1'b0;
    for (int mover = 0; mover < MOVERS; mover++) begin
      move_now = move_now || move[mover].en;
    end
  end

  property p_no_move_when_drained;
    @(posedge clk_i) disable iff (!rst_ni) state == ST_DRAIN && drained |-> !move_now;
  endproperty
  assert property (p_no_move_when_drained)
  else $error("vg_pacer_destroy: a list moved in the cycle the lists drained");

  // The schedule pipeline is stopped at the flush, so the count starts from every return
  property p_flush_frozen;
    @(posedge clk_i) disable iff (!rst_ni) state == ST_FLUSH |-> !ret_issue_i;
  endproperty
  assert property (p_flush_frozen)
  else $error("vg_pacer_destroy: a return entered the schedule pipeline in the flush cycle");

  // At most 18 returns, three in four issue slots while corrections also wait
  localparam int unsigned SETTLE_LIMIT = 32;

  property p_settle_bounded;
    @(posedge clk_i) disable iff (!rst_ni) state == ST_FLUSH |-> ##[1:SETTLE_LIMIT] state == ST_IDLE;
  endproperty
  assert property (p_settle_bounded)
  else $error("vg_pacer_destroy: settle longer than %0d cycles", SETTLE_LIMIT);
`endif

endmodule
