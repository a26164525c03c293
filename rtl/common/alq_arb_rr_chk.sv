module alq_arb_rr_chk #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] request_i,
    input logic [N-1:0] grant_o
);

  logic active;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(active)
  );

  grant_one_hot :
  assert property (@(posedge clk_i) disable iff (!active) $onehot0(grant_o));

  grant_only_to_requester :
  assert property (@(posedge clk_i) disable iff (!active) (grant_o & ~request_i) == '0);

  grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!active) request_i != '0 |-> grant_o != '0);

endmodule

bind alq_arb_rr alq_arb_rr_chk #(
    .N(N)
) u_alq_arb_rr_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(request_i),
    .grant_o(grant_o)
);
