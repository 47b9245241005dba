// Per-QP byte counters, one completion per cycle, with a byte event each time a count reaches B.
// A completion reads its count and the QP's epoch entry together, restarts the count when the
// QP's restart tag differs from the tag the count was kept under, and writes the new count back
// three cycles later, forwarding to younger completions of the same QP. Epoch writes never touch
// the count table, so they take no completion slot. Each one reads a copy of the count's tag and
// sets the QP's tag to its complement, so the count restarts after any number of epoch writes.
module vg_txacct
  import vg_pkg::*;
#(
    parameter vg_cfg_t CFG = VG_CFG_DEFAULT,
    parameter type compl_t = vg_compl_t,
    parameter type epoch_wr_t = vg_epoch_wr_t,
    parameter type byte_ev_t = vg_byte_ev_t,
    parameter type stat_inc_t = vg_stat_inc_t
) (
    input logic clk_i,
    input logic rst_ni,

    input vg_class_param_t [NUM_TC-1:0] prm_i,

    // Completions
    input  logic   cpl_valid_i,
    output logic   cpl_ready_o,
    input  compl_t cpl_i,

    // Epoch writes from the event pipeline, ahead of completions
    input  logic      epoch_valid_i,
    output logic      epoch_ready_o,
    input  epoch_wr_t epoch_i,

    // Byte events
    output logic     byte_valid_o,
    input  logic     byte_ready_i,
    output byte_ev_t byte_o,

    // Statistics
    output stat_inc_t stat_compl_o,
    output stat_inc_t stat_compl_bytes_o,
    output logic      drop_bad_qpn_o,
    output logic      drop_not_created_o
);

  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned ADDR_W = (NUM_QP > 1) ? $clog2(NUM_QP) : 1;
  localparam int unsigned SWEEP_W = $clog2(NUM_QP + 1);
  localparam int unsigned EVENT_DEPTH = CFG.side_fifo_depth;
  localparam int unsigned EVENT_CNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned SUM_W = BCNT_W + 2;
  localparam logic [BCNT_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    logic [BCNT_W-1:0] count;
    logic tag;
  } count_entry_t;

  typedef struct packed {
    logic created;
    logic [TC_W-1:0] tc;
    logic [EPOCH_W-1:0] epoch;
  } epoch_entry_t;

  typedef struct packed {
    logic created;
    logic [TC_W-1:0] tc;
  } class_entry_t;

  typedef struct packed {
    logic valid;
    logic [QPN_W-1:0] qpn;
    logic [BYTES_W-1:0] bytes;
    logic bad_qpn;
    logic unswept;
    logic fwd_valid;
    epoch_entry_t fwd;
  } op_t;

  typedef struct packed {
    logic en;
    logic [ADDR_W-1:0] addr;
    count_entry_t data;
  } count_wr_t;

  typedef struct packed {
    logic valid;
    logic [ADDR_W-1:0] addr;
  } tag_op_t;

  typedef struct packed {
    logic en;
    logic [ADDR_W-1:0] addr;
    logic tag;
  } tag_wr_t;

  // Reset sweep
  logic [SWEEP_W-1:0] sweep_ptr_q;
  logic sweep_done;

  assign sweep_done = (sweep_ptr_q == SWEEP_W'(NUM_QP));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_ptr_q <= '0;
    end else if (!sweep_done) begin
      sweep_ptr_q <= sweep_ptr_q + SWEEP_W'(1);
    end
  end

  // Byte event FIFO
  logic event_push;
  byte_ev_t event_data;
  logic event_push_ready;
  logic [EVENT_CNT_W-1:0] event_count;

  vg_fifo #(
      .T    (byte_ev_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(event_push),
      .push_ready_o(event_push_ready),
      .push_data_i (event_data),
      .pop_valid_o (byte_valid_o),
      .pop_ready_i (byte_ready_i),
      .pop_data_o  (byte_o),
      .count_o     (event_count)
  );

  // Pipeline registers
  op_t s1_q;
  op_t s2_q;
  count_wr_t wr1_q;
  count_wr_t wr2_q;
  count_wr_t wr3_q;
  logic s3_event_q;
  byte_ev_t s3_event_data_q;
  stat_inc_t s3_stat_compl_q;
  stat_inc_t s3_stat_bytes_q;
  logic s3_drop_bad_qpn_q;
  logic s3_drop_not_created_q;

  // Room for every completion that may still push a byte event
  logic [EVENT_CNT_W+1:0] event_claims;

  assign event_claims = (EVENT_CNT_W + 2)'(event_count) +
                        (EVENT_CNT_W + 2)'(s1_q.valid) +
                        (EVENT_CNT_W + 2)'(s2_q.valid) +
                        (EVENT_CNT_W + 2)'(s3_event_q);

  // Issue
  logic epoch_take;
  logic cpl_take;
  logic cpl_bad_qpn;
  op_t  op0;

  assign epoch_ready_o = sweep_done;
  assign epoch_take = epoch_valid_i && epoch_ready_o;
  assign cpl_ready_o = (event_claims < (EVENT_CNT_W + 2)'(EVENT_DEPTH));
  assign cpl_take = cpl_valid_i && cpl_ready_o;
  assign cpl_bad_qpn = ({1'b0, cpl_i.qpn} >= (QPN_W + 1)'(NUM_QP));

  always_comb begin
    op0 = '0;
    if (cpl_take) begin
      op0.valid = 1'b1;
      op0.qpn = cpl_i.qpn;
      op0.bytes = cpl_i.bytes;
      op0.bad_qpn = cpl_bad_qpn;
      op0.unswept = !sweep_done && ({1'b0, cpl_i.qpn} >= (QPN_W + 1)'(sweep_ptr_q));
      // An epoch write in the same cycle lands in the table after this read, so carry it along
      op0.fwd_valid = epoch_take && (epoch_i.qpn == cpl_i.qpn);
      op0.fwd = '{created: epoch_i.created, tc: epoch_i.tc, epoch: epoch_i.epoch};
    end
  end

  // Tables
  logic count_rd_en;
  count_entry_t count_rd;
  logic count_wr_en;
  logic [ADDR_W-1:0] count_wr_addr;
  count_entry_t count_wr_data;
  epoch_entry_t epoch_rd;
  class_entry_t class_rd;
  class_entry_t class_wr_data;
  logic [EPOCH_W-1:0] epoch_value_rd;
  logic epoch_wr_en;
  logic [ADDR_W-1:0] epoch_wr_addr;
  epoch_entry_t epoch_wr_data;
  logic kept_tag_rd;
  logic tag_rd;
  logic tag_wr_en;
  logic [ADDR_W-1:0] tag_wr_addr;
  logic tag_wr_data;
  tag_wr_t tag_wr1_q;

  assign count_rd_en = op0.valid && !op0.bad_qpn;

  always_comb begin
    if (!sweep_done) begin
      count_wr_en   = 1'b1;
      count_wr_addr = ADDR_W'(sweep_ptr_q);
      count_wr_data = '0;
      epoch_wr_en   = 1'b1;
      epoch_wr_addr = ADDR_W'(sweep_ptr_q);
      epoch_wr_data = '0;
      tag_wr_en     = 1'b1;
      tag_wr_addr   = ADDR_W'(sweep_ptr_q);
      tag_wr_data   = 1'b0;
    end else begin
      count_wr_en   = wr1_q.en;
      count_wr_addr = wr1_q.addr;
      count_wr_data = wr1_q.data;
      epoch_wr_en   = epoch_take;
      epoch_wr_addr = ADDR_W'(epoch_i.qpn);
      epoch_wr_data = '{created: epoch_i.created, tc: epoch_i.tc, epoch: epoch_i.epoch};
      tag_wr_en     = tag_wr1_q.en;
      tag_wr_addr   = tag_wr1_q.addr;
      tag_wr_data   = tag_wr1_q.tag;
    end
  end

  vg_ram_1r1w #(
      .DEPTH    (NUM_QP),
      .WIDTH    ($bits(count_entry_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_count_ram (
      .clk_i    (clk_i),
      .rd_en_i  (count_rd_en),
      .rd_addr_i(ADDR_W'(op0.qpn)),
      .rd_data_o(count_rd),
      .wr_en_i  (count_wr_en),
      .wr_addr_i(count_wr_addr),
      .wr_data_i(count_wr_data)
  );

  assign class_wr_data = '{created: epoch_wr_data.created, tc: epoch_wr_data.tc};

  // The epoch entry is kept in two tables. Created and class feed the B select and the add in
  // cycle 2, and a narrow table keeps their read mux shallow. The epoch itself only rides along
  // to the byte event.
  vg_ram_1r1w #(
      .DEPTH    (NUM_QP),
      .WIDTH    ($bits(class_entry_t)),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_class_ram (
      .clk_i    (clk_i),
      .rd_en_i  (count_rd_en),
      .rd_addr_i(ADDR_W'(op0.qpn)),
      .rd_data_o(class_rd),
      .wr_en_i  (epoch_wr_en),
      .wr_addr_i(epoch_wr_addr),
      .wr_data_i(class_wr_data)
  );

  vg_ram_1r1w #(
      .DEPTH    (NUM_QP),
      .WIDTH    (EPOCH_W),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_epoch_ram (
      .clk_i    (clk_i),
      .rd_en_i  (count_rd_en),
      .rd_addr_i(ADDR_W'(op0.qpn)),
      .rd_data_o(epoch_value_rd),
      .wr_en_i  (epoch_wr_en),
      .wr_addr_i(epoch_wr_addr),
      .wr_data_i(epoch_wr_data.epoch)
  );

  assign epoch_rd = '{created: class_rd.created, tc: class_rd.tc, epoch: epoch_value_rd};

  // Copy of the count's tag for the epoch writes, written with the count
  vg_ram_1r1w #(
      .DEPTH    (NUM_QP),
      .WIDTH    (1),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_kept_tag_ram (
      .clk_i    (clk_i),
      .rd_en_i  (epoch_take),
      .rd_addr_i(ADDR_W'(epoch_i.qpn)),
      .rd_data_o(kept_tag_rd),
      .wr_en_i  (count_wr_en),
      .wr_addr_i(count_wr_addr),
      .wr_data_i(count_wr_data.tag)
  );

  vg_ram_1r1w #(
      .DEPTH    (NUM_QP),
      .WIDTH    (1),
      .RAM_MACRO(CFG.ram_macro != 0)
  ) u_tag_ram (
      .clk_i    (clk_i),
      .rd_en_i  (count_rd_en),
      .rd_addr_i(ADDR_W'(op0.qpn)),
      .rd_data_o(tag_rd),
      .wr_en_i  (tag_wr_en),
      .wr_addr_i(tag_wr_addr),
      .wr_data_i(tag_wr_data)
  );

  // Epoch writes: read the kept tag with the same forwarding as a completion two cycles later,
  // then store its complement as the QP's tag
  tag_op_t tag1_q;
  tag_op_t tag2_q;
  tag_wr_t tag_wr2_q;
  logic tag_wr3_tag_q;
  logic [ADDR_W-1:0] tag2_addr;
  logic tag2_kept;
  logic tag2_new;

  assign tag2_addr = tag2_q.addr;

  always_comb begin
    if (wr1_q.en && wr1_q.addr == tag2_addr) begin
      tag2_kept = wr1_q.data.tag;
    end else if (wr2_q.en && wr2_q.addr == tag2_addr) begin
      tag2_kept = wr2_q.data.tag;
    end else if (wr3_q.en && wr3_q.addr == tag2_addr) begin
      tag2_kept = wr3_q.data.tag;
    end else begin
      tag2_kept = kept_tag_rd;
    end
  end

  assign tag2_new = !tag2_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1_q <= '0;
      tag2_q <= '0;
      tag_wr1_q <= '0;
      tag_wr2_q <= '0;
      tag_wr3_tag_q <= 1'b0;
    end else begin
      tag1_q.valid <= epoch_take;
      tag1_q.addr <= ADDR_W'(epoch_i.qpn);
      tag2_q <= tag1_q;
      tag_wr1_q.en <= tag2_q.valid;
      tag_wr1_q.addr <= tag2_addr;
      tag_wr1_q.tag <= tag2_new;
      tag_wr2_q <= tag_wr1_q;
      tag_wr3_tag_q <= tag_wr2_q.tag;
    end
  end

  // Count and epoch seen by the completion in the last stage
  logic [ADDR_W-1:0] s2_addr;
  epoch_entry_t s2_epoch;
  count_entry_t s2_count;
  logic s2_created;

  assign s2_addr = ADDR_W'(s2_q.qpn);
  assign s2_epoch = s2_q.fwd_valid ? s2_q.fwd : epoch_rd;
  assign s2_created = s2_epoch.created && !s2_q.unswept && !s2_q.bad_qpn;

  // The QP's tag. The three tag writes before this completion missed the table read, and the
  // address compares for them are made a cycle early so that only a select is left here. An
  // epoch write accepted in the same cycle as the completion comes first: it read the same
  // kept tag as the count holds and complements it, so it always restarts the count.
  logic [ADDR_W-1:0] s1_addr;
  logic hit_epoch_q;
  logic hit_tag1_q;
  logic hit_tag2_q;
  logic hit_tag3_q;
  logic s2_tag_written;
  logic s2_restart;
  logic s2_tag;

  assign s1_addr = ADDR_W'(s1_q.qpn);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_epoch_q <= 1'b0;
      hit_tag1_q  <= 1'b0;
      hit_tag2_q  <= 1'b0;
      hit_tag3_q  <= 1'b0;
    end else begin
      hit_epoch_q <= tag1_q.valid && tag1_q.addr == s1_addr;
      hit_tag1_q  <= tag2_q.valid && tag2_addr == s1_addr;
      hit_tag2_q  <= tag_wr1_q.en && tag_wr1_q.addr == s1_addr;
      hit_tag3_q  <= tag_wr2_q.en && tag_wr2_q.addr == s1_addr;
    end
  end

  always_comb begin
    if (hit_tag1_q) begin
      s2_tag_written = tag_wr1_q.tag;
    end else if (hit_tag2_q) begin
      s2_tag_written = tag_wr2_q.tag;
    end else if (hit_tag3_q) begin
      s2_tag_written = tag_wr3_tag_q;
    end else begin
      s2_tag_written = tag_rd;
    end
  end

  assign s2_restart = hit_epoch_q || (s2_count.tag != s2_tag_written);
  assign s2_tag = hit_epoch_q ? !s2_count.tag : s2_tag_written;

  // The three writes before this one are not yet visible in the table read two cycles ago. As
  // for the tag, their address compares are made in cycle 1.
  logic hit_count1_q;
  logic hit_count2_q;
  logic hit_count3_q;

  always_comb begin
    if (hit_count1_q) begin
      s2_count = wr1_q.data;
    end else if (hit_count2_q) begin
      s2_count = wr2_q.data;
    end else if (hit_count3_q) begin
      s2_count = wr3_q.data;
    end else begin
      s2_count = count_rd;
    end
  end

  // Add and compare against B
  logic [BCNT_W-1:0] base;
  logic [BCNT_W-1:0] b_bytes;
  logic [SUM_W-1:0] sum;
  logic [SUM_W-1:0] over;
  logic crossed;
  logic [SUM_W-1:0] kept;
  logic [BCNT_W-1:0] new_count;

  assign base = s2_restart ? '0 : s2_count.count;
  assign b_bytes = prm_i[s2_epoch.tc].b_bytes;
  assign sum = SUM_W'(base) + SUM_W'(s2_q.bytes);
  assign over = sum - SUM_W'(b_bytes);
  assign crossed = !over[SUM_W-1];
  assign kept = crossed ? over : sum;
  // Saturate rather than wrap. Only a commit that lowers B can leave a count this high.
  assign new_count = (kept > SUM_W'(COUNT_MAX)) ? COUNT_MAX : kept[BCNT_W-1:0];

  // Last stage
  logic s2_counts;

  assign s2_counts = s2_q.valid && s2_created;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_count1_q <= 1'b0;
      hit_count2_q <= 1'b0;
      hit_count3_q <= 1'b0;
    end else begin
      hit_count1_q <= s2_counts && s2_addr == s1_addr;
      hit_count2_q <= wr1_q.en && wr1_q.addr == s1_addr;
      hit_count3_q <= wr2_q.en && wr2_q.addr == s1_addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      wr1_q <= '0;
      wr2_q <= '0;
      wr3_q <= '0;
      s3_event_q <= 1'b0;
      s3_event_data_q <= '0;
      s3_stat_compl_q <= '0;
      s3_stat_bytes_q <= '0;
      s3_drop_bad_qpn_q <= 1'b0;
      s3_drop_not_created_q <= 1'b0;
    end else begin
      s1_q <= op0;
      s2_q <= s1_q;
      wr2_q <= wr1_q;
      wr3_q <= wr2_q;

      wr1_q.en <= s2_counts;
      wr1_q.addr <= s2_addr;
      wr1_q.data <= '{count: new_count, tag: s2_tag};

      s3_event_q <= s2_counts && crossed;
      s3_event_data_q.qpn <= s2_q.qpn;
      s3_event_data_q.epoch <= s2_epoch.epoch;

      s3_stat_compl_q.valid <= s2_counts;
      s3_stat_compl_q.tc <= s2_epoch.tc;
      s3_stat_compl_q.amount <= BYTES_W'(1);
      s3_stat_bytes_q.valid <= s2_counts;
      s3_stat_bytes_q.tc <= s2_epoch.tc;
      s3_stat_bytes_q.amount <= s2_q.bytes;

      s3_drop_bad_qpn_q <= s2_q.valid && s2_q.bad_qpn;
      s3_drop_not_created_q <= s2_q.valid && !s2_q.bad_qpn && !s2_created;
    end
  end

  assign event_push = s3_event_q;
  assign event_data = s3_event_data_q;
  assign stat_compl_o = s3_stat_compl_q;
  assign stat_compl_bytes_o = s3_stat_bytes_q;
  assign drop_bad_qpn_o = s3_drop_bad_qpn_q;
  assign drop_not_created_o = s3_drop_not_created_q;

  // Checks
`ifndef SYNTHESIS
  property p_event_room;
    @(posedge clk_i) disable iff (!rst_ni) event_push |-> event_push_ready;
  endproperty
  assert property (p_event_room)
  else $error("vg_txacct: byte event FIFO overflow");

  property p_no_write_in_sweep;
    @(posedge clk_i) disable iff (!rst_ni) !sweep_done |-> !wr1_q.en;
  endproperty
  assert property (p_no_write_in_sweep)
  else $error("vg_txacct: count write during the reset sweep");

  property p_no_tag_write_in_sweep;
    @(posedge clk_i) disable iff (!rst_ni) !sweep_done |-> !tag_wr1_q.en && !tag2_q.valid;
  endproperty
  assert property (p_no_tag_write_in_sweep)
  else $error("vg_txacct: tag write during the reset sweep");

  property p_epoch_ready_after_sweep;
    @(posedge clk_i) disable iff (!rst_ni) sweep_done |-> epoch_ready_o;
  endproperty
  assert property (p_epoch_ready_after_sweep)
  else $error("vg_txacct: epoch write refused after the sweep");

  property p_cpl_ready_cause;
    @(posedge clk_i) disable iff (!rst_ni)
      !cpl_ready_o |-> (event_claims >= (EVENT_CNT_W + 2)'(EVENT_DEPTH));
  endproperty
  assert property (p_cpl_ready_cause)
  else $error("vg_txacct: completion refused without cause");

  property p_count_below_max;
    @(posedge clk_i) disable iff (!rst_ni) s2_counts && !crossed |-> sum <= SUM_W'(COUNT_MAX);
  endproperty
  assert property (p_count_below_max)
  else $error("vg_txacct: count overflow below B");

  property p_cpl_hold;
    @(posedge clk_i) disable iff (!rst_ni) cpl_valid_i && !cpl_ready_o |=> cpl_valid_i && $stable(
        cpl_i
    );
  endproperty
  assume property (p_cpl_hold);

  property p_byte_hold;
    @(posedge clk_i) disable iff (!rst_ni)
      byte_valid_o && !byte_ready_i |=> byte_valid_o && $stable(
        byte_o
    );
  endproperty
  assert property (p_byte_hold)
  else $error("vg_txacct: byte event changed before it was taken");
`endif

endmodule
