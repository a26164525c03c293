module alq_credit_rx_chk #(
    parameter int unsigned CREDITS = 4,
    localparam int unsigned CountWidth = $clog2(CREDITS + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  started_q,
    input logic                  credit_return_o,
    input logic [CountWidth-1:0] pending_q,
    input logic [CountWidth-1:0] freed
);

  logic active;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(active)
  );

  no_return_before_start :
  assert property (@(posedge clk_i) disable iff (!active) credit_return_o |-> started_q);

  // more frees than credits means the sender overran its buffer
  no_pending_overflow :
  assert property (@(posedge clk_i) disable iff (!active)
      (CountWidth + 1)'(pending_q) + (CountWidth + 1)'(freed) <= (CountWidth + 1)'(CREDITS));

endmodule

bind alq_credit_rx alq_credit_rx_chk #(
    .CREDITS(CREDITS)
) u_alq_credit_rx_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .started_q(started_q),
    .credit_return_o(credit_return_o),
    .pending_q(pending_q),
    .freed(freed)
);
