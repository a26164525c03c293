module alq_subbank_chk
  import alq_pkg::*;
#(
    parameter  int unsigned Depth      = SubbankQueueDepth,
    parameter  int unsigned ScrubDepth = 4,
    localparam int unsigned PtrW       = $clog2(Depth),
    localparam int unsigned ScrubPtrW  = $clog2(ScrubDepth)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push,
    input logic pop,
    input logic [Depth-1:0] queue_valid_q,
    input logic [PtrW-1:0] tail_q,
    input logic issue_valid_o,
    input logic start_i,
    input logic active_q,
    input logic sram_req,
    input logic sram_write,
    input logic credit_o,
    input logic scrub_push,
    input logic [ScrubDepth-1:0] scrub_pending_q,
    input logic [ScrubPtrW-1:0] scrub_tail_q
);

  logic checking;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(checking)
  );

  // the pipe holds one credit per entry, so a push always finds a free slot
  queue_never_overflows :
  assert property (@(posedge clk_i) disable iff (!checking) push |-> !queue_valid_q[tail_q]);

  // a lost write-back would leave a latent error behind
  scrub_never_overflows :
  assert property (@(posedge clk_i) disable iff (!checking)
      scrub_push |-> !scrub_pending_q[scrub_tail_q]);

  start_only_when_offered :
  assert property (@(posedge clk_i) disable iff (!checking) start_i |-> issue_valid_o);

  no_start_while_running :
  assert property (@(posedge clk_i) disable iff (!checking) start_i |-> !active_q);

  credit_follows_pop :
  assert property (@(posedge clk_i) disable iff (!checking) pop |=> credit_o);

  no_credit_without_pop :
  assert property (@(posedge clk_i) disable iff (!checking) !pop |=> !credit_o);

  write_only_inside_command :
  assert property (@(posedge clk_i) disable iff (!checking) sram_req && sram_write |-> active_q);

endmodule

bind alq_subbank alq_subbank_chk #(
    .Depth     (Depth),
    .ScrubDepth(ScrubDepth)
) u_alq_subbank_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push(push),
    .pop(pop),
    .queue_valid_q(queue_valid_q),
    .tail_q(tail_q),
    .issue_valid_o(issue_valid_o),
    .start_i(start_i),
    .active_q(active_q),
    .sram_req(sram_req),
    .sram_write(sram_write),
    .credit_o(credit_o),
    .scrub_push(scrub_push),
    .scrub_pending_q(scrub_pending_q),
    .scrub_tail_q(scrub_tail_q)
);
