module alq_bank_pipe_chk
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ways = NumWays,
    parameter int unsigned Trackers = NumTrackers
) (
    input logic clk_i,
    input logic rst_ni,
    input logic state_write,
    input dir_entry_t [Ways-1:0] write_dir,
    input logic [NumSubbanks-1:0][2:0] credit_q,
    input logic pipe_data_cmd_valid_o,
    input logic p3_credit_ok,
    input logic tag_write_q,
    input logic issue_valid,
    input logic p3_valid_q,
    input logic pipe_arb_replay_valid_o,
    input logic pipe_trk_take_o,
    input logic trk_pipe_valid_i,
    input logic pipe_arb_take_o,
    input logic arb_pipe_valid_i,
    input logic maint_head_valid,
    input logic maint_pop,
    input logic [Trackers-1:0] p3_tail_match_q,
    input logic p3_tail_release_q,
    input logic [Trackers-1:0] trk_release_i,
    input logic drain_start,
    input logic [DrainCountW-1:0] drain_count,
    input logic [SubbankW-1:0] p3_subbank,
    input logic [NumSubbanks-1:0] data_pipe_credit_i
);

  logic armed;
  logic idle;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  assign idle = !armed;

  logic bad_entry;

  // an owner is the only sharer, and an invalid way has no holder
  always_comb begin
    bad_entry = 1'b0;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (write_dir[way].owner_valid
          && write_dir[way].sharers != (port_vec_t'(1) << write_dir[way].owner)) begin
        bad_entry = 1'b1;
      end
      if (!write_dir[way].valid
          && (write_dir[way].sharers != '0 || write_dir[way].owner_valid)) begin
        bad_entry = 1'b1;
      end
    end
  end

  owner_is_only_sharer :
  assert property (@(posedge clk_i) disable iff (idle) state_write |-> !bad_entry);

  credit_in_range :
  assert property (@(posedge clk_i) disable iff (idle)
      credit_q[0] <= 3'(SubbankQueueDepth) && credit_q[1] <= 3'(SubbankQueueDepth)
      && credit_q[2] <= 3'(SubbankQueueDepth) && credit_q[3] <= 3'(SubbankQueueDepth)
      && credit_q[4] <= 3'(SubbankQueueDepth) && credit_q[5] <= 3'(SubbankQueueDepth)
      && credit_q[6] <= 3'(SubbankQueueDepth) && credit_q[7] <= 3'(SubbankQueueDepth));

  command_holds_credit :
  assert property (@(posedge clk_i) disable iff (idle) pipe_data_cmd_valid_o |-> p3_credit_ok);

  tag_write_slot_empty :
  assert property (@(posedge clk_i) disable iff (idle) tag_write_q |-> !issue_valid);

  replay_from_p3 :
  assert property (@(posedge clk_i) disable iff (idle) pipe_arb_replay_valid_o |-> p3_valid_q);

  completion_first :
  assert property (@(posedge clk_i) disable iff (idle) pipe_trk_take_o |-> trk_pipe_valid_i);

  // line operations from the queue's head and new requests in turn, each issue passing the
  // turn to the other source while it waits
  request_then_operation :
  assert property (@(posedge clk_i) disable iff (idle)
      pipe_arb_take_o && maint_head_valid |=> !pipe_arb_take_o);

  operation_then_request :
  assert property (@(posedge clk_i) disable iff (idle)
      maint_pop |=> !maint_pop || !arb_pipe_valid_i);

  operation_from_head :
  assert property (@(posedge clk_i) disable iff (idle) maint_pop |-> maint_head_valid);

  // the tail's release is picked by this match, so a line has one tail at most
  one_tail_per_line :
  assert property (@(posedge clk_i) disable iff (idle) p3_valid_q |-> $onehot0(p3_tail_match_q));

  // the release taken at P2 is the one the tracker shows at P3
  tail_release_known_ahead :
  assert property (@(posedge clk_i) disable iff (idle)
      p3_valid_q |-> p3_tail_release_q == ((p3_tail_match_q & trk_release_i) != '0));

  // a drain waits for no more credits than its sub-bank has commands queued after this cycle
  logic [3:0] queued_after;

  assign queued_after = 4'(SubbankQueueDepth) - 4'(credit_q[p3_subbank])
      - 4'(data_pipe_credit_i[p3_subbank]) + 4'(pipe_data_cmd_valid_o);

  drain_within_queue :
  assert property (@(posedge clk_i) disable iff (idle)
      drain_start |-> 4'(drain_count) <= queued_after);

endmodule

bind alq_bank_pipe alq_bank_pipe_chk #(
    .Ways    (Ways),
    .Trackers(Trackers)
) u_alq_bank_pipe_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .state_write            (state_write),
    .write_dir              (state_write_row.dir),
    .credit_q               (credit_q),
    .pipe_data_cmd_valid_o  (pipe_data_cmd_valid_o),
    .p3_credit_ok           (p3_credit_ok),
    .tag_write_q            (tag_write_q),
    .issue_valid            (issue_valid),
    .p3_valid_q             (p3_valid_q),
    .pipe_arb_replay_valid_o(pipe_arb_replay_valid_o),
    .pipe_trk_take_o        (pipe_trk_take_o),
    .trk_pipe_valid_i       (trk_pipe_valid_i),
    .pipe_arb_take_o        (pipe_arb_take_o),
    .arb_pipe_valid_i       (arb_pipe_valid_i),
    .maint_head_valid       (maint_head_valid),
    .maint_pop              (maint_pop),
    .p3_tail_match_q        (p3_tail_match_q),
    .p3_tail_release_q      (p3_tail_release_q),
    .trk_release_i          (trk_release_i),
    .drain_start            (pipe_trk_cmd_o.valid && pipe_trk_cmd_o.release_line),
    .drain_count            (pipe_trk_cmd_o.drain_count),
    .p3_subbank             (p3_subbank),
    .data_pipe_credit_i     (data_pipe_credit_i)
);
