module alq_tracker_read_chk
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Trackers = NumTrackers
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Trackers-1:0] mem_read_i,
    input line_addr_t [Trackers-1:0] line_i,
    input logic [Trackers-1:0] read_pick_o,
    input logic bank_mem_rd_valid_o,
    input mem_rd_req_t bank_mem_rd_o,
    input logic mem_bank_rd_ready_i
);

  logic armed;
  logic idle;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  assign idle = !armed;

  offer_picked_when_free :
  assert property (@(posedge clk_i) disable iff (idle)
      read_pick_o != '0 |-> !bank_mem_rd_valid_o || mem_bank_rd_ready_i);

  offer_loaded_from_pick :
  assert property (@(posedge clk_i) disable iff (idle)
      read_pick_o != '0 |=> bank_mem_rd_valid_o && $past(
      read_pick_o
  ) == (Trackers'(1) << bank_mem_rd_o.entry));

  // an entry whose read sits in the register no longer asks for it, so each read is offered once
  offer_entry_not_requesting :
  assert property (@(posedge clk_i) disable iff (idle)
      bank_mem_rd_valid_o |-> 32'(bank_mem_rd_o.entry) < Trackers
      && !mem_read_i[bank_mem_rd_o.entry[$clog2(
      Trackers
  )-1:0]]);

  offer_line_of_entry :
  assert property (@(posedge clk_i) disable iff (idle)
      bank_mem_rd_valid_o |-> bank_mem_rd_o.line == line_i[bank_mem_rd_o.entry[$clog2(
      Trackers
  )-1:0]]);

endmodule

bind alq_tracker_read alq_tracker_read_chk #(
    .Trackers(Trackers)
) u_alq_tracker_read_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .mem_read_i         (mem_read_i),
    .line_i             (line_i),
    .read_pick_o        (read_pick_o),
    .bank_mem_rd_valid_o(bank_mem_rd_valid_o),
    .bank_mem_rd_o      (bank_mem_rd_o),
    .mem_bank_rd_ready_i(mem_bank_rd_ready_i)
);
