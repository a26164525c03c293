module alq_io_write_chk
  import alq_pkg::*;
  import alq_io_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [IoTags-1:0] free_q,
    input logic [IoTags-1:0] sent_q,
    input logic [IoTags-1:0] ready_q,
    input logic [IoTags-1:0] issued_q,

    input logic       wr_req_valid_o,
    input logic       wr_req_pop_i,
    input logic       w_fire,
    input logic       line_record,
    input logic       issue,
    input txn_t       issue_tag,
    input logic       data_rvalid,
    input logic       commit_accept,
    input logic       head_load,
    input logic       commit_done,
    input txn_t       commit_head_tag,
    input logic       commit_head_beat,
    input logic [2:0] commit_count,

    input logic       [NumBanks-1:0] bank_io_ready_valid_i,
    input io_ready_t  [NumBanks-1:0] bank_io_ready_i,
    input logic       [NumBanks-1:0] io_bank_commit_valid_o,
    input io_commit_t                io_bank_commit_o,
    input logic       [NumBanks-1:0] bank_io_commit_ready_i,
    input logic                      b_push,
    input logic                      b_space
);

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  // tag states: a sent line is held, and an issued line is sent
  a_sent_held :
  assert property (@(posedge clk_i) disable iff (!armed) (sent_q & free_q) == '0);
  a_issued_sent :
  assert property (@(posedge clk_i) disable iff (!armed) (issued_q & ~sent_q) == '0);

  // requests and readies
  a_pop_shown :
  assert property (@(posedge clk_i) disable iff (!armed) wr_req_pop_i |-> wr_req_valid_o);
  a_assembly_room :
  assert property (@(posedge clk_i) disable iff (!armed) line_record |-> w_fire);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    a_ready_sent :
    assert property (@(posedge clk_i) disable iff (!armed)
        bank_io_ready_valid_i[bank] |-> sent_q[bank_io_ready_i[bank].txn]);
    a_commit_stable :
    assert property (@(posedge clk_i) disable iff (!armed)
        io_bank_commit_valid_o[bank] && !bank_io_commit_ready_i[bank]
        |=> io_bank_commit_valid_o[bank] && $stable(
        io_bank_commit_o
    ));
  end

  // a line is issued once, after its ready, and commits beat 0 then 1
  a_issue_ready :
  assert property (@(posedge clk_i) disable iff (!armed)
      issue |-> sent_q[issue_tag] && ready_q[issue_tag] && !issued_q[issue_tag]);
  a_commit_issued :
  assert property (@(posedge clk_i) disable iff (!armed)
      commit_accept |-> sent_q[commit_head_tag] && issued_q[commit_head_tag]);
  logic commit_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_open_q <= 1'b0;
    end else if (commit_accept) begin
      commit_open_q <= !commit_head_beat;
    end
  end

  a_commit_beats :
  assert property (@(posedge clk_i) disable iff (!armed)
      commit_accept |-> commit_head_beat == commit_open_q);
  a_commit_done :
  assert property (@(posedge clk_i) disable iff (!armed)
      commit_done == (commit_accept && commit_head_beat));
  a_commit_fifo_room :
  assert property (@(posedge clk_i) disable iff (!armed)
      data_rvalid |-> commit_count < 3'd4 || head_load);
  a_b_room :
  assert property (@(posedge clk_i) disable iff (!armed) b_push |-> b_space);

endmodule

bind alq_io_write alq_io_write_chk u_alq_io_write_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .free_q                (free_q),
    .sent_q                (sent_q),
    .ready_q               (ready_q),
    .issued_q              (issued_q),
    .wr_req_valid_o        (wr_req_valid_o),
    .wr_req_pop_i          (wr_req_pop_i),
    .w_fire                (w_fire),
    .line_record           (line_record),
    .issue                 (issue),
    .issue_tag             (issue_tag),
    .data_rvalid           (data_rvalid),
    .commit_accept         (commit_accept),
    .head_load             (head_load),
    .commit_done           (commit_done),
    .commit_head_tag       (head.tag),
    .commit_head_beat      (head.commit.beat),
    .commit_count          (commit_count),
    .bank_io_ready_valid_i (bank_io_ready_valid_i),
    .bank_io_ready_i       (bank_io_ready_i),
    .io_bank_commit_valid_o(io_bank_commit_valid_o),
    .io_bank_commit_o      (io_bank_commit_o),
    .bank_io_commit_ready_i(bank_io_commit_ready_i),
    .b_push                (b_push),
    .b_space               (b_space)
);
