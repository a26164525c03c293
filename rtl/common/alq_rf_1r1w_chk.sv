module alq_rf_1r1w_chk #(
    parameter int unsigned WIDTH = 64
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             read_i,
    input logic             rvalid_o,
    input logic             read_q,
    input logic [WIDTH-1:0] stored_row,
    input logic [WIDTH-1:0] macro_rdata_q
);

  logic active;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(active)
  );

  read_returns_in_three :
  assert property (@(posedge clk_i) disable iff (!active) read_i |-> ##3 rvalid_o);

  no_spurious_read_data :
  assert property (@(posedge clk_i) disable iff (!active) rvalid_o |-> $past(read_i, 3));

  // a write landing in the same cycle as the read is not seen by it
  read_gets_old_row :
  assert property (@(posedge clk_i) disable iff (!active) read_q |=> macro_rdata_q == $past(
      stored_row
  ));

endmodule

bind alq_rf_1r1w alq_rf_1r1w_chk #(
    .WIDTH(WIDTH)
) u_alq_rf_1r1w_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .read_i(read_i),
    .rvalid_o(rvalid_o),
    .read_q(read_q),
    .stored_row(mem_q[raddr_q]),
    .macro_rdata_q(macro_rdata_q)
);
