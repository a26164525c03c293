module alq_fifo_head_chk #(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push,
    input logic                  tail_push,
    input logic                  tail_valid,
    input logic                  head_valid_q,
    input logic [CountWidth-1:0] count_o
);

  logic active;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(active)
  );

  tail_empty_behind_empty_head :
  assert property (@(posedge clk_i) disable iff (!active) !head_valid_q |-> !tail_valid);

  tail_push_is_a_push :
  assert property (@(posedge clk_i) disable iff (!active) tail_push |-> push);

  head_counted :
  assert property (@(posedge clk_i) disable iff (!active) count_o == CountWidth'(0) |-> !head_valid_q);

  count_in_range :
  assert property (@(posedge clk_i) disable iff (!active) count_o <= CountWidth'(DEPTH));

endmodule

bind alq_fifo_head alq_fifo_head_chk #(
    .DEPTH(DEPTH)
) u_alq_fifo_head_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push(push),
    .tail_push(tail_push),
    .tail_valid(tail_valid),
    .head_valid_q(head_valid_q),
    .count_o(count_o)
);
