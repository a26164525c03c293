module alq_maint_chk
  import alq_pkg::*;
#(
    parameter int unsigned Banks = NumBanks,
    parameter int unsigned LaneDepth = 8,
    localparam int unsigned PendingW = $clog2(LaneDepth + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic ctrl_maint_start_i,
    input logic maint_ctrl_busy_o,
    input logic maint_ctrl_done_o,
    input logic [Banks-1:0][NumPipes-1:0] maint_bank_valid_o,
    input logic [Banks-1:0][NumPipes-1:0] bank_maint_take_i,
    input logic [Banks-1:0][NumPipes-1:0] bank_maint_rsp_valid_i,
    input logic [Banks-1:0] maint_bank_drain_o
);

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  // command
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!armed) ctrl_maint_start_i |-> !maint_ctrl_busy_o);

  start_sets_busy :
  assert property (@(posedge clk_i) disable iff (!armed) ctrl_maint_start_i |=> maint_ctrl_busy_o);

  done_ends_busy :
  assert property (@(posedge clk_i) disable iff (!armed)
      maint_ctrl_done_o |-> maint_ctrl_busy_o ##1 !maint_ctrl_busy_o);

  done_with_lanes_quiet :
  assert property (@(posedge clk_i) disable iff (!armed)
      maint_ctrl_done_o |-> maint_bank_valid_o == '0 && bank_maint_rsp_valid_i == '0);

  drain_with_lanes_quiet :
  assert property (@(posedge clk_i) disable iff (!armed)
      maint_bank_drain_o != '0 |-> maint_ctrl_busy_o && maint_bank_valid_o == '0
      && bank_maint_rsp_valid_i == '0 && !maint_ctrl_done_o);

  // lanes: a take is offered, no lane holds more than its depth, and every result answers a
  // take at least six cycles old, after a cycle in the bank's queue and five in the pipe
  localparam int unsigned ResultDelay = 6;

  logic [Banks-1:0][NumPipes-1:0][PendingW-1:0] pending_q;
  logic [Banks-1:0][NumPipes-1:0][PendingW-1:0] pending_old_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
      logic take;
      logic result;
      logic [ResultDelay-1:0] take_history_q;

      assign take   = bank_maint_take_i[bank][pipe];
      assign result = bank_maint_rsp_valid_i[bank][pipe];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          take_history_q <= '0;
          pending_q[bank][pipe] <= '0;
          pending_old_q[bank][pipe] <= '0;
        end else begin
          take_history_q <= {take_history_q[ResultDelay-2:0], take};
          pending_q[bank][pipe] <= pending_q[bank][pipe] + PendingW'(take) - PendingW'(result);
          pending_old_q[bank][pipe] <= pending_old_q[bank][pipe]
              + PendingW'(take_history_q[ResultDelay-2]) - PendingW'(result);
        end
      end

      valid_only_when_busy :
      assert property (@(posedge clk_i) disable iff (!armed)
          maint_bank_valid_o[bank][pipe] |-> maint_ctrl_busy_o);

      take_when_valid :
      assert property (@(posedge clk_i) disable iff (!armed)
          take |-> maint_bank_valid_o[bank][pipe]);

      lane_within_depth :
      assert property (@(posedge clk_i) disable iff (!armed)
          32'(pending_q[bank][pipe]) <= LaneDepth);

      result_after_take :
      assert property (@(posedge clk_i) disable iff (!armed)
          result |-> pending_old_q[bank][pipe] != '0);
    end
  end

  every_take_answered :
  assert property (@(posedge clk_i) disable iff (!armed) maint_ctrl_done_o |-> pending_q == '0);

endmodule

bind alq_maint alq_maint_chk #(
    .Banks    (Banks),
    .LaneDepth(LaneDepth)
) u_alq_maint_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ctrl_maint_start_i(ctrl_maint_start_i),
    .maint_ctrl_busy_o(maint_ctrl_busy_o),
    .maint_ctrl_done_o(maint_ctrl_done_o),
    .maint_bank_valid_o(maint_bank_valid_o),
    .bank_maint_take_i(bank_maint_take_i),
    .bank_maint_rsp_valid_i(bank_maint_rsp_valid_i),
    .maint_bank_drain_o(maint_bank_drain_o)
);
