module alq_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // synthesis places the library synchronizer cell here. ASAP7 has none, so
  // two plain flops stand in and the pair must be kept together in layout.
  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

endmodule
