module alq_credit_tx_chk #(
    parameter  int unsigned MAX_CREDITS = 4,
    localparam int unsigned CountWidth  = $clog2(MAX_CREDITS + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  credit_return_i,
    input logic                  send_i,
    input logic [CountWidth-1:0] count_q
);

  logic active;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(active)
  );

  no_send_without_credit :
  assert property (@(posedge clk_i) disable iff (!active) send_i |-> count_q != '0);

  no_credit_overflow :
  assert property (@(posedge clk_i) disable iff (!active)
      credit_return_i && !send_i |-> count_q != CountWidth'(MAX_CREDITS));

endmodule

bind alq_credit_tx alq_credit_tx_chk #(
    .MAX_CREDITS(MAX_CREDITS)
) u_alq_credit_tx_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .credit_return_i(credit_return_i),
    .send_i(send_i),
    .count_q(count_q)
);
