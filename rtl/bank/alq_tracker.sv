module alq_tracker
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Trackers = NumTrackers,
    localparam int unsigned FreeCountW = $clog2(Trackers + 1),
    localparam int unsigned SentLanes = 2 * NumPipes
) (
    input logic clk_i,
    input logic rst_ni,

    // P3 updates and re-entry into the pipes
    input trk_cmd_t [NumPipes-1:0] pipe_trk_cmd_i,
    output logic [NumPipes-1:0] trk_pipe_valid_o,
    output pipe_op_t [NumPipes-1:0] trk_pipe_op_o,
    input logic [NumPipes-1:0] pipe_trk_take_i,

    // view for the pipes
    output line_addr_t [Trackers-1:0] trk_line_o,
    output logic [Trackers-1:0] trk_tail_o,
    output logic [Trackers-1:0] trk_vlock_o,
    output line_addr_t [Trackers-1:0] trk_vline_o,
    output logic [Trackers-1:0] trk_hold_o,
    output logic [Trackers-1:0][WayW-1:0] trk_way_o,
    output logic [Trackers-1:0] trk_release_o,
    output logic [Trackers-1:0] trk_release_next_o,
    output logic [Trackers-1:0] trk_prefetch_o,
    output logic [NumPipes-1:0] trk_alloc_valid_o,
    output logic [NumPipes-1:0][EntryW-1:0] trk_alloc_entry_o,
    output logic [FreeCountW-1:0] trk_free_count_o,

    // grants and WriteBackGo taken by the egresses, from registers: rsp of each pipe, then dat
    input logic [SentLanes-1:0] egr_trk_sent_valid_i,
    input logic [SentLanes-1:0][EntryW-1:0] egr_trk_sent_entry_i,

    // acknowledgments, writeback data, snoop completion and slot events
    input logic [Ports-1:0] srsp_trk_ack_valid_i,
    input logic [Ports-1:0][EntryW-1:0] srsp_trk_ack_entry_i,
    input logic srsp_trk_wb_valid_i,
    input logic [EntryW-1:0] srsp_trk_wb_entry_i,
    input logic snp_trk_done_valid_i,
    input logic [EntryW-1:0] snp_trk_done_entry_i,
    input logic snp_trk_done_back_invalidate_i,
    input snp_result_t [Trackers-1:0] snp_trk_result_i,
    input port_vec_t [Trackers-1:0] snp_trk_targets_i,
    input logic [2:0] data_trk_event_valid_i,
    input slot_event_t [2:0] data_trk_event_i,
    input logic [NumSubbanks-1:0] data_pipe_credit_i,
    input wait_vec_t wait_events_i,
    input wait_vec_t wait_recent_i,

    // memory reads
    output logic bank_mem_rd_valid_o,
    output mem_rd_req_t bank_mem_rd_o,
    input logic mem_bank_rd_ready_i,

    // i/o writes: ready, commit and memory writes without a way
    output logic bank_io_ready_valid_o,
    output io_ready_t bank_io_ready_o,
    input logic data_trk_commit_valid_i,
    input logic [EntryW-1:0] data_trk_commit_entry_i,
    output logic trk_data_io_wr_valid_o,
    output mem_wr_req_t trk_data_io_wr_o,
    input logic data_trk_io_wr_ready_i,
    input logic data_trk_io_accept_valid_i,
    input logic [EntryW-1:0] data_trk_io_accept_entry_i,
    output logic [NumPipes-1:0] trk_pipe_bypass_tail_valid_o,
    output logic [NumPipes-1:0][EntryW-1:0] trk_pipe_bypass_tail_o,

    // ports whose acknowledgment or writeback data each entry waits for
    output port_vec_t [Trackers-1:0] trk_srsp_ack_wait_o,
    output port_vec_t [Trackers-1:0] trk_srsp_wb_wait_o,

    output logic trk_free_event_o,

    // maintenance
    output logic trk_maint_busy_o
);

  // A drain whose command was counted is freed once the count is zero, because the sub-bank
  // returns the credit in the cycle the data path reads the slot's second beat. A drain with
  // no command counted, and an i/o write accepted by memory, wait this long instead.
  localparam int unsigned DrainDelay = 8;
  localparam int unsigned DelayW = $clog2(DrainDelay + 1);
  localparam int unsigned IndexW = (Trackers > 1) ? $clog2(Trackers) : 1;

  trk_phase_e [Trackers-1:0] phase_q;
  line_addr_t [Trackers-1:0] line_q;
  bank_op_e [Trackers-1:0] opcode_q;
  logic [Trackers-1:0][SrcW-1:0] src_q;
  txn_t [Trackers-1:0] txn_q;
  logic [Trackers-1:0] active_q;
  logic [Trackers-1:0] head_q;
  logic [Trackers-1:0] has_next_q;
  logic [Trackers-1:0][EntryW-1:0] prev_q;
  logic [Trackers-1:0] way_valid_q;
  logic [Trackers-1:0][WayW-1:0] way_q;
  logic [Trackers-1:0] vlock_q;
  line_addr_t [Trackers-1:0] vline_q;
  logic [Trackers-1:0] mem_read_q;
  logic [Trackers-1:0] fill_error_q;
  logic [Trackers-1:0] snoop_done_q;
  logic [Trackers-1:0] data_seen_q;
  logic [Trackers-1:0] reenter_q;
  op_kind_e [Trackers-1:0] kind_q;
  wait_e [Trackers-1:0] wait_q;
  logic [Trackers-1:0] wait_seen_q;
  logic [Trackers-1:0][DrainCountW-1:0] drain_count_q;
  logic [Trackers-1:0][DelayW-1:0] drain_timer_q;
  logic [Trackers-1:0][SubbankW-1:0] subbank_q;

  logic [Trackers-1:0] valid;
  logic [Trackers-1:0] ack_arrived;
  logic [Trackers-1:0] acked_q;
  logic [Trackers-1:0] acked;
  logic [Trackers-1:0] wb_taken_q;
  logic [Trackers-1:0] sent_q;
  logic [Trackers-1:0] sent;
  logic [Trackers-1:0] filled_q;
  logic [Trackers-1:0] prefetch;
  logic [Trackers-1:0] release_line;
  logic [Trackers-1:0] release_held;
  logic [NumPipes-1:0] release_cmd;
  logic [Trackers-1:0] freed;
  logic [Trackers-1:0] eligible;
  logic [NumPipes-1:0][Trackers-1:0] pick;
  logic [Trackers-1:0] read_pick;

  // i/o requests
  logic [Trackers-1:0][PortW-1:0] mask_index_q;
  logic [Trackers-1:0] io_full_q;
  logic [Trackers-1:0] io_committed;
  logic [Trackers-1:0] io_accepted;
  logic [Trackers-1:0] io_accepted_q;
  logic io_chain;

  // an i/o write chained on a woken line that found no way moves to the head
  logic [NumPipes-1:0][Trackers-1:0] bypass_hit;
  logic [NumPipes-1:0] bypass_any;
  logic [NumPipes-1:0][EntryW-1:0] bypass_entry;
  logic [NumPipes-1:0][EntryW-1:0] bypass_prev;
  logic [NumPipes-1:0] bypass_has_next;

  // acknowledgments by entry, applied a cycle after they arrive so that the pipes learn of a
  // release a cycle ahead
  always_comb begin
    ack_arrived = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (srsp_trk_ack_valid_i[port] && srsp_trk_ack_entry_i[port] == EntryW'(entry)) begin
          ack_arrived[entry] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_q <= '0;
    end else begin
      acked_q <= ack_arrived;
    end
  end

  assign acked = acked_q;

  for (genvar entry = 0; entry < Trackers; entry++) begin : g_entry
    localparam logic [EntryW-1:0] Self = EntryW'(entry);

    logic [NumPipes-1:0] cmd_hit;
    logic [NumPipes-1:0] chain_hit;
    trk_cmd_t cmd;
    logic woken;
    logic release_ahead;
    logic way_left_ahead;
    logic resume;
    logic fill_event;
    logic srsp_event;
    logic unlock;
    logic taken;
    logic credit_back;
    logic wait_event;
    logic [EntryW-1:0] prev;
    logic [IndexW-1:0] prev_index;
    logic bypass_self;
    logic bypass_behind;
    logic bypass_moved;
    logic bypass_unlinked;
    logic [EntryW-1:0] bypass_new_prev;
    logic bypass_tail;

    always_comb begin
      cmd = '0;
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        cmd_hit[pipe] = pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].entry == Self;
        chain_hit[pipe] = pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].alloc
            && pipe_trk_cmd_i[pipe].chain && pipe_trk_cmd_i[pipe].prev == Self;
        if (cmd_hit[pipe]) begin
          cmd = pipe_trk_cmd_i[pipe];
        end
      end
    end

    logic unused;
    assign unused = ^{cmd.valid, cmd.entry, cmd.io_ready, cmd.io_mem_write, cmd.io_bypass};

    assign valid[entry] = (phase_q[entry] != PhaseFree);
    assign prev = prev_q[entry];
    assign prev_index = prev[IndexW-1:0];
    // the release of the entry ahead by a p3 command is matched on its number, to keep the
    // late command off a select of every entry's release
    always_comb begin
      release_ahead  = prev < EntryW'(Trackers) && release_held[prev_index];
      way_left_ahead = 1'b0;
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (release_cmd[pipe] && pipe_trk_cmd_i[pipe].entry == prev) begin
          release_ahead = 1'b1;
          way_left_ahead = !pipe_trk_cmd_i[pipe].way_valid && !pipe_trk_cmd_i[pipe].repost
              && !pipe_trk_cmd_i[pipe].takeover;
        end
      end
    end

    assign woken = phase_q[entry] == PhaseChained && !head_q[entry] && release_ahead;
    assign fill_event = phase_q[entry] == PhaseFill && !reenter_q[entry]
        && ((data_trk_event_valid_i[0] && data_trk_event_i[0].entry == Self)
            || (data_trk_event_valid_i[2] && data_trk_event_i[2].entry == Self
                && (data_trk_event_i[2].src == SlotVictimCopy
                    || (data_trk_event_i[2].src == SlotArrayRead && opcode_q[entry] == OpIoWrite))));
    assign srsp_event = data_trk_event_valid_i[1] && data_trk_event_i[1].entry == Self;
    assign unlock = snp_trk_done_valid_i && snp_trk_done_back_invalidate_i
        && snp_trk_done_entry_i == Self;
    assign resume = phase_q[entry] == PhaseSnoop && snoop_done_q[entry] && !reenter_q[entry]
        && (!snp_trk_result_i[entry].data || data_seen_q[entry] || srsp_event);
    assign taken = reenter_q[entry] && (pick[0][entry] && pipe_trk_take_i[0]
        || pick[1][entry] && pipe_trk_take_i[1]);
    assign credit_back = data_pipe_credit_i[subbank_q[entry]];
    assign wait_event = wait_events_i[wait_q[entry]];

    assign release_held[entry] = trk_release_o[entry] || io_accepted_q[entry];
    assign release_line[entry] = release_held[entry] || (cmd_hit != '0 && cmd.release_line);
    assign freed[entry] = valid[entry] && (
        (acked[entry] && phase_q[entry] == PhaseAck && !vlock_q[entry])
        || (phase_q[entry] == PhaseUnlock && (unlock || !vlock_q[entry]))
        || (phase_q[entry] == PhaseDrain && drain_count_q[entry] == '0
            && drain_timer_q[entry] == '0 && !vlock_q[entry]));
    assign eligible[entry] = reenter_q[entry] && (wait_q[entry] == WaitNone || wait_seen_q[entry]);

    // i/o bypass: this entry is the write that moves, the wake that goes behind it, the
    // successor of the write, or the entry left as the tail when the write was the tail
    always_comb begin
      bypass_moved = 1'b0;
      bypass_behind = 1'b0;
      bypass_unlinked = 1'b0;
      bypass_tail = 1'b0;
      bypass_new_prev = prev;
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (bypass_hit[pipe][entry]) begin
          bypass_moved = 1'b1;
        end
        if (bypass_any[pipe] && cmd_hit[pipe]) begin
          bypass_behind   = 1'b1;
          bypass_new_prev = bypass_entry[pipe];
        end
        if (bypass_any[pipe] && phase_q[entry] == PhaseChained && !head_q[entry]
            && prev == bypass_entry[pipe]) begin
          bypass_unlinked = 1'b1;
          bypass_new_prev = bypass_prev[pipe];
        end
        if (bypass_any[pipe] && !bypass_has_next[pipe] && bypass_prev[pipe] == Self) begin
          bypass_tail = 1'b1;
        end
      end
    end

    assign bypass_self = bypass_moved;

    // phase
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[entry] <= PhaseFree;
      end else if (cmd_hit != '0) begin
        phase_q[entry] <= cmd.phase;
      end else if (freed[entry]) begin
        phase_q[entry] <= PhaseFree;
      end else if (acked[entry] && phase_q[entry] == PhaseAck) begin
        phase_q[entry] <= PhaseUnlock;
      end else if (io_accepted_q[entry]) begin
        phase_q[entry] <= PhaseDrain;
      end
    end

    // request and line
    always_ff @(posedge clk_i) begin
      if (cmd_hit != '0 && cmd.alloc) begin
        line_q[entry] <= cmd.line;
        prev_q[entry] <= cmd.prev;
      end else if (bypass_behind || bypass_unlinked) begin
        prev_q[entry] <= bypass_new_prev;
      end
      if (cmd_hit != '0 && (cmd.alloc || cmd.takeover)) begin
        src_q[entry] <= cmd.src;
        txn_q[entry] <= cmd.txn;
        mask_index_q[entry] <= cmd.mask_index;
        io_full_q[entry] <= cmd.io_full;
      end
      if (cmd_hit != '0 && !cmd.repost) begin
        opcode_q[entry] <= cmd.opcode;
      end
      if (cmd_hit != '0 && cmd.victim_lock) begin
        vline_q[entry] <= cmd.victim_line;
      end
      if (cmd_hit != '0 && cmd.release_line) begin
        subbank_q[entry] <= cmd.subbank;
      end
      if (cmd_hit != '0 && !cmd.repost && !cmd.takeover) begin
        way_q[entry] <= cmd.way;
      end else if (woken) begin
        way_q[entry] <= way_q[prev_index];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[entry] <= 1'b0;
        head_q[entry] <= 1'b0;
        has_next_q[entry] <= 1'b0;
        way_valid_q[entry] <= 1'b0;
        vlock_q[entry] <= 1'b0;
      end else begin
        if (cmd_hit != '0 && cmd.alloc) begin
          // an i/o read that is answered at once allocates and releases together
          active_q[entry] <= !cmd.release_line;
          head_q[entry] <= !cmd.chain;
          has_next_q[entry] <= 1'b0;
        end else begin
          if (release_line[entry]) begin
            active_q[entry] <= 1'b0;
          end
          if (woken || bypass_self) begin
            head_q[entry] <= 1'b1;
          end else if (bypass_behind) begin
            head_q[entry] <= 1'b0;
          end
          if (chain_hit != '0 || bypass_self) begin
            has_next_q[entry] <= 1'b1;
          end else if (bypass_tail) begin
            has_next_q[entry] <= 1'b0;
          end
        end
        if (cmd_hit != '0 && !cmd.repost && !cmd.takeover) begin
          way_valid_q[entry] <= cmd.way_valid;
        end else if (woken) begin
          // a release command of the same cycle that gives up the way is not in the register yet
          way_valid_q[entry] <= way_valid_q[prev_index] && !fill_error_q[prev_index]
              && !way_left_ahead;
        end else if (bypass_self) begin
          way_valid_q[entry] <= 1'b0;
        end
        if (cmd_hit != '0 && cmd.victim_lock) begin
          vlock_q[entry] <= 1'b1;
        end else if (unlock) begin
          vlock_q[entry] <= 1'b0;
        end
      end
    end

    // memory read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mem_read_q[entry] <= 1'b0;
      end else if (cmd_hit != '0 && cmd.mem_read) begin
        mem_read_q[entry] <= 1'b1;
      end else if (read_pick[entry]) begin
        mem_read_q[entry] <= 1'b0;
      end
    end

    // grant or WriteBackGo sent, and first writeback beat taken
    logic sent_now;

    always_comb begin
      sent_now = 1'b0;
      for (int unsigned lane = 0; lane < SentLanes; lane++) begin
        if (egr_trk_sent_valid_i[lane] && egr_trk_sent_entry_i[lane] == Self) begin
          sent_now = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sent_q[entry] <= 1'b0;
        wb_taken_q[entry] <= 1'b0;
      end else if (cmd_hit != '0 && cmd.alloc) begin
        sent_q[entry] <= 1'b0;
        wb_taken_q[entry] <= 1'b0;
      end else begin
        if (sent_now) begin
          sent_q[entry] <= 1'b1;
        end
        if (srsp_trk_wb_valid_i && srsp_trk_wb_entry_i == Self) begin
          wb_taken_q[entry] <= 1'b1;
        end
      end
    end

    assign sent[entry] = sent_q[entry] || sent_now;

    // a prefetch is taken over by a demand only before its data has arrived
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        filled_q[entry] <= 1'b0;
      end else if (cmd_hit != '0 && cmd.alloc) begin
        filled_q[entry] <= 1'b0;
      end else if (fill_event) begin
        filled_q[entry] <= 1'b1;
      end
    end

    assign prefetch[entry] = phase_q[entry] == PhaseFill && src_q[entry] == SrcPrefetch
        && !filled_q[entry] && !fill_event;

    // completion events
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_error_q[entry] <= 1'b0;
        snoop_done_q[entry] <= 1'b0;
        data_seen_q[entry]  <= 1'b0;
      end else begin
        if (cmd_hit != '0 && cmd.alloc) begin
          fill_error_q[entry] <= 1'b0;
        end else if (fill_event) begin
          fill_error_q[entry] <= data_trk_event_valid_i[0] && data_trk_event_i[0].entry == Self
              && data_trk_event_i[0].error;
        end
        if (resume || (cmd_hit != '0 && !cmd.repost)) begin
          snoop_done_q[entry] <= 1'b0;
        end else if (snp_trk_done_valid_i && !snp_trk_done_back_invalidate_i
                     && snp_trk_done_entry_i == Self) begin
          snoop_done_q[entry] <= 1'b1;
        end
        if (resume || (cmd_hit != '0 && !cmd.repost)) begin
          data_seen_q[entry] <= 1'b0;
        end else if (srsp_event && phase_q[entry] == PhaseSnoop) begin
          data_seen_q[entry] <= 1'b1;
        end
      end
    end

    // re-entry into the pipe
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reenter_q[entry] <= 1'b0;
        kind_q[entry] <= KindWake;
        wait_q[entry] <= WaitNone;
        wait_seen_q[entry] <= 1'b0;
      end else if (bypass_behind) begin
        reenter_q[entry] <= 1'b0;
      end else if (cmd_hit != '0 && cmd.repost) begin
        reenter_q[entry] <= 1'b1;
        kind_q[entry] <= cmd.repost_kind;
        wait_q[entry] <= cmd.repost_wait;
        wait_seen_q[entry] <= wait_recent_i[cmd.repost_wait];
      end else if (woken || bypass_self || fill_event || resume
                   || (srsp_event && phase_q[entry] == PhaseWbData && !reenter_q[entry])
                   || io_committed[entry]) begin
        reenter_q[entry] <= 1'b1;
        kind_q[entry] <= (woken || bypass_self) ? KindWake : fill_event ? KindFill :
            resume ? KindResume : KindWbInstall;
        wait_q[entry] <= WaitNone;
        wait_seen_q[entry] <= 1'b0;
      end else if (taken) begin
        reenter_q[entry] <= 1'b0;
      end else if (wait_event) begin
        wait_seen_q[entry] <= 1'b1;
      end
    end

    // slot drain after a writeback install
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drain_count_q[entry] <= '0;
        drain_timer_q[entry] <= '0;
      end else if (cmd_hit != '0 && cmd.release_line) begin
        drain_count_q[entry] <= cmd.drain_count;
        drain_timer_q[entry] <= (cmd.drain_count == '0) ? DelayW'(DrainDelay) : '0;
      end else if (io_accepted_q[entry]) begin
        drain_count_q[entry] <= '0;
        drain_timer_q[entry] <= DelayW'(DrainDelay);
      end else if (phase_q[entry] == PhaseDrain) begin
        if (drain_count_q[entry] != '0) begin
          if (credit_back) begin
            drain_count_q[entry] <= drain_count_q[entry] - 1'b1;
          end
        end else if (drain_timer_q[entry] != '0) begin
          drain_timer_q[entry] <= drain_timer_q[entry] - 1'b1;
        end
      end
    end
  end

  // i/o write ready, commit and memory writes without a way
  alq_tracker_io #(
      .Trackers(Trackers)
  ) u_io (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .pipe_trk_cmd_i            (pipe_trk_cmd_i),
      .phase_i                   (phase_q),
      .reenter_i                 (reenter_q),
      .txn_i                     (txn_q),
      .fill_error_i              (fill_error_q),
      .line_i                    (line_q),
      .data_trk_commit_valid_i   (data_trk_commit_valid_i),
      .data_trk_commit_entry_i   (data_trk_commit_entry_i),
      .data_trk_io_accept_valid_i(data_trk_io_accept_valid_i),
      .data_trk_io_accept_entry_i(data_trk_io_accept_entry_i),
      .committed_o               (io_committed),
      .accepted_o                (io_accepted),
      .bank_io_ready_valid_o     (bank_io_ready_valid_o),
      .bank_io_ready_o           (bank_io_ready_o),
      .trk_data_io_wr_valid_o    (trk_data_io_wr_valid_o),
      .trk_data_io_wr_o          (trk_data_io_wr_o),
      .data_trk_io_wr_ready_i    (data_trk_io_wr_ready_i)
  );

  // An i/o write accepted by memory releases its line a cycle later, from this register, and is no
  // longer shown to the pipes as the tail in that cycle. A request chained onto it as memory accepts
  // it is then woken, and the late memory ready stays off the pipes and the wake.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_accepted_q <= '0;
    end else begin
      io_accepted_q <= io_accepted;
    end
  end

  // bypass search, at most one i/o write per line is in the bank
  alq_tracker_bypass #(
      .Trackers(Trackers)
  ) u_bypass (
      .pipe_trk_cmd_i              (pipe_trk_cmd_i),
      .phase_i                     (phase_q),
      .head_i                      (head_q),
      .opcode_i                    (opcode_q),
      .line_i                      (line_q),
      .prev_i                      (prev_q),
      .has_next_i                  (has_next_q),
      .bypass_hit_o                (bypass_hit),
      .bypass_any_o                (bypass_any),
      .bypass_entry_o              (bypass_entry),
      .bypass_prev_o               (bypass_prev),
      .bypass_has_next_o           (bypass_has_next),
      .trk_pipe_bypass_tail_valid_o(trk_pipe_bypass_tail_valid_o),
      .trk_pipe_bypass_tail_o      (trk_pipe_bypass_tail_o)
  );


  always_comb begin
    io_chain = 1'b0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      if (pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].alloc && pipe_trk_cmd_i[pipe].chain
          && pipe_trk_cmd_i[pipe].opcode == OpIoWrite) begin
        io_chain = 1'b1;
      end
    end
  end

  // allocation offer
  alq_tracker_offer #(
      .Trackers(Trackers)
  ) u_offer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pipe_trk_cmd_i   (pipe_trk_cmd_i),
      .valid_i          (valid),
      .trk_alloc_valid_o(trk_alloc_valid_o),
      .trk_alloc_entry_o(trk_alloc_entry_o),
      .trk_free_count_o (trk_free_count_o)
  );


  // re-entry pick per pipe
  alq_tracker_pick #(
      .Trackers(Trackers)
  ) u_pick (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .eligible_i       (eligible),
      .line_i           (line_q),
      .kind_i           (kind_q),
      .opcode_i         (opcode_q),
      .src_i            (src_q),
      .txn_i            (txn_q),
      .mask_index_i     (mask_index_q),
      .io_full_i        (io_full_q),
      .way_valid_i      (way_valid_q),
      .way_i            (way_q),
      .fill_error_i     (fill_error_q),
      .snp_trk_result_i (snp_trk_result_i),
      .snp_trk_targets_i(snp_trk_targets_i),
      .pick_o           (pick),
      .trk_pipe_valid_o (trk_pipe_valid_o),
      .trk_pipe_op_o    (trk_pipe_op_o),
      .pipe_trk_take_i  (pipe_trk_take_i)
  );


  // memory read offer
  alq_tracker_read #(
      .Trackers(Trackers)
  ) u_read (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .mem_read_i         (mem_read_q),
      .line_i             (line_q),
      .read_pick_o        (read_pick),
      .bank_mem_rd_valid_o(bank_mem_rd_valid_o),
      .bank_mem_rd_o      (bank_mem_rd_o),
      .mem_bank_rd_ready_i(mem_bank_rd_ready_i)
  );


  // view
  for (genvar entry = 0; entry < Trackers; entry++) begin : g_view
    assign trk_line_o[entry] = line_q[entry];
    assign trk_tail_o[entry] = active_q[entry] && !has_next_q[entry] && !io_accepted_q[entry];
    assign trk_vlock_o[entry] = vlock_q[entry];
    assign trk_vline_o[entry] = vline_q[entry];
    assign trk_hold_o[entry] = active_q[entry] && way_valid_q[entry];
    assign trk_way_o[entry] = way_q[entry];
    assign trk_release_o[entry] = acked[entry] && phase_q[entry] == PhaseAck;
    assign trk_release_next_o[entry] = ack_arrived[entry] && phase_q[entry] == PhaseAck;
    assign trk_prefetch_o[entry] = prefetch[entry];
  end

  // the chaining of an i/o write lets a wake that waits for a way find it
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_release
    assign release_cmd[pipe] = pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].release_line
        && 32'(pipe_trk_cmd_i[pipe].entry) < Trackers;
  end

  assign trk_free_event_o = freed != '0 || release_held != '0 || release_cmd != '0 || io_chain;

  // Only the requester's acknowledgment of a grant, or its data after WriteBackGo, is awaited, from
  // the cycle after the answer has left until the first one is taken. I/O writes also wait in
  // WbData, but their source is no port.
  for (genvar entry = 0; entry < Trackers; entry++) begin : g_srsp_wait
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      assign trk_srsp_ack_wait_o[entry][port] = phase_q[entry] == PhaseAck && sent[entry]
          && !acked[entry] && src_q[entry] == SrcW'(port);
      assign trk_srsp_wb_wait_o[entry][port] = phase_q[entry] == PhaseWbData && sent[entry]
          && !wb_taken_q[entry] && src_q[entry] == SrcW'(port);
    end
  end

  // maintenance entries
  logic [Trackers-1:0] maint_entry;

  for (genvar entry = 0; entry < Trackers; entry++) begin : g_maint
    assign maint_entry[entry] = valid[entry] && src_q[entry] == SrcMaint;
  end

  assign trk_maint_busy_o = maint_entry != '0;

endmodule
