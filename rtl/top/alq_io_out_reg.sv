module alq_io_out_reg #(
    parameter int unsigned WIDTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             in_valid_i,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             in_take_o,

    output logic             out_valid_o,
    output logic [WIDTH-1:0] out_data_o,
    input  logic             out_done_i
);

  logic             valid_q;
  logic [WIDTH-1:0] data_q;

  assign in_take_o = in_valid_i && (!valid_q || out_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (in_take_o || out_done_i) begin
      valid_q <= in_take_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take_o) begin
      data_q <= in_data_i;
    end
  end

  assign out_valid_o = valid_q;
  assign out_data_o  = data_q;

endmodule
