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
    input logic init_done_i,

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
  logic [Sources-1:0] intake_valid;
  bank_req_t [Sources-1:0] intake_req;
  logic [Sources-1:0] intake_pop;

  // Requests are taken from the queue heads into an intake fifo per source, so
  // that the choice below starts from flops and the ingress pop does not wait
  // for it. Atomic operands are copied into an operand slot there.
  alq_bank_intake #(
      .Ports   (Ports),
      .AmoSlots(ReplayDepth)
  ) u_intake (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .init_done_i              (init_done_i),
      .ing_bank_req_valid_i     (ing_bank_req_valid_i),
      .ing_bank_req_i           (ing_bank_req_i),
      .bank_ing_req_pop_o       (bank_ing_req_pop_o),
      .ing_bank_amo_i           (ing_bank_amo_i),
      .intake_arb_valid_o       (intake_valid),
      .intake_arb_req_o         (intake_req),
      .arb_intake_pop_i         (intake_pop),
      .pipe_intake_amo_slot_i   (pipe_arb_amo_slot_i),
      .intake_pipe_amo_o        (arb_pipe_amo_o),
      .pipe_intake_amo_release_i(pipe_arb_amo_release_i)
  );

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
      request[source]   = intake_valid[source] && room;
      candidate[source] = intake_req[source];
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

  assign arb_pipe_valid_o = request != '0;
  assign intake_pop = pipe_arb_take_i ? grant[Sources-1:0] : '0;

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
