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
    input logic [Candidates-1:0] grant,
    input logic arb_pipe_valid_o,
    input logic pipe_arb_take_i,
    input logic amo_take,
    input logic [ReplayDepth-1:0] amo_busy_q,
    input logic [AmoSlotW-1:0] pipe_arb_amo_slot_i,
    input logic pipe_arb_amo_release_i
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

  amo_slot_on_take :
  assert property (@(posedge clk_i) disable iff (idle) amo_take |-> amo_busy_q != '1);

  amo_release_busy :
  assert property (@(posedge clk_i) disable iff (idle)
      pipe_arb_amo_release_i |-> amo_busy_q[pipe_arb_amo_slot_i]);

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
    .grant                  (grant),
    .arb_pipe_valid_o       (arb_pipe_valid_o),
    .pipe_arb_take_i        (pipe_arb_take_i),
    .amo_take               (amo_take),
    .amo_busy_q             (amo_busy_q),
    .pipe_arb_amo_slot_i    (pipe_arb_amo_slot_i),
    .pipe_arb_amo_release_i (pipe_arb_amo_release_i)
);
