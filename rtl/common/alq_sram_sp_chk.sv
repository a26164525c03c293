module alq_sram_sp_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic req_i,
    input logic write_i,
    input logic rvalid_o
);

  // checks start at the first reset, not in the random power-up state
  logic armed;
  logic active;

  initial begin
    armed = 1'b0;
  end

  always @(negedge rst_ni) begin
    armed <= 1'b1;
  end

  assign active = armed && rst_ni;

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
