module alq_tracker_chk
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Trackers = NumTrackers
) (
    input logic clk_i,
    input logic rst_ni,
    input trk_cmd_t [NumPipes-1:0] pipe_trk_cmd_i,
    input logic [Trackers-1:0] valid,
    input logic [Trackers-1:0] freed,
    input logic [Trackers-1:0] active_q,
    input logic [Trackers-1:0] head_q,
    input line_addr_t [Trackers-1:0] line_q,
    input logic [Trackers-1:0] reenter_q,
    input logic [NumPipes-1:0][Trackers-1:0] pick,
    input logic [NumPipes-1:0] pipe_trk_take_i,
    input logic bank_mem_rd_valid_o,
    input mem_rd_req_t bank_mem_rd_o,
    input logic mem_bank_rd_ready_i,

    // i/o writes
    input trk_phase_e [Trackers-1:0] phase_q,
    input bank_op_e [Trackers-1:0] opcode_q,
    input logic data_trk_commit_valid_i,
    input logic [EntryW-1:0] data_trk_commit_entry_i,
    input logic [NumPipes-1:0][Trackers-1:0] bypass_hit,

    // srsp events, each for an entry that waits for it
    input logic [Ports-1:0] srsp_trk_ack_valid_i,
    input logic [Ports-1:0][EntryW-1:0] srsp_trk_ack_entry_i,
    input logic srsp_trk_wb_valid_i,
    input logic [EntryW-1:0] srsp_trk_wb_entry_i,
    input logic srsp_slot_valid,
    input logic [EntryW-1:0] srsp_slot_entry,
    input logic [Trackers-1:0] acked,
    input logic [Trackers-1:0] wb_taken_q,
    input logic [Trackers-1:0] sent,
    input logic [Trackers-1:0][SrcW-1:0] src_q
);

  logic armed;
  logic idle;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  assign idle = !armed;

  logic two_heads;
  logic [NumPipes-1:0] alloc_busy;

  // at most one head per line
  always_comb begin
    two_heads = 1'b0;
    for (int unsigned first = 0; first < Trackers; first++) begin
      for (int unsigned second = first + 1; second < Trackers; second++) begin
        if (active_q[first] && head_q[first] && active_q[second] && head_q[second]
            && line_q[first] == line_q[second]) begin
          two_heads = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      alloc_busy[pipe] = pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].alloc
          && (32'(pipe_trk_cmd_i[pipe].entry) >= Trackers
              || valid[pipe_trk_cmd_i[pipe].entry[$clog2(Trackers)-1:0]]);
    end
  end

  one_transaction_per_line :
  assert property (@(posedge clk_i) disable iff (idle) !two_heads);

  allocate_only_free_entries :
  assert property (@(posedge clk_i) disable iff (idle) alloc_busy == '0);

  both_pipes_never_take_one_entry :
  assert property (@(posedge clk_i) disable iff (idle)
      !(pipe_trk_cmd_i[0].valid && pipe_trk_cmd_i[0].alloc && pipe_trk_cmd_i[1].valid
        && pipe_trk_cmd_i[1].alloc && pipe_trk_cmd_i[0].entry == pipe_trk_cmd_i[1].entry));

  // A counted drain is freed when its sub-bank's credits run out, which needs one queue per
  // pipe, so every sub-bank takes commands from the pipe of its set bit 0 only.
  logic [NumPipes-1:0] drain_foreign;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      drain_foreign[pipe] = pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].release_line
          && pipe_trk_cmd_i[pipe].drain_count != '0 && pipe_trk_cmd_i[pipe].subbank[0] != 1'(pipe);
    end
  end

  drain_on_own_subbank :
  assert property (@(posedge clk_i) disable iff (idle) drain_foreign == '0);

  // an i/o write either waits for its commit or writes memory without a way
  logic [NumPipes-1:0] io_write_twofold;

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_io_write
    assign io_write_twofold[pipe] = pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].io_ready
        && pipe_trk_cmd_i[pipe].io_mem_write;
  end

  io_write_ready_or_memory_write :
  assert property (@(posedge clk_i) disable iff (idle) io_write_twofold == '0);

  free_only_valid_entries :
  assert property (@(posedge clk_i) disable iff (idle) (freed & ~valid) == '0);

  freed_entry_is_free_next :
  assert property (@(posedge clk_i) disable iff (idle) freed != '0 |=> ($past(
      freed
  ) & valid) == '0);

  reentry_taken_only_when_requested :
  assert property (@(posedge clk_i) disable iff (idle)
      ((pick[0] & {Trackers{pipe_trk_take_i[0]}}) & ~reenter_q) == '0
      && ((pick[1] & {Trackers{pipe_trk_take_i[1]}}) & ~reenter_q) == '0);

  memory_read_held :
  assert property (@(posedge clk_i) disable iff (idle)
      bank_mem_rd_valid_o && !mem_bank_rd_ready_i |=> bank_mem_rd_valid_o
      && $stable(
      bank_mem_rd_o
  ));

  // the i/o port commits only a write it was told is ready, and keeps one write per line
  logic commit_in_range;

  assign commit_in_range = 32'(data_trk_commit_entry_i) < Trackers;

  io_commit_of_waiting_write :
  assert property (@(posedge clk_i) disable iff (idle)
      data_trk_commit_valid_i |-> commit_in_range
      && phase_q[data_trk_commit_entry_i[$clog2(
      Trackers
  )-1:0]] == PhaseWbData && opcode_q[data_trk_commit_entry_i[$clog2(
      Trackers
  )-1:0]] == OpIoWrite);

  // the bank passes only the acknowledgment and writeback data that an entry waits for, once, and
  // only after its grant or WriteBackGo has left
  localparam int unsigned IndexW = $clog2(Trackers);

  logic [Ports-1:0] ack_unawaited;
  logic wb_unawaited;
  logic srsp_data_unawaited;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      ack_unawaited[port] = srsp_trk_ack_valid_i[port]
          && (32'(srsp_trk_ack_entry_i[port]) >= Trackers
              || phase_q[srsp_trk_ack_entry_i[port][IndexW-1:0]] != PhaseAck
              || acked[srsp_trk_ack_entry_i[port][IndexW-1:0]]
              || !sent[srsp_trk_ack_entry_i[port][IndexW-1:0]]
              || src_q[srsp_trk_ack_entry_i[port][IndexW-1:0]] != SrcW'(port));
    end
    wb_unawaited = srsp_trk_wb_valid_i && (32'(srsp_trk_wb_entry_i) >= Trackers
        || phase_q[srsp_trk_wb_entry_i[IndexW-1:0]] != PhaseWbData
        || opcode_q[srsp_trk_wb_entry_i[IndexW-1:0]] != OpWriteBack
        || wb_taken_q[srsp_trk_wb_entry_i[IndexW-1:0]]
        || !sent[srsp_trk_wb_entry_i[IndexW-1:0]]);
    srsp_data_unawaited = srsp_slot_valid && (32'(srsp_slot_entry) >= Trackers
        || !(phase_q[srsp_slot_entry[IndexW-1:0]] inside {PhaseSnoop, PhaseWbData}));
  end

  ack_of_awaited_grant :
  assert property (@(posedge clk_i) disable iff (idle) ack_unawaited == '0);

  writeback_data_of_awaited_writeback :
  assert property (@(posedge clk_i) disable iff (idle) !wb_unawaited);

  srsp_data_for_waiting_entry :
  assert property (@(posedge clk_i) disable iff (idle) !srsp_data_unawaited);

  io_bypass_finds_one_write :
  assert property (@(posedge clk_i) disable iff (idle) $onehot0(
      bypass_hit[0]
  ) && $onehot0(
      bypass_hit[1]
  ));

endmodule

bind alq_tracker alq_tracker_chk #(
    .Ports   (Ports),
    .Trackers(Trackers)
) u_alq_tracker_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .pipe_trk_cmd_i         (pipe_trk_cmd_i),
    .valid                  (valid),
    .freed                  (freed),
    .active_q               (active_q),
    .head_q                 (head_q),
    .line_q                 (line_q),
    .reenter_q              (reenter_q),
    .pick                   (pick),
    .pipe_trk_take_i        (pipe_trk_take_i),
    .bank_mem_rd_valid_o    (bank_mem_rd_valid_o),
    .bank_mem_rd_o          (bank_mem_rd_o),
    .mem_bank_rd_ready_i    (mem_bank_rd_ready_i),
    .phase_q                (phase_q),
    .opcode_q               (opcode_q),
    .data_trk_commit_valid_i(data_trk_commit_valid_i),
    .data_trk_commit_entry_i(data_trk_commit_entry_i),
    .bypass_hit             (bypass_hit),
    .srsp_trk_ack_valid_i   (srsp_trk_ack_valid_i),
    .srsp_trk_ack_entry_i   (srsp_trk_ack_entry_i),
    .srsp_trk_wb_valid_i    (srsp_trk_wb_valid_i),
    .srsp_trk_wb_entry_i    (srsp_trk_wb_entry_i),
    .srsp_slot_valid        (data_trk_event_valid_i[1]),
    .srsp_slot_entry        (data_trk_event_i[1].entry),
    .acked                  (acked),
    .wb_taken_q             (wb_taken_q),
    .sent                   (sent),
    .src_q                  (src_q)
);
