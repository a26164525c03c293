module alq_arb_rr #(
    parameter int unsigned N = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [N-1:0] request_i,
    output logic [N-1:0] grant_o,
    input  logic         accept_i
);

  logic [N-1:0] above_q;
  logic [N-1:0] request_above;
  logic [N-1:0] candidates;
  logic [N-1:0] grant;

  // requesters above the last accepted grant go first
  assign request_above = request_i & above_q;
  assign candidates = (request_above != '0) ? request_above : request_i;
  assign grant = candidates & (~candidates + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (accept_i && (grant != '0)) begin
      above_q <= ~((grant << 1) - 1'b1);
    end
  end

  assign grant_o = grant;

endmodule
