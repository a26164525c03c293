module alq_sram_sp_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic req_i,
    input logic write_i,
    input logic rvalid_o
);

  logic active;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(active)
  );

  read_returns_in_three :
  assert property (@(posedge clk_i) disable iff (!active) req_i && !write_i |-> ##3 rvalid_o);

  no_spurious_read_data :
  assert property (@(posedge clk_i) disable iff (!active) rvalid_o |-> $past(req_i && !write_i, 3));

endmodule

bind alq_sram_sp alq_sram_sp_chk u_alq_sram_sp_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(req_i),
    .write_i(write_i),
    .rvalid_o(rvalid_o)
);
