module alq_data_pipe_chk
  import alq_pkg::*;
  import alq_data_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SubbanksPerPipe-1:0] sb_start,
    input logic lane_push,
    input logic lane_push_ready,
    input logic fill_push,
    input logic fill_push_ready,
    input logic meta_valid,
    input row_kind_e meta_kind,
    input logic [LocalW-1:0] meta_index,
    input logic [SubbanksPerPipe-1:0] sb_rvalid,
    input logic lane_valid_o,
    input logic lane_ready_i,
    input bank_dat_t lane_o,
    input logic fill_valid_o,
    input logic fill_ready_i,
    input fill_beat_t fill_o,
    input logic operand_push,
    input logic operand_pop,
    input logic [OperandSlots-1:0] operand_busy_q,
    input logic [OperandSlotW-1:0] operand_pop_slot
);

  logic checking;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(checking)
  );

  one_start_a_cycle :
  assert property (@(posedge clk_i) disable iff (!checking) $onehot0(sb_start));

  // space was reserved when the command started
  lane_push_has_room :
  assert property (@(posedge clk_i) disable iff (!checking) lane_push |-> lane_push_ready);

  fill_push_has_room :
  assert property (@(posedge clk_i) disable iff (!checking) fill_push |-> fill_push_ready);

  array_row_arrives_on_time :
  assert property (@(posedge clk_i) disable iff (!checking) meta_valid && is_read_kind(
      meta_kind
  ) |-> sb_rvalid[meta_index]);

  lane_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!checking)
      lane_valid_o && !lane_ready_i |=> lane_valid_o && $stable(
      lane_o
  ));

  fill_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!checking)
      fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(
      fill_o
  ));

  // P3 sends an atomic only with an operand credit, and every atomic takes its own slot back
  operand_slot_free_on_push :
  assert property (@(posedge clk_i) disable iff (!checking) operand_push |-> operand_busy_q != '1);

  operand_slot_busy_on_pop :
  assert property (@(posedge clk_i) disable iff (!checking)
      operand_pop |-> operand_busy_q[operand_pop_slot]);

  // beat 1 of a grant follows its beat 0 on the same lane
  logic expect_second_q;
  msg_id_t first_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_second_q <= 1'b0;
    end else if (lane_valid_o && lane_ready_i) begin
      expect_second_q <= !lane_o.msg.beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_valid_o && lane_ready_i) begin
      first_id_q <= lane_o.msg.id;
    end
  end

  lane_beats_in_order :
  assert property (@(posedge clk_i) disable iff (!checking)
      lane_valid_o && lane_ready_i |-> lane_o.msg.beat == expect_second_q);

  lane_beats_of_one_grant :
  assert property (@(posedge clk_i) disable iff (!checking)
      lane_valid_o && lane_ready_i && expect_second_q |-> lane_o.msg.id == first_id_q);

endmodule

bind alq_data_pipe alq_data_pipe_chk u_alq_data_pipe_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .sb_start(sb_start),
    .lane_push(lane_push),
    .lane_push_ready(lane_push_ready),
    .fill_push(fill_push),
    .fill_push_ready(fill_push_ready),
    .meta_valid(meta_valid),
    .meta_kind(meta.kind),
    .meta_index(meta.local_index),
    .sb_rvalid(sb_rvalid),
    .lane_valid_o(lane_valid_o),
    .lane_ready_i(lane_ready_i),
    .lane_o(lane_o),
    .fill_valid_o(fill_valid_o),
    .fill_ready_i(fill_ready_i),
    .fill_o(fill_o),
    .operand_push(operand_push),
    .operand_pop(operand_pop),
    .operand_busy_q(operand_busy_q),
    .operand_pop_slot(operand_pop_slot)
);
