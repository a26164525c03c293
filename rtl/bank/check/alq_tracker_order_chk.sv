module alq_tracker_order_chk
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter  int unsigned Trackers = NumTrackers,
    localparam int unsigned IndexW   = (Trackers > 1) ? $clog2(Trackers) : 1,
    localparam int unsigned CountW   = $clog2(Trackers + 1),
    localparam int unsigned PipeW    = (NumPipes > 1) ? $clog2(NumPipes) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input trk_cmd_t [NumPipes-1:0] pipe_trk_cmd_i,
    input logic [NumPipes-1:0] trk_alloc_valid_o,
    input logic [NumPipes-1:0][EntryW-1:0] trk_alloc_entry_o,
    input logic [Trackers-1:0] valid,
    input logic [Trackers-1:0] freed,
    input trk_phase_e [Trackers-1:0] phase_q,
    input logic [Trackers-1:0] active_q,
    input logic [Trackers-1:0] head_q,
    input logic [Trackers-1:0] has_next_q,
    input logic [Trackers-1:0][EntryW-1:0] prev_q,
    input line_addr_t [Trackers-1:0] line_q,
    input logic [Trackers-1:0] release_line,
    input logic [Trackers-1:0] reenter_q,
    input op_kind_e [Trackers-1:0] kind_q,
    input logic [Trackers-1:0] eligible,
    input logic [NumPipes-1:0][Trackers-1:0] pick,
    input logic [NumPipes-1:0] pipe_trk_take_i,
    input logic [NumPipes-1:0][Trackers-1:0] bypass_hit,
    input logic [Trackers-1:0] mem_read_q,
    input logic [Trackers-1:0] read_pick,
    input logic bank_mem_rd_valid_o,
    input logic mem_bank_rd_ready_i,

    // round-robin pointers of the re-entry and memory read picks
    input logic [NumPipes-1:0][Trackers-1:0] pick_above_q,
    input logic [Trackers-1:0] read_above_q,

    // i/o writes
    input bank_op_e [Trackers-1:0] opcode_q,
    input logic [Trackers-1:0] io_ready_q,
    input logic [Trackers-1:0] io_mem_q,
    input logic bank_io_ready_valid_o,
    input logic [EntryW-1:0] bank_io_ready_entry,
    input logic trk_data_io_wr_valid_o,
    input logic [EntryW-1:0] trk_data_io_wr_tag
);

  logic idle;

  // the proofs apply reset in their first cycle and keep no history before it
`ifdef FORMAL
  assign idle = !rst_ni;
`else
  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  assign idle = !armed;
`endif

  // allocations, wakes and moves by entry
  logic [Trackers-1:0] alloc;
  logic [Trackers-1:0][PipeW-1:0] alloc_pipe;
  logic [Trackers-1:0] moved;
  logic [Trackers-1:0] chained;
  logic [Trackers-1:0] wake_due;
  logic [Trackers-1:0][IndexW-1:0] prev_index;
  logic [Trackers-1:0] prev_in_range;

  always_comb begin
    alloc = '0;
    alloc_pipe = '0;
    moved = '0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].alloc
            && pipe_trk_cmd_i[pipe].entry == EntryW'(entry)) begin
          alloc[entry] = 1'b1;
          alloc_pipe[entry] = PipeW'(pipe);
        end
      end
      moved = moved | bypass_hit[pipe];
    end
  end

  for (genvar entry = 0; entry < Trackers; entry++) begin : g_link
    assign prev_index[entry] = prev_q[entry][IndexW-1:0];
    assign prev_in_range[entry] = 32'(prev_q[entry]) < Trackers;
    assign chained[entry] = phase_q[entry] == PhaseChained && !head_q[entry];
    assign wake_due[entry] = chained[entry] && prev_in_range[entry]
        && release_line[prev_index[entry]];
  end

  // line pairs
  logic [Trackers-1:0][Trackers-1:0] same_line;

  for (genvar first = 0; first < Trackers; first++) begin : g_first
    for (genvar second = 0; second < Trackers; second++) begin : g_second
      assign same_line[first][second] = line_q[first] == line_q[second];
    end
  end

  // Arrival order as a rank per entry, the number of older valid entries of its line. A line's
  // ranks form an integer order, so the order is checked on pairs alone. An i/o write moved
  // ahead of a wake becomes the oldest entry of its line.
  logic [Trackers-1:0] staying;
  logic [NumPipes-1:0][CountW-1:0] alloc_rank;
  logic [Trackers-1:0][CountW-1:0] rank_q;
  logic [Trackers-1:0][Trackers-1:0] older;
  logic [Trackers-1:0][CountW-1:0] rank_next;

  assign staying = valid & ~freed;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      alloc_rank[pipe] = '0;
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (staying[entry] && line_q[entry] == pipe_trk_cmd_i[pipe].line) begin
          alloc_rank[pipe] = alloc_rank[pipe] + 1'b1;
        end
      end
    end
  end

  for (genvar first = 0; first < Trackers; first++) begin : g_older
    for (genvar second = 0; second < Trackers; second++) begin : g_pair
      assign older[first][second] = rank_q[first] < rank_q[second];
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      rank_next[entry] = '0;
      for (int unsigned other = 0; other < Trackers; other++) begin
        if (other != entry && staying[other] && same_line[other][entry]
            && (moved[other] || (!moved[entry] && older[other][entry]))) begin
          rank_next[entry] = rank_next[entry] + 1'b1;
        end
      end
      if (alloc[entry]) begin
        rank_next[entry] = alloc_rank[alloc_pipe[entry]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (alloc[entry] || staying[entry]) begin
          rank_q[entry] <= rank_next[entry];
        end
      end
    end
  end

  // allocated entries as seen from the commands
  logic [Trackers-1:0] allocated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else begin
      allocated_q <= (allocated_q & ~freed) | alloc;
    end
  end

  // waits counted in grants to other entries
  logic [NumPipes-1:0] take;
  logic [NumPipes-1:0][Trackers-1:0] taken;
  logic read_accept;
  logic [Trackers-1:0][CountW-1:0] pick_wait_q;
  logic [Trackers-1:0][CountW-1:0] read_wait_q;
  logic [Trackers-1:0] wake_due_q;

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_take
    assign take[pipe]  = pipe_trk_take_i[pipe] && pick[pipe] != '0;
    assign taken[pipe] = take[pipe] ? pick[pipe] : '0;
  end

  assign read_accept = bank_mem_rd_valid_o && mem_bank_rd_ready_i;

  for (genvar entry = 0; entry < Trackers; entry++) begin : g_wait
    logic pipe_of_line;
    logic passed;
    logic read_passed;

    assign pipe_of_line = line_q[entry][2];
    assign passed = take[pipe_of_line] && !taken[pipe_of_line][entry];
    assign read_passed = read_accept && !read_pick[entry];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pick_wait_q[entry] <= '0;
        read_wait_q[entry] <= '0;
        wake_due_q[entry]  <= 1'b0;
      end else begin
        if (!eligible[entry] || taken[0][entry] || taken[1][entry]) begin
          pick_wait_q[entry] <= '0;
        end else if (passed) begin
          pick_wait_q[entry] <= pick_wait_q[entry] + 1'b1;
        end
        if (!mem_read_q[entry] || (read_accept && read_pick[entry])) begin
          read_wait_q[entry] <= '0;
        end else if (read_passed) begin
          read_wait_q[entry] <= read_wait_q[entry] + 1'b1;
        end
        wake_due_q[entry] <= wake_due[entry];
      end
    end
  end

  // A waiting entry is passed only by grants that move its pick's pointer toward it, so its
  // count of passes and the grants left before its turn never add up to more than the entries.
  function automatic int unsigned grants_to_reach(logic [Trackers-1:0] above, int unsigned entry);
    int unsigned grants;
    grants = 0;
    for (int unsigned other = 0; other < Trackers; other++) begin
      if (above[other] && (other <= entry || !above[entry])) begin
        grants = grants + 1;
      end
      if (!above[entry] && other <= entry) begin
        grants = grants + 1;
      end
    end
    return grants;
  endfunction

  logic pointer_split;
  logic [Trackers-1:0] pick_wait_ahead;
  logic [Trackers-1:0] read_wait_ahead;

  always_comb begin
    pointer_split = 1'b0;
    for (int unsigned position = 0; position + 1 < Trackers; position++) begin
      if (read_above_q[position] && !read_above_q[position+1]) begin
        pointer_split = 1'b1;
      end
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (pick_above_q[pipe][position] && !pick_above_q[pipe][position+1]) begin
          pointer_split = 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < Trackers; entry++) begin : g_wait_turn
    assign pick_wait_ahead[entry] = eligible[entry] && 32'(pick_wait_q[entry]) + grants_to_reach(
        pick_above_q[line_q[entry][2]], entry
    ) > Trackers;
    assign read_wait_ahead[entry] = mem_read_q[entry] && 32'(read_wait_q[entry]) + grants_to_reach(
        read_above_q, entry
    ) > Trackers;
  end

  // an i/o write waits for one thing at a time, in the phase of its data
  logic [Trackers-1:0] io_write_misplaced;

  for (genvar entry = 0; entry < Trackers; entry++) begin : g_io_step
    logic [3:0] step;

    assign step = {
      io_ready_q[entry],
      bank_io_ready_valid_o && bank_io_ready_entry == EntryW'(entry),
      io_mem_q[entry],
      trk_data_io_wr_valid_o && trk_data_io_wr_tag == EntryW'(entry)
    };
    assign io_write_misplaced[entry] = (step & (step - 1'b1)) != '0 || (step != '0
        && !(phase_q[entry] == PhaseWbData && opcode_q[entry] == OpIoWrite && !reenter_q[entry]));
  end

  // successors of each entry
  logic [Trackers-1:0][CountW-1:0] successors;

  always_comb begin
    successors = '0;
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      if (chained[entry] && prev_in_range[entry] && same_line[prev_index[entry]][entry]) begin
        successors[prev_index[entry]] = successors[prev_index[entry]] + 1'b1;
      end
    end
  end

  // property terms
  logic order_not_strict;
  logic released_holder;
  logic waiter_not_chained;
  logic waiter_reenters;
  logic successor_count;
  logic two_heads;
  logic chain_broken;
  logic chain_reordered;
  logic head_not_oldest;
  logic [NumPipes-1:0] offer_busy;
  logic offers_collide;
  logic alloc_twice;
  logic free_unallocated;
  logic allocation_lost;
  logic wake_missed;
  logic pick_starved;
  logic read_starved;

  always_comb begin
    order_not_strict = 1'b0;
    for (int unsigned first = 0; first < Trackers; first++) begin
      for (int unsigned second = first + 1; second < Trackers; second++) begin
        if (valid[first] && valid[second] && same_line[first][second]
            && rank_q[first] == rank_q[second]) begin
          order_not_strict = 1'b1;
        end
      end
    end
  end

  always_comb begin
    released_holder = 1'b0;
    waiter_not_chained = 1'b0;
    waiter_reenters = 1'b0;
    successor_count = 1'b0;
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      if (active_q[entry] && phase_q[entry] inside {PhaseFree, PhaseDrain, PhaseUnlock}) begin
        released_holder = 1'b1;
      end
      if ((phase_q[entry] == PhaseChained && !active_q[entry])
          || (active_q[entry] && !head_q[entry] && phase_q[entry] != PhaseChained)) begin
        waiter_not_chained = 1'b1;
      end
      if (reenter_q[entry] && (chained[entry] || (kind_q[entry] == KindWake && !head_q[entry])))
      begin
        waiter_reenters = 1'b1;
      end
      if (active_q[entry] && successors[entry] != CountW'(has_next_q[entry])) begin
        successor_count = 1'b1;
      end
    end
  end

  always_comb begin
    two_heads = 1'b0;
    chain_broken = 1'b0;
    chain_reordered = 1'b0;
    head_not_oldest = 1'b0;
    wake_missed = 1'b0;
    pick_starved = 1'b0;
    read_starved = 1'b0;
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      if (chained[entry]) begin
        if (!prev_in_range[entry] || !active_q[prev_index[entry]]
            || !same_line[prev_index[entry]][entry]) begin
          chain_broken = 1'b1;
        end else if (!older[prev_index[entry]][entry]) begin
          chain_reordered = 1'b1;
        end
      end
      for (int unsigned other = 0; other < Trackers; other++) begin
        if (other != entry && active_q[entry] && active_q[other] && same_line[other][entry]) begin
          if (head_q[entry] && head_q[other]) begin
            two_heads = 1'b1;
          end
          if (head_q[entry] && older[other][entry]) begin
            head_not_oldest = 1'b1;
          end
        end
      end
      if (wake_due_q[entry] && !(head_q[entry] && reenter_q[entry])) begin
        wake_missed = 1'b1;
      end
      if (32'(pick_wait_q[entry]) >= Trackers) begin
        pick_starved = 1'b1;
      end
      if (32'(read_wait_q[entry]) >= Trackers) begin
        read_starved = 1'b1;
      end
    end
  end

  always_comb begin
    offers_collide = trk_alloc_valid_o[0] && trk_alloc_valid_o[1]
        && trk_alloc_entry_o[0] == trk_alloc_entry_o[1];
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      offer_busy[pipe] = trk_alloc_valid_o[pipe] && (32'(trk_alloc_entry_o[pipe]) >= Trackers
          || valid[trk_alloc_entry_o[pipe][IndexW-1:0]]);
    end
  end

  assign alloc_twice = (alloc & allocated_q) != '0;
  assign free_unallocated = (freed & ~allocated_q) != '0;
  assign allocation_lost = valid != allocated_q;

`ifndef FORMAL
  released_entry_holds_no_line :
  assert property (@(posedge clk_i) disable iff (idle) !released_holder);

  arrival_order_is_strict :
  assert property (@(posedge clk_i) disable iff (idle) !order_not_strict);

  waiting_entry_is_chained :
  assert property (@(posedge clk_i) disable iff (idle) !waiter_not_chained);

  waiting_entry_stays_out :
  assert property (@(posedge clk_i) disable iff (idle) !waiter_reenters);

  one_successor_per_linked_entry :
  assert property (@(posedge clk_i) disable iff (idle) !successor_count);

  one_head_per_line :
  assert property (@(posedge clk_i) disable iff (idle) !two_heads);

  chained_entry_follows_active_same_line :
  assert property (@(posedge clk_i) disable iff (idle) !chain_broken);

  chained_entry_follows_older :
  assert property (@(posedge clk_i) disable iff (idle) !chain_reordered);

  head_is_oldest_active :
  assert property (@(posedge clk_i) disable iff (idle) !head_not_oldest);

  offer_is_free :
  assert property (@(posedge clk_i) disable iff (idle) offer_busy == '0);

  offers_differ :
  assert property (@(posedge clk_i) disable iff (idle) !offers_collide);

  never_allocated_twice :
  assert property (@(posedge clk_i) disable iff (idle) !alloc_twice);

  freed_once :
  assert property (@(posedge clk_i) disable iff (idle) !free_unallocated);

  nothing_lost :
  assert property (@(posedge clk_i) disable iff (idle) !allocation_lost);

  woken_after_release :
  assert property (@(posedge clk_i) disable iff (idle) !wake_missed);

  reentry_within_bound :
  assert property (@(posedge clk_i) disable iff (idle) !pick_starved);

  memory_read_within_bound :
  assert property (@(posedge clk_i) disable iff (idle) !read_starved);

  pick_pointers_contiguous :
  assert property (@(posedge clk_i) disable iff (idle) !pointer_split);

  reentry_wait_behind_pointer :
  assert property (@(posedge clk_i) disable iff (idle) pick_wait_ahead == '0);

  memory_read_wait_behind_pointer :
  assert property (@(posedge clk_i) disable iff (idle) read_wait_ahead == '0);

  io_write_at_one_step :
  assert property (@(posedge clk_i) disable iff (idle) io_write_misplaced == '0);
`else
  always_comb begin
    if (!idle) begin
      released_entry_holds_no_line : assert (!released_holder);
      arrival_order_is_strict : assert (!order_not_strict);
      waiting_entry_is_chained : assert (!waiter_not_chained);
      waiting_entry_stays_out : assert (!waiter_reenters);
      one_successor_per_linked_entry : assert (!successor_count);
      one_head_per_line : assert (!two_heads);
      chained_entry_follows_active_same_line : assert (!chain_broken);
      chained_entry_follows_older : assert (!chain_reordered);
      head_is_oldest_active : assert (!head_not_oldest);
      offer_is_free : assert (offer_busy == '0);
      offers_differ : assert (!offers_collide);
      never_allocated_twice : assert (!alloc_twice);
      freed_once : assert (!free_unallocated);
      nothing_lost : assert (!allocation_lost);
      woken_after_release : assert (!wake_missed);
      reentry_within_bound : assert (!pick_starved);
      memory_read_within_bound : assert (!read_starved);
      pick_pointers_contiguous : assert (!pointer_split);
      reentry_wait_behind_pointer : assert (pick_wait_ahead == '0);
      memory_read_wait_behind_pointer : assert (read_wait_ahead == '0);
      io_write_at_one_step : assert (io_write_misplaced == '0);
    end
  end
`endif

endmodule

bind alq_tracker alq_tracker_order_chk #(
    .Trackers(Trackers)
) u_alq_tracker_order_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .pipe_trk_cmd_i        (pipe_trk_cmd_i),
    .trk_alloc_valid_o     (trk_alloc_valid_o),
    .trk_alloc_entry_o     (trk_alloc_entry_o),
    .valid                 (valid),
    .freed                 (freed),
    .phase_q               (phase_q),
    .active_q              (active_q),
    .head_q                (head_q),
    .has_next_q            (has_next_q),
    .prev_q                (prev_q),
    .line_q                (line_q),
    .release_line          (release_line),
    .reenter_q             (reenter_q),
    .kind_q                (kind_q),
    .eligible              (eligible),
    .pick                  (pick),
    .pipe_trk_take_i       (pipe_trk_take_i),
    .bypass_hit            (bypass_hit),
    .mem_read_q            (mem_read_q),
    .read_pick             (read_pick),
    .bank_mem_rd_valid_o   (bank_mem_rd_valid_o),
    .mem_bank_rd_ready_i   (mem_bank_rd_ready_i),
    .pick_above_q          ({u_pick.g_pick[1].u_pick.above_q, u_pick.g_pick[0].u_pick.above_q}),
    .read_above_q          (u_read.u_read_pick.above_q),
    .opcode_q              (opcode_q),
    .io_ready_q            (u_io.io_ready_q),
    .io_mem_q              (u_io.io_mem_q),
    .bank_io_ready_valid_o (bank_io_ready_valid_o),
    .bank_io_ready_entry   (bank_io_ready_o.entry),
    .trk_data_io_wr_valid_o(trk_data_io_wr_valid_o),
    .trk_data_io_wr_tag    (trk_data_io_wr_o.tag)
);
