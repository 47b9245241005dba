// Events waiting at issue in one input, oldest first, each with its count of counted cycles
module fv_wait #(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned W = 1,
    parameter int unsigned WAIT_W = 12,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [     W-1:0] push_data_i,
    input  logic              pop_i,
    input  logic              tick_i,
    input  logic              mark_i,
    output logic              empty_o,
    output logic              full_o,
    output logic [     W-1:0] head_o,
    output logic [WAIT_W-1:0] head_wait_o,
    output logic              head_mark_o,
    output logic [ CNT_W-1:0] count_o
);

  logic [W-1:0] data[DEPTH];
  logic [WAIT_W-1:0] wait_count[DEPTH];
  logic marked[DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [CNT_W-1:0] count;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign empty_o = (count == '0);
  assign full_o = (count == CNT_W'(DEPTH));
  assign head_o = data[rd_ptr];
  assign head_wait_o = wait_count[rd_ptr];
  assign head_mark_o = marked[rd_ptr];
  assign count_o = count;

  // Entries already waiting take the tick and the mark, a new one starts from zero
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (tick_i && wait_count[e] != '1) wait_count[e] <= wait_count[e] + WAIT_W'(1);
      if (mark_i) marked[e] <= 1'b1;
    end
    if (push_i && !full_o) begin
      data[wr_ptr] <= push_data_i;
      wait_count[wr_ptr] <= '0;
      marked[wr_ptr] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push_i && !full_o) wr_ptr <= next_ptr(wr_ptr);
      if (pop_i && !empty_o) rd_ptr <= next_ptr(rd_ptr);
      count <= count + CNT_W'(push_i && !full_o) - CNT_W'(pop_i && !empty_o);
    end
  end

endmodule
