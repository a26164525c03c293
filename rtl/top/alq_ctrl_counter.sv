module alq_ctrl_counter #(
    parameter int unsigned IncW   = 1,
    parameter int unsigned CountW = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic [IncW-1:0] inc_i,
    output logic [CountW-1:0] count_o
);

  logic [CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i || inc_i != '0) begin
      count_q <= clear_i ? '0 : count_q + CountW'(inc_i);
    end
  end

  assign count_o = count_q;

endmodule
