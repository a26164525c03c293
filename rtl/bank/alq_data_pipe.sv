module alq_data_pipe
  import alq_pkg::*;
  import alq_data_pkg::*;
#(
    parameter int unsigned Sets = NumSets,
    parameter int unsigned Ways = NumWays
) (
    input logic clk_i,
    input logic rst_ni,

    // commands from the lookup pipe's P3
    input logic cmd_valid_i,
    input darr_cmd_t cmd_i,
    input logic cmd_atomic_clean_i,
    output logic [SubbanksPerPipe-1:0] credit_o,
    output logic operand_credit_o,

    // slot read port, shared with the other pipe
    output logic slot_want_o,
    input logic slot_ok_i,
    output logic slot_read_o,
    output logic slot_read_write_o,
    output logic [EntryW-1:0] slot_read_entry_o,
    output logic slot_read_beat_o,
    input stored_beat_t slot_rdata_i,
    input logic [RowW-1:0] slot_wdata_i,

    // response lane
    output logic lane_valid_o,
    output bank_dat_t lane_o,
    input logic lane_ready_i,

    // array data toward slots and victim entries
    output logic fill_valid_o,
    output fill_beat_t fill_o,
    input logic fill_ready_i,

    // ecc results
    output logic ecc_corrected_o,
    output logic atomic_forward_o,
    output logic ecc_uncorrected_o,
    output logic err_valid_o,
    output err_report_t err_o,

    // atomic results
    output logic atomic_rsp_valid_o,
    output bank_rsp_t atomic_rsp_o,
    input logic atomic_rsp_ready_i,

    // cleaning pass of a refused atomic's line
    output logic refused_valid_o,
    output line_addr_t refused_line_o,
    output logic [WayW-1:0] refused_way_o,
    input logic refused_take_i,
    output logic refused_clean_o
);

  localparam int unsigned StageCount = 3;
  localparam int unsigned LaneCountW = $clog2(LaneDepth + 1);
  localparam int unsigned FillCountW = $clog2(FillDepth + 1);

  // sub-bank signals
  logic [SubbanksPerPipe-1:0] sb_cmd_valid;
  logic [SubbanksPerPipe-1:0] sb_issue_valid;
  row_kind_e [SubbanksPerPipe-1:0] sb_issue_kind;
  queue_cmd_t sb_cmd;
  queue_cmd_t [SubbanksPerPipe-1:0] sb_issue_cmd;
  logic [SubbanksPerPipe-1:0] sb_start;
  logic [SubbanksPerPipe-1:0] sb_rvalid;
  logic [SubbanksPerPipe-1:0][RowW-1:0] sb_rdata;
  logic [SubbanksPerPipe-1:0] sb_scrub_valid;
  logic [SubbanksPerPipe-1:0] sb_scrub_write;
  logic [RowW-1:0] scrub_wdata;

  // atomic operands
  logic [OperandSlots-1:0] operand_busy_q;
  amo_operands_t [OperandSlots-1:0] operand_q;
  logic [OperandSlotW-1:0] operand_free;
  logic operand_push;
  logic operand_pop;
  logic [OperandSlotW-1:0] operand_pop_slot;
  logic operand_credit_q;

  // issue
  logic [SubbanksPerPipe-1:0] needs_result;
  logic [SubbanksPerPipe-1:0] needs_lane;
  logic [SubbanksPerPipe-1:0] needs_fill;
  logic [SubbanksPerPipe-1:0] needs_slot;
  logic [SubbanksPerPipe-1:0] base_ok;
  logic [SubbanksPerPipe-1:0] eligible;
  logic started;
  logic [LocalW-1:0] start_index;
  logic lane_room;
  logic fill_room;
  logic result_busy_q;
  logic second_valid_q;
  row_meta_t second_q;
  logic second_slot;
  logic row_valid;
  row_meta_t row_now;
  logic [StageCount-1:0] meta_valid_q;
  row_meta_t [StageCount-1:0] meta_q;
  logic meta_valid;
  row_meta_t meta;

  // output buffers
  logic lane_push;
  logic lane_push_ready;
  logic fill_push_ready;
  bank_dat_t lane_beat;
  logic [LaneCountW-1:0] lane_count;
  logic [LaneCountW-1:0] lane_reserved_q;
  logic lane_reserve;
  logic fill_push;
  fill_beat_t fill_beat;
  logic [FillCountW-1:0] fill_count;
  logic [FillCountW-1:0] fill_reserved_q;
  logic fill_reserve;

  // ecc stage
  logic [RowW-1:0] array_row;
  logic array_row_valid;
  logic [BeatW-1:0] corrected;
  logic [WordsPerBeat-1:0][EccW-1:0] syndrome;
  logic [WordsPerBeat-1:0] single_error;
  logic [WordsPerBeat-1:0] double_error;
  logic [WordsPerBeat-1:0] poison_pattern;
  beat_poison_t row_poison;
  logic [BeatW-1:0] row_data;
  logic counted_read;
  logic any_single;
  logic any_double;
  logic [1:0] report_word;

  logic scrub_req_valid_q;
  logic [LocalW-1:0] scrub_req_index_q;
  logic [SetW-1:0] scrub_req_set_q;
  logic [WayW-1:0] scrub_req_way_q;
  logic scrub_write_q;
  logic [LocalW-1:0] scrub_write_index_q;
  stored_beat_t scrub_beat_q;

  // atomics
  logic [SubbanksPerPipe-1:0] is_atomic;
  logic [SubbanksPerPipe-1:0] forward;
  logic [SubbanksPerPipe-1:0] atomic_ok;
  logic [SubbanksPerPipe-1:0] sb_atomic_done;
  logic [2:0] atomic_read_q;
  logic atomic_room;
  logic atomic_row;
  logic atomic_in_valid;
  logic atomic_in_forward;
  queue_cmd_t atomic_in_queued;
  darr_cmd_t atomic_in_cmd;
  logic [LocalW-1:0] atomic_in_index;
  logic held_valid;
  logic [SetW-1:0] held_set;
  logic [WayW-1:0] held_way;
  logic held_beat;
  logic atomic_clear;
  logic atomic_done_valid;
  logic [LocalW-1:0] atomic_done_index;
  logic atomic_done_write;
  logic [RowW-1:0] atomic_done_row;
  logic atomic_in_watch;
  logic atomic_done_watch;
  logic atomic_poison;
  logic [1:0] atomic_word;

  logic corrected_q;
  logic uncorrected_q;
  logic err_valid_q;
  err_report_t err_q;

  // An atomic leaves its operation and operands in a slot at the queue's entry and takes them
  // back at the atomic unit. P3 holds one operand credit for every slot.
  always_comb begin
    operand_free = '0;
    for (int slot = OperandSlots - 1; slot >= 0; slot--) begin
      if (!operand_busy_q[slot]) begin
        operand_free = OperandSlotW'(slot);
      end
    end
  end

  assign operand_push = cmd_valid_i && cmd_i.opcode == DaAtomic;

  always_comb begin
    sb_cmd.opcode = cmd_i.opcode;
    sb_cmd.set = cmd_i.set;
    sb_cmd.way = cmd_i.way;
    sb_cmd.entry = cmd_i.entry;
    sb_cmd.line = cmd_i.line;
    sb_cmd.grant_valid = cmd_i.grant_valid;
    sb_cmd.grant = cmd_i.grant;
    sb_cmd.amo_offset = cmd_i.amo.offset;
    sb_cmd.amo_slot = operand_free;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_busy_q <= '0;
    end else if (operand_push || operand_pop) begin
      operand_busy_q <= (operand_busy_q | (OperandSlots'(operand_push) << operand_free))
          & ~(OperandSlots'(operand_pop) << operand_pop_slot);
    end
  end

  always_ff @(posedge clk_i) begin
    if (operand_push) begin
      operand_q[operand_free].op <= cmd_i.amo.op;
      operand_q[operand_free].size64 <= cmd_i.amo.size64;
      operand_q[operand_free].operand <= cmd_i.amo.operand;
      operand_q[operand_free].compare <= cmd_i.amo.compare;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_credit_q <= 1'b0;
    end else begin
      operand_credit_q <= operand_pop;
    end
  end

  assign operand_credit_o = operand_credit_q;

  // sub-banks {set[2:1], pipe}
  for (genvar index = 0; index < SubbanksPerPipe; index++) begin : g_subbank
    assign sb_cmd_valid[index]   = cmd_valid_i && (cmd_i.set[SubbankW-1:1] == LocalW'(index));
    assign sb_scrub_valid[index] = scrub_req_valid_q && (scrub_req_index_q == LocalW'(index));
    assign sb_scrub_write[index] = scrub_write_q && (scrub_write_index_q == LocalW'(index));

    alq_subbank #(
        .Sets(Sets),
        .Ways(Ways)
    ) u_subbank (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .cmd_valid_i(sb_cmd_valid[index]),
        .cmd_i(sb_cmd),
        .credit_o(credit_o[index]),
        .scrub_valid_i(sb_scrub_valid[index]),
        .scrub_set_i(scrub_req_set_q),
        .scrub_way_i(scrub_req_way_q),
        .issue_valid_o(sb_issue_valid[index]),
        .issue_kind_o(sb_issue_kind[index]),
        .issue_cmd_o(sb_issue_cmd[index]),
        .start_i(sb_start[index]),
        .slot_wdata_i(slot_wdata_i),
        .scrub_write_i(sb_scrub_write[index]),
        .scrub_wdata_i(scrub_wdata),
        .rvalid_o(sb_rvalid[index]),
        .rdata_o(sb_rdata[index]),
        .atomic_forward_i(forward[index]),
        .atomic_done_i(sb_atomic_done[index]),
        .atomic_write_i(atomic_done_write),
        .atomic_wdata_i(atomic_done_row)
    );

    // an atomic to the held row skips the array read and reaches the alu at once, so it
    // waits while the alu takes a row read three cycles before
    assign is_atomic[index] = sb_issue_kind[index] == KindAtomicRmw;
    assign forward[index] = is_atomic[index] && held_valid && held_set == sb_issue_cmd[index].set
        && held_way == sb_issue_cmd[index].way
        && held_beat == sb_issue_cmd[index].amo_offset[LineOffW-1];
    assign atomic_ok[index] = !is_atomic[index]
        || (atomic_room && !(forward[index] && atomic_read_q[2]));
    assign sb_atomic_done[index] = atomic_done_valid && atomic_done_index == LocalW'(index);

    assign needs_slot[index] = is_slot_kind(sb_issue_kind[index]);
    assign needs_fill[index] = sb_issue_kind[index] inside {KindReadVictim, KindReadSlot};
    assign needs_lane[index] = (sb_issue_kind[index] inside {KindReadGrant, KindSlotGrant})
        || ((sb_issue_kind[index] == KindWriteSlot) && sb_issue_cmd[index].grant_valid);
    assign needs_result[index] = is_atomic[index] ? !forward[index]
        : (sb_issue_kind[index] != KindWriteSlot) || sb_issue_cmd[index].grant_valid;
    assign base_ok[index] = sb_issue_valid[index]
        && (!needs_result[index] || !result_busy_q)
        && (!needs_lane[index] || lane_room)
        && (!needs_fill[index] || fill_room)
        && atomic_ok[index];
    assign eligible[index] = base_ok[index] && (!needs_slot[index] || slot_ok_i);
  end

  // issue arbiter, one command start a cycle
  assign lane_room = (LaneCountW + 1)'(lane_count) + (LaneCountW + 1)'(lane_reserved_q) + 2
      <= (LaneCountW + 1)'(LaneDepth);
  assign fill_room = (FillCountW + 1)'(fill_count) + (FillCountW + 1)'(fill_reserved_q) + 2
      <= (FillCountW + 1)'(FillDepth);
  assign slot_want_o = (base_ok & needs_slot) != '0;

  alq_arb_rr #(
      .N(SubbanksPerPipe)
  ) u_arbiter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(eligible),
      .grant_o(sb_start),
      .accept_i(started)
  );

  assign started = (eligible != '0);

  always_comb begin
    start_index = '0;
    for (int unsigned index = 0; index < SubbanksPerPipe; index++) begin
      if (sb_start[index]) begin
        start_index = LocalW'(index);
      end
    end
  end

  assign lane_reserve = started && needs_lane[start_index];
  assign fill_reserve = started && needs_fill[start_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_busy_q <= 1'b0;
    end else begin
      result_busy_q <= started && needs_result[start_index];
    end
  end

  // row metadata, beat 0 at the start and beat 1 a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_valid_q <= 1'b0;
    end else begin
      second_valid_q <= started && (needs_result[start_index] || needs_slot[start_index])
          && !is_atomic[start_index];
    end
  end

  always_ff @(posedge clk_i) begin
    if (started) begin
      second_q.kind <= sb_issue_kind[start_index];
      second_q.local_index <= start_index;
      second_q.beat <= 1'b1;
      second_q.cmd <= sb_issue_cmd[start_index];
    end
  end

  always_comb begin
    row_now = second_q;
    if (started && needs_result[start_index]) begin
      row_now.kind = sb_issue_kind[start_index];
      row_now.local_index = start_index;
      row_now.beat = is_atomic[start_index] && sb_issue_cmd[start_index].amo_offset[LineOffW-1];
      row_now.cmd = sb_issue_cmd[start_index];
    end
  end

  assign row_valid = (started && needs_result[start_index])
      || (second_valid_q && ((second_q.kind != KindWriteSlot) || second_q.cmd.grant_valid));

  // slot reads, beat 1 of the previous start first because the token keeps a new slot start out
  assign second_slot = second_valid_q && is_slot_kind(second_q.kind);
  assign slot_read_o = (started && needs_slot[start_index]) || second_slot;
  assign slot_read_write_o = second_slot ? (second_q.kind == KindWriteSlot)
      : (sb_issue_kind[start_index] == KindWriteSlot);
  assign slot_read_entry_o = second_slot ? second_q.cmd.entry : sb_issue_cmd[start_index].entry;
  assign slot_read_beat_o = second_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[StageCount-2:0], row_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid) begin
      meta_q[0] <= row_now;
    end
    for (int unsigned stage = 1; stage < StageCount; stage++) begin
      if (meta_valid_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  assign meta_valid = meta_valid_q[StageCount-1];
  assign meta = meta_q[StageCount-1];

  // ecc correction stage
  assign array_row = sb_rdata[meta.local_index];
  assign array_row_valid = meta_valid && is_read_kind(meta.kind) && sb_rvalid[meta.local_index];

  for (genvar word = 0; word < WordsPerBeat; word++) begin : g_decode
    alq_secded_dec u_decode (
        .data_i(array_row[word*WordW+:WordW]),
        .check_i(array_row[BeatW+word*EccW+:EccW]),
        .data_o(corrected[word*WordW+:WordW]),
        .syndrome_o(syndrome[word]),
        .single_error_o(single_error[word]),
        .double_error_o(double_error[word]),
        .poison_o(poison_pattern[word])
    );
  end

  assign row_data = is_slot_kind(meta.kind) ? slot_rdata_i.data : corrected;
  assign row_poison = is_slot_kind(
      meta.kind
  ) ? slot_rdata_i.poison : (double_error | poison_pattern);
  assign any_single = array_row_valid && (single_error != '0);
  assign any_double = array_row_valid && (double_error != '0);
  assign counted_read = meta.kind != KindScrub;

  always_comb begin
    report_word = '0;
    for (int unsigned word = WordsPerBeat; word > 0; word--) begin
      if (any_double ? double_error[word-1] : single_error[word-1]) begin
        report_word = 2'(word - 1);
      end
    end
  end

  // lane buffer
  assign lane_push = meta_valid && (meta.kind inside {KindReadGrant, KindSlotGrant, KindWriteSlot});

  always_comb begin
    lane_beat.dst = meta.cmd.grant.dst;
    lane_beat.to_io = meta.cmd.grant.to_io;
    lane_beat.msg.opcode = meta.cmd.grant.opcode;
    lane_beat.msg.txn = meta.cmd.grant.txn;
    lane_beat.msg.id = meta.cmd.grant.id;
    lane_beat.msg.beat = meta.beat;
    lane_beat.msg.status = meta.cmd.grant.status;
    lane_beat.msg.poison = row_poison;
    lane_beat.msg.data = row_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_reserved_q <= '0;
    end else if (lane_reserve || lane_push) begin
      lane_reserved_q <= lane_reserved_q + (lane_reserve ? LaneCountW'(2) : '0) - LaneCountW'(lane_push);
    end
  end

  alq_fifo_head #(
      .DEPTH(LaneDepth),
      .WIDTH($bits(bank_dat_t))
  ) u_lane (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(lane_push),
      .push_ready_o(lane_push_ready),
      .push_data_i(lane_beat),
      .pop_valid_o(lane_valid_o),
      .pop_ready_i(lane_ready_i),
      .pop_data_o(lane_o),
      .count_o(lane_count)
  );

  // fill buffer
  assign fill_push = meta_valid && (meta.kind inside {KindReadVictim, KindReadSlot});
  assign fill_beat.victim = (meta.kind == KindReadVictim);
  assign fill_beat.index = meta.cmd.entry;
  assign fill_beat.beat = meta.beat;
  assign fill_beat.poison = row_poison;
  assign fill_beat.data = row_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_reserved_q <= '0;
    end else if (fill_reserve || fill_push) begin
      fill_reserved_q <= fill_reserved_q + (fill_reserve ? FillCountW'(2) : '0) - FillCountW'(fill_push);
    end
  end

  alq_fifo #(
      .DEPTH(FillDepth),
      .WIDTH($bits(fill_beat_t))
  ) u_fill (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(fill_push),
      .push_ready_o(fill_push_ready),
      .push_data_i(fill_beat),
      .pop_valid_o(fill_valid_o),
      .pop_ready_i(fill_ready_i),
      .pop_data_o(fill_o),
      .count_o(fill_count)
  );

  // a single-bit error queues a re-read and rewrite of the line in its sub-bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_req_valid_q <= 1'b0;
      scrub_write_q <= 1'b0;
    end else begin
      scrub_req_valid_q <= counted_read && any_single && !any_double;
      scrub_write_q <= !counted_read && any_single && !any_double;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_single) begin
      scrub_req_index_q <= meta.local_index;
      scrub_req_set_q <= meta.cmd.set;
      scrub_req_way_q <= meta.cmd.way;
      scrub_write_index_q <= meta.local_index;
      scrub_beat_q.data <= corrected;
      scrub_beat_q.poison <= poison_pattern;
    end
  end

  for (genvar word = 0; word < WordsPerBeat; word++) begin : g_encode
    assign scrub_wdata[word*WordW+:WordW] = scrub_beat_q.data[word*WordW+:WordW];

    alq_secded_enc u_encode (
        .data_i  (scrub_beat_q.data[word*WordW+:WordW]),
        .poison_i(scrub_beat_q.poison[word]),
        .check_o (scrub_wdata[BeatW+word*EccW+:EccW])
    );
  end

  // atomic unit, fed by the ecc stage or by a forwarded start
  assign atomic_row = meta_valid && meta.kind == KindAtomicRmw;
  assign atomic_in_valid = atomic_row || (started && forward[start_index]);
  assign atomic_in_forward = !atomic_row;
  assign atomic_in_queued = atomic_row ? meta.cmd : sb_issue_cmd[start_index];
  assign atomic_in_index = atomic_row ? meta.local_index : start_index;
  assign atomic_clear = started && !is_atomic[start_index];
  assign operand_pop = atomic_in_valid;
  assign operand_pop_slot = atomic_in_queued.amo_slot;

  always_comb begin
    atomic_in_cmd = '0;
    atomic_in_cmd.opcode = atomic_in_queued.opcode;
    atomic_in_cmd.set = atomic_in_queued.set;
    atomic_in_cmd.way = atomic_in_queued.way;
    atomic_in_cmd.entry = atomic_in_queued.entry;
    atomic_in_cmd.line = atomic_in_queued.line;
    atomic_in_cmd.grant_valid = atomic_in_queued.grant_valid;
    atomic_in_cmd.grant = atomic_in_queued.grant;
    atomic_in_cmd.amo.op = operand_q[operand_pop_slot].op;
    atomic_in_cmd.amo.size64 = operand_q[operand_pop_slot].size64;
    atomic_in_cmd.amo.offset = atomic_in_queued.amo_offset;
    atomic_in_cmd.amo.operand = operand_q[operand_pop_slot].operand;
    atomic_in_cmd.amo.compare = operand_q[operand_pop_slot].compare;
  end

  // a word written poisoned earlier is not an ecc error, but refusing the atomic is logged
  assign atomic_word   = meta.cmd.amo_offset[4:3];
  assign atomic_poison = array_row_valid && atomic_row && poison_pattern[atomic_word];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_read_q <= '0;
    end else begin
      atomic_read_q <= {
        atomic_read_q[1:0], started && is_atomic[start_index] && !forward[start_index]
      };
    end
  end

  alq_atomic u_atomic (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (started && is_atomic[start_index]),
      .room_o       (atomic_room),
      .in_valid_i   (atomic_in_valid),
      .in_forward_i (atomic_in_forward),
      .in_cmd_i     (atomic_in_cmd),
      .in_index_i   (atomic_in_index),
      .in_data_i    (corrected),
      .in_poison_i  (double_error | poison_pattern),
      .in_watch_i   (atomic_in_watch),
      .held_valid_o (held_valid),
      .held_set_o   (held_set),
      .held_way_o   (held_way),
      .held_beat_o  (held_beat),
      .clear_valid_i(atomic_clear),
      .clear_set_i  (sb_issue_cmd[start_index].set),
      .clear_way_i  (sb_issue_cmd[start_index].way),
      .done_valid_o (atomic_done_valid),
      .done_index_o (atomic_done_index),
      .done_write_o (atomic_done_write),
      .done_row_o   (atomic_done_row),
      .done_watch_o (atomic_done_watch),
      .rsp_valid_o  (atomic_rsp_valid_o),
      .rsp_o        (atomic_rsp_o),
      .rsp_ready_i  (atomic_rsp_ready_i),
      .forward_o    (atomic_forward_o)
  );

  // A refused atomic leaves its line as it found it. The line was marked dirty at P3, before the
  // poison was known, so a line found clean is cleaned again by a pass through the lookup pipe.
  alq_atomic_refusal u_refusal (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_i          (cmd_i),
      .cmd_clean_i    (cmd_atomic_clean_i),
      .cmd_slot_i     (operand_free),
      .in_valid_i     (atomic_in_valid),
      .in_slot_i      (operand_pop_slot),
      .in_watch_o     (atomic_in_watch),
      .done_valid_i   (atomic_done_valid),
      .done_write_i   (atomic_done_write),
      .done_watch_i   (atomic_done_watch),
      .refused_valid_o(refused_valid_o),
      .refused_line_o (refused_line_o),
      .refused_way_o  (refused_way_o),
      .refused_take_i (refused_take_i),
      .refused_clean_o(refused_clean_o)
  );

  // counters and error report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q   <= 1'b0;
      uncorrected_q <= 1'b0;
      err_valid_q   <= 1'b0;
    end else begin
      corrected_q   <= counted_read && any_single;
      uncorrected_q <= counted_read && any_double;
      err_valid_q   <= counted_read && (any_single || any_double || atomic_poison);
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_single || any_double || atomic_poison) begin
      err_q.kind <= (any_double || atomic_poison) ? ErrEccUncorrected : ErrEccCorrected;
      err_q.line <= meta.cmd.line;
      err_q.word <= {meta.beat, (atomic_poison && !any_double) ? atomic_word : report_word};
      err_q.syndrome <= syndrome[(atomic_poison&&!any_double)?atomic_word : report_word];
    end
  end

  assign ecc_corrected_o = corrected_q;
  assign ecc_uncorrected_o = uncorrected_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

endmodule
