module alq_atomic
  import alq_pkg::*;
  import alq_data_pkg::*;
#(
    parameter int unsigned ResultDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // an atomic command starts in one of the pipe's sub-banks
    input  logic start_i,
    output logic room_o,

    // operation entering the alu, with its row from the ecc stage or the held row
    input logic in_valid_i,
    input logic in_forward_i,
    input darr_cmd_t in_cmd_i,
    input logic [LocalW-1:0] in_index_i,
    input logic [BeatW-1:0] in_data_i,
    input beat_poison_t in_poison_i,
    input logic in_watch_i,

    // held row, and other commands of the pipe that clear it
    output logic held_valid_o,
    output logic [SetW-1:0] held_set_o,
    output logic [WayW-1:0] held_way_o,
    output logic held_beat_o,
    input logic clear_valid_i,
    input logic [SetW-1:0] clear_set_i,
    input logic [WayW-1:0] clear_way_i,

    // row write, which also ends the command in its sub-bank
    output logic done_valid_o,
    output logic [LocalW-1:0] done_index_o,
    output logic done_write_o,
    output logic [RowW-1:0] done_row_o,
    output logic done_watch_o,

    // old value toward the pipe's rsp queue
    output logic rsp_valid_o,
    output bank_rsp_t rsp_o,
    input logic rsp_ready_i,

    // an operation on the forwarded row
    output logic forward_o
);

  localparam int unsigned HalfW = WordW / 2;
  localparam int unsigned WordSelW = $clog2(WordsPerBeat);
  localparam int unsigned CountW = $clog2(ResultDepth + 1);

  typedef struct packed {
    amo_op_e             op;
    logic                size64;
    logic [LineOffW-1:0] offset;
    logic [SetW-1:0]     set;
    logic [WayW-1:0]     way;
    logic [LocalW-1:0]   index;
    logic [PortW-1:0]    dst;
    txn_t                txn;
    logic                watch;
  } op_info_t;

  // held row
  logic held_valid_q;
  logic [SetW-1:0] held_set_q;
  logic [WayW-1:0] held_way_q;
  logic held_beat_q;
  logic [BeatW-1:0] held_data_q;

  // stage 1: word select, low half add, compares
  logic s1_valid_q;
  logic s1_forward_q;
  op_info_t s1_info_q;
  logic [WordW-1:0] s1_operand_q;
  logic [WordW-1:0] s1_compare_q;
  logic [BeatW-1:0] s1_data_q;
  beat_poison_t s1_poison_q;
  logic [WordSelW-1:0] s1_word;
  logic [WordW-1:0] s1_stored;
  logic s1_upper;
  logic [WordW-1:0] s1_old;
  logic [WordW-1:0] s1_operand;
  logic [WordW-1:0] s1_compare;
  logic [HalfW:0] s1_sum_low;

  // stage 2: high half add, result, merge
  logic s2_valid_q;
  op_info_t s2_info_q;
  logic [BeatW-1:0] s2_data_q;
  beat_poison_t s2_poison_q;
  logic [WordW-1:0] s2_stored_q;
  logic [WordW-1:0] s2_old_q;
  logic [WordW-1:0] s2_operand_q;
  logic [HalfW:0] s2_sum_low_q;
  logic s2_low_less_q;
  logic s2_high_less_q;
  logic s2_high_equal_q;
  logic s2_compare_equal_q;
  logic s2_poisoned_q;
  logic [HalfW-1:0] s2_sum_high;
  logic s2_unsigned_less;
  logic s2_signed_less;
  logic s2_old_sign;
  logic s2_operand_sign;
  logic [WordW-1:0] s2_result;
  logic [WordW-1:0] s2_word;
  logic [BeatW-1:0] s2_row;

  // stage 3: encode, write, answer
  logic s3_valid_q;
  op_info_t s3_info_q;
  logic [BeatW-1:0] s3_data_q;
  beat_poison_t s3_poison_q;
  logic [WordW-1:0] s3_old_q;
  logic s3_perform_q;
  bank_rsp_t s3_rsp;

  logic [CountW-1:0] inflight_q;
  logic [CountW-1:0] result_count;
  logic result_ready;

  // results in flight and queued never exceed the result queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (start_i != s3_valid_q) begin
      inflight_q <= start_i ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  assign room_o = (32'(inflight_q) + 32'(result_count)) < ResultDepth;

  // stage 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_forward_q <= 1'b0;
    end else begin
      s1_valid_q   <= in_valid_i;
      s1_forward_q <= in_valid_i && in_forward_i;
    end
  end

  assign forward_o = s1_forward_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_info_q.op <= in_cmd_i.amo.op;
      s1_info_q.size64 <= in_cmd_i.amo.size64;
      s1_info_q.offset <= in_cmd_i.amo.offset;
      s1_info_q.set <= in_cmd_i.set;
      s1_info_q.way <= in_cmd_i.way;
      s1_info_q.index <= in_index_i;
      s1_info_q.dst <= in_cmd_i.grant.dst;
      s1_info_q.txn <= in_cmd_i.grant.txn;
      s1_info_q.watch <= in_watch_i;
      s1_operand_q <= in_cmd_i.amo.operand;
      s1_compare_q <= in_cmd_i.amo.compare;
      s1_data_q <= in_forward_i ? held_data_q : in_data_i;
      s1_poison_q <= in_forward_i ? '0 : in_poison_i;
    end
  end

  assign s1_word   = s1_info_q.offset[3+:WordSelW];
  assign s1_stored = s1_data_q[s1_word*WordW+:WordW];
  assign s1_upper  = !s1_info_q.size64 && s1_info_q.offset[2];

  // a 32-bit operation works on its half moved to bits 31:0
  always_comb begin
    if (s1_info_q.size64) begin
      s1_old = s1_stored;
      s1_operand = s1_operand_q;
      s1_compare = s1_compare_q;
    end else begin
      s1_old = {{HalfW{1'b0}}, s1_upper ? s1_stored[WordW-1:HalfW] : s1_stored[HalfW-1:0]};
      s1_operand = {{HalfW{1'b0}}, s1_operand_q[HalfW-1:0]};
      s1_compare = {{HalfW{1'b0}}, s1_compare_q[HalfW-1:0]};
    end
  end

  assign s1_sum_low = {1'b0, s1_old[HalfW-1:0]} + {1'b0, s1_operand[HalfW-1:0]};

  // stage 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_info_q <= s1_info_q;
      s2_data_q <= s1_data_q;
      s2_poison_q <= s1_poison_q;
      s2_stored_q <= s1_stored;
      s2_old_q <= s1_old;
      s2_operand_q <= s1_operand;
      s2_sum_low_q <= s1_sum_low;
      s2_low_less_q <= s1_old[HalfW-1:0] < s1_operand[HalfW-1:0];
      s2_high_less_q <= s1_old[WordW-1:HalfW] < s1_operand[WordW-1:HalfW];
      s2_high_equal_q <= s1_old[WordW-1:HalfW] == s1_operand[WordW-1:HalfW];
      s2_compare_equal_q <= s1_old == s1_compare;
      s2_poisoned_q <= s1_poison_q[s1_word];
    end
  end

  assign s2_sum_high = s2_old_q[WordW-1:HalfW] + s2_operand_q[WordW-1:HalfW]
      + HalfW'(s2_sum_low_q[HalfW]);
  assign s2_unsigned_less = s2_info_q.size64 ?
      (s2_high_less_q || (s2_high_equal_q && s2_low_less_q)) : s2_low_less_q;
  assign s2_old_sign = s2_info_q.size64 ? s2_old_q[WordW-1] : s2_old_q[HalfW-1];
  assign s2_operand_sign = s2_info_q.size64 ? s2_operand_q[WordW-1] : s2_operand_q[HalfW-1];
  assign s2_signed_less = (s2_old_sign != s2_operand_sign) ? s2_old_sign : s2_unsigned_less;

  always_comb begin
    unique case (s2_info_q.op)
      AmoSwap: s2_result = s2_operand_q;
      AmoAdd:  s2_result = {s2_sum_high, s2_sum_low_q[HalfW-1:0]};
      AmoAnd:  s2_result = s2_old_q & s2_operand_q;
      AmoOr:   s2_result = s2_old_q | s2_operand_q;
      AmoXor:  s2_result = s2_old_q ^ s2_operand_q;
      AmoMin:  s2_result = s2_signed_less ? s2_old_q : s2_operand_q;
      AmoMax:  s2_result = s2_signed_less ? s2_operand_q : s2_old_q;
      AmoMinu: s2_result = s2_unsigned_less ? s2_old_q : s2_operand_q;
      AmoMaxu: s2_result = s2_unsigned_less ? s2_operand_q : s2_old_q;
      AmoCas:  s2_result = s2_compare_equal_q ? s2_operand_q : s2_old_q;
      default: s2_result = s2_old_q;
    endcase
  end

  always_comb begin
    s2_word = s2_result;
    if (!s2_info_q.size64) begin
      s2_word = s2_info_q.offset[2] ? {s2_result[HalfW-1:0], s2_stored_q[HalfW-1:0]}
          : {s2_stored_q[WordW-1:HalfW], s2_result[HalfW-1:0]};
    end
  end

  always_comb begin
    s2_row = s2_data_q;
    s2_row[s2_info_q.offset[3+:WordSelW]*WordW+:WordW] = s2_word;
  end

  // stage 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_info_q <= s2_info_q;
      s3_data_q <= s2_poisoned_q ? s2_data_q : s2_row;
      s3_poison_q <= s2_poison_q;
      s3_old_q <= s2_old_q;
      s3_perform_q <= !s2_poisoned_q;
    end
  end

  for (genvar word = 0; word < WordsPerBeat; word++) begin : g_encode
    assign done_row_o[word*WordW+:WordW] = s3_data_q[word*WordW+:WordW];

    alq_secded_enc u_encode (
        .data_i  (s3_data_q[word*WordW+:WordW]),
        .poison_i(s3_poison_q[word]),
        .check_o (done_row_o[BeatW+word*EccW+:EccW])
    );
  end

  assign done_valid_o = s3_valid_q;
  assign done_index_o = s3_info_q.index;
  assign done_write_o = s3_perform_q;
  assign done_watch_o = s3_info_q.watch;

  // a poisoned word leaves the line as it was
  always_comb begin
    s3_rsp = '0;
    s3_rsp.dst = s3_info_q.dst;
    s3_rsp.msg.opcode = RspAtomicResult;
    s3_rsp.msg.txn = s3_info_q.txn;
    s3_rsp.msg.status = s3_perform_q ? StatusOk : StatusPoisoned;
    s3_rsp.msg.data = s3_perform_q ? s3_old_q : '0;
  end

  alq_fifo #(
      .DEPTH(ResultDepth),
      .WIDTH($bits(bank_rsp_t))
  ) u_result (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(s3_valid_q),
      .push_ready_o(result_ready),
      .push_data_i (s3_rsp),
      .pop_valid_o (rsp_valid_o),
      .pop_ready_i (rsp_ready_i),
      .pop_data_o  (rsp_o),
      .count_o     (result_count)
  );

  // The written row is kept for the next atomic to the same row. A row with a
  // poisoned word is not kept, so a forwarded row never carries poison.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (s3_valid_q) begin
      held_valid_q <= s3_perform_q && (s3_poison_q == '0);
    end else if (clear_valid_i && clear_set_i == held_set_q && clear_way_i == held_way_q) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      held_set_q  <= s3_info_q.set;
      held_way_q  <= s3_info_q.way;
      held_beat_q <= s3_info_q.offset[LineOffW-1];
      held_data_q <= s3_data_q;
    end
  end

  assign held_valid_o = held_valid_q;
  assign held_set_o   = held_set_q;
  assign held_way_o   = held_way_q;
  assign held_beat_o  = held_beat_q;

  // the command's entry, line and grant opcode belong to other kinds
  logic unused;
  assign unused = ^{result_ready, in_cmd_i, s1_info_q.offset[1:0], s2_info_q.offset[1:0],
                    s3_info_q};

endmodule
