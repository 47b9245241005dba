// Event pipeline inputs and arbitration. CNPs from the receive metadata, config, byte and
// timer events wait in their own FIFOs, and one head is issued per cycle in that priority.
// A head waits while its QP is busy in the pipeline or while a higher-priority head belongs
// to the same QP, and a lower-priority head of another QP can go past it. A timer head that
// has waited TIMER_URGENT cycles outside a drain, or TIMER_PATIENT while the CNP FIFO is at
// least half full, turns urgent and goes ahead of every other head. A byte head that has
// waited BYTE_URGENT open cycles turns urgent too and goes next, and while it waits no CNP or
// config event is issued.
module vg_evpipe_issue
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type rxmeta_t = vg_rxmeta_t,
    parameter type timer_ev_t = vg_timer_ev_t,
    parameter type byte_ev_t = vg_byte_ev_t,
    parameter type cfg_ev_t = vg_cfg_ev_t,
    parameter type stat_inc_t = vg_stat_inc_t,
    parameter int unsigned BUSY_N = 2,
    parameter int unsigned CNP_ROOM = 8,
    localparam int unsigned TAG_W = (GEN_W > EPOCH_W) ? GEN_W : EPOCH_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Event sources
    input  logic      rx_valid_i,
    input  rxmeta_t   rx_i,
    input  logic      cfg_valid_i,
    output logic      cfg_ready_o,
    input  cfg_ev_t   cfg_i,
    input  logic      byte_valid_i,
    output logic      byte_ready_o,
    input  byte_ev_t  byte_i,
    input  logic      timer_valid_i,
    output logic      timer_ready_o,
    input  timer_ev_t timer_i,

    // QPs that cannot take a new event yet
    input logic [BUSY_N-1:0]            busy_valid_i,
    input logic [BUSY_N-1:0][QPN_W-1:0] busy_qpn_i,
    input logic                         drain_i,
    input logic                         open_i,

    // Issued event, one of the four kinds
    output logic                issue_o,
    output logic                issue_cnp_o,
    output logic                issue_cfg_o,
    output logic                issue_byte_o,
    output logic                issue_timer_o,
    output logic    [QPN_W-1:0] issue_qpn_o,
    output logic    [TAG_W-1:0] issue_tag_o,
    output cfg_ev_t             issue_cfg_ev_o,

    // CNP FIFO room, counts and drops
    output logic      cnp_room_o,
    output stat_inc_t stat_cnp_rx_o,
    output logic      drop_bad_qpn_o,
    output logic      drop_overflow_o
);

  localparam int unsigned CNP_DEPTH = CFG.cnp_fifo_depth;
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned CNP_CNT_W = $clog2(CNP_DEPTH + 1);
  localparam int unsigned IN_CNT_W = $clog2(IN_DEPTH + 1);
  localparam int unsigned HEADS = 4;
  localparam int unsigned H_CNP = 0;
  localparam int unsigned H_CFG = 1;
  localparam int unsigned H_BYTE = 2;
  localparam int unsigned H_TIMER = 3;
  localparam int unsigned TIMER_URGENT = 8;
  localparam int unsigned TIMER_PATIENT = 1024;
  localparam int unsigned TIMER_WAIT_W = $clog2(TIMER_PATIENT + 1);
  localparam int unsigned BYTE_URGENT = 4;
  localparam int unsigned BYTE_WAIT_W = $clog2(BYTE_URGENT + 1);

  logic rx_cnp;
  logic rx_in_range;
  logic cnp_push;
  logic cnp_push_ready;
  logic [CNP_CNT_W-1:0] cnp_count;
  logic [IN_CNT_W-1:0] cfg_count;
  logic [IN_CNT_W-1:0] byte_count;
  logic [IN_CNT_W-1:0] timer_count;
  logic cnp_head_valid;
  logic [QPN_W-1:0] cnp_head;
  logic cfg_head_valid;
  cfg_ev_t cfg_head;
  logic byte_head_valid;
  byte_ev_t byte_head;
  logic timer_head_valid;
  timer_ev_t timer_head;
  logic [HEADS-1:0] head_valid;
  logic [HEADS-1:0][QPN_W-1:0] head_qpn;
  logic [HEADS-1:0] head_ok;
  logic [HEADS-1:0] head_take;
  logic [HEADS-1:0] head_urgent;

  // Input FIFOs
  assign rx_cnp = rx_valid_i && rx_i.cnp;
  assign rx_in_range = ({1'b0, rx_i.qpn} < (QPN_W + 1)'(CFG.num_qp));
  assign cnp_push = rx_cnp && rx_in_range;

  vg_fifo #(
      .T    (logic [QPN_W-1:0]),
      .DEPTH(CNP_DEPTH)
  ) u_cnp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(cnp_push),
      .push_ready_o(cnp_push_ready),
      .push_data_i (rx_i.qpn),
      .pop_valid_o (cnp_head_valid),
      .pop_ready_i (head_take[H_CNP]),
      .pop_data_o  (cnp_head),
      .count_o     (cnp_count)
  );

  vg_fifo #(
      .T    (cfg_ev_t),
      .DEPTH(IN_DEPTH)
  ) u_cfg_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(cfg_valid_i),
      .push_ready_o(cfg_ready_o),
      .push_data_i (cfg_i),
      .pop_valid_o (cfg_head_valid),
      .pop_ready_i (head_take[H_CFG]),
      .pop_data_o  (cfg_head),
      .count_o     (cfg_count)
  );

  vg_fifo #(
      .T    (byte_ev_t),
      .DEPTH(IN_DEPTH)
  ) u_byte_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(byte_valid_i),
      .push_ready_o(byte_ready_o),
      .push_data_i (byte_i),
      .pop_valid_o (byte_head_valid),
      .pop_ready_i (head_take[H_BYTE]),
      .pop_data_o  (byte_head),
      .count_o     (byte_count)
  );

  vg_fifo #(
      .T    (timer_ev_t),
      .DEPTH(IN_DEPTH)
  ) u_timer_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(timer_valid_i),
      .push_ready_o(timer_ready_o),
      .push_data_i (timer_i),
      .pop_valid_o (timer_head_valid),
      .pop_ready_i (head_take[H_TIMER]),
      .pop_data_o  (timer_head),
      .count_o     (timer_count)
  );

  assign cnp_room_o = (CNP_CNT_W'(CNP_DEPTH) - cnp_count) >= CNP_CNT_W'(CNP_ROOM);

  // Receive counts
  logic cnp_rx_q;
  logic [TC_W-1:0] cnp_rx_tc_q;
  logic bad_qpn_q;
  logic overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnp_rx_q    <= 1'b0;
      cnp_rx_tc_q <= '0;
      bad_qpn_q   <= 1'b0;
      overflow_q  <= 1'b0;
    end else begin
      cnp_rx_q    <= cnp_push;
      cnp_rx_tc_q <= rx_i.tc;
      bad_qpn_q   <= rx_cnp && !rx_in_range;
      overflow_q  <= cnp_push && !cnp_push_ready;
    end
  end

  always_comb begin
    stat_cnp_rx_o        = '0;
    stat_cnp_rx_o.valid  = cnp_rx_q;
    stat_cnp_rx_o.tc     = cnp_rx_tc_q;
    stat_cnp_rx_o.amount = BYTES_W'(1);
  end

  assign drop_bad_qpn_o  = bad_qpn_q;
  assign drop_overflow_o = overflow_q;

  // Timer head age, in cycles outside a drain. While CNPs fill the CNP FIFO's upper half a
  // timer head waits much longer, so that CNPs at one per cycle are not dropped for a timer
  // share in a burst of a few thousand cycles.
  logic [TIMER_WAIT_W-1:0] timer_wait_q;
  logic cnp_backlog;
  logic timer_urgent;

  assign cnp_backlog = (cnp_count >= CNP_CNT_W'(CNP_DEPTH / 2));
  assign timer_urgent = timer_head_valid &&
                        ((timer_wait_q == TIMER_WAIT_W'(TIMER_PATIENT)) ||
                         (!cnp_backlog && (timer_wait_q >= TIMER_WAIT_W'(TIMER_URGENT))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_wait_q <= '0;
    end else if (!timer_head_valid || head_take[H_TIMER]) begin
      timer_wait_q <= '0;
    end else if (!drain_i && (timer_wait_q != TIMER_WAIT_W'(TIMER_PATIENT))) begin
      timer_wait_q <= timer_wait_q + TIMER_WAIT_W'(1);
    end
  end

  // Byte head age, in open cycles. CNPs and creates go only while the byte head is missing or
  // not yet urgent, which bounds the epoch changes that a waiting byte event can miss whatever
  // the load and the stalls.
  logic [BYTE_WAIT_W-1:0] byte_wait_q;
  logic byte_urgent;

  assign byte_urgent = byte_head_valid && (byte_wait_q == BYTE_WAIT_W'(BYTE_URGENT));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byte_wait_q <= '0;
    end else if (!byte_head_valid || head_take[H_BYTE]) begin
      byte_wait_q <= '0;
    end else if (open_i && !byte_urgent) begin
      byte_wait_q <= byte_wait_q + BYTE_WAIT_W'(1);
    end
  end

  // Head selection. A head is held back by a higher-priority head of its QP unless it is
  // urgent, and by an urgent lower-priority head of its QP, so the QP's next issue is the
  // urgent event. An urgent timer head therefore also holds back an urgent byte head. An
  // urgent byte head holds back the CNP and config heads of every QP.
  assign head_valid = {timer_head_valid, byte_head_valid, cfg_head_valid, cnp_head_valid};
  assign head_qpn = {timer_head.qpn, byte_head.qpn, cfg_head.qpn, cnp_head};
  assign head_urgent = {timer_urgent, byte_urgent, 2'b00};

  always_comb begin
    for (int h = 0; h < HEADS; h++) begin
      head_ok[h] = head_valid[h];
      for (int k = 0; k < BUSY_N; k++) begin
        if (busy_valid_i[k] && (busy_qpn_i[k] == head_qpn[h])) begin
          head_ok[h] = 1'b0;
        end
      end
      for (int j = 0; j < HEADS; j++) begin
        if (head_valid[j] && (head_qpn[j] == head_qpn[h]) &&
            (((j < h) && !head_urgent[h]) || ((j > h) && head_urgent[j]))) begin
          head_ok[h] = 1'b0;
        end
      end
      if (byte_urgent && (h < H_BYTE)) begin
        head_ok[h] = 1'b0;
      end
    end
  end

  always_comb begin
    head_take = '0;
    for (int h = HEADS - 1; h >= 0; h--) begin
      if (head_ok[h]) begin
        head_take    = '0;
        head_take[h] = open_i;
      end
    end
    if (byte_urgent && head_ok[H_BYTE]) begin
      head_take = '0;
      head_take[H_BYTE] = open_i;
    end
    if (timer_urgent && head_ok[H_TIMER]) begin
      head_take = '0;
      head_take[H_TIMER] = open_i;
    end
  end

  // Issued event
  assign issue_o = (head_take != '0);
  assign issue_cnp_o = head_take[H_CNP];
  assign issue_cfg_o = head_take[H_CFG];
  assign issue_byte_o = head_take[H_BYTE];
  assign issue_timer_o = head_take[H_TIMER];
  assign issue_cfg_ev_o = cfg_head;

  always_comb begin
    issue_qpn_o = '0;
    issue_tag_o = '0;
    for (int h = 0; h < HEADS; h++) begin
      if (head_take[h]) begin
        issue_qpn_o = head_qpn[h];
      end
    end
    if (head_take[H_BYTE]) begin
      issue_tag_o = TAG_W'(byte_head.epoch);
    end
    if (head_take[H_TIMER]) begin
      issue_tag_o = TAG_W'(timer_head.gen);
    end
  end

  // Fields and fill levels left unread
  logic unused_count;
  assign unused_count = ^{rx_i.ce, cfg_count, byte_count, timer_count};

  // Checks
`ifndef SYNTHESIS
  property p_one_issue;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        head_take
    );
  endproperty
  assert property (p_one_issue)
  else $error("vg_evpipe_issue: more than one head taken");

  property p_take_valid;
    @(posedge clk_i) disable iff (!rst_ni) (head_take & ~head_valid) == '0;
  endproperty
  assert property (p_take_valid)
  else $error("vg_evpipe_issue: empty input taken");

  property p_closed;
    @(posedge clk_i) disable iff (!rst_ni) !open_i |-> !issue_o;
  endproperty
  assert property (p_closed)
  else $error("vg_evpipe_issue: issue while closed");

  property p_cfg_qpn;
    @(posedge clk_i) disable iff (!rst_ni)
      cfg_valid_i |-> ({1'b0, cfg_i.qpn} < (QPN_W + 1)'(CFG.num_qp));
  endproperty
  assert property (p_cfg_qpn)
  else $error("vg_evpipe_issue: config event QPN out of range");

  property p_byte_qpn;
    @(posedge clk_i) disable iff (!rst_ni)
      byte_valid_i |-> ({1'b0, byte_i.qpn} < (QPN_W + 1)'(CFG.num_qp));
  endproperty
  assert property (p_byte_qpn)
  else $error("vg_evpipe_issue: byte event QPN out of range");

  // An urgent timer head waits only for its QP to leave the pipeline
  logic [TIMER_WAIT_W-1:0] urgent_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_wait_q <= '0;
    end else if (!timer_urgent || head_take[H_TIMER]) begin
      urgent_wait_q <= '0;
    end else if (open_i && urgent_wait_q != '1) begin
      urgent_wait_q <= urgent_wait_q + TIMER_WAIT_W'(1);
    end
  end

  property p_urgent_timer_first;
    @(posedge clk_i) disable iff (!rst_ni)
      timer_urgent && head_ok[H_TIMER] && open_i |-> head_take[H_TIMER];
  endproperty
  assert property (p_urgent_timer_first)
  else $error("vg_evpipe_issue: urgent timer head passed over");

  property p_urgent_timer_wait;
    @(posedge clk_i) disable iff (!rst_ni) urgent_wait_q <= TIMER_WAIT_W'(BUSY_N);
  endproperty
  assert property (p_urgent_timer_wait)
  else $error("vg_evpipe_issue: urgent timer head waited longer than its QP's spacing");

  // An urgent byte head waits only for its QP and for urgent timer heads. Its QP can be issued
  // in that time only by an urgent timer event, and the timer input can hold two of them, so we
  // leave out the spacing after each of those. What remains is the spacing of the QP's last
  // event before the head turned urgent.
  logic [BUSY_N-1:0] urgent_timer_hist_q;
  logic [BUSY_N-1:0][QPN_W-1:0] urgent_timer_qpn_q;
  logic byte_timer_spacing;
  logic [BYTE_WAIT_W-1:0] byte_urgent_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_timer_hist_q <= '0;
      urgent_timer_qpn_q  <= '0;
    end else begin
      urgent_timer_hist_q[0] <= head_take[H_TIMER] && timer_urgent;
      urgent_timer_qpn_q[0]  <= head_qpn[H_TIMER];
      for (int k = 1; k < BUSY_N; k++) begin
        urgent_timer_hist_q[k] <= urgent_timer_hist_q[k-1];
        urgent_timer_qpn_q[k]  <= urgent_timer_qpn_q[k-1];
      end
    end
  end

  always_comb begin
    byte_timer_spacing = 1'b0;
    for (int k = 0; k < BUSY_N; k++) begin
      if (urgent_timer_hist_q[k] && (urgent_timer_qpn_q[k] == head_qpn[H_BYTE])) begin
        byte_timer_spacing = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byte_urgent_wait_q <= '0;
    end else if (!byte_urgent || head_take[H_BYTE]) begin
      byte_urgent_wait_q <= '0;
    end else if (open_i && !(head_take[H_TIMER] && timer_urgent) && !byte_timer_spacing &&
                 byte_urgent_wait_q != '1) begin
      byte_urgent_wait_q <= byte_urgent_wait_q + BYTE_WAIT_W'(1);
    end
  end

  property p_urgent_byte_first;
    @(posedge clk_i) disable iff (!rst_ni)
      byte_urgent && head_ok[H_BYTE] && open_i && !head_take[H_TIMER] |-> head_take[H_BYTE];
  endproperty
  assert property (p_urgent_byte_first)
  else $error("vg_evpipe_issue: urgent byte head passed over");

  property p_urgent_byte_holds;
    @(posedge clk_i) disable iff (!rst_ni) byte_urgent |-> !head_take[H_CNP] && !head_take[H_CFG];
  endproperty
  assert property (p_urgent_byte_holds)
  else $error("vg_evpipe_issue: CNP or config event issued past an urgent byte head");

  property p_urgent_byte_wait;
    @(posedge clk_i) disable iff (!rst_ni) byte_urgent_wait_q <= BYTE_WAIT_W'(BUSY_N);
  endproperty
  assert property (p_urgent_byte_wait)
  else $error("vg_evpipe_issue: urgent byte head waited longer than its QP's spacing");

  property p_timer_qpn;
    @(posedge clk_i) disable iff (!rst_ni)
      timer_valid_i |-> ({1'b0, timer_i.qpn} < (QPN_W + 1)'(CFG.num_qp));
  endproperty
  assert property (p_timer_qpn)
  else $error("vg_evpipe_issue: timer event QPN out of range");
`endif

endmodule
