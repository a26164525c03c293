module alq_bank_env
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Trackers = NumTrackers,
    parameter int unsigned Victims = NumVictims
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Ports+1:0][NumPipes-1:0] ing_bank_req_valid_i,
    input bank_req_t [Ports+1:0][NumPipes-1:0] ing_bank_req_i,
    input logic [Ports+1:0][NumPipes-1:0] bank_ing_req_pop_o,
    input logic [Ports-1:0] ing_bank_srsp_valid_i,
    input srsp_msg_t [Ports-1:0] ing_bank_srsp_i,
    input logic [Ports-1:0] bank_ing_srsp_ready_o,
    input logic [NumPipes-1:0] bank_egr_rsp_valid_o,
    input bank_rsp_t [NumPipes-1:0] bank_egr_rsp_o,
    input logic [NumPipes-1:0] egr_bank_rsp_ready_i,
    input logic [NumPipes-1:0] bank_egr_dat_valid_o,
    input bank_dat_t [NumPipes-1:0] bank_egr_dat_o,
    input logic [NumPipes-1:0] egr_bank_dat_ready_i,
    input logic [Ports-1:0] bank_egr_snp_valid_o,
    input snp_msg_t bank_egr_snp_o,
    input logic [Ports-1:0] egr_bank_snp_ready_i,
    input logic bank_mem_rd_valid_o,
    input mem_rd_req_t bank_mem_rd_o,
    input logic mem_bank_rd_ready_i,
    input logic bank_mem_wr_valid_o,
    input mem_wr_req_t bank_mem_wr_o,
    input logic mem_bank_wr_ready_i,
    input logic mem_bank_wdat_ready_i,
    input logic mem_bank_rdat_valid_i,
    input mem_rd_dat_t mem_bank_rdat_i,
    input logic [NumPipes-1:0] pipe_data_cmd_valid,
    input darr_cmd_t [NumPipes-1:0] pipe_data_cmd,
    input logic [NumPipes-1:0] pipe_data_vb_refill_valid,
    input vb_refill_t [NumPipes-1:0] pipe_data_vb_refill,
    input line_addr_t [Victims-1:0] data_pipe_vb_line
);

  // reset in the first cycle only
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // each port keeps one request open, as an L1 with one line in flight does
  logic [Ports-1:0] open_q;
  logic [Ports-1:0] opened;
  logic [Ports-1:0] answered;
  logic [Ports-1:0] grant_due_q;
  logic [Ports-1:0][IdW-1:0] grant_id_q;
  logic [Ports-1:0] snoop_due_q;
  logic [Ports-1:0][IdW-1:0] snoop_id_q;
  logic [Ports-1:0] grant_seen;
  logic [Ports-1:0][IdW-1:0] grant_seen_id;

  always_comb begin
    opened = '0;
    answered = '0;
    grant_seen = '0;
    grant_seen_id = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      opened[port] = bank_ing_req_pop_o[port] != '0;
    end
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      if (bank_egr_rsp_valid_o[pipe] && egr_bank_rsp_ready_i[pipe]
          && 32'(bank_egr_rsp_o[pipe].dst) < Ports) begin
        answered[bank_egr_rsp_o[pipe].dst] = 1'b1;
        if (bank_egr_rsp_o[pipe].msg.opcode == RspGrantMNoData) begin
          grant_seen[bank_egr_rsp_o[pipe].dst] = 1'b1;
          grant_seen_id[bank_egr_rsp_o[pipe].dst] = bank_egr_rsp_o[pipe].msg.id;
        end
      end
      if (bank_egr_dat_valid_o[pipe] && egr_bank_dat_ready_i[pipe] && !bank_egr_dat_o[pipe].to_io
          && 32'(bank_egr_dat_o[pipe].dst) < Ports && bank_egr_dat_o[pipe].msg.beat) begin
        answered[bank_egr_dat_o[pipe].dst] = 1'b1;
        grant_seen[bank_egr_dat_o[pipe].dst] = 1'b1;
        grant_seen_id[bank_egr_dat_o[pipe].dst] = bank_egr_dat_o[pipe].msg.id;
      end
    end
  end

  logic [Ports-1:0] ack_sent;
  logic [Ports-1:0] snoop_answered;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      ack_sent[port] = ing_bank_srsp_valid_i[port] && bank_ing_srsp_ready_o[port]
          && ing_bank_srsp_i[port].opcode == SrspCompAck;
      snoop_answered[port] = ing_bank_srsp_valid_i[port] && bank_ing_srsp_ready_o[port]
          && (ing_bank_srsp_i[port].opcode == SrspSnpAck
              || (ing_bank_srsp_i[port].opcode == SrspSnpData && ing_bank_srsp_i[port].beat));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      grant_due_q <= '0;
      snoop_due_q <= '0;
    end else begin
      open_q <= (open_q & ~answered) | opened;
      grant_due_q <= (grant_due_q & ~ack_sent) | grant_seen;
      snoop_due_q <= (snoop_due_q & ~snoop_answered) | (bank_egr_snp_valid_o & egr_bank_snp_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < Ports; port++) begin
      if (grant_seen[port]) begin
        grant_id_q[port] <= grant_seen_id[port];
      end
      if (bank_egr_snp_valid_o[port] && egr_bank_snp_ready_i[port]) begin
        snoop_id_q[port] <= bank_egr_snp_o.id;
      end
    end
  end

  // queue heads and srsp flits stay until taken
  logic [Ports+1:0][NumPipes-1:0] held_valid_q;
  bank_req_t [Ports+1:0][NumPipes-1:0] held_req_q;
  logic [Ports-1:0] srsp_held_q;
  srsp_msg_t [Ports-1:0] srsp_msg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
      srsp_held_q  <= '0;
    end else begin
      held_valid_q <= ing_bank_req_valid_i & ~bank_ing_req_pop_o;
      srsp_held_q  <= ing_bank_srsp_valid_i & ~bank_ing_srsp_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    held_req_q <= ing_bank_req_i;
    srsp_msg_q <= ing_bank_srsp_i;
  end

  always_comb begin
    for (int unsigned source = 0; source < Ports + 2; source++) begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (held_valid_q[source][pipe]) begin
          assume (ing_bank_req_valid_i[source][pipe]
                  && ing_bank_req_i[source][pipe] == held_req_q[source][pipe]);
        end
      end
    end
    for (int unsigned port = 0; port < Ports; port++) begin
      if (srsp_held_q[port]) begin
        assume (ing_bank_srsp_valid_i[port] && ing_bank_srsp_i[port] == srsp_msg_q[port]);
      end
    end
  end

  // L1 state of the sixteen lines, by line-address bits 5:2
  typedef enum logic [1:0] {
    L1Invalid   = 2'd0,
    L1Shared    = 2'd1,
    L1Exclusive = 2'd2,
    L1Modified  = 2'd3
  } l1_state_e;

  localparam int unsigned Lines = 16;

  typedef logic [$clog2(Lines)-1:0] line_index_t;

  l1_state_e [Ports-1:0][Lines-1:0] l1_state_q;
  line_index_t [Ports-1:0] open_line_q;
  line_index_t [Ports-1:0] snoop_line_q;
  logic [Ports-1:0] snoop_known_q;
  snp_op_e [Ports-1:0] snoop_op_q;
  logic [Ports-1:0] second_flit_due_q;
  srsp_msg_t [Ports-1:0] first_flit_q;
  logic [Ports-1:0] presented;
  bank_req_t [Ports-1:0] presented_req;
  logic [Ports-1:0] installed;
  l1_state_e [Ports-1:0] installed_state;
  l1_state_e [Ports-1:0] snooped_state;
  logic [Ports-1:0] snoop_first_flit;
  logic [Ports-1:0] snoop_data_due;

  always_comb begin
    presented = '0;
    presented_req = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (ing_bank_req_valid_i[port][pipe] && !held_valid_q[port][pipe]) begin
          presented[port] = 1'b1;
          presented_req[port] = ing_bank_req_i[port][pipe];
        end
      end
    end
  end

  // a grant installs its line once its last beat has arrived, and one with an error installs nothing
  always_comb begin
    installed = '0;
    installed_state = '{default: L1Invalid};
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (bank_egr_rsp_valid_o[pipe] && egr_bank_rsp_ready_i[pipe]
            && bank_egr_rsp_o[pipe].dst == PortW'(port)
            && bank_egr_rsp_o[pipe].msg.opcode == RspGrantMNoData
            && bank_egr_rsp_o[pipe].msg.status == StatusOk) begin
          installed[port] = 1'b1;
          installed_state[port] = L1Modified;
        end
        if (bank_egr_dat_valid_o[pipe] && egr_bank_dat_ready_i[pipe]
            && !bank_egr_dat_o[pipe].to_io && bank_egr_dat_o[pipe].dst == PortW'(port)
            && bank_egr_dat_o[pipe].msg.beat && bank_egr_dat_o[pipe].msg.status == StatusOk) begin
          installed[port] = 1'b1;
          case (bank_egr_dat_o[pipe].msg.opcode)
            DatGrantS: installed_state[port] = L1Shared;
            DatGrantE: installed_state[port] = L1Exclusive;
            default:   installed_state[port] = L1Modified;
          endcase
        end
      end
    end
  end

  // a snoop is answered from the state of its line, with data from M, or from E on SnpFwd
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      snooped_state[port] = snoop_known_q[port] ? l1_state_q[port][snoop_line_q[port]] : L1Invalid;
      snoop_data_due[port] = snooped_state[port] == L1Modified
          || (snooped_state[port] == L1Exclusive && snoop_op_q[port] == SnpFwd);
      snoop_first_flit[port] = ing_bank_srsp_valid_i[port] && bank_ing_srsp_ready_o[port]
          && !ing_bank_srsp_i[port].beat
          && ing_bank_srsp_i[port].opcode inside {SrspSnpAck, SrspSnpData};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_state_q <= '0;
      second_flit_due_q <= '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        // an Evict drops the line as it is sent
        if (presented[port] && presented_req[port].opcode == OpEvict) begin
          l1_state_q[port][presented_req[port].line[5:2]] <= L1Invalid;
        end
        if (installed[port]) begin
          l1_state_q[port][open_line_q[port]] <= installed_state[port];
        end
        if (snoop_first_flit[port] && snoop_known_q[port]) begin
          l1_state_q[port][snoop_line_q[port]] <= ing_bank_srsp_i[port].keep_shared ?
              L1Shared : L1Invalid;
        end
        if (ing_bank_srsp_valid_i[port] && bank_ing_srsp_ready_o[port]
            && ing_bank_srsp_i[port].opcode == SrspSnpData) begin
          second_flit_due_q[port] <= !ing_bank_srsp_i[port].beat;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < Ports; port++) begin
      if (opened[port]) begin
        open_line_q[port] <= ing_bank_req_i[port][bank_ing_req_pop_o[port][1]].line[5:2];
      end
      if (bank_egr_snp_valid_o[port] && egr_bank_snp_ready_i[port]) begin
        snoop_line_q[port] <= bank_egr_snp_o.line[5:2];
        snoop_known_q[port] <= bank_egr_snp_o.line[LineW-1:6] == '0;
        snoop_op_q[port] <= bank_egr_snp_o.opcode;
      end
      if (ing_bank_srsp_valid_i[port] && bank_ing_srsp_ready_o[port]) begin
        first_flit_q[port] <= ing_bank_srsp_i[port];
      end
    end
  end

  // memory reads in flight, answered by two beats in order
  logic [Trackers-1:0] read_open_q;
  logic [Trackers-1:0] second_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q   <= '0;
      second_beat_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (mem_bank_rdat_valid_i && mem_bank_rdat_i.entry == EntryW'(entry)) begin
          second_beat_q[entry] <= !mem_bank_rdat_i.beat;
          if (mem_bank_rdat_i.beat) begin
            read_open_q[entry] <= 1'b0;
          end
        end else if (bank_mem_rd_valid_o && mem_bank_rd_ready_i
                     && bank_mem_rd_o.entry == EntryW'(entry)) begin
          read_open_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    assume (rst_ni == started_q);

    for (int unsigned port = 0; port < Ports; port++) begin
      // one request open per port, in one pipe, with a coherent opcode
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (ing_bank_req_valid_i[port][pipe]) begin
          assume (!open_q[port] && ing_bank_req_valid_i[port][1-pipe] == 1'b0);
          assume (ing_bank_req_i[port][pipe].opcode inside {OpReadShared, OpReadUnique,
                                                            OpUpgrade, OpEvict});
        end
      end

      // reads from I, Upgrade from S, Evict from S or E, as the L1 state is when the request is sent
      if (presented[port]) begin
        case (presented_req[port].opcode)
          OpUpgrade: assume (l1_state_q[port][presented_req[port].line[5:2]] == L1Shared);
          OpEvict: begin
            assume (l1_state_q[port][presented_req[port].line[5:2]] inside {L1Shared, L1Exclusive});
          end
          default:   assume (l1_state_q[port][presented_req[port].line[5:2]] == L1Invalid);
        endcase
      end

      // srsp flits: an acknowledgment of the last grant or the answer to the last snoop, held
      // until taken, with the two flits of a data answer back to back
      if (ing_bank_srsp_valid_i[port]) begin
        if (second_flit_due_q[port]) begin
          assume (ing_bank_srsp_i[port].opcode == SrspSnpData && ing_bank_srsp_i[port].beat);
          assume (ing_bank_srsp_i[port].id == first_flit_q[port].id);
          assume (ing_bank_srsp_i[port].dirty == first_flit_q[port].dirty);
          assume (ing_bank_srsp_i[port].keep_shared == first_flit_q[port].keep_shared);
        end else begin
          assume (ing_bank_srsp_i[port].opcode inside {SrspCompAck, SrspSnpAck, SrspSnpData});
          assume (!ing_bank_srsp_i[port].beat);
          if (ing_bank_srsp_i[port].opcode == SrspCompAck) begin
            assume (grant_due_q[port] && ing_bank_srsp_i[port].id == grant_id_q[port]);
            assume (!ing_bank_srsp_i[port].dirty && !ing_bank_srsp_i[port].keep_shared);
          end else begin
            assume (snoop_due_q[port] && ing_bank_srsp_i[port].id == snoop_id_q[port]);
          end
        end
      end

      // the snoop table, applied when the answer is first offered
      if (ing_bank_srsp_valid_i[port] && !srsp_held_q[port] && !second_flit_due_q[port]
          && ing_bank_srsp_i[port].opcode != SrspCompAck) begin
        assume ((ing_bank_srsp_i[port].opcode == SrspSnpData) == snoop_data_due[port]);
        assume (ing_bank_srsp_i[port].dirty == (snooped_state[port] == L1Modified));
        assume (ing_bank_srsp_i[port].keep_shared
                == (snoop_op_q[port] == SnpDown && snooped_state[port] != L1Invalid));
      end

      // the L1 takes a snoop while it has none open, and offers an acknowledgment or a snoop
      // answer in the cycle after it falls due
      assume (egr_bank_snp_ready_i[port] == !snoop_due_q[port]);
      assume (ing_bank_srsp_valid_i[port]
              == (grant_due_q[port] || snoop_due_q[port] || second_flit_due_q[port]));
    end

    // the egress takes every message
    assume (egr_bank_rsp_ready_i == '1 && egr_bank_dat_ready_i == '1);

    // memory takes every read and write, and returns a beat of an open read in every cycle in
    // which one is open, the two beats of each read in order
    assume (mem_bank_rd_ready_i && mem_bank_wr_ready_i && mem_bank_wdat_ready_i);
    assume (mem_bank_rdat_valid_i == (read_open_q != '0));
    if (mem_bank_rdat_valid_i) begin
      assume (32'(mem_bank_rdat_i.entry) < Trackers);
      assume (read_open_q[mem_bank_rdat_i.entry[$clog2(Trackers)-1:0]]);
      assume (mem_bank_rdat_i.beat == second_beat_q[mem_bank_rdat_i.entry[$clog2(Trackers)-1:0]]);
    end
  end

`ifdef ALQ_BANK_PROMPT_PORTS
  // prompt runs only: a port without an open request presents one in every cycle after reset
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      assume ((ing_bank_req_valid_i[port] != '0) == (rst_ni && !open_q[port]));
    end
  end
`endif

`ifdef ALQ_BANK_ONE_LINE
  // One-line runs only: every request is to line 0, and a port without a copy and without an
  // open request presents one in every cycle after reset. A port with a copy may also stay idle,
  // because Evict is its only request from E and it has none from M.
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      assume (!ing_bank_req_valid_i[port][1]);
      if (ing_bank_req_valid_i[port][0]) begin
        assume (ing_bank_req_i[port][0].line[5:3] == '0);
      end
      if (rst_ni && !open_q[port] && l1_state_q[port][0] == L1Invalid) begin
        assume (ing_bank_req_valid_i[port][0]);
      end
    end
  end
`endif

`ifdef ALQ_BANK_EVICT
  // Eviction runs only: every request is to one of three lines of set 0 (line-address bits 5:2
  // of 0, 4 and 8), so a third line always needs one of the two ways, and txn 0 serves the one
  // open request of a port. A port without an open request presents one in every cycle after
  // reset. The exception, a port holding all three lines in M, has no legal request.
  logic [Ports-1:0] all_modified;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      all_modified[port] = l1_state_q[port][0] == L1Modified
          && l1_state_q[port][4] == L1Modified && l1_state_q[port][8] == L1Modified;
      assume (!ing_bank_req_valid_i[port][1]);
      if (ing_bank_req_valid_i[port][0]) begin
        assume (ing_bank_req_i[port][0].line[3] == 1'b0);
        assume (ing_bank_req_i[port][0].line[5:4] != 2'b11);
        assume (ing_bank_req_i[port][0].txn == '0);
      end
      if (rst_ni && !open_q[port] && !all_modified[port]) begin
        assume (ing_bank_req_valid_i[port][0]);
      end
    end
  end
`endif

`ifdef ALQ_BANK_COVER_PATH
  // cover runs only: both ports read line 0 once, as early as they can
  logic [Ports-1:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      sent_q <= sent_q | opened;
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      assume (!ing_bank_req_valid_i[port][1]);
      assume (ing_bank_req_valid_i[port][0] == (rst_ni && !sent_q[port]));
      if (ing_bank_req_valid_i[port][0]) begin
        assume (ing_bank_req_i[port][0].line[5:0] == '0);
        assume (ing_bank_req_i[port][0].opcode == OpReadShared);
        assume (ing_bank_req_i[port][0].txn == '0);
      end
    end
  end
`endif

  // the run reaches a memory read, a fill, a grant on dat, a snoop, its answer and an rsp message
  logic fill_sent;
  logic grant_sent;

  always_comb begin
    fill_sent  = 1'b0;
    grant_sent = 1'b0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      fill_sent |= pipe_data_cmd_valid[pipe] && pipe_data_cmd[pipe].opcode == DaWriteSlot
          && pipe_data_cmd[pipe].grant_valid;
      grant_sent |= bank_egr_dat_valid_o[pipe] && egr_bank_dat_ready_i[pipe]
          && !bank_egr_dat_o[pipe].to_io;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      memory_read_sent : cover (bank_mem_rd_valid_o && mem_bank_rd_ready_i);
      fill_decided : cover (fill_sent);
      grant_left : cover (grant_sent);
      snoop_left : cover ((bank_egr_snp_valid_o & egr_bank_snp_ready_i) != '0);
      snoop_answer_taken : cover (snoop_answered != '0);
`ifndef ALQ_BANK_COVER_PATH
      rsp_message_left : cover ((bank_egr_rsp_valid_o & egr_bank_rsp_ready_i) != '0);
`endif
    end
  end

`ifdef ALQ_BANK_EVICT
  // A back-invalidation is a snoop with a victim id taken by a port that holds the line. Its
  // line is kept for the victim's memory write, a later miss served from the victim entry and
  // a later fill of the same line.
  logic back_invalidated;
  line_index_t back_invalidated_line;
  logic evicted_q;
  line_index_t evicted_line_q;
  logic victim_written;
  logic victim_refill;
  logic line_refilled;

  always_comb begin
    back_invalidated = 1'b0;
    back_invalidated_line = bank_egr_snp_o.line[5:2];
    for (int unsigned port = 0; port < Ports; port++) begin
      back_invalidated |= bank_egr_snp_valid_o[port] && egr_bank_snp_ready_i[port]
          && 32'(bank_egr_snp_o.id[EntryW-1:0]) >= VictimIdBase
          && bank_egr_snp_o.line[LineW-1:6] == '0
          && l1_state_q[port][back_invalidated_line] != L1Invalid;
    end
    victim_written = evicted_q && bank_mem_wr_valid_o && mem_bank_wr_ready_i
        && 32'(bank_mem_wr_o.tag) >= VictimIdBase && bank_mem_wr_o.line[LineW-1:6] == '0
        && bank_mem_wr_o.line[5:2] == evicted_line_q;
    victim_refill = 1'b0;
    line_refilled = 1'b0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      for (int unsigned victim = 0; victim < Victims; victim++) begin
        victim_refill |= evicted_q && pipe_data_vb_refill_valid[pipe]
            && pipe_data_vb_refill[pipe].victim == 4'(victim)
            && data_pipe_vb_line[victim][LineW-1:6] == '0
            && data_pipe_vb_line[victim][5:2] == evicted_line_q;
      end
      line_refilled |= evicted_q && pipe_data_cmd_valid[pipe]
          && pipe_data_cmd[pipe].opcode == DaWriteSlot && pipe_data_cmd[pipe].grant_valid
          && pipe_data_cmd[pipe].line[LineW-1:6] == '0
          && pipe_data_cmd[pipe].line[5:2] == evicted_line_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evicted_q <= 1'b0;
    end else if (back_invalidated) begin
      evicted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (back_invalidated) begin
      evicted_line_q <= back_invalidated_line;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      back_invalidation_taken : cover (back_invalidated);
      victim_line_written : cover (victim_written);
      evicted_line_taken_from_victim : cover (victim_refill);
      evicted_line_refilled : cover (line_refilled);
    end
  end
`endif

endmodule

bind alq_bank alq_bank_env #(
    .Ports   (Ports),
    .Trackers(Trackers),
    .Victims (Victims)
) u_alq_bank_env (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .ing_bank_req_valid_i    (ing_bank_req_valid_i),
    .ing_bank_req_i          (ing_bank_req_i),
    .bank_ing_req_pop_o      (bank_ing_req_pop_o),
    .ing_bank_srsp_valid_i   (ing_bank_srsp_valid_i),
    .ing_bank_srsp_i         (ing_bank_srsp_i),
    .bank_ing_srsp_ready_o   (bank_ing_srsp_ready_o),
    .bank_egr_rsp_valid_o    (bank_egr_rsp_valid_o),
    .bank_egr_rsp_o          (bank_egr_rsp_o),
    .egr_bank_rsp_ready_i    (egr_bank_rsp_ready_i),
    .bank_egr_dat_valid_o    (bank_egr_dat_valid_o),
    .bank_egr_dat_o          (bank_egr_dat_o),
    .egr_bank_dat_ready_i    (egr_bank_dat_ready_i),
    .bank_egr_snp_valid_o    (bank_egr_snp_valid_o),
    .bank_egr_snp_o          (bank_egr_snp_o),
    .egr_bank_snp_ready_i    (egr_bank_snp_ready_i),
    .bank_mem_rd_valid_o     (bank_mem_rd_valid_o),
    .bank_mem_rd_o           (bank_mem_rd_o),
    .mem_bank_rd_ready_i     (mem_bank_rd_ready_i),
    .bank_mem_wr_valid_o     (bank_mem_wr_valid_o),
    .bank_mem_wr_o           (bank_mem_wr_o),
    .mem_bank_wr_ready_i     (mem_bank_wr_ready_i),
    .mem_bank_wdat_ready_i   (mem_bank_wdat_ready_i),
    .mem_bank_rdat_valid_i   (mem_bank_rdat_valid_i),
    .mem_bank_rdat_i         (mem_bank_rdat_i),
    .pipe_data_cmd_valid     (pipe_data_cmd_valid),
    .pipe_data_cmd           (pipe_data_cmd),
    .pipe_data_vb_refill_valid(pipe_data_vb_refill_valid),
    .pipe_data_vb_refill     (pipe_data_vb_refill),
    .data_pipe_vb_line       (data_pipe_vb_line)
);
