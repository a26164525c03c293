module alq_credit_rx #(
    parameter int unsigned CREDITS = 4,
    parameter int unsigned FREE_PORTS = 1,
    localparam int unsigned CountWidth = $clog2(CREDITS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  start_i,
    input logic [FREE_PORTS-1:0] free_i,

    output logic                  credit_return_o,
    output logic [CountWidth-1:0] pending_o
);

  logic                  started_q;
  logic [CountWidth-1:0] pending_q;
  logic [CountWidth-1:0] freed;
  logic                  credit_return;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (start_i) begin
      started_q <= 1'b1;
    end
  end

  // freed entries this cycle
  always_comb begin
    freed = '0;
    for (int unsigned port = 0; port < FREE_PORTS; port++) begin
      freed = freed + CountWidth'(free_i[port]);
    end
  end

  // the initial credits wait in the pending count and leave one a cycle after start
  assign credit_return = started_q && (pending_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= CountWidth'(CREDITS);
    end else if (credit_return || (freed != '0)) begin
      pending_q <= pending_q + freed - CountWidth'(credit_return);
    end
  end

  assign credit_return_o = credit_return;
  assign pending_o = pending_q;

endmodule
