module alq_credit_tx #(
    parameter  int unsigned MAX_CREDITS = 4,
    localparam int unsigned CountWidth  = $clog2(MAX_CREDITS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic credit_return_i,
    input logic send_i,

    output logic                  credit_available_o,
    output logic [CountWidth-1:0] count_o
);

  logic [CountWidth-1:0] count_q;

  // the receiver hands out every credit after reset, so the count starts empty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (credit_return_i != send_i) begin
      count_q <= credit_return_i ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign credit_available_o = (count_q != '0);
  assign count_o = count_q;

endmodule
