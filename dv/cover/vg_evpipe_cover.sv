// Cover points of the event pipeline, bound into vg_evpipe
module vg_evpipe_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic destroy_i,
    input logic armed_i,
    input logic follower_i,
    input logic drain_req_i,
    input logic in_flight_i
);

  logic drain_before;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drain_before <= 1'b0;
    else drain_before <= drain_req_i;
  end

  // A destroy that disarms timers has the QP's node in the wheel
  cp_destroy_wheel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) destroy_i && armed_i);

  // A later event of the QP already issued behind the destroy
  cp_destroy_event_pipeline :
  cover property (@(posedge clk_i) disable iff (!rst_ni) destroy_i && follower_i);

  cp_commit_events_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      drain_req_i && !drain_before && in_flight_i);

endmodule

bind vg_evpipe vg_evpipe_cover u_evpipe_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .destroy_i(rules_valid && rules_rate_destroy),
    .armed_i(cur.k_armed || cur.t_armed),
    .follower_i ((issue && issue_ev.qpn == rules_ev.qpn) ||
                 (pos_valid[1] && pos_qpn[1] == rules_ev.qpn) ||
                 (pos_valid[2] && pos_qpn[2] == rules_ev.qpn) ||
                 (pos_valid[3] && pos_qpn[3] == rules_ev.qpn)),
    .drain_req_i(drain_req_i),
    .in_flight_i(in_flight != '0)
);
