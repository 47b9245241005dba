// Notification point. A CE mark reads its QP's last-CNP entry, is decided four cycles after
// it arrives and either queues a CNP request, which writes the pending state, or does nothing.
// Requests leave the queue through one presented register under the rate cap, and the send
// time is written when the packet builder accepts one, through a few stamp slots that use the
// table's write port whenever the mark pipeline leaves it free. A scrub lane beside the marks
// reads a copy of each entry's state and stamp top bits and forgets stamps that grow old.
module vg_np
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type rxmeta_t = vg_rxmeta_t,
    parameter type qp_ctl_t = vg_qp_ctl_t,
    parameter type cnpreq_t = vg_cnpreq_t,
    parameter type stat_inc_t = vg_stat_inc_t
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [NUM_TC-1:0] prm_i,
    input vg_glob_param_t               glob_i,
    input logic            [  TS_W-1:0] now_ns_i,

    // Receive metadata, CE path
    input logic    rx_valid_i,
    input rxmeta_t rx_i,

    // Create and destroy from the event pipeline
    input  logic    qpctl_valid_i,
    output logic    qpctl_ready_o,
    input  qp_ctl_t qpctl_i,

    // CNP requests toward the arbiter, and the arbiter's port valid
    output logic    cnp_valid_o,
    input  logic    cnp_shown_i,
    input  logic    cnp_ready_i,
    output cnpreq_t cnp_o,

    // Statistics and errors
    output stat_inc_t stat_ce_marked_o,
    output stat_inc_t stat_ce_ignored_o,
    output stat_inc_t stat_cnp_sent_o,
    output stat_inc_t stat_cnp_dropped_o,
    output logic      drop_bad_qpn_o,
    output logic      drop_not_created_o,
    output logic      err_queue_full_o
);

  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned ADDR_W = (NUM_QP > 1) ? $clog2(NUM_QP) : 1;
  localparam int unsigned QUEUE_DEPTH = CFG.np_queue_depth;
  localparam int unsigned SCRUB_W = $clog2(CFG.scrub_period + 1);
  localparam int unsigned STAMP_SLOTS = 4;
  localparam int unsigned ACCEPT_HIST = 4;
  localparam int unsigned SCRUB_TS_W = NP_TS_W - NWIN_W;
  localparam int unsigned SCRUB_RETRY_MAX = 3 * QUEUE_DEPTH + 4;

  // Table entry
  typedef enum logic [1:0] {
    NP_FREE    = 2'd0,
    NP_IDLE    = 2'd1,
    NP_STAMPED = 2'd2,
    NP_PENDING = 2'd3
  } np_state_e;

  typedef struct packed {
    np_state_e state;
    logic [NP_TS_W-1:0] stamp;
  } entry_t;

  typedef struct packed {
    logic valid;
    logic [ADDR_W-1:0] addr;
    entry_t data;
  } table_wr_t;

  // Mark in the read pipeline
  typedef struct packed {
    logic valid;
    logic swept;
    logic [ADDR_W-1:0] addr;
    logic [TC_W-1:0] tc;
    logic [NP_TS_W-1:0] now;
  } visit_t;

  typedef struct packed {
    visit_t visit;
    np_state_e state;
    logic [NP_TS_W-1:0] age;
    logic np_on;
    logic [NWIN_W-1:0] n_ns;
  } decide_t;

  // Reset sweep
  logic sweep_done_q;
  logic [ADDR_W-1:0] sweep_ptr_q;
  logic sweep_last;

  assign sweep_last = (sweep_ptr_q == ADDR_W'(NUM_QP - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
      sweep_ptr_q  <= '0;
    end else if (!sweep_done_q) begin
      sweep_ptr_q  <= sweep_ptr_q + ADDR_W'(1);
      sweep_done_q <= sweep_last;
    end
  end

  // Input stage
  logic   ce_mark;
  logic   in_range;
  visit_t mark_q;
  logic   bad_qpn_q;

  assign ce_mark  = rx_valid_i && rx_i.ce && !rx_i.cnp;
  assign in_range = (32'(rx_i.qpn) < NUM_QP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
      bad_qpn_q <= 1'b0;
    end else begin
      mark_q.valid <= ce_mark && in_range;
      mark_q.swept <= 1'b0;
      mark_q.addr <= ADDR_W'(rx_i.qpn);
      mark_q.tc <= rx_i.tc;
      mark_q.now <= now_ns_i[NP_TS_W-1:0];
      bad_qpn_q <= ce_mark && !in_range;
    end
  end

  // Table read
  visit_t issue;
  visit_t read_q;
  visit_t select_q;
  entry_t rd_data;
  table_wr_t wr_q;

  always_comb begin
    issue = mark_q;
    issue.swept = sweep_done_q;
  end

  vg_ram_1r1w #(
      .DEPTH    (NUM_QP),
      .WIDTH    ($bits(entry_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_table (
      .clk_i    (clk_i),
      .rd_en_i  (issue.valid),
      .rd_addr_i(issue.addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_q.valid),
      .wr_addr_i(wr_q.addr),
      .wr_data_i(wr_q.data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= '0;
      select_q <= '0;
    end else begin
      read_q   <= issue;
      select_q <= read_q;
    end
  end

  // Stamp slots hold accepted requests until their stamp is written
  logic [STAMP_SLOTS-1:0] slot_valid_q;
  logic [STAMP_SLOTS-1:0][ADDR_W-1:0] slot_addr_q;
  logic [STAMP_SLOTS-1:0][NP_TS_W-1:0] slot_stamp_q;

  // Writes applied in the last two cycles, for forwarding
  table_wr_t wr_prev_q;
  table_wr_t wr_prev2_q;

  // Forward select. The table read misses writes applied in the read cycle and the two after
  // it, and a stamp slot is newer than any of them.
  entry_t merged;
  logic [NP_TS_W-1:0] age_now;
  decide_t decide_q;

  always_comb begin
    merged = select_q.swept ? rd_data : '{state: NP_FREE, stamp: '0};
    if (wr_prev2_q.valid && wr_prev2_q.addr == select_q.addr) begin
      merged = wr_prev2_q.data;
    end
    if (wr_prev_q.valid && wr_prev_q.addr == select_q.addr) begin
      merged = wr_prev_q.data;
    end
    if (wr_q.valid && wr_q.addr == select_q.addr) begin
      merged = wr_q.data;
    end
    for (int i = 0; i < STAMP_SLOTS; i++) begin
      if (slot_valid_q[i] && slot_addr_q[i] == select_q.addr) begin
        merged = '{state: NP_STAMPED, stamp: slot_stamp_q[i]};
      end
    end
  end

  // Marks measure age from their arrival
  assign age_now = select_q.now - merged.stamp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q <= '0;
    end else begin
      decide_q.visit <= select_q;
      decide_q.state <= merged.state;
      decide_q.age   <= age_now;
      decide_q.np_on <= prm_i[select_q.tc].np_en && (prm_i[select_q.tc].mode == MODE_DCQCN);
      decide_q.n_ns  <= prm_i[select_q.tc].n_ns;
    end
  end

  // Accepts of the last four cycles. A mark sees the QP as pending if its request was accepted
  // in the cycle the mark arrived or later, even when the stamp has already been forwarded.
  logic [ACCEPT_HIST-1:0] accept_hist_valid_q;
  logic [ACCEPT_HIST-1:0][ADDR_W-1:0] accept_hist_addr_q;
  logic accepted_since_arrival;

  always_comb begin
    accepted_since_arrival = 1'b0;
    for (int i = 0; i < ACCEPT_HIST; i++) begin
      if (accept_hist_valid_q[i] && accept_hist_addr_q[i] == decide_q.visit.addr) begin
        accepted_since_arrival = 1'b1;
      end
    end
  end

  // Decision
  np_state_e state;
  logic created;
  logic in_window;
  logic mark;
  logic mark_counted;
  logic mark_ignored;
  logic want_cnp;
  logic queue_room;
  logic enqueue;
  logic queue_drop;
  logic expire;
  logic decide_we;

  assign state = (wr_q.valid && wr_q.addr == decide_q.visit.addr) ? wr_q.data.state :
      decide_q.state;
  assign created = (state != NP_FREE);
  assign in_window = (decide_q.age[NP_TS_W-1:NWIN_W] == '0) &&
      (decide_q.age[NWIN_W-1:0] < decide_q.n_ns);

  assign mark = decide_q.visit.valid;
  assign mark_counted = mark && created;
  assign mark_ignored = mark_counted && !decide_q.np_on;
  assign want_cnp = mark_counted && decide_q.np_on && !accepted_since_arrival &&
      ((state == NP_IDLE) || (state == NP_STAMPED && !in_window));
  assign enqueue = want_cnp && queue_room;
  assign queue_drop = want_cnp && !queue_room;
  assign decide_we = enqueue || expire;

  // Scrub lane. It reads a copy of each entry's state and stamp top bits through a read port
  // of its own, so marks in every cycle cannot hold it off, and takes the decision's slot on
  // the write port when no mark queues in the same cycle. While a visit is due the lane issues
  // a read in every cycle, because a refused visit must find a cycle without an enqueue and
  // enqueues cannot come in every cycle for long.
  typedef struct packed {
    logic [1:0] state;
    logic [SCRUB_TS_W-1:0] stamp_top;
  } copy_t;

  typedef struct packed {
    logic valid;
    logic pass;
    logic [ADDR_W-1:0] addr;
  } scrub_visit_t;

  typedef struct packed {
    logic valid;
    logic pass;
    logic [ADDR_W-1:0] addr;
    np_state_e state;
    logic old;
  } scrub_decide_t;

  logic scrub_active_q;
  logic scrub_pass_q;
  logic [SCRUB_W-1:0] scrub_timer_q;
  logic [ADDR_W-1:0] scrub_ptr_q;
  scrub_visit_t scrub_read_q;
  scrub_visit_t scrub_select_q;
  scrub_decide_t scrub_decide_q;
  copy_t copy_rd;
  copy_t copy_wr;
  copy_t scrub_merged;
  logic [SCRUB_TS_W-1:0] scrub_age_top;
  np_state_e scrub_state;
  logic scrub_want;
  logic scrub_done;

  function automatic copy_t copy_of(input entry_t entry);
    return '{state: entry.state, stamp_top: entry.stamp[NP_TS_W-1:NWIN_W]};
  endfunction

  assign copy_wr = copy_of(wr_q.data);

  vg_ram_1r1w #(
      .DEPTH    (NUM_QP),
      .WIDTH    ($bits(copy_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_copy (
      .clk_i    (clk_i),
      .rd_en_i  (scrub_active_q),
      .rd_addr_i(scrub_ptr_q),
      .rd_data_o(copy_rd),
      .wr_en_i  (wr_q.valid),
      .wr_addr_i(wr_q.addr),
      .wr_data_i(copy_wr)
  );

  // Same forwarding as the marks
  always_comb begin
    scrub_merged = copy_rd;
    if (wr_prev2_q.valid && wr_prev2_q.addr == scrub_select_q.addr) begin
      scrub_merged = copy_of(wr_prev2_q.data);
    end
    if (wr_prev_q.valid && wr_prev_q.addr == scrub_select_q.addr) begin
      scrub_merged = copy_of(wr_prev_q.data);
    end
    if (wr_q.valid && wr_q.addr == scrub_select_q.addr) begin
      scrub_merged = copy_wr;
    end
    for (int i = 0; i < STAMP_SLOTS; i++) begin
      if (slot_valid_q[i] && slot_addr_q[i] == scrub_select_q.addr) begin
        scrub_merged = copy_of('{state: NP_STAMPED, stamp: slot_stamp_q[i]});
      end
    end
  end

  // Ages are compared in units of 2^24 ns. A difference of three or more means more than
  // 2^25 ns, which no n_ns and no mark still in flight can care about, and every stamp of
  // 2^26 ns or more shows at least three.
  assign scrub_age_top = now_ns_i[NP_TS_W-1:NWIN_W] - scrub_merged.stamp_top;

  assign scrub_state = (wr_q.valid && wr_q.addr == scrub_decide_q.addr) ? wr_q.data.state :
      scrub_decide_q.state;
  assign scrub_want = scrub_decide_q.valid && (scrub_state == NP_STAMPED) && scrub_decide_q.old;
  assign expire = scrub_want && !enqueue;
  assign scrub_done = scrub_decide_q.valid && (scrub_decide_q.pass == scrub_pass_q) &&
      !(scrub_want && enqueue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_active_q <= 1'b0;
      scrub_pass_q   <= 1'b0;
      scrub_timer_q  <= '0;
      scrub_ptr_q    <= '0;
      scrub_read_q   <= '0;
      scrub_select_q <= '0;
      scrub_decide_q <= '0;
    end else begin
      if (scrub_done) begin
        scrub_active_q <= 1'b0;
        scrub_pass_q   <= !scrub_pass_q;
        scrub_timer_q  <= '0;
        scrub_ptr_q    <= (scrub_ptr_q == ADDR_W'(NUM_QP - 1)) ? '0 : scrub_ptr_q + ADDR_W'(1);
      end else if (!scrub_active_q && sweep_done_q) begin
        if (scrub_timer_q == SCRUB_W'(CFG.scrub_period - 1)) begin
          scrub_active_q <= 1'b1;
        end else begin
          scrub_timer_q <= scrub_timer_q + SCRUB_W'(1);
        end
      end

      scrub_read_q.valid <= scrub_active_q && !scrub_done;
      scrub_read_q.pass <= scrub_pass_q;
      scrub_read_q.addr <= scrub_ptr_q;
      scrub_select_q <= scrub_read_q;
      scrub_decide_q.valid <= scrub_select_q.valid;
      scrub_decide_q.pass <= scrub_select_q.pass;
      scrub_decide_q.addr <= scrub_select_q.addr;
      scrub_decide_q.state <= np_state_e'(scrub_merged.state);
      scrub_decide_q.old <= (scrub_age_top >= SCRUB_TS_W'(3));
    end
  end

  // Create and destroy wait in one register for a free write slot
  logic ctl_valid_q;
  logic ctl_create_q;
  logic [ADDR_W-1:0] ctl_addr_q;
  logic ctl_take;
  logic ctl_go;
  logic destroy_go;

  assign qpctl_ready_o = sweep_done_q && !ctl_valid_q;
  assign ctl_go = ctl_valid_q && !decide_we;
  assign destroy_go = ctl_go && !ctl_create_q;

  assign ctl_take = qpctl_valid_i && qpctl_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_valid_q  <= 1'b0;
      ctl_create_q <= 1'b0;
      ctl_addr_q   <= '0;
    end else begin
      ctl_valid_q <= ctl_take || (ctl_valid_q && !ctl_go);
      if (ctl_take) begin
        ctl_create_q <= qpctl_i.create;
        ctl_addr_q   <= ADDR_W'(qpctl_i.qpn);
      end
    end
  end

  // Write port: sweep, then the decision, then create and destroy, then stamps
  logic [STAMP_SLOTS-1:0] slot_pick;
  logic stamp_go;
  table_wr_t wr_next;

  always_comb begin
    slot_pick = '0;
    for (int i = STAMP_SLOTS - 1; i >= 0; i--) begin
      if (slot_valid_q[i]) begin
        slot_pick = '0;
        slot_pick[i] = 1'b1;
      end
    end
  end

  assign stamp_go = sweep_done_q && !decide_we && !ctl_valid_q && (slot_valid_q != '0);

  always_comb begin
    wr_next = '0;
    if (!sweep_done_q) begin
      wr_next.valid = 1'b1;
      wr_next.addr  = sweep_ptr_q;
      wr_next.data  = '{state: NP_FREE, stamp: '0};
    end else if (enqueue) begin
      wr_next.valid = 1'b1;
      wr_next.addr  = decide_q.visit.addr;
      wr_next.data  = '{state: NP_PENDING, stamp: '0};
    end else if (expire) begin
      wr_next.valid = 1'b1;
      wr_next.addr  = scrub_decide_q.addr;
      wr_next.data  = '{state: NP_IDLE, stamp: '0};
    end else if (ctl_valid_q) begin
      wr_next.valid = 1'b1;
      wr_next.addr  = ctl_addr_q;
      wr_next.data  = '{state: ctl_create_q ? NP_IDLE : NP_FREE, stamp: '0};
    end else if (stamp_go) begin
      wr_next.valid = 1'b1;
      for (int i = 0; i < STAMP_SLOTS; i++) begin
        if (slot_pick[i]) begin
          wr_next.addr = slot_addr_q[i];
          wr_next.data = '{state: NP_STAMPED, stamp: slot_stamp_q[i]};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q       <= '0;
      wr_prev_q  <= '0;
      wr_prev2_q <= '0;
    end else begin
      wr_q       <= wr_next;
      wr_prev_q  <= wr_q;
      wr_prev2_q <= wr_prev_q;
    end
  end

  // Request queue, rate cap and the presented request
  logic queue_empty;
  logic accept;
  logic accept_live;
  logic slot_free;
  logic [ADDR_W-1:0] pres_addr;
  logic [TC_W-1:0] pres_tc;

  assign slot_free = (slot_valid_q != '1);

  vg_np_queue #(
      .CFG(CFG)
  ) u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cap_interval_i(glob_i.cap_interval),
      .cap_burst_i   (glob_i.cap_burst),
      .cnp_tc_i      (glob_i.cnp_tc),
      .enqueue_i     (enqueue),
      .enqueue_addr_i(decide_q.visit.addr),
      .destroy_i     (destroy_go),
      .destroy_addr_i(ctl_addr_q),
      .slot_free_i   (slot_free),
      .queue_room_o  (queue_room),
      .queue_empty_o (queue_empty),
      .cnp_valid_o   (cnp_valid_o),
      .cnp_shown_i   (cnp_shown_i),
      .cnp_ready_i   (cnp_ready_i),
      .cnp_addr_o    (pres_addr),
      .cnp_tc_o      (pres_tc),
      .accept_o      (accept),
      .accept_live_o (accept_live)
  );

  assign cnp_o.qpn = QPN_W'(pres_addr);
  assign cnp_o.tc  = pres_tc;

  // Stamp slots. A newer pending write or a destroy of the same QP cancels a waiting stamp.
  logic [STAMP_SLOTS-1:0] slot_alloc;

  always_comb begin
    slot_alloc = '0;
    for (int i = STAMP_SLOTS - 1; i >= 0; i--) begin
      if (!slot_valid_q[i]) begin
        slot_alloc = '0;
        slot_alloc[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_addr_q  <= '0;
      slot_stamp_q <= '0;
    end else begin
      for (int i = 0; i < STAMP_SLOTS; i++) begin
        if (stamp_go && slot_pick[i]) begin
          slot_valid_q[i] <= 1'b0;
        end
        if (enqueue && slot_addr_q[i] == decide_q.visit.addr) begin
          slot_valid_q[i] <= 1'b0;
        end
        if (destroy_go && slot_addr_q[i] == ctl_addr_q) begin
          slot_valid_q[i] <= 1'b0;
        end
        if (accept_live && slot_alloc[i]) begin
          slot_valid_q[i] <= 1'b1;
          slot_addr_q[i]  <= pres_addr;
          slot_stamp_q[i] <= now_ns_i[NP_TS_W-1:0];
        end
      end
    end
  end

  // Accept history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_hist_valid_q <= '0;
      accept_hist_addr_q  <= '0;
    end else begin
      accept_hist_valid_q <= {accept_hist_valid_q[ACCEPT_HIST-2:0], accept_live};
      accept_hist_addr_q  <= {accept_hist_addr_q[ACCEPT_HIST-2:0], pres_addr};
    end
  end

  // Statistics and errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_ce_marked_o <= '0;
      stat_ce_ignored_o <= '0;
      stat_cnp_sent_o <= '0;
      stat_cnp_dropped_o <= '0;
      drop_not_created_o <= 1'b0;
      err_queue_full_o <= 1'b0;
    end else begin
      stat_ce_marked_o.valid <= mark_counted;
      stat_ce_marked_o.tc <= decide_q.visit.tc;
      stat_ce_marked_o.amount <= BYTES_W'(1);
      stat_ce_ignored_o.valid <= mark_ignored;
      stat_ce_ignored_o.tc <= decide_q.visit.tc;
      stat_ce_ignored_o.amount <= BYTES_W'(1);
      stat_cnp_dropped_o.valid <= queue_drop;
      stat_cnp_dropped_o.tc <= decide_q.visit.tc;
      stat_cnp_dropped_o.amount <= BYTES_W'(1);
      stat_cnp_sent_o.valid <= accept;
      stat_cnp_sent_o.tc <= pres_tc;
      stat_cnp_sent_o.amount <= BYTES_W'(1);
      drop_not_created_o <= mark && !created;
      err_queue_full_o <= queue_drop;
    end
  end

  assign drop_bad_qpn_o = bad_qpn_q;

  logic unused_inputs;
  assign unused_inputs = ^{prm_i, glob_i, now_ns_i[TS_W-1:NP_TS_W], qpctl_i};

  // Checks
`ifndef SYNTHESIS
  property p_cnp_held;
    @(posedge clk_i) disable iff (!rst_ni) cnp_shown_i && !cnp_ready_i |=> cnp_valid_o && $stable(
        cnp_o
    );
  endproperty
  assert property (p_cnp_held)
  else $error("vg_np: CNP request shown at the port dropped before it was accepted");

  property p_cnp_spacing;
    @(posedge clk_i) disable iff (!rst_ni) accept |=> !cnp_valid_o;
  endproperty
  assert property (p_cnp_spacing)
  else $error("vg_np: CNP requests closer than two cycles");

  property p_stamp_room;
    @(posedge clk_i) disable iff (!rst_ni) accept_live |-> slot_free;
  endproperty
  assert property (p_stamp_room)
  else $error("vg_np: accepted request found no stamp slot");

  property p_pres_room;
    @(posedge clk_i) disable iff (!rst_ni) cnp_valid_o |-> slot_free;
  endproperty
  assert property (p_pres_room)
  else $error("vg_np: request presented without a reserved stamp slot");

  property p_ctl_held;
    @(posedge clk_i) disable iff (!rst_ni) qpctl_valid_i && !qpctl_ready_o |=> qpctl_valid_i;
  endproperty
  assert property (p_ctl_held)
  else $error("vg_np: create or destroy withdrawn before it was taken");

  property p_sweep_quiet;
    @(posedge clk_i) disable iff (!rst_ni) !sweep_done_q |-> !decide_we && !ctl_valid_q &&
        (slot_valid_q == '0) && queue_empty;
  endproperty
  assert property (p_sweep_quiet)
  else $error("vg_np: table activity during the reset sweep");

  property p_one_writer;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {!sweep_done_q, decide_we, ctl_go, stamp_go}
    );
  endproperty
  assert property (p_one_writer)
  else $error("vg_np: two writers granted the table port");

  property p_ctl_progress;
    @(posedge clk_i) disable iff (!rst_ni) ctl_valid_q |-> ##[0:2*QUEUE_DEPTH+16] ctl_go;
  endproperty
  assert property (p_ctl_progress)
  else $error("vg_np: create or destroy starved of the write port");

  property p_scrub_progress;
    @(posedge clk_i) disable iff (!rst_ni) $rose(
        scrub_active_q
    ) |-> ##[1:SCRUB_RETRY_MAX] scrub_done;
  endproperty
  assert property (p_scrub_progress)
  else $error("vg_np: scrub visit refused for too long");

  property p_known;
    @(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {cnp_valid_o, qpctl_ready_o, decide_we, wr_q.valid}
    );
  endproperty
  assert property (p_known)
  else $error("vg_np: unknown control");

  // One live stamp per QP, so slots need no order
  for (genvar i = 0; i < STAMP_SLOTS; i++) begin : g_slot_check
    for (genvar j = i + 1; j < STAMP_SLOTS; j++) begin : g_pair
      property p_slot_unique;
        @(posedge clk_i) disable iff (!rst_ni)
          !(slot_valid_q[i] && slot_valid_q[j] && slot_addr_q[i] == slot_addr_q[j]);
      endproperty
      assert property (p_slot_unique)
      else $error("vg_np: two stamps waiting for one QP");
    end
  end
`endif

endmodule
