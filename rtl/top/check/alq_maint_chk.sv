module alq_maint_chk
  import alq_pkg::*;
#(
    parameter int unsigned Banks = NumBanks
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

  // lanes: a take is offered, and every result comes five cycles after its take
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
      valid_only_when_busy :
      assert property (@(posedge clk_i) disable iff (!armed)
          maint_bank_valid_o[bank][pipe] |-> maint_ctrl_busy_o);

      take_when_valid :
      assert property (@(posedge clk_i) disable iff (!armed)
          bank_maint_take_i[bank][pipe] |-> maint_bank_valid_o[bank][pipe]);

      result_after_take :
      assert property (@(posedge clk_i) disable iff (!armed)
          bank_maint_rsp_valid_i[bank][pipe] |-> $past(
          bank_maint_take_i[bank][pipe], 5
      ));

      take_gives_result :
      assert property (@(posedge clk_i) disable iff (!armed)
          bank_maint_take_i[bank][pipe] |-> ##5 bank_maint_rsp_valid_i[bank][pipe]);
    end
  end

endmodule

bind alq_maint alq_maint_chk #(
    .Banks(Banks)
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
