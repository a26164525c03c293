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

  logic [Trackers-1:0] read_grant;
  logic offer_free;
  logic offer_load;
  mem_rd_req_t offer_next;
  logic offer_valid_q;
  mem_rd_req_t offer_q;

  // the offer register takes the next read when it is empty or its read is accepted
  assign offer_free = !offer_valid_q || mem_bank_rd_ready_i;
  assign offer_load = offer_free && mem_read_i != '0;

  alq_arb_rr #(
      .N(Trackers)
  ) u_read_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(mem_read_i),
      .grant_o  (read_grant),
      .accept_i (offer_free)
  );

  always_comb begin
    offer_next = '0;
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      offer_next.entry = offer_next.entry | (EntryW'(entry) & {EntryW{read_grant[entry]}});
      offer_next.line = offer_next.line |
          (line_i[entry] & {$bits(line_addr_t) {read_grant[entry]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
    end else if (offer_free) begin
      offer_valid_q <= mem_read_i != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (offer_load) begin
      offer_q <= offer_next;
    end
  end

  assign read_pick_o = offer_free ? read_grant : '0;
  assign bank_mem_rd_valid_o = offer_valid_q;
  assign bank_mem_rd_o = offer_q;

endmodule
