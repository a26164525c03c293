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
    input logic [IoTags-1:0]               sent_q,
    input logic                            wr_req_pop_i,
    input logic                            wr_req_valid_o,
    input txn_t                            send_slot_q     [IoTags],
    input logic [  TxnW-1:0]               send_read_ptr_q,
    input logic [  TxnW-1:0]               send_write_ptr_q,
    input logic [    TxnW:0]               send_count_q
);

  // the ready bits of the mutant, set to ones by reset
  logic [IoTags-1:0] mutant_ready_q;
  logic [IoTags-1:0] recorded_q;
  logic              started_q = 1'b0;
  txn_t              slot_offset      [IoTags];

  always_comb begin
    for (int slot = 0; slot < IoTags; slot++) begin
      slot_offset[slot] = TxnW'(slot) - send_read_ptr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mutant_ready_q <= '1;
      recorded_q     <= '0;
    end else begin
      for (int tag = 0; tag < IoTags; tag++) begin
        if (line_record && (beat_tag == TxnW'(tag))) begin
          mutant_ready_q[tag] <= 1'b0;
          recorded_q[tag]     <= 1'b1;
        end else if (ready_hit[tag] != '0) begin
          mutant_ready_q[tag] <= 1'b1;
        end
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
      // a tag is sent only after its record, and from then on both designs
      // hold the same ready bit, which is read only together with the sent bit
      for (int tag = 0; tag < IoTags; tag++) begin
        if (recorded_q[tag]) begin
          assert (mutant_ready_q[tag] == ready_q[tag]);
        end
        if (sent_q[tag]) begin
          assert (recorded_q[tag]);
        end
      end

      // every tag waiting in the send queue has been recorded
      assert (send_count_q <= (TxnW + 1)'(IoTags));
      assert (send_write_ptr_q == send_read_ptr_q + TxnW'(send_count_q));
      for (int slot = 0; slot < IoTags; slot++) begin
        if ({1'b0, slot_offset[slot]} < send_count_q) begin
          assert (recorded_q[send_slot_q[slot]]);
        end
      end
    end
  end

endmodule

bind alq_io_write io_write_ready_reset u_ready_reset (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .line_record     (line_record),
    .beat_tag        (beat_tag),
    .ready_hit       (ready_hit),
    .ready_q         (ready_q),
    .sent_q          (sent_q),
    .wr_req_pop_i    (wr_req_pop_i),
    .wr_req_valid_o  (wr_req_valid_o),
    .send_slot_q     (u_send_fifo.slot_q),
    .send_read_ptr_q (u_send_fifo.read_ptr_q),
    .send_write_ptr_q(u_send_fifo.write_ptr_q),
    .send_count_q    (u_send_fifo.count_q)
);
