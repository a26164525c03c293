module alq_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push,
    input logic                  pop,
    input logic                  full,
    input logic                  empty,
    input logic [CountWidth-1:0] count_o
);

  logic active;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(active)
  );

  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!active) push |-> !full);

  no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!active) pop |-> !empty);

  // the count can only leave its range when DEPTH + 1 is not a power of two
  if (((DEPTH + 1) & DEPTH) != 0) begin : g_range
    count_in_range :
    assert property (@(posedge clk_i) disable iff (!active) count_o <= CountWidth'(DEPTH));
  end

  count_follows_traffic :
  assert property (@(posedge clk_i) disable iff (!active) push && !pop |=> count_o == $past(
      count_o
  ) + 1'b1);

  count_follows_pop :
  assert property (@(posedge clk_i) disable iff (!active) pop && !push |=> count_o == $past(
      count_o
  ) - 1'b1);

endmodule

bind alq_fifo alq_fifo_chk #(
    .DEPTH(DEPTH)
) u_alq_fifo_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push(push),
    .pop(pop),
    .full(full),
    .empty(empty),
    .count_o(count_o)
);
