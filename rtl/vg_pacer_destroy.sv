// Destroy sequencer of the pacer and the table of where each QP is. A destroy flushes the QP
// from the head unit, lets the schedule pipeline drain, unlinks the QP from its eligible list
// if it is in one, and otherwise marks a calendar entry of the QP as stale. The walk and the
// cascade keep running throughout, and a stale entry is dropped wherever it next surfaces
// (the cascade or the eligible append). A create of the QPN is held until that happens.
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

    // Moves of every QP into, through and out of the calendar and the eligible lists
    input  logic          ins_take_i,
    input  logic [QI-1:0] ins_take_qpn_i,
    input  logic          casc_valid_i,
    input  logic [QI-1:0] casc_qpn_i,
    output logic          casc_drop_o,
    input  logic          app_take_i,
    input  logic [QI-1:0] app_qpn_i,
    output logic          app_drop_o,
    input  logic          pop_i,
    input  logic [QI-1:0] pop_qpn_i,

    // Creates of a QPN whose old calendar entry is still linked
    input  logic [QPN_W-1:0] create_qpn_i,
    output logic             create_wait_o,

    // Schedule pipeline
    output logic sched_freeze_o,
    input  logic sched_idle_i,

    // Returns toward the schedule pipeline
    input logic [RET_AHEAD_W-1:0] ret_ahead_i,
    input logic                   ret_issue_i,

    // Unlink and flush
    output logic             busy_o,
    output logic             unlink_elig_o,
    output logic [QPN_W-1:0] unlink_qpn_o,
    input  logic             unlink_done_i,
    output logic             flush_o,

    output logic             done_o,
    output logic [QPN_W-1:0] done_qpn_o
);

  typedef enum logic [1:0] {
    AT_NONE,
    AT_CALENDAR,
    AT_ELIGIBLE,
    AT_STALE
  } place_e;

  typedef enum logic [1:0] {
    MOVE_INSERT,
    MOVE_APPEND,
    MOVE_DROP,
    MOVE_POP
  } move_e;

  typedef struct packed {
    logic en;
    logic [QI-1:0] qpn;
    move_e kind;
  } move_t;

  localparam int unsigned MOVERS = 4;

  // Sequencer state, needed by the drop decisions below
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FLUSH,
    ST_DRAIN,
    ST_LAND,
    ST_LOCATE,
    ST_UNLINK,
    ST_WAIT,
    ST_SETTLE
  } state_e;

  state_e state;
  logic [QPN_W-1:0] qpn;
  logic busy;

  assign busy = (state != ST_IDLE);

  // Place table
  place_e place[CFG.num_qp];
  logic mark_stale;
  logic clear_place;

  // Drops. While the sequencer runs, every entry of its QP that reaches the eligible append is
  // dropped by the QPN compare, because the table may not say stale yet.
  logic app_dying;

  assign app_dying = busy && (app_qpn_i == qpn[QI-1:0]);
  assign app_drop_o = app_dying || (place[app_qpn_i] == AT_STALE);
  assign casc_drop_o = (place[casc_qpn_i] == AT_STALE);
  assign create_wait_o = (place[create_qpn_i[QI-1:0]] == AT_STALE);

  move_t [MOVERS-1:0] move;

  assign move[0] = '{en: ins_take_i, qpn: ins_take_qpn_i, kind: MOVE_INSERT};
  assign move[1] = '{en: app_take_i, qpn: app_qpn_i, kind: app_drop_o ? MOVE_DROP : MOVE_APPEND};
  assign move[2] = '{en: casc_valid_i && casc_drop_o, qpn: casc_qpn_i, kind: MOVE_DROP};
  assign move[3] = '{en: pop_i, qpn: pop_qpn_i, kind: MOVE_POP};

  // The moves are written a cycle late, because the decode of the whole table does not fit
  // behind the movers' own logic. The sequencer's own writes go first, so that a move of the
  // same cycle wins.
  move_t [MOVERS-1:0] pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending <= '0;
    end else begin
      pending <= move;
    end
  end

  function automatic place_e moved(input move_e kind);
    case (kind)
      MOVE_INSERT: return AT_CALENDAR;
      MOVE_APPEND: return AT_ELIGIBLE;
      default:     return AT_NONE;
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < CFG.num_qp; index++) begin
        place[index] <= AT_NONE;
      end
    end else begin
      // The mark tests each entry in place rather than the registered read, because a drop by
      // the QPN compare may have landed since that read
      for (int index = 0; index < CFG.num_qp; index++) begin
        if (mark_stale && qpn[QI-1:0] == QI'(index) && place[index] == AT_CALENDAR) begin
          place[index] <= AT_STALE;
        end
      end
      if (clear_place) begin
        place[qpn[QI-1:0]] <= AT_NONE;
      end
      for (int mover = 0; mover < MOVERS; mover++) begin
        if (pending[mover].en) begin
          place[pending[mover].qpn] <= moved(pending[mover].kind);
        end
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
  place_e where;
  logic [RET_AHEAD_W-1:0] settle_count;
  logic settled;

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

  // The place is read a cycle ahead, because the read of the whole table does not fit in
  // front of the unlink's paths into the lists
  always_ff @(posedge clk_i) begin
    where <= place[qpn[QI-1:0]];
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
            state <= ST_FLUSH;
          end
        end
        ST_FLUSH: begin
          state <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (sched_idle_i) begin
            state <= ST_LAND;
          end
        end
        ST_LAND: begin
          state <= ST_LOCATE;
        end
        ST_LOCATE: begin
          state <= (where == AT_ELIGIBLE) ? ST_UNLINK : ST_SETTLE;
        end
        ST_UNLINK: begin
          state <= ST_WAIT;
        end
        ST_WAIT: begin
          if (unlink_done_i) begin
            state <= ST_SETTLE;
          end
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

  // The schedule pipeline stays stopped from the flush until the unlink is done, so that the
  // destroy goes first there and every insert issued ahead of it is in the table at the read
  assign sched_freeze_o = busy && (state != ST_SETTLE);
  assign busy_o = busy;
  assign flush_o = (state == ST_FLUSH);
  assign unlink_elig_o = (state == ST_UNLINK);
  assign unlink_qpn_o = qpn;
  assign mark_stale = (state == ST_LOCATE) && (where == AT_CALENDAR);
  assign clear_place = (state == ST_UNLINK);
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

  // Each move must find the QP where the one before left it. A second calendar entry of one
  // QP would share its link words with the first.
  logic move_misplaced;

  always_comb begin
    move_misplaced = 1'b0;
    for (int mover = 0; mover < MOVERS; mover++) begin
      if (pending[mover].en) begin
        case (pending[mover].kind)
          MOVE_INSERT: move_misplaced |= (place[pending[mover].qpn] != AT_NONE);
          MOVE_APPEND: move_misplaced |= (place[pending[mover].qpn] != AT_CALENDAR);
          MOVE_POP: move_misplaced |= (place[pending[mover].qpn] != AT_ELIGIBLE);
          default:
          move_misplaced |= (place[pending[mover].qpn] == AT_ELIGIBLE) ||
                                          (place[pending[mover].qpn] == AT_NONE);
        endcase
      end
    end
  end

  property p_moves_in_order;
    @(posedge clk_i) disable iff (!rst_ni) !move_misplaced;
  endproperty
  assert property (p_moves_in_order)
  else $error("vg_pacer_destroy: a QP moved from a place it was not in");

  property p_no_insert_while_frozen;
    @(posedge clk_i) disable iff (!rst_ni)
      state inside {ST_LAND, ST_LOCATE, ST_UNLINK, ST_WAIT} |-> !ins_take_i;
  endproperty
  assert property (p_no_insert_while_frozen)
  else $error("vg_pacer_destroy: a calendar insert while the schedule pipeline is drained");

  property p_not_popped;
    @(posedge clk_i) disable iff (!rst_ni) busy && pop_i |-> pop_qpn_i != qpn[QI-1:0];
  endproperty
  assert property (p_not_popped)
  else $error("vg_pacer_destroy: the QP being destroyed was popped");

  // The schedule pipeline is stopped at the flush, so the count starts from every return
  property p_flush_frozen;
    @(posedge clk_i) disable iff (!rst_ni) state == ST_FLUSH |-> !ret_issue_i;
  endproperty
  assert property (p_flush_frozen)
  else $error("vg_pacer_destroy: a return entered the schedule pipeline in the flush cycle");

  // Drain of the schedule pipeline and its insert queue (up to 32 cycles when every insert
  // waits for its turn at the eligible lists), the pop pipeline, the unlink, and up to 32
  // cycles for the returns that were past the wait buffer at the flush
  localparam int unsigned DESTROY_LIMIT = 80;

  property p_destroy_bounded;
    @(posedge clk_i) disable iff (!rst_ni)
      state == ST_FLUSH |-> ##[1:DESTROY_LIMIT] state == ST_IDLE;
  endproperty
  assert property (p_destroy_bounded)
  else $error("vg_pacer_destroy: destroy longer than %0d cycles", DESTROY_LIMIT);
`endif

endmodule
