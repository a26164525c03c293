module alq_prefetch_chk
  import alq_pkg::*;
#(
    parameter int unsigned Streams = 16,
    parameter int unsigned DistanceW = 5,
    localparam int unsigned AheadW = (1 << DistanceW) - 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      [NumBanks-1:0][NumPipes-1:0] pf_bank_req_valid_o,
    input bank_req_t [NumBanks-1:0][NumPipes-1:0] pf_bank_req_o,
    input logic      [NumBanks-1:0][NumPipes-1:0] bank_pf_req_pop_i,

    input logic [Streams-1:0] issue_grant,
    input logic [Streams-1:0] t2_write,
    input logic               pf_ctrl_issued_o,
    input logic               pf_ctrl_dropped_o,

    input logic [Streams-1:0][DistanceW-1:0] ahead_count,
    input logic [Streams-1:0][   AheadW-1:0] placed_q
);

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  // heads, presented as a port ingress presents its queues
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
      a_pop_valid :
      assert property (@(posedge clk_i) disable iff (!armed)
          bank_pf_req_pop_i[bank][pipe] |-> pf_bank_req_valid_o[bank][pipe]);
      a_head_held :
      assert property (@(posedge clk_i) disable iff (!armed)
          pf_bank_req_valid_o[bank][pipe] && !bank_pf_req_pop_i[bank][pipe]
          |=> pf_bank_req_valid_o[bank][pipe] && $stable(
          pf_bank_req_o[bank][pipe]
      ));
      a_head_target :
      assert property (@(posedge clk_i) disable iff (!armed)
          pf_bank_req_valid_o[bank][pipe]
          |-> bank_of(
          pf_bank_req_o[bank][pipe].line
      ) == BankW'(bank) && pf_bank_req_o[bank][pipe].line[2] == 1'(pipe) && pf_bank_req_o[bank][
          pipe].opcode == OpPrefetch && pf_bank_req_o[bank][pipe].src == SrcPrefetch);
    end
  end

  // one stream issues and one is trained per cycle
  a_issue_onehot :
  assert property (@(posedge clk_i) disable iff (!armed) $onehot0(issue_grant));
  a_train_onehot :
  assert property (@(posedge clk_i) disable iff (!armed) $onehot0(t2_write));
  // a placed flag belongs to a prefetch still ahead of its stream
  for (genvar stream = 0; stream < Streams; stream++) begin : g_stream
    a_placed_ahead :
    assert property (@(posedge clk_i) disable iff (!armed)
        (placed_q[stream] >> ahead_count[stream]) == '0);
  end

  a_event_exclusive :
  assert property (@(posedge clk_i) disable iff (!armed) !(pf_ctrl_issued_o && pf_ctrl_dropped_o));

endmodule

bind alq_prefetch alq_prefetch_chk #(
    .Streams  (Streams),
    .DistanceW(DistanceW)
) u_alq_prefetch_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .pf_bank_req_valid_o(pf_bank_req_valid_o),
    .pf_bank_req_o      (pf_bank_req_o),
    .bank_pf_req_pop_i  (bank_pf_req_pop_i),
    .issue_grant        (issue_grant),
    .t2_write           (t2_write),
    .pf_ctrl_issued_o   (pf_ctrl_issued_o),
    .pf_ctrl_dropped_o  (pf_ctrl_dropped_o),
    .ahead_count        (ahead_count),
    .placed_q           (placed_q)
);
