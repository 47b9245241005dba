// Cover points of prompt grants and kept debts, bound into vg_txarb
module vg_txarb_cover
  import vg_pkg::*;
#(
    parameter int unsigned DEFICIT_W = 22
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             prompt_grant_i,
    input logic                             prompt_wait_i,
    input logic [NUM_TC-1:0]                head_valid_i,
    input logic [NUM_TC-1:0][DEFICIT_W-1:0] deficit_i,
    input logic [NUM_TC-1:0][DEFICIT_W-1:0] next_deficit_i
);

  // A parked class is the one that may rise above zero, so it is left out
  logic debt_credited;

  always_comb begin
    debt_credited = 1'b0;
    for (int c = 0; c < NUM_TC; c++) begin
      if (!head_valid_i[c] && $signed(
              deficit_i[c]
          ) < 0 && $signed(
              next_deficit_i[c]
          ) <= 0 && $signed(
              next_deficit_i[c]
          ) > $signed(
              deficit_i[c]
          )) begin
        debt_credited = 1'b1;
      end
    end
  end

  cp_prompt_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) prompt_grant_i);

  cp_prompt_grant_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) prompt_wait_i);

  cp_decision_credits_headless_debt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) debt_credited);

endmodule

bind vg_txarb vg_txarb_cover u_txarb_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .prompt_grant_i(take && prompt_offer),
    .prompt_wait_i (grant_valid && prompt_offer && !gnt_ready_i),
    .head_valid_i  (head_valid_i),
    .deficit_i     (deficit_q),
    .next_deficit_i(next_state.deficit)
);
