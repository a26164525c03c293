module alq_tracker_env
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Trackers = NumTrackers,
    localparam int unsigned IndexW = (Trackers > 1) ? $clog2(Trackers) : 1,
    localparam int unsigned Stages = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input trk_cmd_t [NumPipes-1:0] pipe_trk_cmd_i,
    input logic [NumPipes-1:0] trk_pipe_valid_o,
    input pipe_op_t [NumPipes-1:0] trk_pipe_op_o,
    input logic [NumPipes-1:0] pipe_trk_take_i,
    input line_addr_t [Trackers-1:0] trk_line_o,
    input logic [Trackers-1:0] trk_tail_o,
    input logic [Trackers-1:0] trk_vlock_o,
    input logic [Trackers-1:0] trk_release_o,
    input logic [Trackers-1:0] trk_prefetch_o,
    input logic [NumPipes-1:0] trk_alloc_valid_o,
    input logic [NumPipes-1:0][EntryW-1:0] trk_alloc_entry_o,
    input trk_phase_e [Trackers-1:0] phase_q,
    input logic [Trackers-1:0] reenter_q,
    input logic [Trackers-1:0] head_q,
    input logic [Trackers-1:0] snoop_done_q,
    input op_kind_e [Trackers-1:0] kind_q,
    input logic [NumPipes-1:0] trk_pipe_bypass_tail_valid_o,
    input logic [Ports-1:0] srsp_trk_ack_valid_i,
    input logic [Ports-1:0][EntryW-1:0] srsp_trk_ack_entry_i,
    input logic snp_trk_done_valid_i,
    input logic [EntryW-1:0] snp_trk_done_entry_i,
    input logic snp_trk_done_back_invalidate_i,
    input logic [2:0] data_trk_event_valid_i,
    input slot_event_t [2:0] data_trk_event_i,
    input logic data_trk_commit_valid_i,
    input logic [EntryW-1:0] data_trk_commit_entry_i,
    input logic trk_data_io_wr_valid_o,
    input mem_wr_req_t trk_data_io_wr_o,
    input logic data_trk_io_wr_ready_i,
    input logic data_trk_io_accept_valid_i,
    input logic [EntryW-1:0] data_trk_io_accept_entry_i,
    input logic bank_mem_rd_valid_o,
    input logic mem_bank_rd_ready_i,
    input logic bank_io_ready_valid_o,
    input io_ready_t bank_io_ready_o,
    input logic [Trackers-1:0] io_mem_q,
    input bank_op_e [Trackers-1:0] opcode_q,
    input logic [Trackers-1:0] io_ready_q
);

  // reset in the first cycle only
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // each pipe returns a taken entry at P3, four cycles after issue
  logic [NumPipes-1:0][Stages-1:0] stage_valid_q;
  logic [NumPipes-1:0][Stages-1:0][EntryW-1:0] stage_entry_q;
  op_kind_e [NumPipes-1:0][Stages-1:0] stage_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        stage_valid_q[pipe] <= {stage_valid_q[pipe][Stages-2:0], pipe_trk_take_i[pipe]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      stage_entry_q[pipe] <= {stage_entry_q[pipe][Stages-2:0], trk_pipe_op_o[pipe].entry};
      stage_kind_q[pipe]  <= {stage_kind_q[pipe][Stages-2:0], trk_pipe_op_o[pipe].kind};
    end
  end

  // the entry that an event names, as a vector over the entries
  function automatic logic [Trackers-1:0] entry_bit(logic valid, logic [EntryW-1:0] entry);
    logic [Trackers-1:0] bits;
    for (int unsigned index = 0; index < Trackers; index++) begin
      bits[index] = valid && entry == EntryW'(index);
    end
    return bits;
  endfunction

  // allocations, i/o write allocations and snoop phases by entry
  logic [NumPipes-1:0] cmd_alloc;
  logic [NumPipes-1:0] io_write_alloc;
  logic [NumPipes-1:0] cmd_snoop;
  logic [Trackers-1:0] alloc;
  logic [Trackers-1:0] io_alloc;
  logic [Trackers-1:0] snoop_entered;

  always_comb begin
    alloc = '0;
    io_alloc = '0;
    snoop_entered = '0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      cmd_alloc[pipe] = pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].alloc;
      io_write_alloc[pipe] = cmd_alloc[pipe] && pipe_trk_cmd_i[pipe].opcode == OpIoWrite;
      cmd_snoop[pipe] = pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].phase == PhaseSnoop
          && !pipe_trk_cmd_i[pipe].repost;
      alloc = alloc | entry_bit(cmd_alloc[pipe], pipe_trk_cmd_i[pipe].entry);
      io_alloc = io_alloc | entry_bit(io_write_alloc[pipe], pipe_trk_cmd_i[pipe].entry);
      snoop_entered = snoop_entered | entry_bit(cmd_snoop[pipe], pipe_trk_cmd_i[pipe].entry);
    end
  end

  // memory writes of i/o writes without a way, accepted once each
  logic [Trackers-1:0] io_write_sent_q;
  logic [Trackers-1:0] io_write_sent;
  logic [Trackers-1:0] io_write_accepted;

  assign io_write_sent = entry_bit(
      trk_data_io_wr_valid_o && data_trk_io_wr_ready_i, trk_data_io_wr_o.tag
  );
  assign io_write_accepted = entry_bit(data_trk_io_accept_valid_i, data_trk_io_accept_entry_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_write_sent_q <= '0;
    end else begin
      io_write_sent_q <= (io_write_sent_q | io_write_sent) & ~io_write_accepted;
    end
  end

  // entries issued into a pipe and not yet back at P3
  logic [Trackers-1:0] in_pipe;

  always_comb begin
    in_pipe = '0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        if (stage_valid_q[pipe][stage] && 32'(stage_entry_q[pipe][stage]) < Trackers) begin
          in_pipe[stage_entry_q[pipe][stage][IndexW-1:0]] = 1'b1;
        end
      end
    end
  end

  // the i/o port commits a write once, after the bank has shown it ready
  logic [Trackers-1:0] ready_shown_q;
  logic [Trackers-1:0] ready_shown;
  logic [Trackers-1:0] committed;

  assign ready_shown = entry_bit(bank_io_ready_valid_o, bank_io_ready_o.entry);
  assign committed   = entry_bit(data_trk_commit_valid_i, data_trk_commit_entry_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_shown_q <= '0;
    end else begin
      ready_shown_q <= (ready_shown_q | ready_shown) & ~committed;
    end
  end

  // one snoop completion for each snoop phase entered by a command
  logic [Trackers-1:0] snoop_open_q;
  logic [Trackers-1:0] snoop_done;

  assign snoop_done = entry_bit(
      snp_trk_done_valid_i && !snp_trk_done_back_invalidate_i, snp_trk_done_entry_i
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_open_q <= '0;
    end else begin
      snoop_open_q <= (snoop_open_q & ~snoop_done) | snoop_entered;
    end
  end

  // the i/o port keeps one write per line in the bank
  logic [Trackers-1:0] io_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_write_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (alloc[entry]) begin
          io_write_q[entry] <= io_alloc[entry];
        end else if (phase_q[entry] == PhaseFree) begin
          io_write_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      if (io_write_alloc[pipe]) begin
        for (int unsigned entry = 0; entry < Trackers; entry++) begin
          assume (!(io_write_q[entry] && phase_q[entry] != PhaseFree
                    && trk_line_o[entry] == pipe_trk_cmd_i[pipe].line));
        end
      end
      if (pipe_trk_cmd_i[pipe].valid && !pipe_trk_cmd_i[pipe].alloc
          && 32'(pipe_trk_cmd_i[pipe].entry) < Trackers) begin
        assume ((pipe_trk_cmd_i[pipe].opcode == OpIoWrite)
                == io_write_q[pipe_trk_cmd_i[pipe].entry[IndexW-1:0]]);
      end
    end
  end

  // the phase an entry waits in before each kind of pass
  function automatic trk_phase_e phase_of(op_kind_e kind);
    unique case (kind)
      KindWake: return PhaseChained;
      KindResume: return PhaseSnoop;
      KindWbInstall: return PhaseWbData;
      default: return PhaseFill;
    endcase
  endfunction

  // an entry that no pipe holds
  function automatic logic waiting(logic [EntryW-1:0] entry, logic [Trackers-1:0] busy);
    return 32'(entry) < Trackers && !busy[entry[IndexW-1:0]];
  endfunction

  // the line's live tail, as a pipe sees it at P3
  function automatic logic tail_of(line_addr_t line, logic [Trackers-1:0] tail,
                                   logic [Trackers-1:0] release_now,
                                   line_addr_t [Trackers-1:0] lines, logic [EntryW-1:0] entry);
    logic found;
    found = 1'b0;
    for (int unsigned other = 0; other < Trackers; other++) begin
      if (tail[other] && !release_now[other] && lines[other] == line
          && (entry == EntryW'(other) || entry == '1)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    trk_cmd_t cmd;
    logic p3_valid;
    logic [EntryW-1:0] p3_entry;
    op_kind_e p3_kind;
    trk_phase_e repost_phase;

    assign cmd = pipe_trk_cmd_i[pipe];
    assign p3_valid = stage_valid_q[pipe][Stages-1];
    assign p3_entry = stage_entry_q[pipe][Stages-1];
    assign p3_kind = stage_kind_q[pipe][Stages-1];

    assign repost_phase = phase_of(p3_kind);

    always_comb begin
      // a pipe takes only what is offered and keeps to its half of the sets
      assume (!pipe_trk_take_i[pipe] || trk_pipe_valid_o[pipe]);
      assume (!cmd.valid || cmd.line[2] == 1'(pipe));
      assume (cmd.line[LineW-1:3] == '0);

      // an issued entry comes back at P3 with exactly one command
      if (p3_valid) begin
        assume (cmd.valid && !cmd.alloc && !cmd.takeover && !cmd.chain && cmd.entry == p3_entry);
        assume (cmd.line == trk_line_o[p3_entry[IndexW-1:0]]);
        if (cmd.repost) begin
          assume ((cmd.repost_kind == p3_kind && cmd.phase == repost_phase)
                  || (cmd.repost_kind == KindAtomic && cmd.phase == PhaseFill
                      && p3_kind inside {KindResume, KindFill}));
          assume (!cmd.release_line && !cmd.mem_read && !cmd.victim_lock);
          assume (!cmd.io_bypass || p3_kind == KindWake);
        end else begin
          assume (cmd.phase inside {PhaseSnoop, PhaseAck, PhaseFill, PhaseWbData, PhaseDrain});
          assume (!cmd.io_bypass);
        end
        assume (!cmd.victim_lock || p3_kind == KindWake);
        assume (!cmd.io_mem_write || p3_kind == KindWbInstall);
        assume (!cmd.io_ready || p3_kind != KindWbInstall);
      end else if (cmd.valid) begin
        assume (cmd.alloc || cmd.takeover);
        assume (!cmd.repost && !cmd.io_bypass);
        // the acceptance race run lets a write allocate with its memory write pending, which reaches
        // the acceptance in fewer cycles than a real write without a way
`ifndef ALQ_IO_ACCEPT_RACE
        assume (!cmd.io_mem_write);
`else
        assume (!(cmd.io_mem_write && cmd.io_ready));
`endif
      end

      // allocations take the offered entry, behind the live tail of the line or as its head
      if (cmd.valid && cmd.alloc) begin
        assume (trk_alloc_valid_o[pipe] && cmd.entry == trk_alloc_entry_o[pipe]);
        assume (!cmd.takeover);
        if (cmd.chain) begin
          assume (32'(cmd.prev) < Trackers);
          assume (tail_of(cmd.line, trk_tail_o, trk_release_o, trk_line_o, cmd.prev));
          assume (cmd.phase == PhaseChained);
          assume (!cmd.release_line && !cmd.mem_read && !cmd.victim_lock);
        end else begin
          assume (!tail_of(cmd.line, trk_tail_o, trk_release_o, trk_line_o, '1));
          assume (cmd.phase inside {PhaseSnoop, PhaseAck, PhaseFill, PhaseWbData, PhaseDrain});
        end
      end

      // a demand takes over a prefetch at the tail of its line, which waits for its fill
      if (cmd.valid && cmd.takeover) begin
        assume (waiting(cmd.entry, in_pipe) && !reenter_q[cmd.entry[IndexW-1:0]]);
        assume (trk_prefetch_o[cmd.entry[IndexW-1:0]]);
        assume (tail_of(cmd.line, trk_tail_o, trk_release_o, trk_line_o, cmd.entry));
        assume (cmd.phase == PhaseFill && !cmd.chain && !cmd.release_line);
      end

      // every command ending in drain releases the line, and only those do
      if (cmd.valid) begin
        assume (!(cmd.io_ready || cmd.io_mem_write) || (cmd.phase == PhaseWbData
                && cmd.opcode == OpIoWrite && !cmd.repost));
        assume (cmd.release_line == (cmd.phase == PhaseDrain));
        assume (!cmd.mem_read || cmd.phase == PhaseFill);
      end
    end
  end

  // the tracker's own steps of an i/o write, and those that the harness records
  logic [Trackers-1:0][2:0] io_step;

  for (genvar entry = 0; entry < Trackers; entry++) begin : g_io_step
    assign io_step[entry] = {
      io_ready_q[entry] || ready_shown[entry] || io_mem_q[entry]
          || (trk_data_io_wr_valid_o && trk_data_io_wr_o.tag == EntryW'(entry)),
      ready_shown_q[entry],
      io_write_sent_q[entry]
    };
  end

  // induction helpers: an issued entry is live, waits for nothing and is in one stage only
  always_comb begin
    if (started_q) begin
      assert (!trk_data_io_wr_valid_o || 32'(trk_data_io_wr_o.tag) < Trackers);
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (phase_q[entry] != PhaseFree) begin
          assert (io_write_q[entry] == (opcode_q[entry] == OpIoWrite));
          for (int unsigned other = 0; other < Trackers; other++) begin
            if (other != entry && phase_q[other] != PhaseFree && io_write_q[entry]
                && io_write_q[other]) begin
              assert (trk_line_o[other] != trk_line_o[entry]);
            end
          end
        end
        if (reenter_q[entry]) begin
          assert (phase_q[entry] == phase_of(kind_q[entry]));
        end
        if (phase_q[entry] == PhaseChained && !head_q[entry]) begin
          assert (!in_pipe[entry]);
        end
        if (snoop_open_q[entry]) begin
          assert (phase_q[entry] == PhaseSnoop && !reenter_q[entry] && !in_pipe[entry]
                  && !snoop_done_q[entry]);
        end
        // an i/o write is at one step of its ready and commit or of its memory write
        if (io_step[entry] != '0) begin
          assert (phase_q[entry] == PhaseWbData && io_write_q[entry] && !reenter_q[entry]
                  && !in_pipe[entry]);
        end
        assert ((io_step[entry] & (io_step[entry] - 1'b1)) == '0);
        if (phase_q[entry] == PhaseSnoop && (reenter_q[entry] || in_pipe[entry])) begin
          assert (!snoop_done_q[entry]);
        end
        if (in_pipe[entry]) begin
          assert (!reenter_q[entry]);
          assert (phase_q[entry] inside {PhaseChained, PhaseFill, PhaseSnoop, PhaseWbData});
        end
      end
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        for (int unsigned stage = 0; stage < Stages; stage++) begin
          if (stage_valid_q[pipe][stage]) begin
            assert (32'(stage_entry_q[pipe][stage]) < Trackers);
            assert (phase_q[stage_entry_q[pipe][stage][IndexW-1:0]] == phase_of(
                stage_kind_q[pipe][stage]
            ));
            assert (stage_kind_q[pipe][stage] != KindWake
                    || head_q[stage_entry_q[pipe][stage][IndexW-1:0]]);
            for (int unsigned other_pipe = 0; other_pipe < NumPipes; other_pipe++) begin
              for (int unsigned other = 0; other < Stages; other++) begin
                if ((other_pipe != pipe || other != stage) && stage_valid_q[other_pipe][other]) begin
                  assert (stage_entry_q[other_pipe][other] != stage_entry_q[pipe][stage]);
                end
              end
            end
          end
        end
      end
    end
  end

  // the L1s acknowledge only grants, once each; snoop, data and i/o events name waiting entries
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      assume (!srsp_trk_ack_valid_i[port] || waiting(srsp_trk_ack_entry_i[port], in_pipe));
    end
    assume (!snp_trk_done_valid_i || snp_trk_done_back_invalidate_i || waiting(
        snp_trk_done_entry_i, in_pipe
    ));
    for (int unsigned source = 0; source < 3; source++) begin
      assume (!data_trk_event_valid_i[source] || waiting(data_trk_event_i[source].entry, in_pipe));
    end
    assume (!data_trk_commit_valid_i || waiting(data_trk_commit_entry_i, in_pipe));
    assume (!data_trk_io_accept_valid_i || waiting(data_trk_io_accept_entry_i, in_pipe));
  end

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      if (srsp_trk_ack_valid_i[port]) begin
        assume (32'(srsp_trk_ack_entry_i[port]) < Trackers);
        assume (phase_q[srsp_trk_ack_entry_i[port][IndexW-1:0]] == PhaseAck);
        for (int unsigned other = 0; other < port; other++) begin
          assume (!srsp_trk_ack_valid_i[other]
                  || srsp_trk_ack_entry_i[other] != srsp_trk_ack_entry_i[port]);
        end
      end
    end
    if (snp_trk_done_valid_i) begin
      assume (32'(snp_trk_done_entry_i) < Trackers);
      if (snp_trk_done_back_invalidate_i) begin
        assume (trk_vlock_o[snp_trk_done_entry_i[IndexW-1:0]]);
      end else begin
        assume (phase_q[snp_trk_done_entry_i[IndexW-1:0]] == PhaseSnoop);
        assume (snoop_open_q[snp_trk_done_entry_i[IndexW-1:0]]);
      end
    end
    // fills and array reads reach waiting fills, srsp data a snoop or a writeback of an L1
    for (int unsigned source = 0; source < 3; source++) begin
      if (data_trk_event_valid_i[source]) begin
        assume (32'(data_trk_event_i[source].entry) < Trackers);
        if (source == 1) begin
          assume (phase_q[data_trk_event_i[source].entry[IndexW-1:0]] == PhaseSnoop
                  || (phase_q[data_trk_event_i[source].entry[IndexW-1:0]] == PhaseWbData
                      && !io_write_q[data_trk_event_i[source].entry[IndexW-1:0]]));
        end else begin
          assume (phase_q[data_trk_event_i[source].entry[IndexW-1:0]] == PhaseFill);
        end
      end
    end
    if (data_trk_commit_valid_i) begin
      assume (32'(data_trk_commit_entry_i) < Trackers);
      assume (phase_q[data_trk_commit_entry_i[IndexW-1:0]] == PhaseWbData);
      assume (ready_shown_q[data_trk_commit_entry_i[IndexW-1:0]]);
      assume (!reenter_q[data_trk_commit_entry_i[IndexW-1:0]]);
    end
    if (data_trk_io_accept_valid_i) begin
      assume (32'(data_trk_io_accept_entry_i) < Trackers);
      assume (io_write_sent_q[data_trk_io_accept_entry_i[IndexW-1:0]]);
      assume (!reenter_q[data_trk_io_accept_entry_i[IndexW-1:0]]);
      assume (phase_q[data_trk_io_accept_entry_i[IndexW-1:0]] == PhaseWbData);
    end
  end

  // the runs reach a chained request, its wake, an i/o write moved ahead of a wake, and an entry
  // used twice
  logic [Trackers-1:0] waiting_q;
  logic [Trackers-1:0] used_q;
  logic [Trackers-1:0] reused;

  assign reused = alloc & used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      used_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        waiting_q[entry] <= phase_q[entry] == PhaseChained && !head_q[entry];
        if (phase_q[entry] != PhaseFree) begin
          used_q[entry] <= 1'b1;
        end
      end
    end
  end

  logic [NumPipes-1:0] chained;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      chained[pipe] = cmd_alloc[pipe] && pipe_trk_cmd_i[pipe].chain;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      request_chained : cover (chained != '0);
      chained_entry_woken : cover ((waiting_q & head_q & reenter_q) != '0);
      io_write_ahead_of_wake : cover (trk_pipe_bypass_tail_valid_o != '0);
      entry_reused : cover (reused != '0);
    end
  end

endmodule

bind alq_tracker alq_tracker_env #(
    .Ports   (Ports),
    .Trackers(Trackers)
) u_alq_tracker_env (
    .clk_i                         (clk_i),
    .rst_ni                        (rst_ni),
    .pipe_trk_cmd_i                (pipe_trk_cmd_i),
    .trk_pipe_valid_o              (trk_pipe_valid_o),
    .trk_pipe_op_o                 (trk_pipe_op_o),
    .pipe_trk_take_i               (pipe_trk_take_i),
    .trk_line_o                    (trk_line_o),
    .trk_tail_o                    (trk_tail_o),
    .trk_vlock_o                   (trk_vlock_o),
    .trk_release_o                 (trk_release_o),
    .trk_prefetch_o                (trk_prefetch_o),
    .trk_alloc_valid_o             (trk_alloc_valid_o),
    .trk_alloc_entry_o             (trk_alloc_entry_o),
    .phase_q                       (phase_q),
    .reenter_q                     (reenter_q),
    .head_q                        (head_q),
    .snoop_done_q                  (snoop_done_q),
    .kind_q                        (kind_q),
    .trk_pipe_bypass_tail_valid_o  (trk_pipe_bypass_tail_valid_o),
    .srsp_trk_ack_valid_i          (srsp_trk_ack_valid_i),
    .srsp_trk_ack_entry_i          (srsp_trk_ack_entry_i),
    .snp_trk_done_valid_i          (snp_trk_done_valid_i),
    .snp_trk_done_entry_i          (snp_trk_done_entry_i),
    .snp_trk_done_back_invalidate_i(snp_trk_done_back_invalidate_i),
    .data_trk_event_valid_i        (data_trk_event_valid_i),
    .data_trk_event_i              (data_trk_event_i),
    .data_trk_commit_valid_i       (data_trk_commit_valid_i),
    .data_trk_commit_entry_i       (data_trk_commit_entry_i),
    .trk_data_io_wr_valid_o        (trk_data_io_wr_valid_o),
    .trk_data_io_wr_o              (trk_data_io_wr_o),
    .data_trk_io_wr_ready_i        (data_trk_io_wr_ready_i),
    .data_trk_io_accept_valid_i    (data_trk_io_accept_valid_i),
    .data_trk_io_accept_entry_i    (data_trk_io_accept_entry_i),
    .bank_mem_rd_valid_o           (bank_mem_rd_valid_o),
    .mem_bank_rd_ready_i           (mem_bank_rd_ready_i),
    .bank_io_ready_valid_o         (bank_io_ready_valid_o),
    .bank_io_ready_o               (bank_io_ready_o),
    .io_mem_q                      (u_io.io_mem_q),
    .opcode_q                      (opcode_q),
    .io_ready_q                    (u_io.io_ready_q)
);
