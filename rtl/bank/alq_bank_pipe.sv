module alq_bank_pipe
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Sets = NumSets,
    parameter int unsigned Ways = NumWays,
    parameter int unsigned Trackers = NumTrackers,
    parameter int unsigned Victims = NumVictims,
    parameter logic [BankW-1:0] BankId = '0,
    parameter bit Pipe = 1'b0,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned RowBits = (SetBits > 1) ? SetBits - 1 : 1,
    localparam int unsigned WayBits = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned TagW = LineW - 2 - SetBits,
    localparam int unsigned PlruW = Ways - 1,
    localparam int unsigned FreeCountW = $clog2(Trackers + 1),
    localparam int unsigned IndexW = (Trackers > 1) ? $clog2(Trackers) : 1,
    localparam int unsigned OperandSlots = alq_data_pkg::OperandSlots,
    localparam int unsigned OperandCountW = $clog2(OperandSlots + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic pipe_init_done_o,

    // issue
    input logic arb_pipe_valid_i,
    input bank_req_t arb_pipe_req_i,
    output logic pipe_arb_take_o,
    input logic trk_pipe_valid_i,
    input pipe_op_t trk_pipe_op_i,
    output logic pipe_trk_take_o,
    input logic issue_allow_i,
    output logic [2:0] pipe_request_count_o,
    output logic [2:0] pipe_op_count_o,

    // tracker view
    input line_addr_t [Trackers-1:0] trk_line_i,
    input logic [Trackers-1:0] trk_tail_i,
    input logic [Trackers-1:0] trk_vlock_i,
    input line_addr_t [Trackers-1:0] trk_vline_i,
    input logic [Trackers-1:0] trk_hold_i,
    input logic [Trackers-1:0][WayW-1:0] trk_way_i,
    input logic [Trackers-1:0] trk_release_i,
    input logic [Trackers-1:0] trk_release_next_i,
    input logic [Trackers-1:0] trk_prefetch_i,
    input logic trk_alloc_valid_i,
    input logic [EntryW-1:0] trk_alloc_entry_i,
    input logic [FreeCountW-1:0] trk_free_count_i,
    input logic trk_pipe_bypass_tail_valid_i,
    input logic [EntryW-1:0] trk_pipe_bypass_tail_i,

    // victim buffer view
    input logic [Victims-1:0] data_pipe_vb_valid_i,
    input logic [Victims-1:0] data_pipe_vb_matchable_i,
    input line_addr_t [Victims-1:0] data_pipe_vb_line_i,
    input logic data_pipe_vb_free_valid_i,
    input logic [3:0] data_pipe_vb_free_idx_i,
    input logic [NumSubbanks-1:0] data_pipe_credit_i,
    input logic data_pipe_operand_credit_i,
    input logic data_pipe_refused_clean_i,

    input way_mask_t [Ports-1:0] ctrl_bank_port_mask_i,
    input way_mask_t [NumIoClasses-1:0] ctrl_bank_io_mask_i,

    // P3 results
    output trk_cmd_t pipe_trk_cmd_o,
    output logic pipe_snp_valid_o,
    output snp_req_t pipe_snp_o,
    output logic pipe_data_cmd_valid_o,
    output darr_cmd_t pipe_data_cmd_o,
    output logic pipe_data_atomic_clean_o,
    output logic pipe_data_vb_alloc_valid_o,
    output vb_alloc_t pipe_data_vb_alloc_o,
    output logic pipe_data_vb_refill_valid_o,
    output vb_refill_t pipe_data_vb_refill_o,
    output logic pipe_data_unmatch_valid_o,
    output logic [3:0] pipe_data_unmatch_o,
    output logic pipe_data_slot_clear_valid_o,
    output logic [EntryW-1:0] pipe_data_slot_clear_entry_o,
    output logic pipe_arb_replay_valid_o,
    output replay_t pipe_arb_replay_o,
    output logic [AmoSlotW-1:0] pipe_arb_amo_slot_o,
    input amo_value_t arb_pipe_amo_i,
    output logic pipe_arb_amo_release_o,
    output logic pipe_rsp_valid_o,
    output bank_rsp_t pipe_rsp_o,

    // events
    output logic pipe_lookup_o,
    output logic pipe_hit_o,
    output logic pipe_miss_o,
    output logic pipe_writeback_o,
    output logic pipe_back_invalidate_o,
    output logic pipe_victim_hit_o,
    output logic pipe_err_valid_o,
    output line_addr_t pipe_err_line_o,
    output logic [PortW-1:0] pipe_err_port_o,

    // maintenance
    input logic maint_pipe_valid_i,
    input maint_op_t maint_pipe_op_i,
    output logic pipe_maint_take_o,
    output logic pipe_maint_result_valid_o,
    output logic pipe_maint_retry_o,
    output maint_op_t pipe_maint_op_o
);

  typedef logic [Ways-1:0][TagW-1:0] tag_row_t;

  typedef struct packed {
    logic [PlruW-1:0] plru;
    dir_entry_t [Ways-1:0] dir;
  } state_row_t;

  typedef line_fields#(SetBits) fields;

  // issue
  logic init_done;
  logic tag_write_q;
  logic can_issue;
  logic issue_valid;
  pipe_op_t issue_op;
  logic maint_turn_q;
  logic maint_queue_ready;
  logic maint_head_valid;
  maint_op_t maint_head_op;
  logic maint_pop;
  logic [1:0] maint_queue_count;
  bank_req_t maint_issue_req;
  line_addr_t p2_line;
  pipe_op_t p2_op_next;

  // stage registers
  logic p0_valid_q;
  logic p1_valid_q;
  logic p2_valid_q;
  logic p3_valid_q;
  pipe_op_t p0_op_q;
  pipe_op_t p1_op_q;
  pipe_op_t p2_op_q;
  pipe_op_t p3_op_q;

  // arrays
  tag_row_t tag_row;
  state_row_t state_row;
  logic state_write;
  state_row_t state_write_row;
  logic tag_write;
  logic [RowBits-1:0] tag_write_row_q;
  logic [WayBits-1:0] tag_write_way_q;
  logic [TagW-1:0] tag_write_tag_q;
  tag_row_t tag_write_old_q;

  // lookup results
  tag_row_t p3_tag_row_q;
  state_row_t p3_row_q;
  logic p3_set_conflict_q;
  logic [Ways-1:0] p3_tag_match_q;
  logic p3_victim_valid_q;
  logic p3_victim_ahead_q;
  logic [WayBits-1:0] p3_victim_way_q;
  logic [Trackers-1:0] p3_tail_match_q;
  logic p3_tail_release_q;
  logic [EntryW-1:0] p3_tail_entry_q;
  logic p3_vlock_q;
  logic p3_vb_refill_q;
  logic [3:0] p3_vb_refill_idx_q;
  logic p3_vb_drain_q;
  logic p3_same_line_q;
  logic p3_behind_maint_q;

  logic [SetW-1:0] p3_set;
  logic [SubbankW-1:0] p3_subbank;
  logic [NumSubbanks-1:0][2:0] credit_q;
  logic [OperandCountW-1:0] operand_credit_q;
  logic operand_take;
  logic p3_credit_ok;
  logic [DrainCountW-1:0] p3_queue_used;

  // atomic operands, kept per tracker entry for the passes after the first
  logic amo_store_write;
  amo_args_t amo_request;
  amo_args_t amo_stored;
  logic amo_stored_valid_unused;
  amo_args_t p3_amo_stored_q;
  amo_args_t p3_amo;

  // registers of the operation that left P3 last cycle
  logic ahead_alloc_valid_q;
  logic [EntryW-1:0] ahead_alloc_entry_q;
  logic ahead_hold_valid_q;
  logic [RowBits-1:0] ahead_hold_row_q;
  logic [WayBits-1:0] ahead_hold_way_q;

  // The maintenance port takes into a two-entry queue whose room comes from its count
  // register, so the take does not wait on the issue choice below. The pipe issues from the
  // queue's head.
  assign pipe_maint_take_o = maint_pipe_valid_i && maint_queue_ready;

  alq_fifo_head #(
      .DEPTH(2),
      .WIDTH($bits(maint_op_t))
  ) u_maint_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(maint_pipe_valid_i),
      .push_ready_o(maint_queue_ready),
      .push_data_i (maint_pipe_op_i),
      .pop_valid_o (maint_head_valid),
      .pop_ready_i (maint_pop),
      .pop_data_o  (maint_head_op),
      .count_o     (maint_queue_count)
  );

  // issue, completions first
  assign can_issue = init_done && !tag_write_q && issue_allow_i;
  assign pipe_trk_take_o = can_issue && trk_pipe_valid_i;
  assign pipe_arb_take_o = can_issue && !trk_pipe_valid_i && arb_pipe_valid_i
      && (!maint_head_valid || !maint_turn_q);
  assign issue_valid = pipe_trk_take_o || maint_pop || pipe_arb_take_o;

  always_comb begin
    issue_op = trk_pipe_op_i;
    if (!trk_pipe_valid_i) begin
      issue_op = '0;
      issue_op.kind = KindRequest;
      issue_op.req = arb_pipe_req_i;
      if (maint_pop) begin
        issue_op.req = maint_issue_req;
        issue_op.way_valid = maint_head_op.by_way;
        issue_op.way = maint_head_op.way;
      end
    end
  end

  // maintenance and new requests in turn, after re-entries
  assign maint_pop = can_issue && !trk_pipe_valid_i && maint_head_valid
      && (maint_turn_q || !arb_pipe_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_turn_q <= 1'b0;
    end else if (maint_pop || pipe_arb_take_o) begin
      maint_turn_q <= pipe_arb_take_o;
    end
  end

  always_comb begin
    maint_issue_req = '0;
    maint_issue_req.opcode = maint_head_op.opcode;
    maint_issue_req.src = SrcMaint;
    maint_issue_req.line = maint_head_op.line;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p0_valid_q <= issue_valid;
      p1_valid_q <= p0_valid_q;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid) begin
      p0_op_q <= issue_op;
    end
    if (p0_valid_q) begin
      p1_op_q <= p0_op_q;
    end
    if (p1_valid_q) begin
      p2_op_q <= p1_op_q;
    end
    if (p2_valid_q) begin
      p3_op_q <= p2_op_next;
    end
  end

  always_comb begin
    pipe_request_count_o = '0;
    pipe_op_count_o = 3'(p0_valid_q) + 3'(p1_valid_q) + 3'(p2_valid_q) + 3'(p3_valid_q);
    if (p0_valid_q && p0_op_q.kind == KindRequest) pipe_request_count_o += 1'b1;
    if (p1_valid_q && p1_op_q.kind == KindRequest) pipe_request_count_o += 1'b1;
    if (p2_valid_q && p2_op_q.kind == KindRequest) pipe_request_count_o += 1'b1;
    if (p3_valid_q && p3_op_q.kind == KindRequest) pipe_request_count_o += 1'b1;
  end

  // arrays
  alq_tag_array #(
      .Sets(Sets),
      .Ways(Ways)
  ) u_tag_array (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pipe_tag_read_i     (issue_valid),
      .pipe_tag_read_row_i (fields::row_of(issue_op.req.line)),
      .pipe_tag_write_i    (tag_write_q),
      .pipe_tag_write_row_i(tag_write_row_q),
      .pipe_tag_write_way_i(tag_write_way_q),
      .pipe_tag_write_tag_i(tag_write_tag_q),
      .pipe_tag_write_old_i(tag_write_old_q),
      .tag_pipe_row_o      (tag_row)
  );

  alq_state_array #(
      .Sets(Sets),
      .Ways(Ways)
  ) u_state_array (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .state_pipe_init_done_o (init_done),
      .pipe_state_read_i      (issue_valid),
      .pipe_state_read_row_i  (fields::row_of(issue_op.req.line)),
      .state_pipe_row_o       (state_row),
      .pipe_state_write_i     (state_write),
      .pipe_state_write_row_i (fields::row_of(p3_op_q.req.line)),
      .pipe_state_write_data_i(state_write_row)
  );

  assign pipe_init_done_o = init_done;

  // P1 and P2
  alq_bank_lookup #(
      .Ports   (Ports),
      .Sets    (Sets),
      .Ways    (Ways),
      .Trackers(Trackers),
      .Victims (Victims),
      .BankId  (BankId)
  ) u_lookup (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .p1_valid_i              (p1_valid_q),
      .p1_line_i               (p1_op_q.req.line),
      .p2_valid_i              (p2_valid_q),
      .p2_op_i                 (p2_op_q),
      .p3_valid_i              (p3_valid_q),
      .p3_op_i                 (p3_op_q),
      .p2_line_o               (p2_line),
      .tag_row_i               (tag_row),
      .state_row_i             (state_row),
      .row_write_i             (state_write),
      .row_write_data_i        (state_write_row),
      .tag_write_i             (tag_write),
      .ahead_hold_valid_i      (ahead_hold_valid_q),
      .ahead_hold_row_i        (ahead_hold_row_q),
      .ahead_hold_way_i        (ahead_hold_way_q),
      .trk_line_i              (trk_line_i),
      .trk_tail_i              (trk_tail_i),
      .trk_vlock_i             (trk_vlock_i),
      .trk_vline_i             (trk_vline_i),
      .trk_hold_i              (trk_hold_i),
      .trk_way_i               (trk_way_i),
      .trk_release_next_i      (trk_release_next_i),
      .data_pipe_vb_valid_i    (data_pipe_vb_valid_i),
      .data_pipe_vb_matchable_i(data_pipe_vb_matchable_i),
      .data_pipe_vb_line_i     (data_pipe_vb_line_i),
      .ctrl_bank_port_mask_i   (ctrl_bank_port_mask_i),
      .ctrl_bank_io_mask_i     (ctrl_bank_io_mask_i),
      .p3_tag_row_o            (p3_tag_row_q),
      .p3_row_o                (p3_row_q),
      .p3_set_conflict_o       (p3_set_conflict_q),
      .p3_tag_match_o          (p3_tag_match_q),
      .p3_victim_valid_o       (p3_victim_valid_q),
      .p3_victim_ahead_o       (p3_victim_ahead_q),
      .p3_victim_way_o         (p3_victim_way_q),
      .p3_tail_match_o         (p3_tail_match_q),
      .p3_tail_release_o       (p3_tail_release_q),
      .p3_tail_entry_o         (p3_tail_entry_q),
      .p3_vlock_o              (p3_vlock_q),
      .p3_vb_refill_o          (p3_vb_refill_q),
      .p3_vb_refill_idx_o      (p3_vb_refill_idx_q),
      .p3_vb_drain_o           (p3_vb_drain_q),
      .p3_same_line_o          (p3_same_line_q),
      .p3_behind_maint_o       (p3_behind_maint_q)
  );

  always_comb begin
    p2_op_next = p2_op_q;
    p2_op_next.req.line = p2_line;
  end

  // atomic operands: a request reads its own from the arbiter's slot at P3, and a
  // tracker re-entry reads them from the store at issue, which returns them in P2
  // like the state row
  assign pipe_arb_amo_slot_o = p3_op_q.req.amo_slot;
  assign amo_request.op = p3_op_q.req.amo_op;
  assign amo_request.size64 = p3_op_q.req.amo_size64;
  assign amo_request.offset = p3_op_q.req.offset;
  assign amo_request.operand = arb_pipe_amo_i.operand;
  assign amo_request.compare = arb_pipe_amo_i.compare;
  assign amo_store_write = p3_valid_q && pipe_trk_cmd_o.valid && pipe_trk_cmd_o.alloc
      && p3_op_q.kind == KindRequest && p3_op_q.req.opcode == OpAtomic;

  alq_rf_1r1w #(
      .DEPTH(Trackers),
      .WIDTH($bits(amo_args_t))
  ) u_amo_store (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .read_i  (pipe_trk_take_o),
      .raddr_i (IndexW'(trk_pipe_op_i.entry)),
      .rvalid_o(amo_stored_valid_unused),
      .rdata_o (amo_stored),
      .write_i (amo_store_write),
      .waddr_i (IndexW'(pipe_trk_cmd_o.entry)),
      .wdata_i (amo_request),
      .wmask_i ('1)
  );

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      p3_amo_stored_q <= amo_stored;
    end
  end

  assign p3_amo = (p3_op_q.kind == KindRequest) ? amo_request : p3_amo_stored_q;

  // sub-bank credits
  assign p3_set = SetW'(fields::set_of(p3_op_q.req.line));
  assign p3_subbank = p3_set[SubbankW-1:0];
  assign p3_credit_ok = credit_q[p3_subbank] != '0
      && (p3_op_q.req.opcode != OpAtomic || operand_credit_q != '0);
  // A credit returned in this cycle belongs to a command that has already left the queue, and
  // the tracker does not count it for an entry that starts its drain now, so it is left out.
  assign p3_queue_used = DrainCountW'(SubbankQueueDepth) - DrainCountW'(credit_q[p3_subbank])
      - DrainCountW'(data_pipe_credit_i[p3_subbank]);

  for (genvar subbank = 0; subbank < NumSubbanks; subbank++) begin : g_credit
    if ((subbank % 2) == int'(Pipe)) begin : g_own
      logic take;

      assign take = pipe_data_cmd_valid_o && p3_subbank == SubbankW'(subbank);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          credit_q[subbank] <= 3'(SubbankQueueDepth);
        end else if (take != data_pipe_credit_i[subbank]) begin
          credit_q[subbank] <= take ? credit_q[subbank] - 1'b1 : credit_q[subbank] + 1'b1;
        end
      end
    end else begin : g_other
      assign credit_q[subbank] = '0;
    end
  end

  // operand slots of the own data pipe, one taken by every atomic sent to a sub-bank
  assign operand_take = pipe_data_cmd_valid_o && pipe_data_cmd_o.opcode == DaAtomic;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_credit_q <= OperandCountW'(OperandSlots);
    end else if (operand_take != data_pipe_operand_credit_i) begin
      operand_credit_q <= operand_take ? operand_credit_q - 1'b1 : operand_credit_q + 1'b1;
    end
  end

  // P3
  alq_bank_p3 #(
      .Ports   (Ports),
      .Sets    (Sets),
      .Ways    (Ways),
      .Trackers(Trackers),
      .Victims (Victims),
      .BankId  (BankId)
  ) u_p3 (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .p3_valid_i                  (p3_valid_q),
      .p3_op_i                     (p3_op_q),
      .p3_set_i                    (p3_set),
      .p3_tag_row_i                (p3_tag_row_q),
      .p3_row_i                    (p3_row_q),
      .p3_set_conflict_i           (p3_set_conflict_q),
      .p3_tag_match_i              (p3_tag_match_q),
      .p3_victim_valid_i           (p3_victim_valid_q),
      .p3_victim_ahead_i           (p3_victim_ahead_q),
      .p3_victim_way_i             (p3_victim_way_q),
      .p3_tail_match_i             (p3_tail_match_q),
      .p3_tail_release_i           (p3_tail_release_q),
      .p3_tail_entry_i             (p3_tail_entry_q),
      .p3_vlock_i                  (p3_vlock_q),
      .p3_vb_refill_i              (p3_vb_refill_q),
      .p3_vb_refill_idx_i          (p3_vb_refill_idx_q),
      .p3_vb_drain_i               (p3_vb_drain_q),
      .p3_same_line_i              (p3_same_line_q),
      .p3_behind_maint_i           (p3_behind_maint_q),
      .ahead_alloc_valid_i         (ahead_alloc_valid_q),
      .ahead_alloc_entry_i         (ahead_alloc_entry_q),
      .p3_credit_ok_i              (p3_credit_ok),
      .p3_queue_used_i             (p3_queue_used),
      .p3_amo_i                    (p3_amo),
      .data_pipe_refused_clean_i   (data_pipe_refused_clean_i),
      .trk_tail_i                  (trk_tail_i),
      .trk_prefetch_i              (trk_prefetch_i),
      .trk_alloc_valid_i           (trk_alloc_valid_i),
      .trk_alloc_entry_i           (trk_alloc_entry_i),
      .trk_free_count_i            (trk_free_count_i),
      .data_pipe_vb_valid_i        (data_pipe_vb_valid_i),
      .data_pipe_vb_free_valid_i   (data_pipe_vb_free_valid_i),
      .data_pipe_vb_free_idx_i     (data_pipe_vb_free_idx_i),
      .state_write_o               (state_write),
      .state_write_row_o           (state_write_row),
      .tag_write_o                 (tag_write),
      .pipe_trk_cmd_o              (pipe_trk_cmd_o),
      .pipe_snp_valid_o            (pipe_snp_valid_o),
      .pipe_snp_o                  (pipe_snp_o),
      .pipe_data_cmd_valid_o       (pipe_data_cmd_valid_o),
      .pipe_data_cmd_o             (pipe_data_cmd_o),
      .pipe_data_atomic_clean_o    (pipe_data_atomic_clean_o),
      .pipe_data_vb_alloc_valid_o  (pipe_data_vb_alloc_valid_o),
      .pipe_data_vb_alloc_o        (pipe_data_vb_alloc_o),
      .pipe_data_vb_refill_valid_o (pipe_data_vb_refill_valid_o),
      .pipe_data_vb_refill_o       (pipe_data_vb_refill_o),
      .pipe_data_unmatch_valid_o   (pipe_data_unmatch_valid_o),
      .pipe_data_unmatch_o         (pipe_data_unmatch_o),
      .pipe_data_slot_clear_valid_o(pipe_data_slot_clear_valid_o),
      .pipe_data_slot_clear_entry_o(pipe_data_slot_clear_entry_o),
      .pipe_arb_replay_valid_o     (pipe_arb_replay_valid_o),
      .pipe_arb_replay_o           (pipe_arb_replay_o),
      .pipe_arb_amo_release_o      (pipe_arb_amo_release_o),
      .pipe_rsp_valid_o            (pipe_rsp_valid_o),
      .pipe_rsp_o                  (pipe_rsp_o),
      .pipe_lookup_o               (pipe_lookup_o),
      .pipe_hit_o                  (pipe_hit_o),
      .pipe_miss_o                 (pipe_miss_o),
      .pipe_writeback_o            (pipe_writeback_o),
      .pipe_back_invalidate_o      (pipe_back_invalidate_o),
      .pipe_victim_hit_o           (pipe_victim_hit_o),
      .pipe_err_valid_o            (pipe_err_valid_o),
      .pipe_err_line_o             (pipe_err_line_o),
      .pipe_err_port_o             (pipe_err_port_o),
      .pipe_maint_result_valid_o   (pipe_maint_result_valid_o),
      .pipe_maint_retry_o          (pipe_maint_retry_o),
      .pipe_maint_op_o             (pipe_maint_op_o)
  );

  // tag write one cycle after P3, in the slot left empty at issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_write_q <= 1'b0;
    end else begin
      tag_write_q <= tag_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_write) begin
      tag_write_row_q <= fields::row_of(p3_op_q.req.line);
      tag_write_way_q <= p3_victim_way_q;
      tag_write_tag_q <= fields::tag_of(p3_op_q.req.line);
      tag_write_old_q <= p3_tag_row_q;
    end
  end

  // the allocation and held way of the operation leaving P3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_alloc_valid_q <= 1'b0;
      ahead_hold_valid_q  <= 1'b0;
    end else begin
      ahead_alloc_valid_q <= (p3_valid_q && pipe_trk_cmd_o.valid && pipe_trk_cmd_o.alloc
          && !pipe_trk_cmd_o.release_line) || trk_pipe_bypass_tail_valid_i;
      ahead_hold_valid_q <= p3_valid_q && pipe_trk_cmd_o.valid && pipe_trk_cmd_o.way_valid
          && !pipe_trk_cmd_o.repost;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_valid_q) begin
      ahead_alloc_entry_q <= trk_pipe_bypass_tail_valid_i ? trk_pipe_bypass_tail_i :
          pipe_trk_cmd_o.entry;
      ahead_hold_row_q <= fields::row_of(p3_op_q.req.line);
      ahead_hold_way_q <= pipe_trk_cmd_o.way[WayBits-1:0];
    end
  end

  logic unused;
  assign unused = ^{data_pipe_credit_i, amo_stored_valid_unused, trk_release_i, maint_queue_count};

endmodule
