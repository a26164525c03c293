module alq_bank_decide_env
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = 2,
    parameter int unsigned Ways = 2,
    parameter int unsigned Trackers = 4,
    localparam int unsigned FreeCountW = $clog2(Trackers + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input pipe_op_t op,
    input logic [SetW-1:0] set,
    input logic set_conflict,
    input logic hit,
    input logic [WayW-1:0] hit_way,
    input dir_entry_t [Ways-1:0] way_dirs,
    input logic victim_valid,
    input logic [WayW-1:0] victim_way,
    input line_addr_t victim_line,
    input logic tail_valid,
    input logic [EntryW-1:0] tail_entry,
    input logic tail_prefetch,
    input logic victim_locked,
    input logic vb_refill,
    input logic [3:0] vb_refill_victim,
    input logic vb_drain,
    input logic alloc_valid,
    input logic [EntryW-1:0] alloc_entry,
    input logic [FreeCountW-1:0] free_count,
    input logic vb_free_valid,
    input logic [3:0] vb_free_victim,
    input logic credit_ok,
    input logic [DrainCountW-1:0] queue_used,
    input amo_args_t amo,
    input logic refused_clean
);

  p3_decision_t decision;

  // the state row as the pipe reads it
  dir_entry_t   hit_dir;
  dir_entry_t   op_way_dir;
  dir_entry_t   victim_dir;

  assign hit_dir = way_dirs[hit_way[0]];
  assign op_way_dir = way_dirs[op.way[0]];
  assign victim_dir = way_dirs[victim_way[0]];

  alq_bank_decide #(
      .Ports   (Ports),
      .Trackers(Trackers)
  ) u_decide (
      .op_i              (op),
      .set_i             (set),
      .set_conflict_i    (set_conflict),
      .hit_i             (hit),
      .hit_way_i         (hit_way),
      .hit_dir_i         (hit_dir),
      .op_way_dir_i      (op_way_dir),
      .victim_valid_i    (victim_valid),
      .victim_way_i      (victim_way),
      .victim_dir_i      (victim_dir),
      .victim_line_i     (victim_line),
      .tail_valid_i      (tail_valid),
      .tail_entry_i      (tail_entry),
      .tail_prefetch_i   (tail_prefetch),
      .victim_locked_i   (victim_locked),
      .vb_refill_i       (vb_refill),
      .vb_refill_victim_i(vb_refill_victim),
      .vb_drain_i        (vb_drain),
      .alloc_valid_i     (alloc_valid),
      .alloc_entry_i     (alloc_entry),
      .free_count_i      (free_count),
      .vb_free_valid_i   (vb_free_valid),
      .vb_free_victim_i  (vb_free_victim),
      .credit_ok_i       (credit_ok),
      .queue_used_i      (queue_used),
      .amo_i             (amo),
      .refused_clean_i   (refused_clean),
      .decision_o        (decision)
  );

  alq_bank_dir_chk #(
      .Ports(Ports),
      .Ways (Ways)
  ) u_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .decide_valid(1'b1),
      .op          (op),
      .way_dirs    (way_dirs),
      .row_write   (decision.outcome.row_write),
      .row_way     (decision.outcome.row_way),
      .row_dir     (decision.outcome.row_dir),
      .data_valid  (decision.outcome.data_valid),
      .data        (decision.outcome.data),
      .rsp_valid   (decision.outcome.rsp_valid),
      .rsp         (decision.outcome.rsp),
      .snp_valid   (decision.outcome.snp_valid),
      .snp         (decision.outcome.snp)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  port_vec_t requester;
  logic from_port;

  assign from_port = op.req.src < SrcW'(Ports);
  assign requester = from_port ? port_vec_t'(1) << op.req.src[PortW-1:0] : '0;

  always_comb begin
    assume (rst_ni == started_q);

    // ways of a two-way set, and a hit on a valid way
    assume (hit_way < WayW'(Ways) && victim_way < WayW'(Ways) && op.way < WayW'(Ways));
    assume (!hit || way_dirs[hit_way[0]].valid);

    // every stored way keeps the directory rules
    for (int unsigned way = 0; way < Ways; way++) begin
      assume (!way_dirs[way].owner_valid || (way_dirs[way].valid
              && way_dirs[way].sharers == port_vec_t'(1) << way_dirs[way].owner));
      assume ((way_dirs[way].sharers >> Ports) == '0);
      assume (!way_dirs[way].owner_valid || 32'(way_dirs[way].owner) < Ports);
      assume (way_dirs[way].valid || (way_dirs[way].sharers == '0 && !way_dirs[way].owner_valid));
    end

    // sources and their opcodes
    assume (op.kind inside {KindRequest, KindWake, KindResume, KindFill, KindWbInstall,
                            KindAtomic});
    if (from_port) begin
      assume (op.req.opcode inside {OpReadShared, OpReadUnique, OpUpgrade, OpWriteBack, OpEvict,
                                    OpAtomic});
    end else if (op.req.src == SrcIo) begin
      assume (op.req.opcode inside {OpIoRead, OpIoWrite});
    end else begin
      assume (op.req.src == SrcPrefetch && op.req.opcode == OpPrefetch);
    end

    // passes each request kind can make
    if (op.req.opcode == OpPrefetch) begin
      assume (op.kind inside {KindRequest, KindFill});
    end
    if (op.req.opcode inside {OpEvict, OpWriteBack}) begin
      assume (op.kind == KindRequest || (op.kind == KindWbInstall && op.req.opcode == OpWriteBack));
    end
    assume (op.kind != KindAtomic || op.req.opcode == OpAtomic);
    assume (op.kind != KindWbInstall || op.req.opcode inside {OpWriteBack, OpIoWrite});

    // a resumed transaction snooped every other holder on its first pass and kept the line
    if (op.kind == KindResume) begin
      assume (op_way_dir.valid);
      assume ((op_way_dir.sharers & ~requester & ~op.snoop_targets) == '0);
      assume ((op.snoop_keep & ~op.snoop_targets) == '0);
    end
  end

endmodule
