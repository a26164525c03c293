module alq_bank
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Sets = NumSets,
    parameter int unsigned Ways = NumWays,
    parameter int unsigned Trackers = NumTrackers,
    parameter int unsigned Victims = NumVictims,
    parameter logic [BankW-1:0] BankId = '0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic bank_init_done_o,

    // request queue heads, one per source and pipe (index Ports is the i/o port, Ports+1 the prefetcher)
    input logic [Ports+1:0][NumPipes-1:0] ing_bank_req_valid_i,
    input bank_req_t [Ports+1:0][NumPipes-1:0] ing_bank_req_i,
    output logic [Ports+1:0][NumPipes-1:0] bank_ing_req_pop_o,
    input amo_value_t [Ports-1:0] ing_bank_amo_i,

    // snoop responses, acknowledgments and writeback data
    input logic [Ports-1:0] ing_bank_srsp_valid_i,
    input srsp_msg_t [Ports-1:0] ing_bank_srsp_i,
    output logic [Ports-1:0] bank_ing_srsp_ready_o,

    // toward the port egresses, one rsp output per pipe
    output logic [NumPipes-1:0] bank_egr_rsp_valid_o,
    output bank_rsp_t [NumPipes-1:0] bank_egr_rsp_o,
    input logic [NumPipes-1:0] egr_bank_rsp_ready_i,
    output logic [NumPipes-1:0] bank_egr_dat_valid_o,
    output bank_dat_t [NumPipes-1:0] bank_egr_dat_o,
    input logic [NumPipes-1:0] egr_bank_dat_ready_i,
    output logic [Ports-1:0] bank_egr_snp_valid_o,
    output snp_msg_t bank_egr_snp_o,
    input logic [Ports-1:0] egr_bank_snp_ready_i,

    // i/o port writes
    output logic bank_io_accept_valid_o,
    output txn_t bank_io_accept_txn_o,
    output logic bank_io_ready_valid_o,
    output io_ready_t bank_io_ready_o,
    input logic io_bank_commit_valid_i,
    input io_commit_t io_bank_commit_i,
    output logic bank_io_commit_ready_o,

    // memory interface
    output logic bank_mem_rd_valid_o,
    output mem_rd_req_t bank_mem_rd_o,
    input logic mem_bank_rd_ready_i,
    input logic mem_bank_rdat_valid_i,
    input mem_rd_dat_t mem_bank_rdat_i,
    output logic bank_mem_wr_valid_o,
    output mem_wr_req_t bank_mem_wr_o,
    input logic mem_bank_wr_ready_i,
    output logic bank_mem_wdat_valid_o,
    output mem_wr_dat_t bank_mem_wdat_o,
    input logic mem_bank_wdat_ready_i,
    input logic mem_bank_wr_done_valid_i,
    input mem_wr_done_t mem_bank_wr_done_i,

    // control
    input way_mask_t [Ports-1:0] ctrl_bank_port_mask_i,
    input way_mask_t [NumIoClasses-1:0] ctrl_bank_io_mask_i,
    input ecc_inject_t ctrl_bank_inject_i,
    output bank_events_t bank_ctrl_events_o,
    output logic bank_ctrl_err_valid_o,
    output err_report_t bank_ctrl_err_o,

    // free trackers, for the prefetch throttle
    output logic [$clog2(Trackers + 1)-1:0] bank_pf_free_o,

    // maintenance line operations, one per pipe
    input logic [NumPipes-1:0] maint_bank_valid_i,
    input maint_op_t [NumPipes-1:0] maint_bank_op_i,
    output logic [NumPipes-1:0] bank_maint_take_o,
    output logic [NumPipes-1:0] bank_maint_rsp_valid_o,
    output logic [NumPipes-1:0] bank_maint_retry_o,
    output maint_op_t [NumPipes-1:0] bank_maint_rsp_op_o,
    input logic maint_bank_drain_i,
    output logic bank_maint_busy_o
);

  localparam int unsigned Sources = Ports + 2;
  localparam int unsigned RspDepth = 16;
  localparam int unsigned RecentCycles = 4;
  localparam int unsigned FreeCountW = $clog2(Trackers + 1);
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);

  // maintenance
  logic trk_maint_busy;
  logic data_maint_busy;
  logic data_maint_released;
  logic [NumPipes-1:0] pipe_maint_rsp_valid;
  logic [NumPipes-1:0] pipe_maint_retry;
  maint_op_t [NumPipes-1:0] pipe_maint_rsp_op;

  assign bank_maint_busy_o = trk_maint_busy || data_maint_busy;

  // arbiters and pipes
  logic [NumPipes-1:0][Sources-1:0] arb_req_valid;
  bank_req_t [NumPipes-1:0][Sources-1:0] arb_req;
  logic [NumPipes-1:0][Sources-1:0] arb_pop;
  logic [NumPipes-1:0] arb_pipe_valid;
  bank_req_t [NumPipes-1:0] arb_pipe_req;
  logic [NumPipes-1:0] pipe_arb_take;
  logic [NumPipes-1:0] pipe_arb_replay_valid;
  replay_t [NumPipes-1:0] pipe_arb_replay;
  logic [NumPipes-1:0][2:0] pipe_request_count;
  logic [NumPipes-1:0][2:0] pipe_op_count;
  logic [NumPipes-1:0] pipe_init_done;
  logic [NumPipes-1:0][AmoSlotW-1:0] pipe_arb_amo_slot;
  amo_value_t [NumPipes-1:0] arb_pipe_amo;
  logic [NumPipes-1:0] pipe_arb_amo_release;
  logic [NumPipes-1:0] issue_allow;
  logic init_done_q;

  // tracker
  logic [NumPipes-1:0] trk_pipe_valid;
  pipe_op_t [NumPipes-1:0] trk_pipe_op;
  logic [NumPipes-1:0] pipe_trk_take;

  // cleaning pass of a refused atomic's line, ahead of the tracker's re-entries
  logic [NumPipes-1:0] data_pipe_refused_valid;
  line_addr_t [NumPipes-1:0] data_pipe_refused_line;
  logic [NumPipes-1:0][WayW-1:0] data_pipe_refused_way;
  logic [NumPipes-1:0] pipe_data_refused_take;
  logic [NumPipes-1:0] data_pipe_refused_clean;
  logic [NumPipes-1:0] reentry_valid;
  pipe_op_t [NumPipes-1:0] reentry_op;
  logic [NumPipes-1:0] pipe_reentry_take;
  trk_cmd_t [NumPipes-1:0] pipe_trk_cmd;
  line_addr_t [Trackers-1:0] trk_line;
  logic [Trackers-1:0] trk_tail;
  logic [Trackers-1:0] trk_vlock;
  line_addr_t [Trackers-1:0] trk_vline;
  logic [Trackers-1:0] trk_hold;
  logic [Trackers-1:0][WayW-1:0] trk_way;
  logic [Trackers-1:0] trk_release;
  logic [Trackers-1:0] trk_release_next;
  logic [Trackers-1:0] trk_prefetch;
  logic [NumPipes-1:0] trk_alloc_valid;
  logic [NumPipes-1:0][EntryW-1:0] trk_alloc_entry;
  logic [FreeCountW-1:0] trk_free_count;
  logic trk_free_event;

  // snoops and srsp
  logic [NumPipes-1:0] pipe_snp_valid;
  snp_req_t [NumPipes-1:0] pipe_snp;
  logic snp_trk_done_valid;
  logic [EntryW-1:0] snp_trk_done_entry;
  logic snp_trk_done_back_invalidate;
  snp_result_t [Trackers-1:0] snp_trk_result;
  port_vec_t [Trackers-1:0] snp_trk_targets;
  logic trk_data_vb_release_valid;
  logic [3:0] trk_data_vb_release;
  logic snp_sent;
  logic srsp_data_valid;
  srsp_msg_t srsp_data;
  logic data_srsp_ready;
  logic [Ports-1:0] srsp_trk_ack_valid;
  logic [Ports-1:0][EntryW-1:0] srsp_trk_ack_entry;
  logic srsp_trk_wb_valid;
  logic [EntryW-1:0] srsp_trk_wb_entry;
  logic [Ports-1:0] srsp_snp_valid;
  srsp_event_t [Ports-1:0] srsp_snp;
  port_vec_t [Trackers-1:0] trk_srsp_ack_wait;
  port_vec_t [Trackers-1:0] trk_srsp_wb_wait;
  port_vec_t [Trackers-1:0] snp_srsp_wait;
  logic [Trackers-1:0] snp_srsp_takes_data;
  port_vec_t [Victims-1:0] snp_srsp_victim_wait;
  logic [2*NumPipes-1:0] egr_trk_sent_valid_q;
  logic [2*NumPipes-1:0][EntryW-1:0] egr_trk_sent_entry_q;
  logic srsp_err_valid;
  logic [PortW-1:0] srsp_err_port;
  logic err_srsp_take;

  // data path
  logic [NumPipes-1:0] pipe_data_cmd_valid;
  darr_cmd_t [NumPipes-1:0] pipe_data_cmd;
  logic [NumSubbanks-1:0] data_pipe_credit;
  logic [NumPipes-1:0] data_pipe_operand_credit;
  logic [NumPipes-1:0] pipe_data_atomic_clean;
  logic [NumPipes-1:0] pipe_data_slot_clear_valid;
  logic [NumPipes-1:0][EntryW-1:0] pipe_data_slot_clear_entry;
  logic [2:0] data_trk_event_valid;
  slot_event_t [2:0] data_trk_event;
  logic [NumPipes-1:0] data_pipe_vb_free_valid;
  logic [NumPipes-1:0][3:0] data_pipe_vb_free_idx;
  logic [NumPipes-1:0] pipe_data_vb_alloc_valid;
  vb_alloc_t [NumPipes-1:0] pipe_data_vb_alloc;
  logic [Victims-1:0] data_pipe_vb_valid;
  logic [Victims-1:0] data_pipe_vb_matchable;
  line_addr_t [Victims-1:0] data_pipe_vb_line;
  logic [NumPipes-1:0] pipe_data_vb_refill_valid;
  vb_refill_t [NumPipes-1:0] pipe_data_vb_refill;
  logic data_pipe_vb_freed;
  logic [NumPipes-1:0] data_ctrl_ecc_corrected;
  logic [NumPipes-1:0] data_ctrl_atomic_forward;
  logic [NumPipes-1:0] data_ctrl_ecc_uncorrected;
  logic data_ctrl_err_valid;
  err_report_t data_ctrl_err;

  // rsp queues
  logic [NumPipes-1:0] pipe_rsp_valid;
  bank_rsp_t [NumPipes-1:0] pipe_rsp;
  logic [NumPipes-1:0] rsp_queue_valid;
  bank_rsp_t [NumPipes-1:0] rsp_queue;
  logic [NumPipes-1:0] rsp_queue_pop;
  logic [NumPipes-1:0] rsp_queue_ready;
  logic [NumPipes-1:0][RspCountW-1:0] rsp_queue_count;

  // atomic results
  logic [NumPipes-1:0] data_atomic_rsp_valid;
  bank_rsp_t [NumPipes-1:0] data_atomic_rsp;
  logic [NumPipes-1:0] atomic_rsp_take;
  logic [NumPipes-1:0] rsp_push_valid;
  bank_rsp_t [NumPipes-1:0] rsp_push;

  // events
  logic [NumPipes-1:0] pipe_lookup;
  logic [NumPipes-1:0] pipe_hit;
  logic [NumPipes-1:0] pipe_miss;
  logic [NumPipes-1:0] pipe_writeback;
  logic [NumPipes-1:0] pipe_back_invalidate;
  logic [NumPipes-1:0] pipe_victim_hit;
  logic [NumPipes-1:0] pipe_err_valid;
  line_addr_t [NumPipes-1:0] pipe_err_line;
  logic [NumPipes-1:0][PortW-1:0] pipe_err_port;
  wait_vec_t wait_events;
  wait_vec_t wait_recent;
  wait_vec_t [RecentCycles-1:0] wait_history_q;
  wait_vec_t trk_wait_recent;
  wait_vec_t trk_wait_recent_q;
  bank_events_t events;

  // i/o writes
  logic [NumPipes-1:0] pipe_data_unmatch_valid;
  logic [NumPipes-1:0][3:0] pipe_data_unmatch;
  logic [NumPipes-1:0] trk_pipe_bypass_tail_valid;
  logic [NumPipes-1:0][EntryW-1:0] trk_pipe_bypass_tail;
  logic data_trk_commit_valid;
  logic [EntryW-1:0] data_trk_commit_entry;
  logic trk_data_io_wr_valid;
  mem_wr_req_t trk_data_io_wr;
  logic data_trk_io_wr_ready;
  logic data_trk_io_accept_valid;
  logic [EntryW-1:0] data_trk_io_accept_entry;
  logic [NumPipes-1:0] pipe_io_accept;
  txn_t io_accept_txn;

  // initialisation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &pipe_init_done;
    end
  end

  assign bank_init_done_o = init_done_q;

  // events that can clear a replay cause
  always_comb begin
    wait_events = '0;
    wait_events[WaitTracker] = trk_free_event;
    wait_events[WaitVictim] = data_pipe_vb_freed || data_maint_released;
    wait_events[WaitUnlock] = snp_trk_done_valid && snp_trk_done_back_invalidate;
    wait_events[WaitCredit] = data_pipe_credit != '0 || data_pipe_operand_credit != '0;
  end

  // A cause seen at P3 can be cleared by an event a few cycles older than the
  // replay, so recent events count as already seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_history_q <= '0;
    end else begin
      wait_history_q[0] <= wait_events;
      for (int unsigned cycle = 1; cycle < RecentCycles; cycle++) begin
        wait_history_q[cycle] <= wait_history_q[cycle-1];
      end
    end
  end

  always_comb begin
    wait_recent = wait_events;
    for (int unsigned cycle = 0; cycle < RecentCycles; cycle++) begin
      wait_recent = wait_recent | wait_history_q[cycle];
    end
  end

  // The tracker takes the events a cycle late, from registers, so a repost there counts the
  // four cycles before its own and every event from its own cycle on.
  always_comb begin
    trk_wait_recent = wait_events;
    for (int unsigned cycle = 0; cycle < RecentCycles - 1; cycle++) begin
      trk_wait_recent = trk_wait_recent | wait_history_q[cycle];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_wait_recent_q <= '0;
    end else begin
      trk_wait_recent_q <= trk_wait_recent;
    end
  end

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    for (genvar source = 0; source < Sources; source++) begin : g_source
      assign arb_req_valid[pipe][source] = ing_bank_req_valid_i[source][pipe];
      assign arb_req[pipe][source] = ing_bank_req_i[source][pipe];
      assign bank_ing_req_pop_o[source][pipe] = arb_pop[pipe][source];
    end

    // every operation in flight may still add one rsp message, and so may a waiting atomic result
    assign issue_allow[pipe] = init_done_q && (32'(rsp_queue_count[pipe])
        + 32'(pipe_op_count[pipe]) + 32'(data_atomic_rsp_valid[pipe])) < RspDepth;

    // an atomic result takes a cycle in which P3 pushes nothing
    assign atomic_rsp_take[pipe] = data_atomic_rsp_valid[pipe] && !pipe_rsp_valid[pipe]
        && (32'(rsp_queue_count[pipe]) + 32'(pipe_op_count[pipe])) < RspDepth;
    assign rsp_push_valid[pipe] = pipe_rsp_valid[pipe] || atomic_rsp_take[pipe];
    assign rsp_push[pipe] = pipe_rsp_valid[pipe] ? pipe_rsp[pipe] : data_atomic_rsp[pipe];

    alq_bank_arb #(
        .Ports(Ports)
    ) u_arb (
        .clk_i                  (clk_i),
        .rst_ni                 (rst_ni),
        .init_done_i            (init_done_q),
        .ing_bank_req_valid_i   (arb_req_valid[pipe]),
        .ing_bank_req_i         (arb_req[pipe]),
        .bank_ing_req_pop_o     (arb_pop[pipe]),
        .ing_bank_amo_i         (ing_bank_amo_i),
        .pipe_arb_replay_valid_i(pipe_arb_replay_valid[pipe]),
        .pipe_arb_replay_i      (pipe_arb_replay[pipe]),
        .wait_events_i          (wait_events),
        .wait_recent_i          (wait_recent),
        .pipe_request_count_i   (pipe_request_count[pipe]),
        .arb_pipe_valid_o       (arb_pipe_valid[pipe]),
        .arb_pipe_req_o         (arb_pipe_req[pipe]),
        .pipe_arb_take_i        (pipe_arb_take[pipe]),
        .pipe_arb_amo_slot_i    (pipe_arb_amo_slot[pipe]),
        .arb_pipe_amo_o         (arb_pipe_amo[pipe]),
        .pipe_arb_amo_release_i (pipe_arb_amo_release[pipe])
    );

    always_comb begin
      reentry_op[pipe] = trk_pipe_op[pipe];
      if (data_pipe_refused_valid[pipe]) begin
        reentry_op[pipe] = '0;
        reentry_op[pipe].kind = KindRefused;
        reentry_op[pipe].req.opcode = OpAtomic;
        reentry_op[pipe].req.line = data_pipe_refused_line[pipe];
        reentry_op[pipe].way_valid = 1'b1;
        reentry_op[pipe].way = data_pipe_refused_way[pipe];
      end
    end

    assign reentry_valid[pipe] = data_pipe_refused_valid[pipe] || trk_pipe_valid[pipe];
    assign pipe_trk_take[pipe] = pipe_reentry_take[pipe] && !data_pipe_refused_valid[pipe];
    assign pipe_data_refused_take[pipe] = pipe_reentry_take[pipe] && data_pipe_refused_valid[pipe];

    alq_bank_pipe #(
        .Ports   (Ports),
        .Sets    (Sets),
        .Ways    (Ways),
        .Trackers(Trackers),
        .Victims (Victims),
        .BankId  (BankId),
        .Pipe    (1'(pipe))
    ) u_pipe (
        .clk_i                       (clk_i),
        .rst_ni                      (rst_ni),
        .pipe_init_done_o            (pipe_init_done[pipe]),
        .arb_pipe_valid_i            (arb_pipe_valid[pipe]),
        .arb_pipe_req_i              (arb_pipe_req[pipe]),
        .pipe_arb_take_o             (pipe_arb_take[pipe]),
        .trk_pipe_valid_i            (reentry_valid[pipe]),
        .trk_pipe_op_i               (reentry_op[pipe]),
        .pipe_trk_take_o             (pipe_reentry_take[pipe]),
        .issue_allow_i               (issue_allow[pipe]),
        .pipe_request_count_o        (pipe_request_count[pipe]),
        .pipe_op_count_o             (pipe_op_count[pipe]),
        .trk_line_i                  (trk_line),
        .trk_tail_i                  (trk_tail),
        .trk_vlock_i                 (trk_vlock),
        .trk_vline_i                 (trk_vline),
        .trk_hold_i                  (trk_hold),
        .trk_way_i                   (trk_way),
        .trk_release_i               (trk_release),
        .trk_release_next_i          (trk_release_next),
        .trk_prefetch_i              (trk_prefetch),
        .trk_alloc_valid_i           (trk_alloc_valid[pipe]),
        .trk_alloc_entry_i           (trk_alloc_entry[pipe]),
        .trk_free_count_i            (trk_free_count),
        .trk_pipe_bypass_tail_valid_i(trk_pipe_bypass_tail_valid[pipe]),
        .trk_pipe_bypass_tail_i      (trk_pipe_bypass_tail[pipe]),
        .data_pipe_vb_valid_i        (data_pipe_vb_valid),
        .data_pipe_vb_matchable_i    (data_pipe_vb_matchable),
        .data_pipe_vb_line_i         (data_pipe_vb_line),
        .data_pipe_vb_free_valid_i   (data_pipe_vb_free_valid[pipe]),
        .data_pipe_vb_free_idx_i     (data_pipe_vb_free_idx[pipe]),
        .data_pipe_credit_i          (data_pipe_credit),
        .data_pipe_operand_credit_i  (data_pipe_operand_credit[pipe]),
        .data_pipe_refused_clean_i   (data_pipe_refused_clean[pipe]),
        .ctrl_bank_port_mask_i       (ctrl_bank_port_mask_i),
        .ctrl_bank_io_mask_i         (ctrl_bank_io_mask_i),
        .pipe_trk_cmd_o              (pipe_trk_cmd[pipe]),
        .pipe_snp_valid_o            (pipe_snp_valid[pipe]),
        .pipe_snp_o                  (pipe_snp[pipe]),
        .pipe_data_cmd_valid_o       (pipe_data_cmd_valid[pipe]),
        .pipe_data_cmd_o             (pipe_data_cmd[pipe]),
        .pipe_data_atomic_clean_o    (pipe_data_atomic_clean[pipe]),
        .pipe_data_vb_alloc_valid_o  (pipe_data_vb_alloc_valid[pipe]),
        .pipe_data_vb_alloc_o        (pipe_data_vb_alloc[pipe]),
        .pipe_data_vb_refill_valid_o (pipe_data_vb_refill_valid[pipe]),
        .pipe_data_vb_refill_o       (pipe_data_vb_refill[pipe]),
        .pipe_data_unmatch_valid_o   (pipe_data_unmatch_valid[pipe]),
        .pipe_data_unmatch_o         (pipe_data_unmatch[pipe]),
        .pipe_data_slot_clear_valid_o(pipe_data_slot_clear_valid[pipe]),
        .pipe_data_slot_clear_entry_o(pipe_data_slot_clear_entry[pipe]),
        .pipe_arb_replay_valid_o     (pipe_arb_replay_valid[pipe]),
        .pipe_arb_replay_o           (pipe_arb_replay[pipe]),
        .pipe_arb_amo_slot_o         (pipe_arb_amo_slot[pipe]),
        .arb_pipe_amo_i              (arb_pipe_amo[pipe]),
        .pipe_arb_amo_release_o      (pipe_arb_amo_release[pipe]),
        .pipe_rsp_valid_o            (pipe_rsp_valid[pipe]),
        .pipe_rsp_o                  (pipe_rsp[pipe]),
        .pipe_lookup_o               (pipe_lookup[pipe]),
        .pipe_hit_o                  (pipe_hit[pipe]),
        .pipe_miss_o                 (pipe_miss[pipe]),
        .pipe_writeback_o            (pipe_writeback[pipe]),
        .pipe_back_invalidate_o      (pipe_back_invalidate[pipe]),
        .pipe_victim_hit_o           (pipe_victim_hit[pipe]),
        .pipe_err_valid_o            (pipe_err_valid[pipe]),
        .pipe_err_line_o             (pipe_err_line[pipe]),
        .pipe_err_port_o             (pipe_err_port[pipe]),
        .maint_pipe_valid_i          (maint_bank_valid_i[pipe]),
        .maint_pipe_op_i             (maint_bank_op_i[pipe]),
        .pipe_maint_take_o           (bank_maint_take_o[pipe]),
        .pipe_maint_result_valid_o   (pipe_maint_rsp_valid[pipe]),
        .pipe_maint_retry_o          (pipe_maint_retry[pipe]),
        .pipe_maint_op_o             (pipe_maint_rsp_op[pipe])
    );

    // rsp messages, sized for every operation in flight
    alq_fifo_head #(
        .DEPTH(RspDepth),
        .WIDTH($bits(bank_rsp_t))
    ) u_rsp_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(rsp_push_valid[pipe]),
        .push_ready_o(rsp_queue_ready[pipe]),
        .push_data_i (rsp_push[pipe]),
        .pop_valid_o (rsp_queue_valid[pipe]),
        .pop_ready_i (rsp_queue_pop[pipe]),
        .pop_data_o  (rsp_queue[pipe]),
        .count_o     (rsp_queue_count[pipe])
    );
  end

  // maintenance responses, a cycle after P3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_maint_rsp_valid_o <= '0;
      bank_maint_retry_o <= '0;
    end else begin
      bank_maint_rsp_valid_o <= pipe_maint_rsp_valid;
      bank_maint_retry_o <= pipe_maint_retry;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      if (pipe_maint_rsp_valid[pipe]) begin
        bank_maint_rsp_op_o[pipe] <= pipe_maint_rsp_op[pipe];
      end
    end
  end

  // rsp outputs, each pipe's queue head offered until taken
  assign bank_egr_rsp_valid_o = rsp_queue_valid;
  assign bank_egr_rsp_o = rsp_queue;
  assign rsp_queue_pop = egr_bank_rsp_ready_i & rsp_queue_valid;

  alq_tracker #(
      .Ports   (Ports),
      .Trackers(Trackers)
  ) u_tracker (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .pipe_trk_cmd_i                (pipe_trk_cmd),
      .trk_pipe_valid_o              (trk_pipe_valid),
      .trk_pipe_op_o                 (trk_pipe_op),
      .pipe_trk_take_i               (pipe_trk_take),
      .trk_line_o                    (trk_line),
      .trk_tail_o                    (trk_tail),
      .trk_vlock_o                   (trk_vlock),
      .trk_vline_o                   (trk_vline),
      .trk_hold_o                    (trk_hold),
      .trk_way_o                     (trk_way),
      .trk_release_o                 (trk_release),
      .trk_release_next_o            (trk_release_next),
      .trk_prefetch_o                (trk_prefetch),
      .trk_alloc_valid_o             (trk_alloc_valid),
      .trk_alloc_entry_o             (trk_alloc_entry),
      .trk_free_count_o              (trk_free_count),
      .srsp_trk_ack_valid_i          (srsp_trk_ack_valid),
      .srsp_trk_ack_entry_i          (srsp_trk_ack_entry),
      .srsp_trk_wb_valid_i           (srsp_trk_wb_valid),
      .srsp_trk_wb_entry_i           (srsp_trk_wb_entry),
      .egr_trk_sent_valid_i          (egr_trk_sent_valid_q),
      .egr_trk_sent_entry_i          (egr_trk_sent_entry_q),
      .snp_trk_done_valid_i          (snp_trk_done_valid),
      .snp_trk_done_entry_i          (snp_trk_done_entry),
      .snp_trk_done_back_invalidate_i(snp_trk_done_back_invalidate),
      .snp_trk_result_i              (snp_trk_result),
      .snp_trk_targets_i             (snp_trk_targets),
      .data_trk_event_valid_i        (data_trk_event_valid),
      .data_trk_event_i              (data_trk_event),
      .data_pipe_credit_i            (data_pipe_credit),
      .wait_events_i                 (wait_history_q[0]),
      .wait_recent_i                 (trk_wait_recent_q),
      .bank_mem_rd_valid_o           (bank_mem_rd_valid_o),
      .bank_mem_rd_o                 (bank_mem_rd_o),
      .mem_bank_rd_ready_i           (mem_bank_rd_ready_i),
      .bank_io_ready_valid_o         (bank_io_ready_valid_o),
      .bank_io_ready_o               (bank_io_ready_o),
      .data_trk_commit_valid_i       (data_trk_commit_valid),
      .data_trk_commit_entry_i       (data_trk_commit_entry),
      .trk_data_io_wr_valid_o        (trk_data_io_wr_valid),
      .trk_data_io_wr_o              (trk_data_io_wr),
      .data_trk_io_wr_ready_i        (data_trk_io_wr_ready),
      .data_trk_io_accept_valid_i    (data_trk_io_accept_valid),
      .data_trk_io_accept_entry_i    (data_trk_io_accept_entry),
      .trk_pipe_bypass_tail_valid_o  (trk_pipe_bypass_tail_valid),
      .trk_pipe_bypass_tail_o        (trk_pipe_bypass_tail),
      .trk_srsp_ack_wait_o           (trk_srsp_ack_wait),
      .trk_srsp_wb_wait_o            (trk_srsp_wb_wait),
      .trk_free_event_o              (trk_free_event),
      .trk_maint_busy_o              (trk_maint_busy)
  );

  alq_snoop_engine #(
      .Ports   (Ports),
      .Trackers(Trackers),
      .Victims (Victims),
      .BankId  (BankId)
  ) u_snoop (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .pipe_snp_valid_i              (pipe_snp_valid),
      .pipe_snp_i                    (pipe_snp),
      .trk_snp_line_i                (trk_line),
      .trk_snp_vline_i               (trk_vline),
      .bank_egr_snp_valid_o          (bank_egr_snp_valid_o),
      .bank_egr_snp_o                (bank_egr_snp_o),
      .egr_bank_snp_ready_i          (egr_bank_snp_ready_i),
      .srsp_snp_valid_i              (srsp_snp_valid),
      .srsp_snp_i                    (srsp_snp),
      .snp_trk_done_valid_o          (snp_trk_done_valid),
      .snp_trk_done_entry_o          (snp_trk_done_entry),
      .snp_trk_done_back_invalidate_o(snp_trk_done_back_invalidate),
      .snp_trk_result_o              (snp_trk_result),
      .snp_trk_targets_o             (snp_trk_targets),
      .trk_data_vb_release_valid_o   (trk_data_vb_release_valid),
      .trk_data_vb_release_o         (trk_data_vb_release),
      .snp_srsp_wait_o               (snp_srsp_wait),
      .snp_srsp_takes_data_o         (snp_srsp_takes_data),
      .snp_srsp_victim_wait_o        (snp_srsp_victim_wait),
      .snp_sent_o                    (snp_sent)
  );

  // grants and WriteBackGo as the egresses take them, the last beat of a grant on dat, so that an
  // answer is awaited only once the L1 can have it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      egr_trk_sent_valid_q <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        egr_trk_sent_valid_q[pipe] <= bank_egr_rsp_valid_o[pipe] && egr_bank_rsp_ready_i[pipe]
            && bank_egr_rsp_o[pipe].msg.opcode inside {RspGrantMNoData, RspWriteBackGo};
        egr_trk_sent_valid_q[NumPipes+pipe] <= bank_egr_dat_valid_o[pipe]
            && egr_bank_dat_ready_i[pipe] && !bank_egr_dat_o[pipe].to_io
            && bank_egr_dat_o[pipe].msg.beat;
      end
    end
  end

  // the ids load on the valid alone, to keep the late readies off their enables
  always_ff @(posedge clk_i) begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      if (bank_egr_rsp_valid_o[pipe]) begin
        egr_trk_sent_entry_q[pipe] <= bank_egr_rsp_o[pipe].msg.id[EntryW-1:0];
      end
      if (bank_egr_dat_valid_o[pipe]) begin
        egr_trk_sent_entry_q[NumPipes+pipe] <= bank_egr_dat_o[pipe].msg.id[EntryW-1:0];
      end
    end
  end

  alq_bank_srsp #(
      .Ports   (Ports),
      .Trackers(Trackers),
      .Victims (Victims),
      .BankId  (BankId)
  ) u_srsp (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .ing_bank_srsp_valid_i (ing_bank_srsp_valid_i),
      .ing_bank_srsp_i       (ing_bank_srsp_i),
      .bank_ing_srsp_ready_o (bank_ing_srsp_ready_o),
      .trk_srsp_ack_wait_i   (trk_srsp_ack_wait),
      .trk_srsp_wb_wait_i    (trk_srsp_wb_wait),
      .snp_srsp_wait_i       (snp_srsp_wait),
      .snp_srsp_takes_data_i (snp_srsp_takes_data),
      .snp_srsp_victim_wait_i(snp_srsp_victim_wait),
      .srsp_data_valid_o     (srsp_data_valid),
      .srsp_data_o           (srsp_data),
      .data_srsp_ready_i     (data_srsp_ready),
      .srsp_trk_ack_valid_o  (srsp_trk_ack_valid),
      .srsp_trk_ack_entry_o  (srsp_trk_ack_entry),
      .srsp_trk_wb_valid_o   (srsp_trk_wb_valid),
      .srsp_trk_wb_entry_o   (srsp_trk_wb_entry),
      .srsp_snp_valid_o      (srsp_snp_valid),
      .srsp_snp_o            (srsp_snp),
      .srsp_err_valid_o      (srsp_err_valid),
      .srsp_err_port_o       (srsp_err_port),
      .err_srsp_take_i       (err_srsp_take)
  );

  alq_bank_data #(
      .Ports   (Ports),
      .Sets    (Sets),
      .Ways    (Ways),
      .Trackers(Trackers),
      .Victims (Victims),
      .BankId  (BankId)
  ) u_data (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .pipe_data_cmd_valid_i      (pipe_data_cmd_valid),
      .pipe_data_cmd_i            (pipe_data_cmd),
      .pipe_data_atomic_clean_i   (pipe_data_atomic_clean),
      .data_pipe_credit_o         (data_pipe_credit),
      .data_pipe_operand_credit_o (data_pipe_operand_credit),
      .trk_data_slot_clear_valid_i(pipe_data_slot_clear_valid),
      .trk_data_slot_clear_entry_i(pipe_data_slot_clear_entry),
      .srsp_data_valid_i          (srsp_data_valid),
      .srsp_data_i                (srsp_data),
      .data_srsp_ready_o          (data_srsp_ready),
      .mem_bank_rdat_valid_i      (mem_bank_rdat_valid_i),
      .mem_bank_rdat_i            (mem_bank_rdat_i),
      .data_trk_event_valid_o     (data_trk_event_valid),
      .data_trk_event_o           (data_trk_event),
      .data_pipe_vb_free_valid_o  (data_pipe_vb_free_valid),
      .data_pipe_vb_free_idx_o    (data_pipe_vb_free_idx),
      .pipe_data_vb_alloc_valid_i (pipe_data_vb_alloc_valid),
      .pipe_data_vb_alloc_i       (pipe_data_vb_alloc),
      .data_pipe_vb_valid_o       (data_pipe_vb_valid),
      .data_pipe_vb_matchable_o   (data_pipe_vb_matchable),
      .data_pipe_vb_line_o        (data_pipe_vb_line),
      .pipe_data_vb_refill_valid_i(pipe_data_vb_refill_valid),
      .pipe_data_vb_refill_i      (pipe_data_vb_refill),
      .trk_data_vb_release_valid_i(trk_data_vb_release_valid),
      .trk_data_vb_release_i      (trk_data_vb_release),
      .data_pipe_vb_freed_o       (data_pipe_vb_freed),
      .io_bank_commit_valid_i     (io_bank_commit_valid_i),
      .io_bank_commit_i           (io_bank_commit_i),
      .bank_io_commit_ready_o     (bank_io_commit_ready_o),
      .data_trk_commit_valid_o    (data_trk_commit_valid),
      .data_trk_commit_entry_o    (data_trk_commit_entry),
      .pipe_data_unmatch_valid_i  (pipe_data_unmatch_valid),
      .pipe_data_unmatch_i        (pipe_data_unmatch),
      .trk_data_io_wr_valid_i     (trk_data_io_wr_valid),
      .trk_data_io_wr_i           (trk_data_io_wr),
      .data_trk_io_wr_ready_o     (data_trk_io_wr_ready),
      .data_trk_io_accept_valid_o (data_trk_io_accept_valid),
      .data_trk_io_accept_entry_o (data_trk_io_accept_entry),
      .bank_mem_wr_valid_o        (bank_mem_wr_valid_o),
      .bank_mem_wr_o              (bank_mem_wr_o),
      .mem_bank_wr_ready_i        (mem_bank_wr_ready_i),
      .bank_mem_wdat_valid_o      (bank_mem_wdat_valid_o),
      .bank_mem_wdat_o            (bank_mem_wdat_o),
      .mem_bank_wdat_ready_i      (mem_bank_wdat_ready_i),
      .mem_bank_wr_done_valid_i   (mem_bank_wr_done_valid_i),
      .mem_bank_wr_done_i         (mem_bank_wr_done_i),
      .bank_egr_dat_valid_o       (bank_egr_dat_valid_o),
      .bank_egr_dat_o             (bank_egr_dat_o),
      .egr_bank_dat_ready_i       (egr_bank_dat_ready_i),
      .ctrl_bank_inject_i         (ctrl_bank_inject_i),
      .data_ctrl_ecc_corrected_o  (data_ctrl_ecc_corrected),
      .data_ctrl_atomic_forward_o (data_ctrl_atomic_forward),
      .data_ctrl_ecc_uncorrected_o(data_ctrl_ecc_uncorrected),
      .data_ctrl_err_valid_o      (data_ctrl_err_valid),
      .data_ctrl_err_o            (data_ctrl_err),
      .data_pipe_amo_rsp_valid_o  (data_atomic_rsp_valid),
      .data_pipe_amo_rsp_o        (data_atomic_rsp),
      .pipe_data_amo_rsp_ready_i  (atomic_rsp_take),
      .data_pipe_refused_valid_o  (data_pipe_refused_valid),
      .data_pipe_refused_line_o   (data_pipe_refused_line),
      .data_pipe_refused_way_o    (data_pipe_refused_way),
      .pipe_data_refused_take_i   (pipe_data_refused_take),
      .data_pipe_refused_clean_o  (data_pipe_refused_clean),
      .maint_data_drain_i         (maint_bank_drain_i),
      .data_maint_busy_o          (data_maint_busy),
      .data_maint_released_o      (data_maint_released)
  );

  // i/o write acceptance: the write has taken its tracker entry at P3, allocated or chained
  always_comb begin
    io_accept_txn = pipe_trk_cmd[0].txn;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      pipe_io_accept[pipe] = pipe_trk_cmd[pipe].valid && pipe_trk_cmd[pipe].alloc
          && pipe_trk_cmd[pipe].opcode == OpIoWrite;
      if (pipe_io_accept[pipe]) begin
        io_accept_txn = pipe_trk_cmd[pipe].txn;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_io_accept_valid_o <= 1'b0;
    end else begin
      bank_io_accept_valid_o <= pipe_io_accept != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_io_accept != '0) begin
      bank_io_accept_txn_o <= io_accept_txn;
    end
  end

  // event pulses
  always_comb begin
    events = '0;
    events.lookup = pipe_lookup;
    events.hit = pipe_hit;
    events.miss = pipe_miss;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      if (pipe_arb_replay_valid[pipe]) begin
        events.replay[pipe][pipe_arb_replay[pipe].cause] = 1'b1;
      end
    end
    events.snoop = snp_sent;
    events.back_invalidate = pipe_back_invalidate;
    events.writeback = pipe_writeback;
    events.victim_hit = pipe_victim_hit;
    events.ecc_corrected = data_ctrl_ecc_corrected;
    events.atomic_forward = data_ctrl_atomic_forward;
    events.ecc_uncorrected = data_ctrl_ecc_uncorrected;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_ctrl_events_o <= '0;
    end else begin
      bank_ctrl_events_o <= events;
    end
  end

  // error reports: the data path first, then the lookup pipe queues, then the dropped srsp
  // messages, one report a cycle
  localparam int unsigned PipeErrCountW = 4;
  localparam logic [PipeErrCountW-1:0] PipeErrCountMax = '1;

  typedef struct packed {
    line_addr_t line;
    logic [PortW-1:0] port;
  } pipe_err_t;

  logic [NumPipes-1:0][PipeErrCountW-1:0] pipe_err_count_q;
  pipe_err_t [NumPipes-1:0] pipe_err_held_q;
  logic [NumPipes-1:0] pipe_err_waiting;
  logic [NumPipes-1:0] pipe_err_pick;
  logic [NumPipes-1:0] pipe_err_sent;
  logic [NumPipes-1:0] pipe_err_empty;
  logic pipe_err_turn_q;
  pipe_err_t pipe_err_picked;
  err_report_t pipe_report;
  err_report_t srsp_report;

  // A queue keeps only the report that started it and a count, so the reports behind the first
  // repeat its line and port. A queue whose last report leaves in this cycle counts as empty.
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe_err
    assign pipe_err_waiting[pipe] = pipe_err_count_q[pipe] != '0;
    assign pipe_err_sent[pipe] = pipe_err_pick[pipe] && !data_ctrl_err_valid;
    assign pipe_err_empty[pipe] = !pipe_err_waiting[pipe]
        || (pipe_err_count_q[pipe] == PipeErrCountW'(1) && pipe_err_sent[pipe]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pipe_err_count_q[pipe] <= '0;
      end else if (pipe_err_valid[pipe] && !pipe_err_sent[pipe]
          && pipe_err_count_q[pipe] != PipeErrCountMax) begin
        pipe_err_count_q[pipe] <= pipe_err_count_q[pipe] + 1'b1;
      end else if (pipe_err_sent[pipe] && !pipe_err_valid[pipe]) begin
        pipe_err_count_q[pipe] <= pipe_err_count_q[pipe] - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pipe_err_held_q[pipe] <= '0;
      end else if (pipe_err_valid[pipe] && pipe_err_empty[pipe]) begin
        pipe_err_held_q[pipe].line <= pipe_err_line[pipe];
        pipe_err_held_q[pipe].port <= pipe_err_port[pipe];
      end
    end
  end

  // turn between the pipes, to the other one after each send
  assign pipe_err_pick[0] = pipe_err_waiting[0] && !(pipe_err_waiting[1] && pipe_err_turn_q);
  assign pipe_err_pick[1] = pipe_err_waiting[1] && !(pipe_err_waiting[0] && !pipe_err_turn_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_err_turn_q <= 1'b0;
    end else if (pipe_err_sent != '0) begin
      pipe_err_turn_q <= pipe_err_sent[0];
    end
  end

  assign pipe_err_picked = pipe_err_pick[1] ? pipe_err_held_q[1] : pipe_err_held_q[0];

  always_comb begin
    pipe_report = '0;
    pipe_report.kind = ErrProtocol;
    pipe_report.line = pipe_err_picked.line;
    pipe_report.word = pipe_err_picked.port;
  end

  // an srsp message has no line, so its report carries line zero and the port in the word field
  always_comb begin
    srsp_report = '0;
    srsp_report.kind = ErrProtocol;
    srsp_report.word = srsp_err_port;
  end

  assign err_srsp_take = srsp_err_valid && !data_ctrl_err_valid && pipe_err_waiting == '0;
  assign bank_ctrl_err_valid_o = data_ctrl_err_valid || pipe_err_waiting != '0 || srsp_err_valid;
  assign bank_ctrl_err_o = data_ctrl_err_valid ? data_ctrl_err
      : pipe_err_waiting != '0 ? pipe_report : srsp_report;

  logic unused;
  assign unused = ^{rsp_queue_ready};

  // prefetch throttle
  assign bank_pf_free_o = trk_free_count;

endmodule

