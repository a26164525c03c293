module alq_arb_age_chk #(
    parameter int unsigned N = 8,
    parameter int unsigned GRANTS = 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [     N-1:0]        request_i,
    input logic [GRANTS-1:0][N-1:0] grant_o
);

  logic active;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(active)
  );

  int unsigned requests;

  assign requests = $countones(request_i);

  for (genvar g = 0; g < GRANTS; g++) begin : g_grant
    grant_one_hot :
    assert property (@(posedge clk_i) disable iff (!active) $onehot0(grant_o[g]));

    grant_only_to_requester :
    assert property (@(posedge clk_i) disable iff (!active) (grant_o[g] & ~request_i) == '0);

    grant_when_enough_requests :
    assert property (@(posedge clk_i) disable iff (!active) requests > g |-> grant_o[g] != '0);
  end

  if (GRANTS > 1) begin : g_two
    grants_distinct :
    assert property (@(posedge clk_i) disable iff (!active) (grant_o[0] & grant_o[1]) == '0);
  end

endmodule

bind alq_arb_age alq_arb_age_chk #(
    .N(N),
    .GRANTS(GRANTS)
) u_alq_arb_age_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(request_i),
    .grant_o(grant_o)
);
