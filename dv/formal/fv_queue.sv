// Expected-outcome queue for the formal harnesses, with the push cycle of each entry
module fv_queue #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned W = 4,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [      7:0] cycle_i,
    input  logic             push_i,
    input  logic [    W-1:0] push_data_i,
    input  logic             pop_i,
    output logic             empty_o,
    output logic             full_o,
    output logic [    W-1:0] head_o,
    output logic [      7:0] head_age_o,
    output logic [CNT_W-1:0] count_o
);

  logic [W-1:0] data[DEPTH];
  logic [7:0] stamp[DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [CNT_W-1:0] count;

  assign empty_o = (count == '0);
  assign full_o = (count == CNT_W'(DEPTH));
  assign head_o = data[rd_ptr];
  assign head_age_o = empty_o ? 8'd0 : cycle_i - stamp[rd_ptr];
  assign count_o = count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push_i && !full_o) begin
        data[wr_ptr] <= push_data_i;
        stamp[wr_ptr] <= cycle_i;
        wr_ptr <= wr_ptr + PTR_W'(1);
      end
      if (pop_i && !empty_o) begin
        rd_ptr <= rd_ptr + PTR_W'(1);
      end
      count <= count + CNT_W'(push_i && !full_o) - CNT_W'(pop_i && !empty_o);
    end
  end

endmodule
