// Arbiter rules as concurrent assertions, bound into vg_txarb
module vg_txarb_sva
  import vg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_TC-1:0] pfc_i,
    input logic [NUM_TC-1:0] head_valid_i,
    input vg_head_t [NUM_TC-1:0] head_i,
    input logic take_o,
    input logic [TC_W-1:0] take_tc_o,
    input logic cnp_valid_i,
    input logic cnp_ready_o,
    input vg_cnpreq_t cnp_i,
    input logic cnp_valid_o,
    input logic cnp_ready_i,
    input vg_cnpreq_t cnp_o,
    input logic gnt_valid_o,
    input logic gnt_ready_i,
    input vg_grant_t gnt_o,
    input logic sel_valid_q,
    input logic sel_ready,
    input logic [NUM_TC-1:0] fill_candidates,
    input logic [NUM_TC-1:0] one_visit
);

  logic [1:0] up_cycles;
  logic [NUM_TC-1:0] pause_q;
  logic [NUM_TC-1:0] pause_qq;
  logic builder_ready_q;
  logic grant_wait_q;
  logic [TC_W-1:0] grant_tc_q;
  logic [NUM_TC-1:0] head_valid_q;
  logic cnp_due;
  logic withdrawal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) up_cycles <= '0;
    else if (up_cycles != 2'd3) up_cycles <= up_cycles + 2'd1;
  end

  always_ff @(posedge clk_i) begin
    pause_q <= pfc_i;
    pause_qq <= pause_q;
    builder_ready_q <= cnp_ready_i;
    grant_wait_q <= gnt_valid_o && !gnt_ready_i;
    grant_tc_q <= gnt_o.tc;
    head_valid_q <= head_valid_i;
  end

  assign cnp_due = cnp_valid_i && !pause_q[cnp_i.tc] && builder_ready_q && !grant_wait_q;
  assign withdrawal = grant_wait_q && (!head_valid_i[grant_tc_q] || pause_q[grant_tc_q]);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || up_cycles == '0); no_grant_paused :
  assert property (gnt_valid_o |-> !pause_q[gnt_o.tc])
  else $error("vg_txarb_sva: grant to a class paused in the previous cycle");

  grant_is_head :
  assert property (gnt_valid_o |-> head_valid_i[gnt_o.tc] && gnt_o.qpn == head_i[gnt_o.tc].qpn &&
                   gnt_o.len == head_i[gnt_o.tc].len)
  else $error("vg_txarb_sva: grant without a head of its class");

  one_offer :
  assert property (!(cnp_valid_o && gnt_valid_o))
  else $error("vg_txarb_sva: CNP request and grant in one cycle");

  cnp_allowed :
  assert property (cnp_valid_o |-> cnp_due && cnp_o == cnp_i)
  else $error("vg_txarb_sva: CNP request presented against the rules");

  cnp_first :
  assert property (cnp_due |-> cnp_valid_o)
  else $error("vg_txarb_sva: waiting CNP request not presented");

  cnp_handshake :
  assert property ((cnp_valid_i && cnp_ready_o) == (cnp_valid_o && cnp_ready_i))
  else $error("vg_txarb_sva: CNP handshake not passed through");

  take_is_transfer :
  assert property (take_o == (gnt_valid_o && gnt_ready_i) && (take_o -> take_tc_o == gnt_o.tc))
  else $error("vg_txarb_sva: take differs from the grant handshake");

  grant_held :
  assert property (grant_wait_q && head_valid_i[grant_tc_q] && !pause_q[grant_tc_q] |->
                   cnp_valid_o || (gnt_valid_o && gnt_o.tc == grant_tc_q))
  else $error("vg_txarb_sva: waiting grant dropped");

  grant_withdrawn :
  assert property (withdrawal |-> !gnt_valid_o)
  else $error("vg_txarb_sva: withdrawn grant replaced by another");

  no_idle_cycle :
  assert property (up_cycles == 2'd3 && !cnp_valid_o && head_valid_i != '0 &&
                   head_valid_i == head_valid_q && (head_valid_i & (pause_q | pause_qq)) == '0 &&
                   !(sel_valid_q && !sel_ready && fill_candidates == '0) |-> gnt_valid_o)
  else $error("vg_txarb_sva: no grant although a class is eligible");

  no_idle_fill :
  assert property (up_cycles == 2'd3 && !cnp_valid_o && !withdrawal &&
                   (head_valid_i & head_valid_q & ~pause_q & one_visit) != '0 &&
                   (head_valid_q & ~head_valid_i) == '0 |-> gnt_valid_o)
  else $error("vg_txarb_sva: no fill-in grant although a class kept an unpaused head");

endmodule
