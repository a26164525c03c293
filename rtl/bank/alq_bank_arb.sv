module alq_bank_arb
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned ReplayDepth = 8,
    localparam int unsigned Sources = Ports + 2,
    localparam int unsigned Candidates = Sources + ReplayDepth,
    localparam int unsigned ReplayCountW = $clog2(ReplayDepth + 1),
    localparam int unsigned PipeCounts = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // queue heads of this pipe
    input logic [Sources-1:0] ing_bank_req_valid_i,
    input bank_req_t [Sources-1:0] ing_bank_req_i,
    output logic [Sources-1:0] bank_ing_req_pop_o,
    input amo_value_t [Ports-1:0] ing_bank_amo_i,

    // replays from P3
    input logic pipe_arb_replay_valid_i,
    input replay_t pipe_arb_replay_i,
    input wait_vec_t wait_events_i,
    input wait_vec_t wait_recent_i,
    input logic [2:0] pipe_request_count_i,

    output logic arb_pipe_valid_o,
    output bank_req_t arb_pipe_req_o,
    input logic pipe_arb_take_i,

    // operands of the atomic at P3, and the end of its first pass
    input logic [AmoSlotW-1:0] pipe_arb_amo_slot_i,
    output amo_value_t arb_pipe_amo_o,
    input logic pipe_arb_amo_release_i
);

  logic [ReplayDepth-1:0] replay_valid_q;
  logic [ReplayDepth-1:0] replay_seen_q;
  wait_vec_t wait_events_q;
  wait_vec_t wait_recent_q;
  replay_t [ReplayDepth-1:0] replay_q;
  logic [ReplayDepth-1:0] replay_free;
  logic [ReplayDepth-1:0] replay_insert;
  logic [ReplayCountW-1:0] replay_count;
  logic [PipeCounts-1:0] room_for_count;
  logic room;
  logic [Candidates-1:0] request;
  age_t [Candidates-1:0] age;
  bank_req_t [Candidates-1:0] candidate;
  logic [Candidates-1:0] grant;
  logic [Ports-1:0] source_atomic;
  logic [ReplayDepth-1:0] amo_busy_q;
  amo_value_t [ReplayDepth-1:0] amo_value_q;
  logic [AmoSlotW-1:0] amo_free_slot;
  logic amo_take;
  logic [ReplayDepth-1:0] amo_alloc;
  logic [ReplayDepth-1:0] amo_release;
  amo_value_t amo_offer;

  // replay count and a free slot
  always_comb begin
    replay_count = '0;
    replay_free  = '0;
    for (int unsigned slot = 0; slot < ReplayDepth; slot++) begin
      replay_count = replay_count + ReplayCountW'(replay_valid_q[slot]);
    end
    for (int slot = ReplayDepth - 1; slot >= 0; slot--) begin
      if (!replay_valid_q[slot]) begin
        replay_free = '0;
        replay_free[slot] = 1'b1;
      end
    end
  end

  assign replay_insert = pipe_arb_replay_valid_i ? replay_free : '0;

  // a new request is issued only while every request in flight could still be replayed.
  // the test is decoded from the slots for every count the pipe can report, so the
  // late count only selects it.
  always_comb begin
    for (int unsigned count = 0; count < PipeCounts; count++) begin
      room_for_count[count] = (32'(replay_count) + count) < ReplayDepth;
    end
  end

  assign room = room_for_count[pipe_request_count_i];

  // candidates
  always_comb begin
    for (int unsigned source = 0; source < Sources; source++) begin
      request[source]   = ing_bank_req_valid_i[source] && room;
      candidate[source] = ing_bank_req_i[source];
    end
    for (int unsigned source = 0; source < Ports; source++) begin
      candidate[source].amo_slot = amo_free_slot;
    end
    for (int unsigned slot = 0; slot < ReplayDepth; slot++) begin
      request[Sources+slot] = replay_valid_q[slot]
          && (replay_q[slot].wait_on == WaitNone || replay_seen_q[slot]);
      candidate[Sources+slot] = replay_q[slot].req;
    end
    for (int unsigned index = 0; index < Candidates; index++) begin
      age[index] = candidate[index].age;
    end
  end

  // oldest first, ages compared modulo 2^16, lower index on a tie, one subtract per pair
  always_comb begin
    logic [AgeW-1:0] difference;
    grant = request;
    for (int unsigned first = 0; first < Candidates; first++) begin
      for (int unsigned second = first + 1; second < Candidates; second++) begin
        difference = age[second] - age[first];
        if (request[second] && difference[AgeW-1]) begin
          grant[first] = 1'b0;
        end
        if (request[first] && !difference[AgeW-1]) begin
          grant[second] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    arb_pipe_req_o = '0;
    for (int unsigned index = 0; index < Candidates; index++) begin
      if (grant[index]) begin
        arb_pipe_req_o = candidate[index];
      end
    end
  end

  assign arb_pipe_valid_o   = request != '0;
  assign bank_ing_req_pop_o = pipe_arb_take_i ? grant[Sources-1:0] : '0;

  // Atomic operands are copied from the port's offer at the grant and kept
  // until the atomic leaves P3 without a replay. Every request in flight can
  // be replayed, so a free slot is always there when an atomic is granted.
  always_comb begin
    amo_free_slot = '0;
    for (int slot = ReplayDepth - 1; slot >= 0; slot--) begin
      if (!amo_busy_q[slot]) begin
        amo_free_slot = AmoSlotW'(slot);
      end
    end
  end

  always_comb begin
    amo_offer = '0;
    for (int unsigned source = 0; source < Ports; source++) begin
      source_atomic[source] = ing_bank_req_i[source].opcode == OpAtomic;
      if (grant[source]) begin
        amo_offer = amo_offer | ing_bank_amo_i[source];
      end
    end
  end

  assign amo_take = pipe_arb_take_i && ((grant[Ports-1:0] & source_atomic) != '0);
  assign amo_alloc = amo_take ? (ReplayDepth'(1) << amo_free_slot) : '0;
  assign amo_release = pipe_arb_amo_release_i ? (ReplayDepth'(1) << pipe_arb_amo_slot_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_busy_q <= '0;
    end else if (amo_take || pipe_arb_amo_release_i) begin
      amo_busy_q <= (amo_busy_q | amo_alloc) & ~amo_release;
    end
  end

  for (genvar slot = 0; slot < ReplayDepth; slot++) begin : g_amo_slot
    always_ff @(posedge clk_i) begin
      if (amo_alloc[slot]) begin
        amo_value_q[slot] <= amo_offer;
      end
    end
  end

  assign arb_pipe_amo_o = amo_value_q[pipe_arb_amo_slot_i];

  // The wake events arrive late in the cycle, so they are registered first. A
  // slot then sees an event a cycle later, and a new slot takes the events up
  // to the cycle before plus the one registered now, which covers the same
  // window one cycle earlier.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_events_q <= '0;
      wait_recent_q <= '0;
    end else begin
      wait_events_q <= wait_events_i;
      wait_recent_q <= wait_recent_i;
    end
  end

  // replay slots
  for (genvar slot = 0; slot < ReplayDepth; slot++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        replay_valid_q[slot] <= 1'b0;
        replay_seen_q[slot]  <= 1'b0;
      end else if (replay_insert[slot]) begin
        replay_valid_q[slot] <= 1'b1;
        replay_seen_q[slot]  <= wait_recent_q[pipe_arb_replay_i.wait_on];
      end else begin
        if (pipe_arb_take_i && grant[Sources+slot]) begin
          replay_valid_q[slot] <= 1'b0;
        end
        if (wait_events_q[replay_q[slot].wait_on]) begin
          replay_seen_q[slot] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (replay_insert[slot]) begin
        replay_q[slot] <= pipe_arb_replay_i;
      end
    end
  end

endmodule
