module alq_chk_arm (
    input  logic clk_i,
    input  logic rst_ni,
    output logic armed_o
);

  // Arm on a clock edge inside reset, not on the falling edge of rst_ni. A reset that is
  // already low when simulation starts has no falling edge, and a clocked flop is what the
  // formal tools expect.
  logic reset_seen_q;

  initial reset_seen_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign armed_o = reset_seen_q && rst_ni;

endmodule
