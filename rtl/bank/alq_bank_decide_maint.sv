module alq_bank_decide_maint
  import alq_pkg::*;
  import alq_bank_pkg::*;
(
    input pipe_op_t op_i,
    input decision_t base_i,
    input logic set_conflict_i,
    input port_vec_t resume_drop_i,

    // lookup result
    input logic hit_i,
    input logic [WayW-1:0] hit_way_i,
    input dir_entry_t hit_dir_i,
    input dir_entry_t op_way_dir_i,

    // line status
    input logic tail_valid_i,
    input logic [EntryW-1:0] tail_entry_i,

    // resources
    input logic alloc_ok_i,
    input logic vb_free_valid_i,
    input logic [3:0] vb_free_victim_i,
    input logic credit_ok_i,
    input logic [DrainCountW-1:0] queue_used_i,

    output decision_t decision_o
);

  logic by_way;
  logic keep_data;
  logic finish;
  logic [WayW-1:0] way;
  dir_entry_t dir;
  port_vec_t targets;

  assign by_way = (op_i.kind == KindRequest) && op_i.way_valid;
  assign keep_data = (op_i.req.opcode != OpInvalidate);
  assign way = by_way ? op_i.way : hit_way_i;

  always_comb begin
    dir = hit_i ? hit_dir_i : '0;
    if (by_way) begin
      dir = op_way_dir_i;
    end
  end

  // a clean snoops only the owner, the other operations every holder
  always_comb begin
    targets = dir.sharers;
    if (op_i.req.opcode == OpClean) begin
      targets = dir.owner_valid ? (port_vec_t'(1) << dir.owner) : '0;
    end
    if (!dir.valid) begin
      targets = '0;
    end
  end

  always_comb begin
    decision_o = base_i;
    decision_o.data.grant = '0;
    decision_o.data.amo = '0;
    finish = 1'b0;

    if (op_i.kind == KindResume) begin
      if (keep_data && op_i.snoop_dirty && !credit_ok_i) begin
        decision_o = replayed(decision_o, ReplaySubbankFull, WaitCredit);
      end else begin
        // apply the snoop result, then decide the line again as a wake
        decision_o.row_write = 1'b1;
        decision_o.row_dir.sharers = op_way_dir_i.sharers & ~resume_drop_i;
        decision_o.row_dir.owner_valid = 1'b0;
        decision_o.trk_cmd.valid = 1'b1;
        decision_o.trk_cmd.phase = PhaseChained;
        decision_o.trk_cmd.repost = 1'b1;
        decision_o.trk_cmd.repost_kind = KindWake;
        decision_o.trk_cmd.repost_wait = WaitNone;
        if (keep_data && op_i.snoop_dirty) begin
          decision_o.row_dir.dirty = 1'b1;
          decision_o.data_valid = 1'b1;
          decision_o.data.opcode = DaWriteSlot;
          decision_o.data.way = op_i.way;
        end
      end
    end else begin
      decision_o.row_way = way;
      decision_o.row_dir = dir;
      if (set_conflict_i) begin
        decision_o = replayed(decision_o, ReplaySetAlloc, WaitNone);
      end else if (by_way && !dir.valid) begin
        // an invalid way, also one that a miss has taken, is left alone
        finish = 1'b1;
      end else if (op_i.kind == KindRequest && tail_valid_i) begin
        if (!alloc_ok_i) begin
          decision_o = replayed(decision_o, ReplayNoTracker, WaitTracker);
        end else begin
          decision_o.slot_clear_valid = 1'b1;
          decision_o.trk_cmd.valid = 1'b1;
          decision_o.trk_cmd.alloc = 1'b1;
          decision_o.trk_cmd.phase = PhaseChained;
          decision_o.trk_cmd.way_valid = 1'b0;
          decision_o.trk_cmd.chain = 1'b1;
          decision_o.trk_cmd.prev = tail_entry_i;
        end
      end else if (!dir.valid) begin
        // nothing in the l2, and the victim buffer is waited for through the snapshot
        finish = 1'b1;
      end else if (targets != '0) begin
        if (op_i.kind == KindRequest && !alloc_ok_i) begin
          decision_o = replayed(decision_o, ReplayNoTracker, WaitTracker);
        end else begin
          decision_o.snp_valid = 1'b1;
          decision_o.snp.opcode = (op_i.req.opcode == OpClean) ? SnpDown : SnpInv;
          decision_o.snp.targets = targets;
          decision_o.slot_clear_valid = (op_i.kind == KindRequest);
          decision_o.trk_cmd.valid = 1'b1;
          decision_o.trk_cmd.alloc = (op_i.kind == KindRequest);
          decision_o.trk_cmd.phase = PhaseSnoop;
          decision_o.trk_cmd.way_valid = 1'b1;
          decision_o.trk_cmd.way = way;
        end
      end else if (keep_data && dir.dirty) begin
        if (!vb_free_valid_i) begin
          decision_o = replayed(decision_o, ReplayNoVictim, WaitVictim);
        end else if (!credit_ok_i) begin
          decision_o = replayed(decision_o, ReplaySubbankFull, WaitCredit);
        end else begin
          // the dirty line leaves through a victim entry
          decision_o.vb_alloc_valid = 1'b1;
          decision_o.vb_alloc.victim = vb_free_victim_i;
          decision_o.vb_alloc.line = op_i.req.line;
          decision_o.vb_alloc.l2_dirty = 1'b1;
          decision_o.vb_alloc.read_array = 1'b1;
          decision_o.vb_alloc.drain_only = (op_i.req.opcode == OpClean);
          decision_o.data_valid = 1'b1;
          decision_o.data.opcode = DaReadVictim;
          decision_o.data.way = way;
          decision_o.data.entry = EntryW'(vb_free_victim_i);
          decision_o.row_write = 1'b1;
          decision_o.row_dir.dirty = 1'b0;
          if (op_i.req.opcode != OpClean) begin
            decision_o.row_dir = '0;
          end
          finish = 1'b1;
        end
      end else begin
        decision_o.row_write = (op_i.req.opcode != OpClean);
        decision_o.row_dir = '0;
        finish = 1'b1;
      end
    end

    // a woken operation frees its entry once its slot has left the sub-bank queue
    if (finish && op_i.kind == KindWake) begin
      decision_o.trk_cmd.valid = 1'b1;
      decision_o.trk_cmd.phase = PhaseDrain;
      decision_o.trk_cmd.release_line = 1'b1;
      decision_o.trk_cmd.drain_count = queue_used_i + DrainCountW'(decision_o.data_valid);
      // The next entry of the line inherits this way on its wake. Clear it when the line has
      // left the way, because a miss then excludes its own held way from the victim choice.
      decision_o.trk_cmd.way_valid = dir.valid && (op_i.req.opcode == OpClean);
    end
  end

  logic unused;
  assign unused = ^{op_i};

endmodule
