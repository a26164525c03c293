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

    input way_mask_t [Ports-1:0] ctrl_bank_port_mask_i,
    input way_mask_t [NumIoClasses-1:0] ctrl_bank_io_mask_i,

    // P3 results
    output trk_cmd_t pipe_trk_cmd_o,
    output logic pipe_snp_valid_o,
    output snp_req_t pipe_snp_o,
    output logic pipe_data_cmd_valid_o,
    output darr_cmd_t pipe_data_cmd_o,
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

  typedef struct packed {
    logic row_write;
    logic [WayW-1:0] row_way;
    dir_entry_t row_dir;
    logic plru_touch;
    logic tag_write;
    trk_cmd_t trk_cmd;
    logic snp_valid;
    snp_req_t snp;
    logic data_valid;
    darr_cmd_t data;
    logic vb_alloc_valid;
    vb_alloc_t vb_alloc;
    logic vb_refill_valid;
    vb_refill_t vb_refill;
    logic vb_unmatch_valid;
    logic [3:0] vb_unmatch;
    logic slot_clear_valid;
    logic [EntryW-1:0] slot_clear_entry;
    logic replay_valid;
    replay_cause_e replay_cause;
    wait_e replay_wait;
    logic rsp_valid;
    bank_rsp_t rsp;
    logic lookup;
    logic hit;
    logic miss;
    logic writeback;
    logic back_invalidate;
    logic victim_hit;
    logic protocol_error;
  } p3_decision_t;

  typedef line_fields#(SetBits) fields;

  // issue
  logic init_done;
  logic tag_write_q;
  logic can_issue;
  logic issue_valid;
  pipe_op_t issue_op;
  logic maint_turn_q;
  bank_req_t maint_issue_req;
  logic p3_maint_request;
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

  // P3 decision
  logic [Ways-1:0] p3_hit_ways;
  logic p3_hit;
  logic [WayBits-1:0] p3_hit_way;
  dir_entry_t p3_hit_dir;
  dir_entry_t p3_op_dir;
  dir_entry_t p3_victim_dir;
  line_addr_t p3_victim_line;
  logic p3_ahead_tail;
  logic p3_tail_shown;
  logic p3_tail_release;
  logic [EntryW-1:0] p3_tail_entry;
  logic p3_tail_prefetch;
  logic p3_chain_select;
  pipe_op_t p3_chain_op;
  logic [SetW-1:0] p3_set;
  logic [SubbankW-1:0] p3_subbank;
  logic [NumSubbanks-1:0][2:0] credit_q;
  logic [OperandCountW-1:0] operand_credit_q;
  logic operand_take;
  logic p3_credit_ok;
  logic [DrainCountW-1:0] p3_queue_used;

  p3_decision_t decision;
  logic vb_free_elsewhere;
  p3_decision_t [1:0] decisions;
  logic [PlruW-1:0] plru_next;
  logic [Ways-1:0] plru_victim_unused;
  logic [WayBits-1:0] plru_way_unused;
  logic plru_none_unused;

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

  // issue, completions first
  assign can_issue = init_done && !tag_write_q && issue_allow_i;
  assign pipe_trk_take_o = can_issue && trk_pipe_valid_i;
  assign pipe_arb_take_o = can_issue && !trk_pipe_valid_i && arb_pipe_valid_i
      && (!maint_pipe_valid_i || !maint_turn_q);
  assign issue_valid = pipe_trk_take_o || pipe_maint_take_o || pipe_arb_take_o;

  always_comb begin
    issue_op = trk_pipe_op_i;
    if (!trk_pipe_valid_i) begin
      issue_op = '0;
      issue_op.kind = KindRequest;
      issue_op.req = arb_pipe_req_i;
      if (pipe_maint_take_o) begin
        issue_op.req = maint_issue_req;
        issue_op.way_valid = maint_pipe_op_i.by_way;
        issue_op.way = maint_pipe_op_i.way;
      end
    end
  end

  // maintenance and new requests in turn, after re-entries
  assign pipe_maint_take_o = can_issue && !trk_pipe_valid_i && maint_pipe_valid_i
      && (maint_turn_q || !arb_pipe_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_turn_q <= 1'b0;
    end else if (pipe_maint_take_o || pipe_arb_take_o) begin
      maint_turn_q <= pipe_arb_take_o;
    end
  end

  always_comb begin
    maint_issue_req = '0;
    maint_issue_req.opcode = maint_pipe_op_i.opcode;
    maint_issue_req.src = SrcMaint;
    maint_issue_req.line = maint_pipe_op_i.line;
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
      .tag_write_i             (p3_valid_q && decision.tag_write),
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
  assign pipe_arb_amo_release_o = p3_valid_q && !decision.replay_valid && p3_op_q.kind == KindRequest
      && p3_op_q.req.opcode == OpAtomic && p3_op_q.req.src < SrcW'(Ports);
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

  always_comb begin
    p3_hit_way = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      p3_hit_ways[way] = p3_tag_match_q[way] && p3_row_q.dir[way].valid;
      if (p3_hit_ways[way]) begin
        p3_hit_way = p3_hit_way | WayBits'(way);
      end
    end
  end

  assign p3_hit = p3_hit_ways != '0;
  assign p3_hit_dir = p3_row_q.dir[p3_hit_way];
  assign p3_op_dir = p3_row_q.dir[p3_op_q.way[WayBits-1:0]];
  assign p3_victim_dir = p3_row_q.dir[p3_victim_way_q];
  assign p3_set = SetW'(fields::set_of(p3_op_q.req.line));
  assign p3_victim_line = line_of(
      {p3_tag_row_q[p3_victim_way_q], fields::set_of(p3_op_q.req.line)}, BankId
  );

  // P3: the line's last transaction, counting the one allocated just ahead
  assign p3_ahead_tail = p3_same_line_q && ahead_alloc_valid_q;
  assign p3_tail_shown = p3_ahead_tail || (p3_tail_match_q & trk_tail_i) != '0;
  assign p3_tail_release = !p3_ahead_tail && p3_tail_release_q;
  assign p3_tail_entry = p3_ahead_tail ? ahead_alloc_entry_q : p3_tail_entry_q;

  assign p3_tail_prefetch = trk_prefetch_i[p3_tail_entry[IndexW-1:0]];

  // sub-bank credits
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

  // A request is decided both as the head of its line and as chained behind the tail, and the
  // tail's release, known at P2 a cycle ahead, picks one.
  assign p3_chain_select = p3_op_q.kind == KindRequest && p3_tail_shown && !p3_tail_release;

  always_comb begin
    p3_chain_op = p3_op_q;
    p3_chain_op.kind = KindRequest;
  end

  // the request as head of its line and as chained behind the tail
  for (genvar chained = 0; chained < 2; chained++) begin : g_decide
    alq_bank_decide #(
        .Ports   (Ports),
        .Trackers(Trackers),
        .BankId  (BankId)
    ) u_decide (
        .op_i              (chained ? p3_chain_op : p3_op_q),
        .set_i             (p3_set),
        .set_conflict_i    (p3_set_conflict_q),
        .behind_maint_i    (p3_behind_maint_q),
        .hit_i             (p3_hit),
        .hit_way_i         (WayW'(p3_hit_way)),
        .hit_dir_i         (p3_hit_dir),
        .op_way_dir_i      (p3_op_dir),
        .victim_valid_i    (p3_victim_valid_q),
        .victim_ahead_i    (p3_victim_ahead_q),
        .victim_way_i      (WayW'(p3_victim_way_q)),
        .victim_dir_i      (p3_victim_dir),
        .victim_line_i     (p3_victim_line),
        .tail_valid_i      (1'(chained)),
        .tail_entry_i      (p3_tail_entry),
        .tail_prefetch_i   (p3_tail_prefetch),
        .victim_locked_i   (p3_vlock_q),
        .vb_refill_i       (p3_vb_refill_q),
        .vb_refill_victim_i(p3_vb_refill_idx_q),
        .vb_drain_i        (p3_vb_drain_q),
        .alloc_valid_i     (trk_alloc_valid_i),
        .alloc_entry_i     (trk_alloc_entry_i),
        .free_count_i      (trk_free_count_i),
        .vb_free_valid_i   (data_pipe_vb_free_valid_i),
        .vb_free_victim_i  (data_pipe_vb_free_idx_i),
        .credit_ok_i       (p3_credit_ok),
        .queue_used_i      (p3_queue_used),
        .amo_i             (p3_amo),
        .row_write_o       (decisions[chained].row_write),
        .row_way_o         (decisions[chained].row_way),
        .row_dir_o         (decisions[chained].row_dir),
        .plru_touch_o      (decisions[chained].plru_touch),
        .tag_write_o       (decisions[chained].tag_write),
        .trk_cmd_o         (decisions[chained].trk_cmd),
        .snp_valid_o       (decisions[chained].snp_valid),
        .snp_o             (decisions[chained].snp),
        .data_valid_o      (decisions[chained].data_valid),
        .data_o            (decisions[chained].data),
        .vb_alloc_valid_o  (decisions[chained].vb_alloc_valid),
        .vb_alloc_o        (decisions[chained].vb_alloc),
        .vb_refill_valid_o (decisions[chained].vb_refill_valid),
        .vb_refill_o       (decisions[chained].vb_refill),
        .vb_unmatch_valid_o(decisions[chained].vb_unmatch_valid),
        .vb_unmatch_o      (decisions[chained].vb_unmatch),
        .slot_clear_valid_o(decisions[chained].slot_clear_valid),
        .slot_clear_entry_o(decisions[chained].slot_clear_entry),
        .replay_valid_o    (decisions[chained].replay_valid),
        .replay_cause_o    (decisions[chained].replay_cause),
        .replay_wait_o     (decisions[chained].replay_wait),
        .rsp_valid_o       (decisions[chained].rsp_valid),
        .rsp_o             (decisions[chained].rsp),
        .lookup_o          (decisions[chained].lookup),
        .hit_o             (decisions[chained].hit),
        .miss_o            (decisions[chained].miss),
        .writeback_o       (decisions[chained].writeback),
        .back_invalidate_o (decisions[chained].back_invalidate),
        .victim_hit_o      (decisions[chained].victim_hit),
        .protocol_error_o  (decisions[chained].protocol_error)
    );
  end

  // The single free victim entry is offered to the pipes in turn. An operation that finds it
  // offered to the other pipe can take it a cycle later, so it waits for no event.
  assign vb_free_elsewhere = !data_pipe_vb_free_valid_i && !(&data_pipe_vb_valid_i);

  always_comb begin
    decision = decisions[p3_chain_select];
    if (decision.replay_cause == ReplayNoVictim && vb_free_elsewhere) begin
      decision.replay_wait = WaitNone;
      decision.trk_cmd.repost_wait = WaitNone;
    end
  end

  // P3: row write with the replacement touch
  alq_plru #(
      .WAYS(Ways)
  ) u_touch (
      .state_i     (p3_row_q.plru),
      .valid_i     ('0),
      .mask_i      ('1),
      .victim_o    (plru_victim_unused),
      .victim_way_o(plru_way_unused),
      .none_o      (plru_none_unused),
      .touch_way_i (decision.row_way[WayBits-1:0]),
      .state_o     (plru_next)
  );

  always_comb begin
    state_write_row = p3_row_q;
    state_write_row.dir[decision.row_way[WayBits-1:0]] = decision.row_dir;
    if (decision.plru_touch) begin
      state_write_row.plru = plru_next;
    end
  end

  assign state_write = p3_valid_q && decision.row_write;

  // tag write one cycle after P3, in the slot left empty at issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_write_q <= 1'b0;
    end else begin
      tag_write_q <= p3_valid_q && decision.tag_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_valid_q && decision.tag_write) begin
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

  // outputs
  always_comb begin
    pipe_trk_cmd_o = decision.trk_cmd;
    pipe_trk_cmd_o.valid = p3_valid_q && decision.trk_cmd.valid;
  end

  assign pipe_snp_o = decision.snp;
  assign pipe_data_cmd_o = decision.data;
  assign pipe_data_vb_alloc_o = decision.vb_alloc;
  assign pipe_data_vb_refill_o = decision.vb_refill;
  assign pipe_data_unmatch_o = decision.vb_unmatch;
  assign pipe_data_slot_clear_entry_o = decision.slot_clear_entry;
  assign pipe_rsp_o = decision.rsp;
  assign pipe_arb_replay_valid_o = p3_valid_q && decision.replay_valid && !p3_maint_request;
  assign pipe_arb_replay_o.req = p3_op_q.req;
  assign pipe_arb_replay_o.cause = decision.replay_cause;
  assign pipe_arb_replay_o.wait_on = decision.replay_wait;
  assign pipe_err_valid_o = p3_valid_q && decision.protocol_error;
  assign pipe_snp_valid_o = p3_valid_q && decision.snp_valid;
  assign pipe_data_cmd_valid_o = p3_valid_q && decision.data_valid;
  assign pipe_data_vb_alloc_valid_o = p3_valid_q && decision.vb_alloc_valid;
  assign pipe_data_vb_refill_valid_o = p3_valid_q && decision.vb_refill_valid;
  assign pipe_data_unmatch_valid_o = p3_valid_q && decision.vb_unmatch_valid;
  assign pipe_data_slot_clear_valid_o = p3_valid_q && decision.slot_clear_valid;
  assign pipe_rsp_valid_o = p3_valid_q && decision.rsp_valid;
  assign pipe_lookup_o = p3_valid_q && decision.lookup;
  assign pipe_hit_o = p3_valid_q && decision.hit;
  assign pipe_miss_o = p3_valid_q && decision.miss;
  assign pipe_writeback_o = p3_valid_q && decision.writeback;
  assign pipe_back_invalidate_o = p3_valid_q && decision.back_invalidate;
  assign pipe_victim_hit_o = p3_valid_q && decision.victim_hit;
  assign pipe_err_line_o = p3_op_q.req.line;
  assign pipe_err_port_o = p3_op_q.req.src[PortW-1:0];

  // maintenance results, a returned operation goes back to the engine
  assign p3_maint_request = p3_op_q.kind == KindRequest && p3_op_q.req.src == SrcMaint;
  assign pipe_maint_result_valid_o = p3_valid_q && p3_maint_request;
  assign pipe_maint_retry_o = decision.replay_valid;
  assign pipe_maint_op_o.opcode = p3_op_q.req.opcode;
  assign pipe_maint_op_o.by_way = p3_op_q.way_valid;
  assign pipe_maint_op_o.line = p3_op_q.req.line;
  assign pipe_maint_op_o.way = p3_op_q.way;

  logic unused;
  assign unused = ^{plru_victim_unused, plru_way_unused, plru_none_unused,
                    p3_hit_dir.owner, data_pipe_credit_i,
                    decision.row_way, amo_stored_valid_unused, trk_release_i};

endmodule
