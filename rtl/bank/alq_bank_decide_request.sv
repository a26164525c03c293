module alq_bank_decide_request
  import alq_pkg::*;
  import alq_bank_pkg::*;
(
    input pipe_op_t op_i,
    input decision_t base_i,
    input logic set_conflict_i,
    input logic behind_maint_i,

    // requester
    input bank_op_e opcode_i,
    input logic from_port_i,
    input logic [PortW-1:0] port_i,
    input port_vec_t requester_i,
    input logic is_prefetch_i,
    input logic io_read_i,
    input logic io_write_i,
    input logic io_full_i,

    // lookup result
    input logic hit_i,
    input logic [WayW-1:0] hit_way_i,
    input dir_entry_t hit_dir_i,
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
    input logic alloc_ok_i,
    input wait_e tracker_wait_i,
    input logic [EntryW-1:0] entry_i,
    input logic vb_free_valid_i,
    input logic [3:0] vb_free_victim_i,
    input logic credit_ok_i,
    input logic [DrainCountW-1:0] queue_used_i,

    output decision_t decision_o
);

  port_vec_t others;
  logic owner_other;
  logic requester_owns;
  logic amo_ok;
  logic io_write_snoop;
  logic io_no_way;
  logic victim_needs_buffer;
  logic victim_has_holders;
  logic from_queue;

  // what the request takes, applied after the branches
  logic hit_row;
  logic hit_entry;
  logic fetch;
  logic drop_requester;

  assign from_queue = (op_i.kind == KindRequest);
  assign others = hit_dir_i.sharers & ~requester_i;
  assign owner_other = hit_dir_i.owner_valid && (hit_dir_i.owner != port_i || !from_port_i);
  assign requester_owns = from_port_i && hit_i && hit_dir_i.owner_valid
      && hit_dir_i.owner == port_i;

  assign victim_has_holders = victim_dir_i.valid && victim_dir_i.sharers != '0;
  assign victim_needs_buffer = victim_dir_i.valid
      && (victim_dir_i.dirty || victim_dir_i.owner_valid);

  assign io_write_snoop = io_write_i && hit_dir_i.sharers != '0;
  assign io_no_way = !victim_valid_i || (victim_needs_buffer && !vb_free_valid_i);

  // an atomic names a known operation on a naturally aligned word
  assign amo_ok = (op_i.req.amo_op <= AmoCas)
      && (op_i.req.amo_size64 ? (op_i.req.offset[2:0] == '0) : (op_i.req.offset[1:0] == '0));

  always_comb begin
    decision_o = base_i;
    decision_o.row_way = hit_way_i;
    decision_o.row_dir = hit_dir_i;
    hit_row = 1'b0;
    hit_entry = 1'b0;
    fetch = 1'b0;
    drop_requester = 1'b0;

    if (from_queue && op_i.req.opcode == OpAtomic && !amo_ok) begin
      // misaligned or unknown, answered without effect
      decision_o.protocol_error = 1'b1;
      decision_o.rsp_valid = 1'b1;
      decision_o.rsp.msg.opcode = RspAtomicResult;
      decision_o.rsp.msg.id = '0;
      decision_o.rsp.msg.status = StatusUnsupported;
    end else if (set_conflict_i) begin
      decision_o = replayed(decision_o, ReplaySetAlloc, WaitNone);
    end else if (from_queue && behind_maint_i) begin
      // A line operation just ahead may have moved the line into a victim entry that
      // P2 could not see yet, so the request looks the line up again.
      decision_o = replayed(decision_o, ReplayBehindMaint, WaitNone);
    end else if (from_queue && op_i.req.opcode == OpEvict) begin
      decision_o.rsp_valid = 1'b1;
      decision_o.rsp.msg.opcode = RspEvictAck;
      decision_o.rsp.msg.id = '0;
      drop_requester = hit_i;
    end else if (from_queue && op_i.req.opcode == OpWriteBack) begin
      if (victim_locked_i || (tail_valid_i && requester_owns)) begin
        // the line's snoop or grant acknowledgment from this port is still due
        decision_o =
            replayed(decision_o, ReplayWaysBusy, victim_locked_i ? WaitUnlock : WaitTracker);
      end else if (!tail_valid_i && requester_owns) begin
        if (!alloc_ok_i) begin
          decision_o = replayed(decision_o, ReplayNoTracker, tracker_wait_i);
        end else begin
          decision_o.writeback = 1'b1;
          decision_o.rsp_valid = 1'b1;
          decision_o.rsp.msg.opcode = RspWriteBackGo;
          decision_o.trk_cmd.phase = PhaseWbData;
          drop_requester = 1'b1;
          hit_entry = 1'b1;
        end
      end else begin
        decision_o.rsp_valid = 1'b1;
        decision_o.rsp.msg.opcode = RspWriteBackAck;
        decision_o.rsp.msg.id = '0;
        if (hit_i && !tail_valid_i) begin
          drop_requester = 1'b1;
        end
      end
    end else if (from_queue && !(opcode_i inside {OpReadShared, OpReadUnique, OpUpgrade,
                                                  OpPrefetch, OpIoRead, OpIoWrite, OpAtomic}))
    begin
      // an opcode with no path through the bank
      decision_o.protocol_error = 1'b1;
    end else if (from_queue && is_prefetch_i && (hit_i || tail_valid_i || victim_locked_i
                                                 || !alloc_ok_i)) begin
      // A prefetch that hits, meets a busy line or finds no tracker entry it may take is
      // dropped, so that it never holds a replay slot that a demand could use.
    end else if (victim_locked_i) begin
      decision_o = replayed(decision_o, ReplayWaysBusy, WaitUnlock);
    end else if (from_queue && tail_valid_i && tail_prefetch_i && from_port_i
                 && opcode_i != OpAtomic) begin
      // a demand takes over a prefetch whose data has not arrived yet
      decision_o.trk_cmd.valid = 1'b1;
      decision_o.trk_cmd.entry = tail_entry_i;
      decision_o.trk_cmd.takeover = 1'b1;
      decision_o.trk_cmd.phase = PhaseFill;
      decision_o.trk_cmd.opcode = (opcode_i == OpUpgrade) ? OpReadUnique : opcode_i;
    end else if (from_queue && tail_valid_i) begin
      // chain behind the last transaction of the line
      if (!alloc_ok_i) begin
        decision_o = replayed(decision_o, ReplayNoTracker, tracker_wait_i);
      end else begin
        decision_o.slot_clear_valid = 1'b1;
        decision_o.trk_cmd.valid = 1'b1;
        decision_o.trk_cmd.alloc = 1'b1;
        decision_o.trk_cmd.phase = PhaseChained;
        decision_o.trk_cmd.opcode = op_i.req.opcode;
        decision_o.trk_cmd.way_valid = 1'b0;
        decision_o.trk_cmd.chain = 1'b1;
        decision_o.trk_cmd.prev = tail_entry_i;
      end
    end else if (from_queue && !alloc_ok_i) begin
      decision_o = replayed(decision_o, ReplayNoTracker, tracker_wait_i);
    end else if (opcode_i == OpAtomic && hit_i) begin
      // atomic hit at the head of the line
      hit_row = 1'b1;
      if (hit_dir_i.sharers != '0) begin
        // every holder is invalidated first, the requester included
        decision_o.snp_valid = 1'b1;
        decision_o.snp.opcode = SnpInv;
        decision_o.snp.targets = hit_dir_i.sharers;
        decision_o.trk_cmd.phase = PhaseSnoop;
        hit_entry = 1'b1;
      end else if (!credit_ok_i) begin
        decision_o = replayed(decision_o, ReplaySubbankFull, WaitCredit);
      end else begin
        // The line is released at once, because its later operations queue behind the
        // atomic in the same sub-bank. A request at the head takes no entry.
        decision_o.row_dir.dirty = 1'b1;
        decision_o.data_valid = 1'b1;
        decision_o.data.opcode = DaAtomic;
        decision_o.data.way = hit_way_i;
        if (op_i.kind == KindWake) begin
          decision_o.trk_cmd.valid = 1'b1;
          decision_o.trk_cmd.phase = PhaseDrain;
          decision_o.trk_cmd.release_line = 1'b1;
          decision_o.trk_cmd.drain_count = queue_used_i + 1'b1;
        end
      end
    end else if (hit_i && (io_read_i || io_write_i)) begin
      // i/o request that hits at the head of its line
      if ((io_read_i && hit_dir_i.owner_valid) || io_write_snoop) begin
        decision_o.snp_valid = 1'b1;
        decision_o.snp.opcode = io_read_i ? SnpDown : SnpInv;
        decision_o.snp.targets = io_read_i ? (port_vec_t'(1) << hit_dir_i.owner) :
            hit_dir_i.sharers;
        decision_o.trk_cmd.phase = PhaseSnoop;
        hit_row = 1'b1;
        hit_entry = 1'b1;
      end else if (!io_full_i && !credit_ok_i) begin
        decision_o = replayed(decision_o, ReplaySubbankFull, WaitCredit);
      end else begin
        hit_row   = 1'b1;
        hit_entry = 1'b1;
        if (io_read_i) begin
          decision_o.data_valid = 1'b1;
          decision_o.data.opcode = DaReadGrant;
          decision_o.data.way = hit_way_i;
          decision_o.data.grant_valid = 1'b1;
          decision_o.trk_cmd.phase = PhaseDrain;
          decision_o.trk_cmd.release_line = 1'b1;
          decision_o.trk_cmd.drain_count = queue_used_i + 1'b1;
        end else if (io_full_i) begin
          decision_o.trk_cmd.phase = PhaseWbData;
          decision_o.trk_cmd.io_ready = 1'b1;
        end else begin
          // the l2 copy is the merge source
          decision_o.data_valid = 1'b1;
          decision_o.data.opcode = DaReadSlot;
          decision_o.data.way = hit_way_i;
          decision_o.trk_cmd.phase = PhaseFill;
        end
      end
    end else if (hit_i) begin
      // hit at the head of the line
      if ((opcode_i == OpReadShared && owner_other)
          || (opcode_i != OpReadShared && others != '0)) begin
        decision_o.snp_valid = 1'b1;
        decision_o.snp.opcode = (opcode_i == OpReadShared) ? SnpDown :
            (owner_other ? SnpFwd : SnpInv);
        decision_o.snp.targets = (opcode_i == OpReadShared || owner_other) ?
            (port_vec_t'(1) << hit_dir_i.owner) : others;
        decision_o.trk_cmd.phase = PhaseSnoop;
        hit_row = 1'b1;
        hit_entry = 1'b1;
      end else if (opcode_i != OpUpgrade && !credit_ok_i) begin
        decision_o = replayed(decision_o, ReplaySubbankFull, WaitCredit);
      end else begin
        hit_row = 1'b1;
        hit_entry = 1'b1;
        decision_o.trk_cmd.phase = PhaseAck;
        if (opcode_i == OpUpgrade) begin
          decision_o.rsp_valid = 1'b1;
          decision_o.rsp.msg.opcode = RspGrantMNoData;
          decision_o.row_dir.sharers = requester_i;
          decision_o.row_dir.owner_valid = 1'b1;
          decision_o.row_dir.owner = port_i;
        end else begin
          decision_o.data_valid = 1'b1;
          decision_o.data.opcode = DaReadGrant;
          decision_o.data.way = hit_way_i;
          decision_o.data.grant_valid = 1'b1;
          if (opcode_i == OpReadShared && others != '0) begin
            decision_o.row_dir.sharers = hit_dir_i.sharers | requester_i;
            decision_o.row_dir.owner_valid = 1'b0;
          end else begin
            decision_o.data.grant.opcode = (opcode_i == OpReadShared) ? DatGrantE : DatGrantM;
            decision_o.row_dir.sharers = requester_i;
            decision_o.row_dir.owner_valid = 1'b1;
            decision_o.row_dir.owner = port_i;
          end
        end
      end
    end else if (vb_drain_i && !vb_refill_i && !io_full_i) begin
      // a drain-only victim entry holds the memory read, but a newer matchable entry refills
      decision_o = replayed(decision_o, ReplayVictimDrain, WaitVictim);
    end else if (io_write_i && io_no_way) begin
      // an i/o write never waits for a way or a victim entry, and writes memory at commit
      decision_o.trk_cmd.way_valid = 1'b0;
      fetch = 1'b1;
    end else if (!victim_valid_i) begin
      // Ways held only by the operations just ahead are freed without a tracker event,
      // since a line operation ahead may take no entry, so the request then waits for none.
      decision_o = replayed(decision_o, ReplayWaysBusy, victim_ahead_i ? WaitNone : WaitTracker);
      decision_o.way_wait = 1'b1;
    end else if (victim_needs_buffer && !vb_free_valid_i) begin
      decision_o = replayed(decision_o, ReplayNoVictim, WaitVictim);
    end else if (victim_dir_i.valid && victim_dir_i.dirty && !credit_ok_i) begin
      decision_o = replayed(decision_o, ReplaySubbankFull, WaitCredit);
    end else begin
      // miss: retag the victim way and fetch the line
      decision_o.tag_write = 1'b1;
      decision_o.plru_touch = 1'b1;
      decision_o.row_write = 1'b1;
      decision_o.row_way = victim_way_i;
      decision_o.row_dir = '0;
      decision_o.trk_cmd.way_valid = 1'b1;
      decision_o.trk_cmd.way = victim_way_i;
      fetch = 1'b1;
      if (victim_needs_buffer) begin
        decision_o.vb_alloc_valid = 1'b1;
        decision_o.vb_alloc.victim = vb_free_victim_i;
        decision_o.vb_alloc.line = victim_line_i;
        decision_o.vb_alloc.l2_dirty = victim_dir_i.dirty;
        decision_o.vb_alloc.read_array = victim_dir_i.dirty;
        decision_o.vb_alloc.back_invalidate = victim_has_holders;
      end
      if (victim_dir_i.valid && victim_dir_i.dirty) begin
        decision_o.data_valid = 1'b1;
        decision_o.data.opcode = DaReadVictim;
        decision_o.data.way = victim_way_i;
        decision_o.data.entry = EntryW'(vb_free_victim_i);
        decision_o.data.line = victim_line_i;
        decision_o.data.grant_valid = 1'b0;
      end
      if (victim_has_holders) begin
        decision_o.back_invalidate = 1'b1;
        decision_o.snp_valid = 1'b1;
        decision_o.snp.back_invalidate = 1'b1;
        decision_o.snp.victim_valid = victim_needs_buffer;
        decision_o.snp.victim = vb_free_victim_i;
        decision_o.snp.opcode = SnpInv;
        decision_o.snp.targets = victim_dir_i.sharers;
        decision_o.snp.line = victim_line_i;
        decision_o.trk_cmd.victim_lock = 1'b1;
        decision_o.trk_cmd.victim_line = victim_line_i;
      end
    end

    // the hit way's row, touched for replacement
    if (hit_row) begin
      decision_o.plru_touch = 1'b1;
      decision_o.row_write  = 1'b1;
    end

    // a tracker entry that holds the hit way
    if (hit_entry) begin
      decision_o.slot_clear_valid = from_queue;
      decision_o.trk_cmd.valid = 1'b1;
      decision_o.trk_cmd.alloc = from_queue;
      decision_o.trk_cmd.way_valid = 1'b1;
      decision_o.trk_cmd.way = hit_way_i;
    end

    // a miss takes an entry that fetches the line from memory or the victim buffer, and a full-line
    // i/o write needs no merge source
    if (fetch) begin
      decision_o.slot_clear_valid = from_queue;
      decision_o.trk_cmd.valid = 1'b1;
      decision_o.trk_cmd.alloc = from_queue;
      if (io_full_i) begin
        decision_o.trk_cmd.phase = PhaseWbData;
        decision_o.trk_cmd.io_ready = 1'b1;
        decision_o.vb_unmatch_valid = vb_refill_i;
      end else begin
        decision_o.trk_cmd.phase = PhaseFill;
        decision_o.trk_cmd.mem_read = !vb_refill_i;
        decision_o.vb_refill_valid = vb_refill_i;
        decision_o.vb_refill.victim = vb_refill_victim_i;
        decision_o.vb_refill.entry = entry_i;
        decision_o.victim_hit = vb_refill_i;
      end
    end

    // an evict or a writeback removes its sender from the line's holders
    if (drop_requester) begin
      decision_o.row_write = 1'b1;
      decision_o.row_dir.sharers = hit_dir_i.sharers & ~requester_i;
      decision_o.row_dir.owner_valid = hit_dir_i.owner_valid && !requester_owns;
    end
  end

  logic unused;
  assign unused = ^{op_i, victim_dir_i.owner};

endmodule
