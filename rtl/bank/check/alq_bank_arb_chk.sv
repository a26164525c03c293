module alq_bank_arb_chk
  import alq_pkg::*;
#(
    parameter int unsigned Sources = 10,
    parameter int unsigned ReplayDepth = 8,
    localparam int unsigned Candidates = Sources + ReplayDepth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Sources-1:0] ing_bank_req_valid_i,
    input logic [Sources-1:0] bank_ing_req_pop_o,
    input logic pipe_arb_replay_valid_i,
    input logic [ReplayDepth-1:0] replay_free,
    input logic [Candidates-1:0] request,
    input age_t [Candidates-1:0] age,
    input logic [Candidates-1:0] grant,
    input logic arb_pipe_valid_o,
    input logic pipe_arb_take_i
);

  logic armed;
  logic idle;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  assign idle = !armed;

  replay_never_overflows :
  assert property (@(posedge clk_i) disable iff (idle)
      pipe_arb_replay_valid_i |-> replay_free != '0);

  pop_only_a_valid_head :
  assert property (@(posedge clk_i) disable iff (idle)
      (bank_ing_req_pop_o & ~ing_bank_req_valid_i) == '0);

  one_grant :
  assert property (@(posedge clk_i) disable iff (idle) $onehot0(grant));

  grant_when_valid :
  assert property (@(posedge clk_i) disable iff (idle) arb_pipe_valid_o |-> $onehot(grant));

  take_only_when_valid :
  assert property (@(posedge clk_i) disable iff (idle) pipe_arb_take_i |-> arb_pipe_valid_o);

  // no requesting candidate is strictly older than the one granted
  for (genvar first = 0; first < Candidates; first++) begin : g_first
    for (genvar second = 0; second < Candidates; second++) begin : g_second
      if (first != second) begin : g_pair
        age_t ahead;
        assign ahead = age[first] - age[second];
        grant_oldest :
        assert property (@(posedge clk_i) disable iff (idle)
            grant[first] && request[second] |-> ahead == '0 || ahead[AgeW-1]);
      end
    end
  end

endmodule

bind alq_bank_arb alq_bank_arb_chk #(
    .Sources    (Sources),
    .ReplayDepth(ReplayDepth)
) u_alq_bank_arb_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .ing_bank_req_valid_i   (ing_bank_req_valid_i),
    .bank_ing_req_pop_o     (bank_ing_req_pop_o),
    .pipe_arb_replay_valid_i(pipe_arb_replay_valid_i),
    .replay_free            (replay_free),
    .request                (request),
    .age                    (age),
    .grant                  (grant),
    .arb_pipe_valid_o       (arb_pipe_valid_o),
    .pipe_arb_take_i        (pipe_arb_take_i)
);
