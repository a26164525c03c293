module alq_tracker_read
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Trackers = NumTrackers
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Trackers-1:0] mem_read_i,
    input line_addr_t [Trackers-1:0] line_i,
    output logic [Trackers-1:0] read_pick_o,

    output logic bank_mem_rd_valid_o,
    output mem_rd_req_t bank_mem_rd_o,
    input logic mem_bank_rd_ready_i
);

  logic [Trackers-1:0] read_request;
  logic [Trackers-1:0] read_held_q;
  logic read_hold_q;
  logic [EntryW-1:0] read_entry;

  // a memory read held off by memory stays the only requester until it is accepted, so the arbiter
  // moves on past it like past any other accepted read
  assign read_request = read_hold_q ? (mem_read_i & read_held_q) : mem_read_i;

  alq_arb_rr #(
      .N(Trackers)
  ) u_read_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(read_request),
      .grant_o  (read_pick_o),
      .accept_i (mem_bank_rd_ready_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hold_q <= 1'b0;
      read_held_q <= '0;
    end else begin
      read_hold_q <= bank_mem_rd_valid_o && !mem_bank_rd_ready_i;
      read_held_q <= read_pick_o;
    end
  end

  always_comb begin
    read_entry = '0;
    bank_mem_rd_o = '0;
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      if (read_pick_o[entry]) begin
        read_entry = read_entry | EntryW'(entry);
        bank_mem_rd_o.line = line_i[entry];
      end
    end
    bank_mem_rd_o.entry = read_entry;
  end

  assign bank_mem_rd_valid_o = mem_read_i != '0;

endmodule
