module alq_bank_chk
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Trackers = NumTrackers,
    parameter int unsigned PipeErrCountW = 4,
    parameter int unsigned PipeErrW = $bits(line_addr_t) + PortW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic bank_init_done_o,
    input logic [Ports-1:0][NumPipes-1:0] ing_bank_req_valid_i,
    input bank_req_t [Ports-1:0][NumPipes-1:0] ing_bank_req_i,
    input logic [Ports+1:0][NumPipes-1:0] bank_ing_req_pop_o,
    input logic [NumPipes-1:0] pipe_data_cmd_valid,
    input darr_cmd_t [NumPipes-1:0] pipe_data_cmd,
    input logic [NumPipes-1:0] pipe_rsp_valid,
    input bank_rsp_t [NumPipes-1:0] pipe_rsp,
    input logic [NumPipes-1:0] rsp_queue_ready,
    input logic [Trackers-1:0] snoop_busy,
    input logic [Trackers-1:0] snoop_back_invalidate,
    input logic [NumPipes-1:0] bank_egr_rsp_valid_o,
    input bank_rsp_t [NumPipes-1:0] bank_egr_rsp_o,
    input logic [NumPipes-1:0] egr_bank_rsp_ready_i,
    input logic [NumPipes-1:0] pipe_io_accept,
    input logic [NumPipes-1:0] maint_bank_valid_i,
    input maint_op_t [NumPipes-1:0] maint_bank_op_i,
    input logic data_ctrl_err_valid,
    input err_report_t data_ctrl_err,
    input logic [NumPipes-1:0] pipe_err_valid,
    input line_addr_t [NumPipes-1:0] pipe_err_line,
    input logic [NumPipes-1:0][PortW-1:0] pipe_err_port,
    input logic [NumPipes-1:0][PipeErrCountW-1:0] pipe_err_count,
    input logic [NumPipes-1:0][PipeErrW-1:0] pipe_err_held,
    input logic [NumPipes-1:0] pipe_err_sent,
    input logic srsp_err_valid,
    input logic err_srsp_take,
    input logic bank_ctrl_err_valid_o,
    input err_report_t bank_ctrl_err_o
);

  logic armed;
  logic idle;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  assign idle = !armed;

  localparam int unsigned IndexW = (Trackers > 1) ? $clog2(Trackers) : 1;

  logic [NumPipes-1:0] early_grant;
  logic [Trackers-1:0] own_snoop;

  // a back-invalidation under the same entry is for the victim line
  assign own_snoop = snoop_busy & ~snoop_back_invalidate;

  // a grant never leaves while a snoop of its transaction is unanswered
  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      early_grant[pipe] = (pipe_data_cmd_valid[pipe] && pipe_data_cmd[pipe].grant_valid
          && own_snoop[pipe_data_cmd[pipe].grant.id[IndexW-1:0]])
          || (pipe_rsp_valid[pipe] && pipe_rsp[pipe].msg.opcode == RspGrantMNoData
              && own_snoop[pipe_rsp[pipe].msg.id[IndexW-1:0]]);
    end
  end

  no_grant_before_snoops_answered :
  assert property (@(posedge clk_i) disable iff (idle) early_grant == '0);

  rsp_queue_never_overflows :
  assert property (@(posedge clk_i) disable iff (idle) (pipe_rsp_valid & ~rsp_queue_ready) == '0);

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_rsp_output
    rsp_held_until_taken :
    assert property (@(posedge clk_i) disable iff (idle)
        bank_egr_rsp_valid_o[pipe] && !egr_bank_rsp_ready_i[pipe] |=> bank_egr_rsp_valid_o[pipe]
        && $stable(
        bank_egr_rsp_o[pipe]
    ));
  end

  nothing_issued_before_init :
  assert property (@(posedge clk_i) disable iff (idle)
      bank_ing_req_pop_o != '0 |-> bank_init_done_o);

  // the i/o port sends a bank no write while another is waiting for its entry
  one_io_write_accepted :
  assert property (@(posedge clk_i) disable iff (idle) $onehot0(pipe_io_accept));

  // a port offers one atomic at a time, because its operands share one bus
  for (genvar port = 0; port < Ports; port++) begin : g_atomic_offer
    logic [NumPipes-1:0] offered;

    for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
      assign offered[pipe] = ing_bank_req_valid_i[port][pipe]
          && ing_bank_req_i[port][pipe].opcode == OpAtomic;
    end

    one_atomic_offered :
    assert property (@(posedge clk_i) disable iff (idle) $onehot0(offered));
  end

  // the maintenance source offers line operations only
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_maint_offer
    maint_offer_is_line_operation :
    assert property (@(posedge clk_i) disable iff (idle)
        maint_bank_valid_i[pipe] |-> maint_bank_op_i[pipe].opcode inside {OpClean, OpInvalidate, OpCleanInval});
  end

  // error reports, one a cycle: the data path, then the pipe queues, then srsp
  localparam logic [PipeErrCountW-1:0] PipeErrCountMax = '1;

  logic [NumPipes-1:0] pipe_err_waiting;

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe_err
    assign pipe_err_waiting[pipe] = pipe_err_count[pipe] != '0;

    // the count of a queue
    pipe_err_refusal_counted :
    assert property (@(posedge clk_i) disable iff (idle)
        pipe_err_valid[pipe] && !pipe_err_sent[pipe] && pipe_err_count[pipe] != PipeErrCountMax
        |=> pipe_err_count[pipe] == $past(
        pipe_err_count[pipe]
    ) + 1'b1);

    pipe_err_count_saturates :
    assert property (@(posedge clk_i) disable iff (idle)
        pipe_err_valid[pipe] && !pipe_err_sent[pipe] && pipe_err_count[pipe] == PipeErrCountMax
        |=> pipe_err_count[pipe] == PipeErrCountMax);

    pipe_err_send_counted :
    assert property (@(posedge clk_i) disable iff (idle)
        pipe_err_sent[pipe] && !pipe_err_valid[pipe]
        |=> pipe_err_count[pipe] == $past(
        pipe_err_count[pipe]
    ) - 1'b1);

    pipe_err_count_kept :
    assert property (@(posedge clk_i) disable iff (idle)
        pipe_err_valid[pipe] == pipe_err_sent[pipe] |=> $stable(
        pipe_err_count[pipe]
    ));

    pipe_err_sent_only_waiting :
    assert property (@(posedge clk_i) disable iff (idle)
        pipe_err_sent[pipe] |-> pipe_err_waiting[pipe]);

    // the held report: the refusal that starts a queue, kept while reports wait behind it
    pipe_err_first_held :
    assert property (@(posedge clk_i) disable iff (idle)
        pipe_err_valid[pipe] && (pipe_err_count[pipe] == '0
            || (pipe_err_count[pipe] == PipeErrCountW'(1) && pipe_err_sent[pipe]))
        |=> pipe_err_held[pipe] == $past(
        {pipe_err_line[pipe], pipe_err_port[pipe]}
    ));

    pipe_err_held_kept :
    assert property (@(posedge clk_i) disable iff (idle)
        pipe_err_count[pipe] > PipeErrCountW'(1) || (pipe_err_waiting[pipe] && !pipe_err_sent[pipe])
        |=> $stable(
        pipe_err_held[pipe]
    ));

    pipe_err_sent_with_held :
    assert property (@(posedge clk_i) disable iff (idle)
        pipe_err_sent[pipe] |-> bank_ctrl_err_valid_o && bank_ctrl_err_o.kind == ErrProtocol
        && {bank_ctrl_err_o.line, bank_ctrl_err_o.word} == pipe_err_held[pipe]
        && bank_ctrl_err_o.syndrome == '0);

    // a waiting report leaves within two cycles without a data path report
    pipe_err_sent_within_two :
    assert property (@(posedge clk_i) disable iff (idle)
        (pipe_err_waiting[pipe] && !data_ctrl_err_valid) ##1 !data_ctrl_err_valid
        |-> pipe_err_sent[pipe] || $past(
        pipe_err_sent[pipe]
    ));

    pipe_err_turn_passes :
    assert property (@(posedge clk_i) disable iff (idle)
        pipe_err_sent[pipe] ##1 (pipe_err_waiting[NumPipes-1-pipe] && !data_ctrl_err_valid)
        |-> pipe_err_sent[NumPipes-1-pipe]);
  end

  one_report_a_cycle :
  assert property (@(posedge clk_i) disable iff (idle) $onehot0(
      {data_ctrl_err_valid, pipe_err_sent, err_srsp_take}
  ));

  report_has_a_source :
  assert property (@(posedge clk_i) disable iff (idle)
      bank_ctrl_err_valid_o |-> data_ctrl_err_valid || pipe_err_sent != '0 || err_srsp_take);

  data_report_sent_in_its_cycle :
  assert property (@(posedge clk_i) disable iff (idle)
      data_ctrl_err_valid |-> bank_ctrl_err_valid_o && bank_ctrl_err_o == data_ctrl_err);

  pipe_report_sent_when_quiet :
  assert property (@(posedge clk_i) disable iff (idle)
      pipe_err_waiting != '0 && !data_ctrl_err_valid |-> pipe_err_sent != '0);

  srsp_taken_without_pipe_report :
  assert property (@(posedge clk_i) disable iff (idle)
      err_srsp_take |-> srsp_err_valid && !data_ctrl_err_valid && pipe_err_waiting == '0);

  srsp_taken_when_nothing_above :
  assert property (@(posedge clk_i) disable iff (idle)
      srsp_err_valid && !data_ctrl_err_valid && pipe_err_waiting == '0 |-> err_srsp_take);

endmodule

bind alq_bank alq_bank_chk #(
    .Ports        (Ports),
    .Trackers     (Trackers),
    .PipeErrCountW(PipeErrCountW),
    .PipeErrW     ($bits(pipe_err_t))
) u_alq_bank_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .bank_init_done_o     (bank_init_done_o),
    .ing_bank_req_valid_i (ing_bank_req_valid_i[Ports-1:0]),
    .ing_bank_req_i       (ing_bank_req_i[Ports-1:0]),
    .bank_ing_req_pop_o   (bank_ing_req_pop_o),
    .pipe_data_cmd_valid  (pipe_data_cmd_valid),
    .pipe_data_cmd        (pipe_data_cmd),
    .pipe_rsp_valid       (pipe_rsp_valid),
    .pipe_rsp             (pipe_rsp),
    .rsp_queue_ready      (rsp_queue_ready),
    .snoop_busy           (u_snoop.busy_q),
    .snoop_back_invalidate(u_snoop.back_invalidate_q),
    .bank_egr_rsp_valid_o (bank_egr_rsp_valid_o),
    .bank_egr_rsp_o       (bank_egr_rsp_o),
    .egr_bank_rsp_ready_i (egr_bank_rsp_ready_i),
    .pipe_io_accept       (pipe_io_accept),
    .maint_bank_valid_i   (maint_bank_valid_i),
    .maint_bank_op_i      (maint_bank_op_i),
    .data_ctrl_err_valid  (data_ctrl_err_valid),
    .data_ctrl_err        (data_ctrl_err),
    .pipe_err_valid       (pipe_err_valid),
    .pipe_err_line        (pipe_err_line),
    .pipe_err_port        (pipe_err_port),
    .pipe_err_count       (pipe_err_count_q),
    .pipe_err_held        (pipe_err_held_q),
    .pipe_err_sent        (pipe_err_sent),
    .srsp_err_valid       (srsp_err_valid),
    .err_srsp_take        (err_srsp_take),
    .bank_ctrl_err_valid_o(bank_ctrl_err_valid_o),
    .bank_ctrl_err_o      (bank_ctrl_err_o)
);
