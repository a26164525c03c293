module alq_bank_arb
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned ReplayDepth = 8,
    localparam int unsigned Sources = Ports + 2,
    localparam int unsigned Candidates = Sources + ReplayDepth,
    localparam int unsigned ReplayCountW = $clog2(ReplayDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // queue heads of this pipe
    input logic [Sources-1:0] ing_bank_req_valid_i,
    input bank_req_t [Sources-1:0] ing_bank_req_i,
    output logic [Sources-1:0] bank_ing_req_pop_o,

    // replays from P3
    input logic pipe_arb_replay_valid_i,
    input replay_t pipe_arb_replay_i,
    input wait_vec_t wait_events_i,
    input wait_vec_t wait_recent_i,
    input logic [2:0] pipe_request_count_i,

    output logic arb_pipe_valid_o,
    output bank_req_t arb_pipe_req_o,
    input logic pipe_arb_take_i
);

  logic [ReplayDepth-1:0] replay_valid_q;
  logic [ReplayDepth-1:0] replay_seen_q;
  replay_t [ReplayDepth-1:0] replay_q;
  logic [ReplayDepth-1:0] replay_free;
  logic [ReplayDepth-1:0] replay_insert;
  logic [ReplayCountW-1:0] replay_count;
  logic room;
  logic [Candidates-1:0] request;
  age_t [Candidates-1:0] age;
  bank_req_t [Candidates-1:0] candidate;
  logic [Candidates-1:0] grant;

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

  // a new request is issued only while every request in flight could still be replayed
  assign room = (32'(replay_count) + 32'(pipe_request_count_i)) < ReplayDepth;

  // candidates
  always_comb begin
    for (int unsigned source = 0; source < Sources; source++) begin
      request[source]   = ing_bank_req_valid_i[source] && room;
      candidate[source] = ing_bank_req_i[source];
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

  // age matrix over the candidates. A row is set from the ages in the cycle a
  // head first shows or a replay enters its slot, so the grant compares no
  // ages. A head in its first cycle is younger than every other candidate.
  logic [Sources-1:0] head_known_q;
  logic [Sources-1:0] head_fresh;
  logic [Candidates-1:0] age_set;
  logic [Candidates-1:0] age_pending;
  age_t [Candidates-1:0] age_next;
  logic [Candidates-1:0][Candidates-1:0] age_older;
  logic [0:0][Candidates-1:0] age_grant;

  assign head_fresh = ing_bank_req_valid_i & ~head_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_known_q <= '0;
    end else begin
      head_known_q <= ing_bank_req_valid_i & ~bank_ing_req_pop_o;
    end
  end

  always_comb begin
    for (int unsigned source = 0; source < Sources; source++) begin
      age_next[source] = age[source];
    end
    for (int unsigned slot = 0; slot < ReplayDepth; slot++) begin
      age_next[Sources+slot] = replay_insert[slot] ? pipe_arb_replay_i.req.age : age[Sources+slot];
    end
    age_set = {replay_insert, head_fresh};
    age_pending = {{ReplayDepth{1'b0}}, head_fresh};
  end

  // ages compared modulo 2^16, lower index on a tie, one subtract per pair
  always_comb begin
    logic [AgeW-1:0] difference;
    age_older = '0;
    for (int unsigned first = 0; first < Candidates; first++) begin
      for (int unsigned second = first + 1; second < Candidates; second++) begin
        difference = age_next[second] - age_next[first];
        age_older[first][second] = !difference[AgeW-1];
        age_older[second][first] = difference[AgeW-1];
      end
    end
  end

  alq_arb_age #(
      .N     (Candidates),
      .GRANTS(1)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .age_set_i    (age_set),
      .age_older_i  (age_older),
      .age_pending_i(age_pending),
      .request_i    (request),
      .grant_o      (age_grant)
  );

  assign grant = age_grant[0];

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

  // replay slots
  for (genvar slot = 0; slot < ReplayDepth; slot++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        replay_valid_q[slot] <= 1'b0;
        replay_seen_q[slot]  <= 1'b0;
      end else if (replay_insert[slot]) begin
        replay_valid_q[slot] <= 1'b1;
        replay_seen_q[slot]  <= wait_recent_i[pipe_arb_replay_i.wait_on];
      end else begin
        if (pipe_arb_take_i && grant[Sources+slot]) begin
          replay_valid_q[slot] <= 1'b0;
        end
        if (wait_events_i[replay_q[slot].wait_on]) begin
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
