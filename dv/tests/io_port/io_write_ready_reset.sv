module io_write_ready_reset
  import alq_pkg::*;
  import alq_io_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                            line_record,
    input txn_t                            beat_tag,
    input logic [IoTags-1:0][NumBanks-1:0] ready_hit,
    input logic [IoTags-1:0]               ready_q,
    input logic [IoPtrW-1:0]               done_ptr_q,
    input logic [IoPtrW-1:0]               send_ptr_q,
    input logic [IoPtrW-1:0]               read_ptr_q,
    input logic                            wr_req_pop_i,
    input logic                            wr_req_valid_o
);

  // the ready bits of the mutant, set to ones by reset
  logic [IoTags-1:0] mutant_ready_q;
  logic [IoTags-1:0] recorded_q;
  logic              wrapped_q;
  logic              started_q = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mutant_ready_q <= '1;
      recorded_q     <= '0;
      wrapped_q      <= 1'b0;
    end else begin
      for (int tag = 0; tag < IoTags; tag++) begin
        if (line_record && (beat_tag == TxnW'(tag))) begin
          mutant_ready_q[tag] <= 1'b0;
          recorded_q[tag]     <= 1'b1;
        end else if (ready_hit[tag] != '0) begin
          mutant_ready_q[tag] <= 1'b1;
        end
      end
      if (line_record && (done_ptr_q == IoPtrW'(IoTags - 1))) begin
        wrapped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // environment: reset first, and a bank pops only a shown write
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (!wr_req_pop_i || wr_req_valid_o);
  end

  always_comb begin
    if (started_q && rst_ni) begin
      // the ready bit of the tag waiting for its commit read is the same in both designs
      if (read_ptr_q != send_ptr_q) begin
        assert (mutant_ready_q[read_ptr_q[TxnW-1:0]] == ready_q[read_ptr_q[TxnW-1:0]]);
      end

      // until the first wrap the pointers keep their order, and every tag behind done_ptr_q is recorded
      if (!wrapped_q) begin
        assert (done_ptr_q < IoPtrW'(IoTags));
        assert (read_ptr_q <= send_ptr_q);
        assert (send_ptr_q <= done_ptr_q);
      end
      for (int tag = 0; tag < IoTags; tag++) begin
        if (wrapped_q || (IoPtrW'(tag) < done_ptr_q)) begin
          assert (recorded_q[tag]);
        end
        if (recorded_q[tag]) begin
          assert (mutant_ready_q[tag] == ready_q[tag]);
        end
      end
    end
  end

endmodule

bind alq_io_write io_write_ready_reset u_ready_reset (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .line_record   (line_record),
    .beat_tag      (beat_tag),
    .ready_hit     (ready_hit),
    .ready_q       (ready_q),
    .done_ptr_q    (done_ptr_q),
    .send_ptr_q    (send_ptr_q),
    .read_ptr_q    (read_ptr_q),
    .wr_req_pop_i  (wr_req_pop_i),
    .wr_req_valid_o(wr_req_valid_o)
);
