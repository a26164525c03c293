module alq_atomic_chk #(
    parameter int unsigned CountW = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic room_o,
    input logic in_valid_i,
    input logic in_forward_i,
    input logic held_valid_q,
    input logic s3_valid_q,
    input logic result_ready,
    input logic [CountW-1:0] inflight_q
);

  logic checking;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(checking)
  );

  start_only_with_room :
  assert property (@(posedge clk_i) disable iff (!checking) start_i |-> room_o);

  // every started command reaches the alu and ends exactly once
  end_follows_start :
  assert property (@(posedge clk_i) disable iff (!checking)
    s3_valid_q && !start_i |-> inflight_q != '0);

  input_follows_start :
  assert property (@(posedge clk_i) disable iff (!checking)
    in_valid_i |-> inflight_q != '0 || start_i);

  result_always_queued :
  assert property (@(posedge clk_i) disable iff (!checking) s3_valid_q |-> result_ready);

  forward_needs_held_row :
  assert property (@(posedge clk_i) disable iff (!checking)
    in_valid_i && in_forward_i |-> held_valid_q);

endmodule

bind alq_atomic alq_atomic_chk #(
    .CountW(CountW)
) u_alq_atomic_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(start_i),
    .room_o(room_o),
    .in_valid_i(in_valid_i),
    .in_forward_i(in_forward_i),
    .held_valid_q(held_valid_q),
    .s3_valid_q(s3_valid_q),
    .result_ready(result_ready),
    .inflight_q(inflight_q)
);
