module alq_tracker_offer
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter  int unsigned Trackers   = NumTrackers,
    localparam int unsigned FreeCountW = $clog2(Trackers + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input trk_cmd_t [NumPipes-1:0] pipe_trk_cmd_i,
    input logic [Trackers-1:0] valid_i,

    output logic [NumPipes-1:0] trk_alloc_valid_o,
    output logic [NumPipes-1:0][EntryW-1:0] trk_alloc_entry_o,
    output logic [FreeCountW-1:0] trk_free_count_o
);

  logic [Trackers-1:0] free_now;
  logic [NumPipes-1:0] alloc_taken;
  logic [3:0][Trackers-1:0] free_left;
  logic [3:0][Trackers-1:0] lowest_free;
  logic [3:0][Trackers-1:0] highest_free;
  logic [1:0] offer_case;
  logic [Trackers-1:0] next_lowest;
  logic [Trackers-1:0] next_highest;
  logic [FreeCountW-1:0] free_count;
  logic last_free_turn_q;
  logic [NumPipes-1:0] offer_valid_q;
  logic [NumPipes-1:0][Trackers-1:0] offer_q;
  logic [FreeCountW-1:0] free_count_q;

  // Free entries are offered from registers, lowest to pipe 0 and highest to pipe 1. The offer
  // for the next cycle is taken from this cycle's free entries less those the pipes allocate
  // now, so an entry freed now is first offered two cycles later.
  always_comb begin
    free_now = ~valid_i;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      alloc_taken[pipe] = pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].alloc;
    end
    for (int unsigned taken = 0; taken < 4; taken++) begin
      free_left[taken] = free_now;
      if (taken[0]) begin
        free_left[taken] = free_left[taken] & ~offer_q[0];
      end
      if (taken[1]) begin
        free_left[taken] = free_left[taken] & ~offer_q[1];
      end
    end
  end

  for (genvar taken = 0; taken < 4; taken++) begin : g_free_case
    always_comb begin
      lowest_free[taken]  = '0;
      highest_free[taken] = '0;
      for (int entry = Trackers - 1; entry >= 0; entry--) begin
        if (free_left[taken][entry]) begin
          lowest_free[taken] = '0;
          lowest_free[taken][entry] = 1'b1;
        end
      end
      for (int entry = 0; entry < Trackers; entry++) begin
        if (free_left[taken][entry]) begin
          highest_free[taken] = '0;
          highest_free[taken][entry] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    free_count = '0;
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      free_count = free_count + FreeCountW'(free_now[entry]);
    end
  end

  // the last free entry goes to the pipes in turn, to avoid leaving it unused while one pipe
  // has nothing to allocate and the other replays for want of a tracker
  assign offer_case   = {alloc_taken[1] && offer_valid_q[1], alloc_taken[0] && offer_valid_q[0]};
  assign next_lowest  = lowest_free[offer_case];
  assign next_highest = highest_free[offer_case];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_free_turn_q <= 1'b0;
      offer_valid_q <= '0;
      offer_q <= '0;
      free_count_q <= '0;
    end else begin
      last_free_turn_q <= !last_free_turn_q;
      offer_valid_q[0] <= next_lowest != '0 && (next_highest != next_lowest || last_free_turn_q);
      offer_valid_q[1] <= next_highest != '0 && (next_highest != next_lowest || !last_free_turn_q);
      offer_q[0] <= next_lowest;
      offer_q[1] <= next_highest;
      free_count_q <= free_count - FreeCountW'(offer_case[0]) - FreeCountW'(offer_case[1]);
    end
  end

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_offer
    always_comb begin
      trk_alloc_entry_o[pipe] = '0;
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (offer_q[pipe][entry]) begin
          trk_alloc_entry_o[pipe] = trk_alloc_entry_o[pipe] | EntryW'(entry);
        end
      end
    end
  end

  assign trk_alloc_valid_o = offer_valid_q;
  assign trk_free_count_o  = free_count_q;

endmodule
