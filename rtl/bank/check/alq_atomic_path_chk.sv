module alq_atomic_path_chk
  import alq_data_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic atomic_row,
    input logic started,
    input logic [SubbanksPerPipe-1:0] forward,
    input logic [LocalW-1:0] start_index,
    input logic [SubbanksPerPipe-1:0] is_atomic,
    input logic atomic_clear
);

  logic checking;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(checking)
  );

  // the alu takes one operation a cycle, from the ecc stage or from a forwarded start
  one_alu_input :
  assert property (@(posedge clk_i) disable iff (!checking)
    atomic_row |-> !(started && forward[start_index]));

  forward_only_atomics :
  assert property (@(posedge clk_i) disable iff (!checking) (forward & ~is_atomic) == '0);

  no_clear_by_an_atomic :
  assert property (@(posedge clk_i) disable iff (!checking)
    atomic_clear |-> started && !is_atomic[start_index]);

endmodule

bind alq_data_pipe alq_atomic_path_chk u_alq_atomic_path_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .atomic_row(atomic_row),
    .started(started),
    .forward(forward),
    .start_index(start_index),
    .is_atomic(is_atomic),
    .atomic_clear(atomic_clear)
);
