// Flop FIFO with valid/ready on both sides
module vg_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             push_valid_i,
    output logic             push_ready_o,
    input  T                 push_data_i,
    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output T                 pop_data_o,
    output logic [CNT_W-1:0] count_o
);

  T mem[DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [CNT_W-1:0] count;
  logic push;
  logic pop;

  assign push_ready_o = (count != CNT_W'(DEPTH));
  assign pop_valid_o = (count != '0);
  assign pop_data_o = mem[rd_ptr];
  assign count_o = count;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else if (flush_i) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (pop) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      // Written as one choice so that no unused select arm is left unknown
      if (push != pop) begin
        count <= push ? count + CNT_W'(1) : count - CNT_W'(1);
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      mem[wr_ptr] <= push_data_i;
    end
  end

  // Checks
`ifndef SYNTHESIS
  property p_count_bound;
    @(posedge clk_i) disable iff (!rst_ni) count <= CNT_W'(DEPTH);
  endproperty
  assert property (p_count_bound)
  else $error("vg_fifo: count above depth");

  // Pointers can only leave the range when the depth is not a power of two
  if ((1 << PTR_W) != DEPTH) begin : g_ptr_check
    property p_ptr_bound;
      @(posedge clk_i) disable iff (!rst_ni)
        (wr_ptr <= PTR_W'(DEPTH - 1)) && (rd_ptr <= PTR_W'(DEPTH - 1));
    endproperty
    assert property (p_ptr_bound)
    else $error("vg_fifo: pointer out of range");
  end

  property p_occupancy;
    @(posedge clk_i) disable iff (!rst_ni)
      (count == '0) || (count == CNT_W'(DEPTH)) ||
      (wr_ptr == PTR_W'((32'(rd_ptr) + 32'(count)) % DEPTH));
  endproperty
  assert property (p_occupancy)
  else $error("vg_fifo: pointers disagree with count");

  property p_pop_known;
    @(posedge clk_i) disable iff (!rst_ni) pop_valid_o |-> !$isunknown(
        pop_data_o
    );
  endproperty
  assert property (p_pop_known)
  else $error("vg_fifo: popped data unknown");
`endif

endmodule
