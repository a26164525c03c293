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
    input logic refused_clean_i,

    output p3_decision_t decision_o
);

  logic from_port;
  logic [PortW-1:0] port;
  port_vec_t requester;
  logic is_prefetch;
  logic alloc_ok;
  wait_e tracker_wait;
  logic [EntryW-1:0] entry;
  bank_op_e opcode;
  port_vec_t resume_drop;
  grant_hdr_t grant;
  logic io_read;
  logic io_write;
  logic io_full;
  logic maint_op;
  decision_t base;
  decision_t request;
  decision_t maint;
  decision_t decision;
  logic lookup;

  // requester
  assign from_port = (op_i.req.src < SrcW'(Ports));
  assign port = op_i.req.src[PortW-1:0];
  assign requester = from_port ? (port_vec_t'(1) << port) : '0;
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

  assign resume_drop = op_i.snoop_targets & ~op_i.snoop_keep;
  assign io_read = (op_i.req.opcode == OpIoRead);
  assign io_write = (op_i.req.opcode == OpIoWrite);
  assign io_full = io_write && op_i.req.io_full;
  assign maint_op = (op_i.req.src == SrcMaint)
      && (op_i.req.opcode inside {OpClean, OpInvalidate, OpCleanInval});

  always_comb begin
    grant = '0;
    grant.dst = port;
    grant.txn = op_i.req.txn;
    grant.id = {BankId, entry};
    grant.status = StatusOk;
    grant.opcode = (opcode == OpReadShared) ? DatGrantS : DatGrantM;
    grant.to_io = io_read;
  end

  // defaults of every decision
  always_comb begin
    base = '0;
    base.row_way = op_i.way;
    base.row_dir = op_way_dir_i;
    base.trk_cmd.entry = entry;
    base.trk_cmd.line = op_i.req.line;
    base.trk_cmd.opcode = opcode;
    base.trk_cmd.src = op_i.req.src;
    base.trk_cmd.txn = op_i.req.txn;
    base.trk_cmd.way = op_i.way;
    base.trk_cmd.way_valid = op_i.way_valid;
    base.trk_cmd.subbank = set_i[SubbankW-1:0];
    base.trk_cmd.mask_index = op_i.req.mask_index;
    base.trk_cmd.io_full = op_i.req.io_full;
    base.snp.entry = entry;
    base.snp.line = op_i.req.line;
    base.data.set = set_i;
    base.data.entry = entry;
    base.data.line = op_i.req.line;
    base.data.grant = grant;
    base.data.amo = amo_i;
    base.vb_unmatch = vb_refill_victim_i;
    base.retry_cause = ReplaySetAlloc;
    base.retry_wait = WaitNone;
    base.rsp.dst = port;
    base.rsp.msg.txn = op_i.req.txn;
    base.rsp.msg.id = {BankId, entry};
    base.rsp.msg.status = StatusOk;
  end

  alq_bank_decide_request u_request (
      .op_i              (op_i),
      .base_i            (base),
      .set_conflict_i    (set_conflict_i),
      .behind_maint_i    (behind_maint_i),
      .opcode_i          (opcode),
      .from_port_i       (from_port),
      .port_i            (port),
      .requester_i       (requester),
      .is_prefetch_i     (is_prefetch),
      .io_read_i         (io_read),
      .io_write_i        (io_write),
      .io_full_i         (io_full),
      .hit_i             (hit_i),
      .hit_way_i         (hit_way_i),
      .hit_dir_i         (hit_dir_i),
      .victim_valid_i    (victim_valid_i),
      .victim_ahead_i    (victim_ahead_i),
      .victim_way_i      (victim_way_i),
      .victim_dir_i      (victim_dir_i),
      .victim_line_i     (victim_line_i),
      .tail_valid_i      (tail_valid_i),
      .tail_entry_i      (tail_entry_i),
      .tail_prefetch_i   (tail_prefetch_i),
      .victim_locked_i   (victim_locked_i),
      .vb_refill_i       (vb_refill_i),
      .vb_refill_victim_i(vb_refill_victim_i),
      .vb_drain_i        (vb_drain_i),
      .alloc_ok_i        (alloc_ok),
      .tracker_wait_i    (tracker_wait),
      .entry_i           (entry),
      .vb_free_valid_i   (vb_free_valid_i),
      .vb_free_victim_i  (vb_free_victim_i),
      .credit_ok_i       (credit_ok_i),
      .queue_used_i      (queue_used_i),
      .decision_o        (request)
  );

  alq_bank_decide_maint u_maint (
      .op_i            (op_i),
      .base_i          (base),
      .set_conflict_i  (set_conflict_i),
      .resume_drop_i   (resume_drop),
      .hit_i           (hit_i),
      .hit_way_i       (hit_way_i),
      .hit_dir_i       (hit_dir_i),
      .op_way_dir_i    (op_way_dir_i),
      .tail_valid_i    (tail_valid_i),
      .tail_entry_i    (tail_entry_i),
      .alloc_ok_i      (alloc_ok),
      .vb_free_valid_i (vb_free_valid_i),
      .vb_free_victim_i(vb_free_victim_i),
      .credit_ok_i     (credit_ok_i),
      .queue_used_i    (queue_used_i),
      .decision_o      (maint)
  );

  // line operations, new lookups and the re-entries of a transaction
  always_comb begin
    decision = base;
    if (maint_op) begin
      decision = maint;
    end else begin
      unique case (op_i.kind)
        KindRequest, KindWake: begin
          decision = request;
        end

        KindResume: begin
          if (opcode == OpAtomic) begin
            if (!credit_ok_i) begin
              decision = replayed(decision, ReplaySubbankFull, WaitCredit);
            end else begin
              decision.row_write = 1'b1;
              decision.row_dir.dirty = 1'b1;
              decision.row_dir.sharers = '0;
              decision.row_dir.owner_valid = 1'b0;
              decision.data_valid = 1'b1;
              decision.data.way = op_i.way;
              decision.trk_cmd.valid = 1'b1;
              if (op_i.snoop_dirty) begin
                // the owner's data is installed first and the atomic follows from the array
                decision.data.opcode = DaWriteSlot;
                decision.trk_cmd.phase = PhaseFill;
                decision.trk_cmd.repost = 1'b1;
                decision.trk_cmd.repost_kind = KindAtomic;
                decision.trk_cmd.repost_wait = WaitNone;
              end else begin
                decision.data.opcode = DaAtomic;
                decision.trk_cmd.phase = PhaseDrain;
                decision.trk_cmd.release_line = 1'b1;
                decision.trk_cmd.drain_count = queue_used_i + 1'b1;
              end
            end
          end else if (io_write && (op_i.snoop_data || io_full)) begin
            // every holder is invalid and the merge source, if needed, is in the slot
            decision.row_write = 1'b1;
            decision.row_dir.dirty = op_way_dir_i.dirty || op_i.snoop_dirty;
            decision.row_dir.sharers = '0;
            decision.row_dir.owner_valid = 1'b0;
            decision.trk_cmd.valid = 1'b1;
            decision.trk_cmd.phase = PhaseWbData;
            decision.trk_cmd.io_ready = 1'b1;
          end else if (opcode != OpUpgrade && !credit_ok_i) begin
            decision = replayed(decision, ReplaySubbankFull, WaitCredit);
          end else begin
            decision.row_write = 1'b1;
            decision.trk_cmd.valid = 1'b1;
            decision.trk_cmd.phase = PhaseAck;
            decision.row_dir.dirty = op_way_dir_i.dirty || op_i.snoop_dirty;
            if (opcode == OpReadShared || io_read) begin
              decision.row_dir.sharers = (op_way_dir_i.sharers & ~resume_drop) | requester;
              decision.row_dir.owner_valid = 1'b0;
            end else begin
              decision.row_dir.sharers = requester;
              decision.row_dir.owner_valid = 1'b1;
              decision.row_dir.owner = port;
            end
            if (opcode == OpUpgrade) begin
              decision.rsp_valid = 1'b1;
              decision.rsp.msg.opcode = RspGrantMNoData;
            end else begin
              decision.data_valid = 1'b1;
              decision.data.opcode = op_i.snoop_dirty ? DaWriteSlot : DaReadGrant;
              decision.data.way = op_i.way;
              decision.data.grant_valid = 1'b1;
            end
            if (io_read) begin
              // the owner is now clean or gone, and nothing waits for an acknowledgment
              decision.trk_cmd.phase = PhaseDrain;
              decision.trk_cmd.release_line = 1'b1;
              decision.trk_cmd.drain_count = queue_used_i + 1'b1;
            end else if (io_write) begin
              // no data came back, so the l2 copy is the merge source
              decision.row_dir.sharers = '0;
              decision.row_dir.owner_valid = 1'b0;
              decision.data.opcode = DaReadSlot;
              decision.data.grant_valid = 1'b0;
              decision.trk_cmd.phase = PhaseFill;
            end
          end
        end

        KindFill: begin
          if (opcode == OpAtomic && op_i.fill_error) begin
            decision.rsp_valid = 1'b1;
            decision.rsp.msg.opcode = RspAtomicResult;
            decision.rsp.msg.id = '0;
            decision.rsp.msg.status = StatusBusError;
            decision.trk_cmd.valid = 1'b1;
            decision.trk_cmd.phase = PhaseDrain;
            decision.trk_cmd.release_line = 1'b1;
          end else if (opcode == OpAtomic && credit_ok_i) begin
            // the fill is installed clean and the atomic follows from the array
            decision.row_write = 1'b1;
            decision.row_dir = '0;
            decision.row_dir.valid = 1'b1;
            decision.data_valid = 1'b1;
            decision.data.opcode = DaWriteSlot;
            decision.data.way = op_i.way;
            decision.trk_cmd.valid = 1'b1;
            decision.trk_cmd.phase = PhaseFill;
            decision.trk_cmd.repost = 1'b1;
            decision.trk_cmd.repost_kind = KindAtomic;
            decision.trk_cmd.repost_wait = WaitNone;
          end else if (io_write) begin
            // merge source in the slot, or the fill failed
            decision.trk_cmd.valid = 1'b1;
            decision.trk_cmd.phase = PhaseWbData;
            decision.trk_cmd.io_ready = 1'b1;
          end else if (!credit_ok_i) begin
            decision = replayed(decision, ReplaySubbankFull, WaitCredit);
          end else begin
            decision.data_valid = 1'b1;
            decision.data.way = op_i.way;
            decision.trk_cmd.valid = 1'b1;
            if (is_prefetch) begin
              // a prefetch fills with no holder and frees its entry once the slot is read
              decision.data.opcode = DaWriteSlot;
              decision.data.grant_valid = 1'b0;
              decision.trk_cmd.phase = PhaseDrain;
              decision.trk_cmd.release_line = 1'b1;
              decision.trk_cmd.drain_count = queue_used_i + 1'b1;
              if (!op_i.fill_error) begin
                decision.row_write = 1'b1;
                decision.row_dir = '0;
                decision.row_dir.valid = 1'b1;
              end
            end else if (op_i.fill_error) begin
              decision.data.opcode = DaSlotGrant;
              decision.data.grant_valid = 1'b1;
              decision.data.grant.status = StatusBusError;
              decision.trk_cmd.phase = PhaseAck;
              if (io_read) begin
                decision.trk_cmd.phase = PhaseDrain;
                decision.trk_cmd.release_line = 1'b1;
                decision.trk_cmd.drain_count = queue_used_i + 1'b1;
              end
            end else if (io_read) begin
              // installed clean with no holder
              decision.data.opcode = DaWriteSlot;
              decision.data.grant_valid = 1'b1;
              decision.trk_cmd.phase = PhaseDrain;
              decision.trk_cmd.release_line = 1'b1;
              decision.trk_cmd.drain_count = queue_used_i + 1'b1;
              decision.row_write = 1'b1;
              decision.row_dir = '0;
              decision.row_dir.valid = 1'b1;
            end else begin
              decision.data.opcode = DaWriteSlot;
              decision.data.grant_valid = 1'b1;
              decision.data.grant.opcode = (opcode == OpReadShared) ? DatGrantE : DatGrantM;
              decision.trk_cmd.phase = PhaseAck;
              decision.row_write = 1'b1;
              decision.row_dir = '0;
              decision.row_dir.valid = 1'b1;
              decision.row_dir.sharers = requester;
              decision.row_dir.owner_valid = 1'b1;
              decision.row_dir.owner = port;
            end
          end
        end

        KindWbInstall: begin
          if (io_write && (op_i.fill_error || !op_i.way_valid)) begin
            decision.trk_cmd.valid = 1'b1;
            if (op_i.fill_error) begin
              // the commit is discarded and the line stays unallocated
              decision.trk_cmd.phase = PhaseDrain;
              decision.trk_cmd.release_line = 1'b1;
              decision.trk_cmd.drain_count = '0;
            end else begin
              // no way: the slot goes to memory and the line is held until the write is accepted
              decision.trk_cmd.phase = PhaseWbData;
              decision.trk_cmd.io_mem_write = 1'b1;
            end
          end else if (!credit_ok_i) begin
            decision = replayed(decision, ReplaySubbankFull, WaitCredit);
          end else begin
            decision.data_valid = 1'b1;
            decision.data.opcode = DaWriteSlot;
            decision.data.way = op_i.way;
            decision.data.grant_valid = 1'b0;
            decision.row_write = 1'b1;
            decision.row_dir.valid = 1'b1;
            decision.row_dir.dirty = 1'b1;
            if (io_write) begin
              decision.row_dir.sharers = '0;
              decision.row_dir.owner_valid = 1'b0;
            end
            decision.trk_cmd.valid = 1'b1;
            decision.trk_cmd.phase = PhaseDrain;
            decision.trk_cmd.release_line = 1'b1;
            decision.trk_cmd.drain_count = queue_used_i + 1'b1;
          end
        end

        KindAtomic: begin
          if (!credit_ok_i) begin
            decision = replayed(decision, ReplaySubbankFull, WaitCredit);
          end else begin
            decision.row_write = 1'b1;
            decision.row_dir.dirty = 1'b1;
            decision.data_valid = 1'b1;
            decision.data.opcode = DaAtomic;
            decision.data.way = op_i.way;
            decision.trk_cmd.valid = 1'b1;
            decision.trk_cmd.phase = PhaseDrain;
            decision.trk_cmd.release_line = 1'b1;
            decision.trk_cmd.drain_count = queue_used_i + 1'b1;
          end
        end

        // The data path clears the flag when any command on the row follows the refused
        // atomic, because that command may have made the line dirty.
        KindRefused: begin
          if (refused_clean_i && hit_i && hit_way_i == op_i.way && op_way_dir_i.dirty
              && op_way_dir_i.sharers == '0 && !op_way_dir_i.owner_valid) begin
            decision.row_write = 1'b1;
            decision.row_dir.dirty = 1'b0;
          end
        end

        default: begin
          decision.protocol_error = 1'b1;
        end
      endcase
    end

    // a retried request goes back to the arbiter, a retried completion back to its entry
    if (decision.retry) begin
      decision.row_write = 1'b0;
      decision.plru_touch = 1'b0;
      decision.tag_write = 1'b0;
      decision.snp_valid = 1'b0;
      decision.data_valid = 1'b0;
      decision.vb_alloc_valid = 1'b0;
      decision.vb_refill_valid = 1'b0;
      decision.vb_unmatch_valid = 1'b0;
      decision.slot_clear_valid = 1'b0;
      decision.rsp_valid = 1'b0;
      decision.writeback = 1'b0;
      decision.back_invalidate = 1'b0;
      decision.victim_hit = 1'b0;
      decision.trk_cmd = '0;
      decision.trk_cmd.entry = op_i.entry;
      // a wake without a way lets the i/o write chained on its line go first
      decision.trk_cmd.line = op_i.req.line;
      decision.trk_cmd.io_bypass = decision.way_wait && (op_i.kind == KindWake);
      if (op_i.kind != KindRequest) begin
        decision.trk_cmd.valid = 1'b1;
        decision.trk_cmd.phase = (op_i.kind == KindWake) ? PhaseChained :
            (op_i.kind == KindResume) ? PhaseSnoop :
            (op_i.kind == KindFill) ? PhaseFill : PhaseWbData;
        decision.trk_cmd.repost = 1'b1;
        decision.trk_cmd.repost_kind = op_i.kind;
        decision.trk_cmd.repost_wait = decision.retry_wait;
        if (op_i.kind == KindAtomic) begin
          decision.trk_cmd.phase = PhaseFill;
        end
      end
    end
  end

  // A request is looked up once, at the pass that decides it at the head of its line, which
  // for a chained request is its wake. Replays, re-entries and line operations are not lookups.
  always_comb begin
    lookup = 1'b0;
    if (!maint_op && !decision.retry && !decision.protocol_error
        && (op_i.kind == KindWake || (op_i.kind == KindRequest && !decision.trk_cmd.chain))) begin
      lookup = 1'b1;
    end
  end

  assign decision_o.outcome = decision;
  assign decision_o.slot_clear_entry = entry;
  assign decision_o.replay_valid = decision.retry && (op_i.kind == KindRequest);
  assign decision_o.lookup = lookup;
  assign decision_o.hit = lookup && hit_i;
  assign decision_o.miss = lookup && !hit_i;

  // an atomic that finds its line clean, which the data path restores if the atomic is refused
  assign decision_o.atomic_clean = decision.data_valid && decision.data.opcode == DaAtomic
      && !((op_i.kind inside {KindRequest, KindWake}) ? hit_dir_i.dirty : op_way_dir_i.dirty);

  logic unused;
  assign unused = ^{op_i.snoop_data, victim_dir_i.owner};

endmodule
