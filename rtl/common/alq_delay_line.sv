module alq_delay_line #(
    parameter int unsigned STAGES = 3,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned CountWidth = $clog2(STAGES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             valid_i,
    input logic [WIDTH-1:0] data_i,

    output logic [     WIDTH-1:0] data_o,
    output logic [CountWidth-1:0] count_o
);

  logic [STAGES-1:0] valid_q;
  logic [ WIDTH-1:0] data_q  [STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= STAGES'({valid_q, valid_i});
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      data_q[0] <= data_i;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        data_q[stage] <= data_q[stage-1];
      end
    end
  end

  always_comb begin
    count_o = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      count_o = count_o + CountWidth'(valid_q[stage]);
    end
  end

  assign data_o = data_q[STAGES-1];

endmodule
