module alq_bank_decide
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Trackers = NumTrackers,
    parameter logic [BankW-1:0] BankId = '0,
    localparam int unsigned FreeCountW = $clog2(Trackers + 1),
    localparam int unsigned Reserve = (PrefetchReserve < Trackers) ? PrefetchReserve : Trackers - 1
) (
    input pipe_op_t op_i,
    input logic [SetW-1:0] set_i,
    input logic set_conflict_i,
    input logic behind_maint_i,

    // lookup result
    input logic hit_i,
    input logic [WayW-1:0] hit_way_i,
    input dir_entry_t hit_dir_i,
    input dir_entry_t op_way_dir_i,
    input logic victim_valid_i,
    input logic victim_ahead_i,
    input logic [WayW-1:0] victim_way_i,
    input dir_entry_t victim_dir_i,
    input line_addr_t victim_line_i,

    // line status
    input logic tail_valid_i,
    input logic [EntryW-1:0] tail_entry_i,
    input logic tail_prefetch_i,
    input logic victim_locked_i,
    input logic vb_refill_i,
    input logic [3:0] vb_refill_victim_i,
    input logic vb_drain_i,

    // resources
    input logic alloc_valid_i,
    input logic [EntryW-1:0] alloc_entry_i,
    input logic [FreeCountW-1:0] free_count_i,
    input logic vb_free_valid_i,
    input logic [3:0] vb_free_victim_i,
    input logic credit_ok_i,
    input logic [DrainCountW-1:0] queue_used_i,
    input amo_args_t amo_i,

    // directory row update
    output logic row_write_o,
    output logic [WayW-1:0] row_way_o,
    output dir_entry_t row_dir_o,
    output logic plru_touch_o,
    output logic tag_write_o,

    output trk_cmd_t trk_cmd_o,
    output logic snp_valid_o,
    output snp_req_t snp_o,
    output logic data_valid_o,
    output darr_cmd_t data_o,
    output logic vb_alloc_valid_o,
    output vb_alloc_t vb_alloc_o,
    output logic vb_refill_valid_o,
    output vb_refill_t vb_refill_o,
    output logic vb_unmatch_valid_o,
    output logic [3:0] vb_unmatch_o,
    output logic slot_clear_valid_o,
    output logic [EntryW-1:0] slot_clear_entry_o,
    output logic replay_valid_o,
    output replay_cause_e replay_cause_o,
    output wait_e replay_wait_o,
    output logic rsp_valid_o,
    output bank_rsp_t rsp_o,

    output logic lookup_o,
    output logic hit_o,
    output logic miss_o,
    output logic writeback_o,
    output logic back_invalidate_o,
    output logic victim_hit_o,
    output logic protocol_error_o
);

  logic from_port;
  logic [PortW-1:0] port;
  port_vec_t requester;
  port_vec_t others;
  logic owner_other;
  logic requester_owns;
  logic is_prefetch;
  logic alloc_ok;
  logic [EntryW-1:0] entry;
  bank_op_e opcode;
  logic retry;
  replay_cause_e retry_cause;
  wait_e retry_wait;
  logic victim_needs_buffer;
  logic victim_has_holders;
  port_vec_t resume_drop;
  grant_hdr_t grant;
  logic amo_ok;

  // i/o requests
  logic io_read;
  logic io_write;
  logic io_full;
  logic io_write_snoop;
  logic io_no_way;
  logic way_wait;

  // tracker wait
  wait_e tracker_wait;

  // requester
  assign from_port = (op_i.req.src < SrcW'(Ports));
  assign port = op_i.req.src[PortW-1:0];
  assign requester = from_port ? (port_vec_t'(1) << port) : '0;
  assign others = hit_dir_i.sharers & ~requester;
  assign owner_other = hit_dir_i.owner_valid && (hit_dir_i.owner != port || !from_port);
  assign requester_owns = from_port && hit_i && hit_dir_i.owner_valid && hit_dir_i.owner == port;
  assign is_prefetch = (op_i.req.src == SrcPrefetch) || (op_i.req.opcode == OpPrefetch);
  assign alloc_ok = alloc_valid_i && (!is_prefetch || free_count_i > FreeCountW'(Reserve));

  // The last free entry is offered to the pipes in turn. A request that finds it offered to the
  // other pipe can take it a cycle later, so it waits for no event, since none may ever come.
  assign tracker_wait = (!alloc_valid_i && free_count_i != '0
                         && (!is_prefetch || free_count_i > FreeCountW'(Reserve))) ? WaitNone
      : WaitTracker;
  assign entry = (op_i.kind == KindRequest) ? alloc_entry_i : op_i.entry;

  // an upgrade that lost its shared copy is served as a read for ownership
  always_comb begin
    opcode = op_i.req.opcode;
    if (opcode == OpUpgrade && op_i.kind inside {KindRequest, KindWake}
        && !(hit_i && (hit_dir_i.sharers & requester) != '0)) begin
      opcode = OpReadUnique;
    end
  end

  assign victim_has_holders = victim_dir_i.valid && victim_dir_i.sharers != '0;
  assign victim_needs_buffer = victim_dir_i.valid
      && (victim_dir_i.dirty || victim_dir_i.owner_valid);
  assign resume_drop = op_i.snoop_targets & ~op_i.snoop_keep;

  assign io_read = (op_i.req.opcode == OpIoRead);
  assign io_write = (op_i.req.opcode == OpIoWrite);
  assign io_full = io_write && op_i.req.io_full;
  assign io_write_snoop = io_write && hit_dir_i.sharers != '0;
  assign io_no_way = !victim_valid_i || (victim_needs_buffer && !vb_free_valid_i);

  // an atomic names a known operation on a naturally aligned word
  assign amo_ok = (op_i.req.amo_op <= AmoCas)
      && (op_i.req.amo_size64 ? (op_i.req.offset[2:0] == '0) : (op_i.req.offset[1:0] == '0));

  always_comb begin
    grant = '0;
    grant.dst = port;
    grant.txn = op_i.req.txn;
    grant.id = {BankId, entry};
    grant.status = StatusOk;
    grant.opcode = (opcode == OpReadShared) ? DatGrantS : DatGrantM;
    grant.to_io = io_read;
  end

  // maintenance
  logic maint_op;
  logic maint_by_way;
  logic maint_keep_data;
  logic maint_finish;
  logic [WayW-1:0] maint_way;
  dir_entry_t maint_dir;
  port_vec_t maint_targets;
  trk_cmd_t maint_trk;
  snp_req_t maint_snp;
  darr_cmd_t maint_data;

  assign maint_op = (op_i.req.src == SrcMaint)
      && (op_i.req.opcode inside {OpClean, OpInvalidate, OpCleanInval});
  assign maint_by_way = (op_i.kind == KindRequest) && op_i.way_valid;
  assign maint_keep_data = (op_i.req.opcode != OpInvalidate);
  assign maint_way = maint_by_way ? op_i.way : hit_way_i;

  always_comb begin
    maint_dir = hit_i ? hit_dir_i : '0;
    if (maint_by_way) begin
      maint_dir = op_way_dir_i;
    end
  end

  always_comb begin
    maint_targets = maint_dir.sharers;
    if (op_i.req.opcode == OpClean) begin
      maint_targets = maint_dir.owner_valid ? (port_vec_t'(1) << maint_dir.owner) : '0;
    end
    if (!maint_dir.valid) begin
      maint_targets = '0;
    end
  end

  always_comb begin
    maint_trk = '0;
    maint_trk.entry = entry;
    maint_trk.line = op_i.req.line;
    maint_trk.opcode = op_i.req.opcode;
    maint_trk.src = op_i.req.src;
    maint_trk.txn = op_i.req.txn;
    maint_trk.way = op_i.way;
    maint_trk.way_valid = op_i.way_valid;
    maint_trk.subbank = set_i[SubbankW-1:0];
    maint_snp = '0;
    maint_snp.entry = entry;
    maint_snp.line = op_i.req.line;
    maint_data = '0;
    maint_data.set = set_i;
    maint_data.entry = entry;
    maint_data.line = op_i.req.line;
  end

  always_comb begin
    row_write_o = 1'b0;
    row_way_o = op_i.way;
    row_dir_o = op_way_dir_i;
    plru_touch_o = 1'b0;
    tag_write_o = 1'b0;
    trk_cmd_o = '0;
    trk_cmd_o.entry = entry;
    trk_cmd_o.line = op_i.req.line;
    trk_cmd_o.opcode = opcode;
    trk_cmd_o.src = op_i.req.src;
    trk_cmd_o.txn = op_i.req.txn;
    trk_cmd_o.way = op_i.way;
    trk_cmd_o.way_valid = op_i.way_valid;
    trk_cmd_o.subbank = set_i[SubbankW-1:0];
    trk_cmd_o.mask_index = op_i.req.mask_index;
    trk_cmd_o.io_full = op_i.req.io_full;
    snp_valid_o = 1'b0;
    snp_o = '0;
    snp_o.entry = entry;
    snp_o.line = op_i.req.line;
    data_valid_o = 1'b0;
    data_o = '0;
    data_o.set = set_i;
    data_o.entry = entry;
    data_o.line = op_i.req.line;
    data_o.grant = grant;
    data_o.amo = amo_i;
    vb_alloc_valid_o = 1'b0;
    vb_alloc_o = '0;
    vb_refill_valid_o = 1'b0;
    vb_refill_o = '0;
    vb_unmatch_valid_o = 1'b0;
    vb_unmatch_o = vb_refill_victim_i;
    way_wait = 1'b0;
    slot_clear_valid_o = 1'b0;
    slot_clear_entry_o = entry;
    retry = 1'b0;
    retry_cause = ReplaySetAlloc;
    retry_wait = WaitNone;
    rsp_valid_o = 1'b0;
    rsp_o = '0;
    rsp_o.dst = port;
    rsp_o.msg.txn = op_i.req.txn;
    rsp_o.msg.id = {BankId, entry};
    rsp_o.msg.status = StatusOk;
    lookup_o = 1'b0;
    hit_o = 1'b0;
    miss_o = 1'b0;
    writeback_o = 1'b0;
    back_invalidate_o = 1'b0;
    victim_hit_o = 1'b0;
    protocol_error_o = 1'b0;
    maint_finish = 1'b0;

    unique case (op_i.kind)
      KindRequest, KindWake: begin
        if (op_i.kind == KindRequest && op_i.req.opcode == OpAtomic && !amo_ok) begin
          // misaligned or unknown, answered without effect
          protocol_error_o = 1'b1;
          rsp_valid_o = 1'b1;
          rsp_o.msg.opcode = RspAtomicResult;
          rsp_o.msg.id = '0;
          rsp_o.msg.status = StatusUnsupported;
        end else if (set_conflict_i) begin
          retry = 1'b1;
          retry_cause = ReplaySetAlloc;
        end else if (op_i.kind == KindRequest && behind_maint_i) begin
          // A line operation just ahead may have moved the line into a victim entry that
          // P2 could not see yet, so the request looks the line up again.
          retry = 1'b1;
          retry_cause = ReplaySetAlloc;
        end else if (op_i.kind == KindRequest && op_i.req.opcode == OpEvict) begin
          rsp_valid_o = 1'b1;
          rsp_o.msg.opcode = RspEvictAck;
          rsp_o.msg.id = '0;
          if (hit_i) begin
            row_write_o = 1'b1;
            row_way_o = hit_way_i;
            row_dir_o = hit_dir_i;
            row_dir_o.sharers = hit_dir_i.sharers & ~requester;
            row_dir_o.owner_valid = hit_dir_i.owner_valid && !requester_owns;
          end
        end else if (op_i.kind == KindRequest && op_i.req.opcode == OpWriteBack) begin
          if (victim_locked_i || (tail_valid_i && requester_owns)) begin
            // the line's snoop or grant acknowledgment from this port is still due
            retry = 1'b1;
            retry_cause = ReplayWaysBusy;
            retry_wait = victim_locked_i ? WaitUnlock : WaitTracker;
          end else if (!tail_valid_i && requester_owns) begin
            if (!alloc_ok) begin
              retry = 1'b1;
              retry_cause = ReplayNoTracker;
              retry_wait = tracker_wait;
            end else begin
              writeback_o = 1'b1;
              rsp_valid_o = 1'b1;
              rsp_o.msg.opcode = RspWriteBackGo;
              row_write_o = 1'b1;
              row_way_o = hit_way_i;
              row_dir_o = hit_dir_i;
              row_dir_o.sharers = hit_dir_i.sharers & ~requester;
              row_dir_o.owner_valid = 1'b0;
              slot_clear_valid_o = 1'b1;
              trk_cmd_o.valid = 1'b1;
              trk_cmd_o.alloc = 1'b1;
              trk_cmd_o.phase = PhaseWbData;
              trk_cmd_o.way_valid = 1'b1;
              trk_cmd_o.way = hit_way_i;
            end
          end else begin
            rsp_valid_o = 1'b1;
            rsp_o.msg.opcode = RspWriteBackAck;
            rsp_o.msg.id = '0;
            if (hit_i && !tail_valid_i) begin
              row_write_o = 1'b1;
              row_way_o = hit_way_i;
              row_dir_o = hit_dir_i;
              row_dir_o.sharers = hit_dir_i.sharers & ~requester;
              row_dir_o.owner_valid = hit_dir_i.owner_valid && !requester_owns;
            end
          end
        end else if (op_i.kind == KindRequest && !(opcode inside {OpReadShared, OpReadUnique,
                                                                  OpUpgrade, OpPrefetch, OpIoRead,
                                                                  OpIoWrite, OpAtomic})) begin
          // maintenance operations have no path through this bank yet
          protocol_error_o = 1'b1;
        end else if (op_i.kind == KindRequest && is_prefetch && (hit_i || tail_valid_i
                     || victim_locked_i || !alloc_ok)) begin
          // A prefetch that hits, meets a busy line or finds no tracker entry it may take is
          // dropped, so that it never holds a replay slot that a demand could use.
        end else if (victim_locked_i) begin
          retry = 1'b1;
          retry_cause = ReplayWaysBusy;
          retry_wait = WaitUnlock;
        end else if (op_i.kind == KindRequest && tail_valid_i && tail_prefetch_i && from_port
                     && opcode != OpAtomic) begin
          // a demand takes over a prefetch whose data has not arrived yet
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.entry = tail_entry_i;
          trk_cmd_o.takeover = 1'b1;
          trk_cmd_o.phase = PhaseFill;
          trk_cmd_o.opcode = (opcode == OpUpgrade) ? OpReadUnique : opcode;
        end else if (op_i.kind == KindRequest && tail_valid_i) begin
          // chain behind the last transaction of the line
          if (!alloc_ok) begin
            retry = 1'b1;
            retry_cause = ReplayNoTracker;
            retry_wait = tracker_wait;
          end else begin
            slot_clear_valid_o = 1'b1;
            trk_cmd_o.valid = 1'b1;
            trk_cmd_o.alloc = 1'b1;
            trk_cmd_o.phase = PhaseChained;
            trk_cmd_o.opcode = op_i.req.opcode;
            trk_cmd_o.way_valid = 1'b0;
            trk_cmd_o.chain = 1'b1;
            trk_cmd_o.prev = tail_entry_i;
          end
        end else if (op_i.kind == KindRequest && !alloc_ok) begin
          retry = 1'b1;
          retry_cause = ReplayNoTracker;
          retry_wait = tracker_wait;
        end else if (opcode == OpAtomic && hit_i) begin
          // atomic hit at the head of the line
          lookup_o = 1'b1;
          hit_o = 1'b1;
          plru_touch_o = 1'b1;
          row_write_o = 1'b1;
          row_way_o = hit_way_i;
          row_dir_o = hit_dir_i;
          if (hit_dir_i.sharers != '0) begin
            // every holder is invalidated first, the requester included
            snp_valid_o = 1'b1;
            snp_o.opcode = SnpInv;
            snp_o.targets = hit_dir_i.sharers;
            slot_clear_valid_o = (op_i.kind == KindRequest);
            trk_cmd_o.valid = 1'b1;
            trk_cmd_o.alloc = (op_i.kind == KindRequest);
            trk_cmd_o.phase = PhaseSnoop;
            trk_cmd_o.way_valid = 1'b1;
            trk_cmd_o.way = hit_way_i;
          end else if (!credit_ok_i) begin
            retry = 1'b1;
            retry_cause = ReplaySubbankFull;
            retry_wait = WaitCredit;
          end else begin
            // The line is released at once, because its later operations queue behind the
            // atomic in the same sub-bank. A request at the head takes no entry.
            row_dir_o.dirty = 1'b1;
            data_valid_o = 1'b1;
            data_o.opcode = DaAtomic;
            data_o.way = hit_way_i;
            if (op_i.kind == KindWake) begin
              trk_cmd_o.valid = 1'b1;
              trk_cmd_o.phase = PhaseDrain;
              trk_cmd_o.release_line = 1'b1;
              trk_cmd_o.drain_count = queue_used_i + 1'b1;
            end
          end
        end else if (hit_i && (io_read || io_write)) begin
          // i/o request that hits at the head of its line
          if ((io_read && hit_dir_i.owner_valid) || io_write_snoop) begin
            lookup_o = 1'b1;
            hit_o = 1'b1;
            snp_valid_o = 1'b1;
            snp_o.opcode = io_read ? SnpDown : SnpInv;
            snp_o.targets = io_read ? (port_vec_t'(1) << hit_dir_i.owner) : hit_dir_i.sharers;
            plru_touch_o = 1'b1;
            row_write_o = 1'b1;
            row_way_o = hit_way_i;
            row_dir_o = hit_dir_i;
            slot_clear_valid_o = (op_i.kind == KindRequest);
            trk_cmd_o.valid = 1'b1;
            trk_cmd_o.alloc = (op_i.kind == KindRequest);
            trk_cmd_o.phase = PhaseSnoop;
            trk_cmd_o.way_valid = 1'b1;
            trk_cmd_o.way = hit_way_i;
          end else if (!io_full && !credit_ok_i) begin
            retry = 1'b1;
            retry_cause = ReplaySubbankFull;
            retry_wait = WaitCredit;
          end else begin
            lookup_o = 1'b1;
            hit_o = 1'b1;
            plru_touch_o = 1'b1;
            row_write_o = 1'b1;
            row_way_o = hit_way_i;
            row_dir_o = hit_dir_i;
            slot_clear_valid_o = (op_i.kind == KindRequest);
            trk_cmd_o.valid = 1'b1;
            trk_cmd_o.alloc = (op_i.kind == KindRequest);
            trk_cmd_o.way_valid = 1'b1;
            trk_cmd_o.way = hit_way_i;
            if (io_read) begin
              data_valid_o = 1'b1;
              data_o.opcode = DaReadGrant;
              data_o.way = hit_way_i;
              data_o.grant_valid = 1'b1;
              trk_cmd_o.phase = PhaseDrain;
              trk_cmd_o.release_line = 1'b1;
              trk_cmd_o.drain_count = queue_used_i + 1'b1;
            end else if (io_full) begin
              trk_cmd_o.phase = PhaseWbData;
              trk_cmd_o.io_ready = 1'b1;
            end else begin
              // the l2 copy is the merge source
              data_valid_o = 1'b1;
              data_o.opcode = DaReadSlot;
              data_o.way = hit_way_i;
              trk_cmd_o.phase = PhaseFill;
            end
          end
        end else if (hit_i) begin
          // hit at the head of the line
          if ((opcode == OpReadShared && owner_other) || (opcode != OpReadShared && others != '0))
          begin
            lookup_o = 1'b1;
            hit_o = 1'b1;
            snp_valid_o = 1'b1;
            snp_o.opcode = (opcode == OpReadShared) ? SnpDown : (owner_other ? SnpFwd : SnpInv);
            snp_o.targets = (opcode == OpReadShared || owner_other) ?
                (port_vec_t'(1) << hit_dir_i.owner) : others;
            plru_touch_o = 1'b1;
            row_way_o = hit_way_i;
            row_dir_o = hit_dir_i;
            row_write_o = 1'b1;
            slot_clear_valid_o = (op_i.kind == KindRequest);
            trk_cmd_o.valid = 1'b1;
            trk_cmd_o.alloc = (op_i.kind == KindRequest);
            trk_cmd_o.phase = PhaseSnoop;
            trk_cmd_o.way_valid = 1'b1;
            trk_cmd_o.way = hit_way_i;
          end else if (opcode != OpUpgrade && !credit_ok_i) begin
            retry = 1'b1;
            retry_cause = ReplaySubbankFull;
            retry_wait = WaitCredit;
          end else begin
            lookup_o = 1'b1;
            hit_o = 1'b1;
            plru_touch_o = 1'b1;
            row_write_o = 1'b1;
            row_way_o = hit_way_i;
            row_dir_o = hit_dir_i;
            slot_clear_valid_o = (op_i.kind == KindRequest);
            trk_cmd_o.valid = 1'b1;
            trk_cmd_o.alloc = (op_i.kind == KindRequest);
            trk_cmd_o.phase = PhaseAck;
            trk_cmd_o.way_valid = 1'b1;
            trk_cmd_o.way = hit_way_i;
            if (opcode == OpUpgrade) begin
              rsp_valid_o = 1'b1;
              rsp_o.msg.opcode = RspGrantMNoData;
              row_dir_o.sharers = requester;
              row_dir_o.owner_valid = 1'b1;
              row_dir_o.owner = port;
            end else begin
              data_valid_o = 1'b1;
              data_o.opcode = DaReadGrant;
              data_o.way = hit_way_i;
              data_o.grant_valid = 1'b1;
              if (opcode == OpReadShared && others != '0) begin
                row_dir_o.sharers = hit_dir_i.sharers | requester;
                row_dir_o.owner_valid = 1'b0;
              end else begin
                data_o.grant.opcode = (opcode == OpReadShared) ? DatGrantE : DatGrantM;
                row_dir_o.sharers = requester;
                row_dir_o.owner_valid = 1'b1;
                row_dir_o.owner = port;
              end
            end
          end
        end else if (vb_drain_i && !vb_refill_i && !io_full) begin
          // a drain-only victim entry holds the memory read, but a newer matchable entry refills
          retry = 1'b1;
          retry_cause = ReplayVictimDrain;
          retry_wait = WaitVictim;
        end else if (io_write && io_no_way) begin
          // an i/o write never waits for a way or a victim entry, and writes memory at commit
          lookup_o = 1'b1;
          miss_o = 1'b1;
          slot_clear_valid_o = (op_i.kind == KindRequest);
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.alloc = (op_i.kind == KindRequest);
          trk_cmd_o.way_valid = 1'b0;
          if (io_full) begin
            trk_cmd_o.phase = PhaseWbData;
            trk_cmd_o.io_ready = 1'b1;
            vb_unmatch_valid_o = vb_refill_i;
          end else begin
            trk_cmd_o.phase = PhaseFill;
            trk_cmd_o.mem_read = !vb_refill_i;
            vb_refill_valid_o = vb_refill_i;
            vb_refill_o.victim = vb_refill_victim_i;
            vb_refill_o.entry = entry;
            victim_hit_o = vb_refill_i;
          end
        end else if (!victim_valid_i) begin
          // Ways held only by the operations just ahead are freed without a tracker event,
          // since a line operation ahead may take no entry, so the request then waits for none.
          retry = 1'b1;
          retry_cause = ReplayWaysBusy;
          retry_wait = victim_ahead_i ? WaitNone : WaitTracker;
          way_wait = 1'b1;
        end else if (victim_needs_buffer && !vb_free_valid_i) begin
          retry = 1'b1;
          retry_cause = ReplayNoVictim;
          retry_wait = WaitVictim;
        end else if (victim_dir_i.valid && victim_dir_i.dirty && !credit_ok_i) begin
          retry = 1'b1;
          retry_cause = ReplaySubbankFull;
          retry_wait = WaitCredit;
        end else begin
          // miss: retag the victim way and fetch the line
          lookup_o = 1'b1;
          miss_o = 1'b1;
          tag_write_o = 1'b1;
          plru_touch_o = 1'b1;
          row_write_o = 1'b1;
          row_way_o = victim_way_i;
          row_dir_o = '0;
          slot_clear_valid_o = (op_i.kind == KindRequest);
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.alloc = (op_i.kind == KindRequest);
          trk_cmd_o.phase = PhaseFill;
          trk_cmd_o.way_valid = 1'b1;
          trk_cmd_o.way = victim_way_i;
          trk_cmd_o.mem_read = !vb_refill_i;
          vb_refill_valid_o = vb_refill_i;
          vb_refill_o.victim = vb_refill_victim_i;
          vb_refill_o.entry = entry;
          victim_hit_o = vb_refill_i;
          if (victim_needs_buffer) begin
            vb_alloc_valid_o = 1'b1;
            vb_alloc_o.victim = vb_free_victim_i;
            vb_alloc_o.line = victim_line_i;
            vb_alloc_o.l2_dirty = victim_dir_i.dirty;
            vb_alloc_o.read_array = victim_dir_i.dirty;
            vb_alloc_o.back_invalidate = victim_has_holders;
          end
          if (victim_dir_i.valid && victim_dir_i.dirty) begin
            data_valid_o = 1'b1;
            data_o.opcode = DaReadVictim;
            data_o.way = victim_way_i;
            data_o.entry = EntryW'(vb_free_victim_i);
            data_o.line = victim_line_i;
            data_o.grant_valid = 1'b0;
          end
          if (victim_has_holders) begin
            back_invalidate_o = 1'b1;
            snp_valid_o = 1'b1;
            snp_o.back_invalidate = 1'b1;
            snp_o.victim_valid = victim_needs_buffer;
            snp_o.victim = vb_free_victim_i;
            snp_o.opcode = SnpInv;
            snp_o.targets = victim_dir_i.sharers;
            snp_o.line = victim_line_i;
            trk_cmd_o.victim_lock = 1'b1;
            trk_cmd_o.victim_line = victim_line_i;
          end
          if (io_full) begin
            // a full-line i/o write needs no merge source
            trk_cmd_o.phase = PhaseWbData;
            trk_cmd_o.io_ready = 1'b1;
            trk_cmd_o.mem_read = 1'b0;
            vb_refill_valid_o = 1'b0;
            vb_unmatch_valid_o = vb_refill_i;
            victim_hit_o = 1'b0;
          end
        end
      end

      KindResume: begin
        if (opcode == OpAtomic) begin
          if (!credit_ok_i) begin
            retry = 1'b1;
            retry_cause = ReplaySubbankFull;
            retry_wait = WaitCredit;
          end else begin
            row_write_o = 1'b1;
            row_dir_o.dirty = 1'b1;
            row_dir_o.sharers = '0;
            row_dir_o.owner_valid = 1'b0;
            data_valid_o = 1'b1;
            data_o.way = op_i.way;
            trk_cmd_o.valid = 1'b1;
            if (op_i.snoop_dirty) begin
              // the owner's data is installed first and the atomic follows from the array
              data_o.opcode = DaWriteSlot;
              trk_cmd_o.phase = PhaseFill;
              trk_cmd_o.repost = 1'b1;
              trk_cmd_o.repost_kind = KindAtomic;
              trk_cmd_o.repost_wait = WaitNone;
            end else begin
              data_o.opcode = DaAtomic;
              trk_cmd_o.phase = PhaseDrain;
              trk_cmd_o.release_line = 1'b1;
              trk_cmd_o.drain_count = queue_used_i + 1'b1;
            end
          end
        end else if (io_write && (op_i.snoop_data || io_full)) begin
          // every holder is invalid and the merge source, if needed, is in the slot
          row_write_o = 1'b1;
          row_dir_o.dirty = op_way_dir_i.dirty || op_i.snoop_dirty;
          row_dir_o.sharers = '0;
          row_dir_o.owner_valid = 1'b0;
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.phase = PhaseWbData;
          trk_cmd_o.io_ready = 1'b1;
        end else if (opcode != OpUpgrade && !credit_ok_i) begin
          retry = 1'b1;
          retry_cause = ReplaySubbankFull;
          retry_wait = WaitCredit;
        end else begin
          row_write_o = 1'b1;
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.phase = PhaseAck;
          row_dir_o.dirty = op_way_dir_i.dirty || op_i.snoop_dirty;
          if (opcode == OpReadShared || io_read) begin
            row_dir_o.sharers = (op_way_dir_i.sharers & ~resume_drop) | requester;
            row_dir_o.owner_valid = 1'b0;
          end else begin
            row_dir_o.sharers = requester;
            row_dir_o.owner_valid = 1'b1;
            row_dir_o.owner = port;
          end
          if (opcode == OpUpgrade) begin
            rsp_valid_o = 1'b1;
            rsp_o.msg.opcode = RspGrantMNoData;
          end else begin
            data_valid_o = 1'b1;
            data_o.opcode = op_i.snoop_dirty ? DaWriteSlot : DaReadGrant;
            data_o.way = op_i.way;
            data_o.grant_valid = 1'b1;
          end
          if (io_read) begin
            // the owner is now clean or gone, and nothing waits for an acknowledgment
            trk_cmd_o.phase = PhaseDrain;
            trk_cmd_o.release_line = 1'b1;
            trk_cmd_o.drain_count = queue_used_i + 1'b1;
          end else if (io_write) begin
            // no data came back, so the l2 copy is the merge source
            row_dir_o.sharers = '0;
            row_dir_o.owner_valid = 1'b0;
            data_o.opcode = DaReadSlot;
            data_o.grant_valid = 1'b0;
            trk_cmd_o.phase = PhaseFill;
          end
        end
      end

      KindFill: begin
        if (opcode == OpAtomic && op_i.fill_error) begin
          rsp_valid_o = 1'b1;
          rsp_o.msg.opcode = RspAtomicResult;
          rsp_o.msg.id = '0;
          rsp_o.msg.status = StatusBusError;
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.phase = PhaseDrain;
          trk_cmd_o.release_line = 1'b1;
        end else if (opcode == OpAtomic && credit_ok_i) begin
          // the fill is installed dirty and the atomic follows from the array
          row_write_o = 1'b1;
          row_dir_o = '0;
          row_dir_o.valid = 1'b1;
          row_dir_o.dirty = 1'b1;
          data_valid_o = 1'b1;
          data_o.opcode = DaWriteSlot;
          data_o.way = op_i.way;
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.phase = PhaseFill;
          trk_cmd_o.repost = 1'b1;
          trk_cmd_o.repost_kind = KindAtomic;
          trk_cmd_o.repost_wait = WaitNone;
        end else if (io_write) begin
          // merge source in the slot, or the fill failed
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.phase = PhaseWbData;
          trk_cmd_o.io_ready = 1'b1;
        end else if (!credit_ok_i) begin
          retry = 1'b1;
          retry_cause = ReplaySubbankFull;
          retry_wait = WaitCredit;
        end else begin
          data_valid_o = 1'b1;
          data_o.way = op_i.way;
          trk_cmd_o.valid = 1'b1;
          if (is_prefetch) begin
            // a prefetch fills with no holder and frees its entry once the slot is read
            data_o.opcode = DaWriteSlot;
            data_o.grant_valid = 1'b0;
            trk_cmd_o.phase = PhaseDrain;
            trk_cmd_o.release_line = 1'b1;
            trk_cmd_o.drain_count = queue_used_i + 1'b1;
            if (!op_i.fill_error) begin
              row_write_o = 1'b1;
              row_dir_o = '0;
              row_dir_o.valid = 1'b1;
            end
          end else if (op_i.fill_error) begin
            data_o.opcode = DaSlotGrant;
            data_o.grant_valid = 1'b1;
            data_o.grant.status = StatusBusError;
            trk_cmd_o.phase = PhaseAck;
            if (io_read) begin
              trk_cmd_o.phase = PhaseDrain;
              trk_cmd_o.release_line = 1'b1;
              trk_cmd_o.drain_count = queue_used_i + 1'b1;
            end
          end else if (io_read) begin
            // installed clean with no holder
            data_o.opcode = DaWriteSlot;
            data_o.grant_valid = 1'b1;
            trk_cmd_o.phase = PhaseDrain;
            trk_cmd_o.release_line = 1'b1;
            trk_cmd_o.drain_count = queue_used_i + 1'b1;
            row_write_o = 1'b1;
            row_dir_o = '0;
            row_dir_o.valid = 1'b1;
          end else begin
            data_o.opcode = DaWriteSlot;
            data_o.grant_valid = 1'b1;
            data_o.grant.opcode = (opcode == OpReadShared) ? DatGrantE : DatGrantM;
            trk_cmd_o.phase = PhaseAck;
            row_write_o = 1'b1;
            row_dir_o = '0;
            row_dir_o.valid = 1'b1;
            row_dir_o.sharers = requester;
            row_dir_o.owner_valid = 1'b1;
            row_dir_o.owner = port;
          end
        end
      end

      KindWbInstall: begin
        if (io_write && (op_i.fill_error || !op_i.way_valid)) begin
          trk_cmd_o.valid = 1'b1;
          if (op_i.fill_error) begin
            // the commit is discarded and the line stays unallocated
            trk_cmd_o.phase = PhaseDrain;
            trk_cmd_o.release_line = 1'b1;
            trk_cmd_o.drain_count = '0;
          end else begin
            // no way: the slot goes to memory and the line is held until the write is accepted
            trk_cmd_o.phase = PhaseWbData;
            trk_cmd_o.io_mem_write = 1'b1;
          end
        end else if (!credit_ok_i) begin
          retry = 1'b1;
          retry_cause = ReplaySubbankFull;
          retry_wait = WaitCredit;
        end else begin
          data_valid_o = 1'b1;
          data_o.opcode = DaWriteSlot;
          data_o.way = op_i.way;
          data_o.grant_valid = 1'b0;
          row_write_o = 1'b1;
          row_dir_o.valid = 1'b1;
          row_dir_o.dirty = 1'b1;
          if (io_write) begin
            row_dir_o.sharers = '0;
            row_dir_o.owner_valid = 1'b0;
          end
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.phase = PhaseDrain;
          trk_cmd_o.release_line = 1'b1;
          trk_cmd_o.drain_count = queue_used_i + 1'b1;
        end
      end

      KindAtomic: begin
        if (!credit_ok_i) begin
          retry = 1'b1;
          retry_cause = ReplaySubbankFull;
          retry_wait = WaitCredit;
        end else begin
          data_valid_o = 1'b1;
          data_o.opcode = DaAtomic;
          data_o.way = op_i.way;
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.phase = PhaseDrain;
          trk_cmd_o.release_line = 1'b1;
          trk_cmd_o.drain_count = queue_used_i + 1'b1;
        end
      end

      default: begin
        protocol_error_o = 1'b1;
      end
    endcase

    // maintenance
    if (maint_op) begin
      row_write_o = 1'b0;
      row_way_o = maint_way;
      row_dir_o = maint_dir;
      plru_touch_o = 1'b0;
      tag_write_o = 1'b0;
      trk_cmd_o = maint_trk;
      snp_valid_o = 1'b0;
      snp_o = maint_snp;
      data_valid_o = 1'b0;
      data_o = maint_data;
      vb_alloc_valid_o = 1'b0;
      vb_alloc_o = '0;
      vb_refill_valid_o = 1'b0;
      vb_refill_o = '0;
      vb_unmatch_valid_o = 1'b0;
      way_wait = 1'b0;
      slot_clear_valid_o = 1'b0;
      retry = 1'b0;
      retry_cause = ReplaySetAlloc;
      retry_wait = WaitNone;
      rsp_valid_o = 1'b0;
      lookup_o = 1'b0;
      hit_o = 1'b0;
      miss_o = 1'b0;
      writeback_o = 1'b0;
      back_invalidate_o = 1'b0;
      victim_hit_o = 1'b0;
      protocol_error_o = 1'b0;

      if (op_i.kind == KindResume) begin
        if (maint_keep_data && op_i.snoop_dirty && !credit_ok_i) begin
          retry = 1'b1;
          retry_cause = ReplaySubbankFull;
          retry_wait = WaitCredit;
        end else begin
          // apply the snoop result, then decide the line again as a wake
          row_write_o = 1'b1;
          row_way_o = op_i.way;
          row_dir_o = op_way_dir_i;
          row_dir_o.sharers = op_way_dir_i.sharers & ~resume_drop;
          row_dir_o.owner_valid = 1'b0;
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.phase = PhaseChained;
          trk_cmd_o.repost = 1'b1;
          trk_cmd_o.repost_kind = KindWake;
          trk_cmd_o.repost_wait = WaitNone;
          if (maint_keep_data && op_i.snoop_dirty) begin
            row_dir_o.dirty = 1'b1;
            data_valid_o = 1'b1;
            data_o.opcode = DaWriteSlot;
            data_o.way = op_i.way;
          end
        end
      end else if (set_conflict_i) begin
        retry = 1'b1;
        retry_cause = ReplaySetAlloc;
      end else if (maint_by_way && !maint_dir.valid) begin
        // an invalid way, also one that a miss has taken, is left alone
        maint_finish = 1'b1;
      end else if (op_i.kind == KindRequest && tail_valid_i) begin
        if (!alloc_ok) begin
          retry = 1'b1;
          retry_cause = ReplayNoTracker;
          retry_wait = WaitTracker;
        end else begin
          slot_clear_valid_o = 1'b1;
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.alloc = 1'b1;
          trk_cmd_o.phase = PhaseChained;
          trk_cmd_o.way_valid = 1'b0;
          trk_cmd_o.chain = 1'b1;
          trk_cmd_o.prev = tail_entry_i;
        end
      end else if (!maint_dir.valid) begin
        // nothing in the l2, and the victim buffer is waited for through the snapshot
        maint_finish = 1'b1;
      end else if (maint_targets != '0) begin
        if (op_i.kind == KindRequest && !alloc_ok) begin
          retry = 1'b1;
          retry_cause = ReplayNoTracker;
          retry_wait = WaitTracker;
        end else begin
          snp_valid_o = 1'b1;
          snp_o.opcode = (op_i.req.opcode == OpClean) ? SnpDown : SnpInv;
          snp_o.targets = maint_targets;
          slot_clear_valid_o = (op_i.kind == KindRequest);
          trk_cmd_o.valid = 1'b1;
          trk_cmd_o.alloc = (op_i.kind == KindRequest);
          trk_cmd_o.phase = PhaseSnoop;
          trk_cmd_o.way_valid = 1'b1;
          trk_cmd_o.way = maint_way;
        end
      end else if (maint_keep_data && maint_dir.dirty) begin
        if (!vb_free_valid_i) begin
          retry = 1'b1;
          retry_cause = ReplayNoVictim;
          retry_wait = WaitVictim;
        end else if (!credit_ok_i) begin
          retry = 1'b1;
          retry_cause = ReplaySubbankFull;
          retry_wait = WaitCredit;
        end else begin
          // the dirty line leaves through a victim entry
          vb_alloc_valid_o = 1'b1;
          vb_alloc_o.victim = vb_free_victim_i;
          vb_alloc_o.line = op_i.req.line;
          vb_alloc_o.l2_dirty = 1'b1;
          vb_alloc_o.read_array = 1'b1;
          vb_alloc_o.drain_only = (op_i.req.opcode == OpClean);
          data_valid_o = 1'b1;
          data_o.opcode = DaReadVictim;
          data_o.way = maint_way;
          data_o.entry = EntryW'(vb_free_victim_i);
          row_write_o = 1'b1;
          row_dir_o.dirty = 1'b0;
          if (op_i.req.opcode != OpClean) begin
            row_dir_o = '0;
          end
          maint_finish = 1'b1;
        end
      end else begin
        row_write_o = (op_i.req.opcode != OpClean);
        row_dir_o = '0;
        maint_finish = 1'b1;
      end

      // a woken operation frees its entry once its slot has left the sub-bank queue
      if (maint_finish && op_i.kind == KindWake) begin
        trk_cmd_o.valid = 1'b1;
        trk_cmd_o.phase = PhaseDrain;
        trk_cmd_o.release_line = 1'b1;
        trk_cmd_o.drain_count = queue_used_i + DrainCountW'(data_valid_o);
      end
    end

    // a retried request goes back to the arbiter, a retried completion back to its entry
    if (retry) begin
      row_write_o = 1'b0;
      plru_touch_o = 1'b0;
      tag_write_o = 1'b0;
      snp_valid_o = 1'b0;
      data_valid_o = 1'b0;
      vb_alloc_valid_o = 1'b0;
      vb_refill_valid_o = 1'b0;
      vb_unmatch_valid_o = 1'b0;
      slot_clear_valid_o = 1'b0;
      rsp_valid_o = 1'b0;
      trk_cmd_o = '0;
      trk_cmd_o.entry = op_i.entry;
      // a wake without a way lets the i/o write chained on its line go first
      trk_cmd_o.line = op_i.req.line;
      trk_cmd_o.io_bypass = way_wait && (op_i.kind == KindWake);
      lookup_o = 1'b0;
      hit_o = 1'b0;
      miss_o = 1'b0;
      writeback_o = 1'b0;
      back_invalidate_o = 1'b0;
      victim_hit_o = 1'b0;
      if (op_i.kind != KindRequest) begin
        trk_cmd_o.valid = 1'b1;
        trk_cmd_o.phase = (op_i.kind == KindWake) ? PhaseChained :
            (op_i.kind == KindResume) ? PhaseSnoop :
            (op_i.kind == KindFill) ? PhaseFill : PhaseWbData;
        trk_cmd_o.repost = 1'b1;
        trk_cmd_o.repost_kind = op_i.kind;
        trk_cmd_o.repost_wait = retry_wait;
        if (op_i.kind == KindAtomic) begin
          trk_cmd_o.phase = PhaseFill;
        end
      end
    end
  end

  assign replay_valid_o = retry && (op_i.kind == KindRequest);

  logic unused;
  assign unused = ^{op_i.snoop_data, victim_dir_i.owner};
  assign replay_cause_o = retry_cause;
  assign replay_wait_o = retry_wait;

endmodule
