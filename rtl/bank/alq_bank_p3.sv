module alq_bank_p3
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Sets = NumSets,
    parameter int unsigned Ways = NumWays,
    parameter int unsigned Trackers = NumTrackers,
    parameter int unsigned Victims = NumVictims,
    parameter logic [BankW-1:0] BankId = '0,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned WayBits = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned TagW = LineW - 2 - SetBits,
    localparam int unsigned PlruW = Ways - 1,
    localparam int unsigned StateRowW = PlruW + Ways * $bits(dir_entry_t),
    localparam int unsigned FreeCountW = $clog2(Trackers + 1),
    localparam int unsigned IndexW = (Trackers > 1) ? $clog2(Trackers) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // operation and lookup results
    input logic p3_valid_i,
    input pipe_op_t p3_op_i,
    input logic [SetW-1:0] p3_set_i,
    input logic [Ways-1:0][TagW-1:0] p3_tag_row_i,
    input logic [StateRowW-1:0] p3_row_i,
    input logic p3_set_conflict_i,
    input logic [Ways-1:0] p3_tag_match_i,
    input logic p3_victim_valid_i,
    input logic p3_victim_ahead_i,
    input logic [WayBits-1:0] p3_victim_way_i,
    input logic [Trackers-1:0] p3_tail_match_i,
    input logic p3_tail_release_i,
    input logic [EntryW-1:0] p3_tail_entry_i,
    input logic p3_vlock_i,
    input logic p3_vb_refill_i,
    input logic [3:0] p3_vb_refill_idx_i,
    input logic p3_vb_drain_i,
    input logic p3_same_line_i,
    input logic p3_behind_maint_i,
    input logic ahead_alloc_valid_i,
    input logic [EntryW-1:0] ahead_alloc_entry_i,
    input logic p3_credit_ok_i,
    input logic [DrainCountW-1:0] p3_queue_used_i,
    input amo_args_t p3_amo_i,
    input logic data_pipe_refused_clean_i,

    // tracker and victim buffer view
    input logic [Trackers-1:0] trk_tail_i,
    input logic [Trackers-1:0] trk_prefetch_i,
    input logic trk_alloc_valid_i,
    input logic [EntryW-1:0] trk_alloc_entry_i,
    input logic [FreeCountW-1:0] trk_free_count_i,
    input logic [Victims-1:0] data_pipe_vb_valid_i,
    input logic data_pipe_vb_free_valid_i,
    input logic [3:0] data_pipe_vb_free_idx_i,

    // array writes
    output logic state_write_o,
    output logic [StateRowW-1:0] state_write_row_o,
    output logic tag_write_o,

    // results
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
    output logic pipe_arb_amo_release_o,
    output logic pipe_rsp_valid_o,
    output bank_rsp_t pipe_rsp_o,
    output logic pipe_lookup_o,
    output logic pipe_hit_o,
    output logic pipe_miss_o,
    output logic pipe_writeback_o,
    output logic pipe_back_invalidate_o,
    output logic pipe_victim_hit_o,
    output logic pipe_err_valid_o,
    output line_addr_t pipe_err_line_o,
    output logic [PortW-1:0] pipe_err_port_o,
    output logic pipe_maint_result_valid_o,
    output logic pipe_maint_retry_o,
    output maint_op_t pipe_maint_op_o
);

  typedef struct packed {
    logic [PlruW-1:0] plru;
    dir_entry_t [Ways-1:0] dir;
  } state_row_t;

  typedef line_fields#(SetBits) fields;

  state_row_t p3_row;
  state_row_t state_write_row;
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
  logic p3_maint_request;

  p3_decision_t [1:0] decisions;
  p3_decision_t chosen;
  decision_t decision;
  logic vb_free_elsewhere;
  logic [PlruW-1:0] plru_next;
  logic [Ways-1:0] plru_victim_unused;
  logic [WayBits-1:0] plru_way_unused;
  logic plru_none_unused;

  assign p3_row = p3_row_i;

  // P3: hit way and victim
  always_comb begin
    p3_hit_way = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      p3_hit_ways[way] = p3_tag_match_i[way] && p3_row.dir[way].valid;
      if (p3_hit_ways[way]) begin
        p3_hit_way = p3_hit_way | WayBits'(way);
      end
    end
  end

  assign p3_hit = p3_hit_ways != '0;
  assign p3_hit_dir = p3_row.dir[p3_hit_way];
  assign p3_op_dir = p3_row.dir[p3_op_i.way[WayBits-1:0]];
  assign p3_victim_dir = p3_row.dir[p3_victim_way_i];

  assign p3_victim_line = line_of(
      {p3_tag_row_i[p3_victim_way_i], fields::set_of(p3_op_i.req.line)}, BankId
  );

  // P3: the line's last transaction, counting the one allocated just ahead
  assign p3_ahead_tail = p3_same_line_i && ahead_alloc_valid_i;
  assign p3_tail_shown = p3_ahead_tail || (p3_tail_match_i & trk_tail_i) != '0;
  assign p3_tail_release = !p3_ahead_tail && p3_tail_release_i;
  assign p3_tail_entry = p3_ahead_tail ? ahead_alloc_entry_i : p3_tail_entry_i;

  assign p3_tail_prefetch = trk_prefetch_i[p3_tail_entry[IndexW-1:0]];

  // A request is decided both as the head of its line and as chained behind the tail, and the
  // tail's release, known at P2 a cycle ahead, picks one.
  assign p3_chain_select = p3_op_i.kind == KindRequest && p3_tail_shown && !p3_tail_release;

  always_comb begin
    p3_chain_op = p3_op_i;
    p3_chain_op.kind = KindRequest;
  end

  // the request as head of its line and as chained behind the tail
  for (genvar chained = 0; chained < 2; chained++) begin : g_decide
    alq_bank_decide #(
        .Ports   (Ports),
        .Trackers(Trackers),
        .BankId  (BankId)
    ) u_decide (
        .op_i              (chained ? p3_chain_op : p3_op_i),
        .set_i             (p3_set_i),
        .set_conflict_i    (p3_set_conflict_i),
        .behind_maint_i    (p3_behind_maint_i),
        .hit_i             (p3_hit),
        .hit_way_i         (WayW'(p3_hit_way)),
        .hit_dir_i         (p3_hit_dir),
        .op_way_dir_i      (p3_op_dir),
        .victim_valid_i    (p3_victim_valid_i),
        .victim_ahead_i    (p3_victim_ahead_i),
        .victim_way_i      (WayW'(p3_victim_way_i)),
        .victim_dir_i      (p3_victim_dir),
        .victim_line_i     (p3_victim_line),
        .tail_valid_i      (1'(chained)),
        .tail_entry_i      (p3_tail_entry),
        .tail_prefetch_i   (p3_tail_prefetch),
        .victim_locked_i   (p3_vlock_i),
        .vb_refill_i       (p3_vb_refill_i),
        .vb_refill_victim_i(p3_vb_refill_idx_i),
        .vb_drain_i        (p3_vb_drain_i),
        .alloc_valid_i     (trk_alloc_valid_i),
        .alloc_entry_i     (trk_alloc_entry_i),
        .free_count_i      (trk_free_count_i),
        .vb_free_valid_i   (data_pipe_vb_free_valid_i),
        .vb_free_victim_i  (data_pipe_vb_free_idx_i),
        .credit_ok_i       (p3_credit_ok_i),
        .queue_used_i      (p3_queue_used_i),
        .amo_i             (p3_amo_i),
        .refused_clean_i   (data_pipe_refused_clean_i),
        .decision_o        (decisions[chained])
    );
  end

  // The single free victim entry is offered to the pipes in turn. An operation that finds it
  // offered to the other pipe can take it a cycle later, so it waits for no event.
  assign vb_free_elsewhere = !data_pipe_vb_free_valid_i && !(&data_pipe_vb_valid_i);

  assign chosen = decisions[p3_chain_select];

  always_comb begin
    decision = chosen.outcome;
    if (decision.retry_cause == ReplayNoVictim && vb_free_elsewhere) begin
      decision.retry_wait = WaitNone;
      decision.trk_cmd.repost_wait = WaitNone;
    end
  end

  // P3: row write with the replacement touch
  alq_plru #(
      .WAYS(Ways)
  ) u_touch (
      .state_i     (p3_row.plru),
      .valid_i     ('0),
      .mask_i      ('1),
      .victim_o    (plru_victim_unused),
      .victim_way_o(plru_way_unused),
      .none_o      (plru_none_unused),
      .touch_way_i (decision.row_way[WayBits-1:0]),
      .state_o     (plru_next)
  );

  always_comb begin
    state_write_row = p3_row;
    state_write_row.dir[decision.row_way[WayBits-1:0]] = decision.row_dir;
    if (decision.plru_touch) begin
      state_write_row.plru = plru_next;
    end
  end

  assign state_write_o = p3_valid_i && decision.row_write;

  // outputs
  always_comb begin
    pipe_trk_cmd_o = decision.trk_cmd;
    pipe_trk_cmd_o.valid = p3_valid_i && decision.trk_cmd.valid;
  end

  assign pipe_snp_o = decision.snp;
  assign pipe_data_cmd_o = decision.data;
  assign pipe_data_vb_alloc_o = decision.vb_alloc;
  assign pipe_data_vb_refill_o = decision.vb_refill;
  assign pipe_data_unmatch_o = decision.vb_unmatch;
  assign pipe_data_slot_clear_entry_o = chosen.slot_clear_entry;
  assign pipe_rsp_o = decision.rsp;
  assign pipe_arb_replay_valid_o = p3_valid_i && chosen.replay_valid && !p3_maint_request;
  assign pipe_arb_replay_o.req = p3_op_i.req;
  assign pipe_arb_replay_o.cause = decision.retry_cause;
  assign pipe_arb_replay_o.wait_on = decision.retry_wait;
  assign pipe_err_valid_o = p3_valid_i && decision.protocol_error;
  assign pipe_snp_valid_o = p3_valid_i && decision.snp_valid;
  assign pipe_data_cmd_valid_o = p3_valid_i && decision.data_valid;
  assign pipe_data_atomic_clean_o = p3_valid_i && chosen.atomic_clean;
  assign pipe_data_vb_alloc_valid_o = p3_valid_i && decision.vb_alloc_valid;
  assign pipe_data_vb_refill_valid_o = p3_valid_i && decision.vb_refill_valid;
  assign pipe_data_unmatch_valid_o = p3_valid_i && decision.vb_unmatch_valid;
  assign pipe_data_slot_clear_valid_o = p3_valid_i && decision.slot_clear_valid;
  assign pipe_rsp_valid_o = p3_valid_i && decision.rsp_valid;
  assign pipe_lookup_o = p3_valid_i && chosen.lookup;
  assign pipe_hit_o = p3_valid_i && chosen.hit;
  assign pipe_miss_o = p3_valid_i && chosen.miss;
  assign pipe_writeback_o = p3_valid_i && decision.writeback;
  assign pipe_back_invalidate_o = p3_valid_i && decision.back_invalidate;
  assign pipe_victim_hit_o = p3_valid_i && decision.victim_hit;
  assign pipe_err_line_o = p3_op_i.req.line;
  assign pipe_err_port_o = p3_op_i.req.src[PortW-1:0];

  // maintenance results, a returned operation goes back to the engine
  assign p3_maint_request = p3_op_i.kind == KindRequest && p3_op_i.req.src == SrcMaint;
  assign pipe_maint_result_valid_o = p3_valid_i && p3_maint_request;
  assign pipe_maint_retry_o = pipe_maint_result_valid_o && chosen.replay_valid;
  assign pipe_maint_op_o.opcode = p3_op_i.req.opcode;
  assign pipe_maint_op_o.by_way = p3_op_i.way_valid;
  assign pipe_maint_op_o.line = p3_op_i.req.line;
  assign pipe_maint_op_o.way = p3_op_i.way;

  assign state_write_row_o = state_write_row;
  assign tag_write_o = p3_valid_i && decision.tag_write;
  assign pipe_arb_amo_release_o = p3_valid_i && !chosen.replay_valid && p3_op_i.kind == KindRequest
      && p3_op_i.req.opcode == OpAtomic && p3_op_i.req.src < SrcW'(Ports);

  logic unused;
  assign unused = ^{plru_victim_unused, plru_way_unused, plru_none_unused, p3_hit_dir.owner,
                    decision.row_way, decision.retry, decision.way_wait};

endmodule
