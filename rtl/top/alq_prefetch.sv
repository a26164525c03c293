module alq_prefetch
  import alq_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Trackers = NumTrackers,
    parameter int unsigned Streams = 16,
    localparam int unsigned FreeCountW = $clog2(Trackers + 1),
    localparam int unsigned DistanceW = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input age_t age_i,

    // settings
    input logic                  ctrl_pf_enable_i,
    input logic [ DistanceW-1:0] ctrl_pf_distance_i,
    input logic [FreeCountW-1:0] ctrl_pf_threshold_i,

    // demand requests accepted by the port ingresses
    input logic       [Ports-1:0] ing_pf_valid_i,
    input line_addr_t [Ports-1:0] ing_pf_line_i,

    // free trackers of each bank
    input logic [NumBanks-1:0][FreeCountW-1:0] bank_pf_free_i,

    // prefetch queue heads, one per bank and pipe
    output logic      [NumBanks-1:0][NumPipes-1:0] pf_bank_req_valid_o,
    output bank_req_t [NumBanks-1:0][NumPipes-1:0] pf_bank_req_o,
    input  logic      [NumBanks-1:0][NumPipes-1:0] bank_pf_req_pop_i,

    // event pulses
    output logic pf_ctrl_issued_o,
    output logic pf_ctrl_dropped_o,
    output logic pf_ctrl_used_o
);

  localparam int unsigned PortIndexW = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned StreamW = $clog2(Streams);
  localparam int unsigned RegionLowW = 12;
  localparam int unsigned DeltaW = RegionLowW + 1;
  localparam int unsigned StrideW = 7;
  localparam int signed MaxStride = 63;
  localparam int unsigned ConfW = 2;
  localparam int unsigned IdleTickW = 10;
  localparam int unsigned TrainDepth = 2;
  localparam int unsigned AheadW = (1 << DistanceW) - 1;

  typedef logic signed [DeltaW-1:0] delta_t;
  typedef logic signed [StrideW-1:0] stride_t;

  typedef struct packed {
    logic                 valid;
    logic [ConfW-1:0]     conf;
    logic [DistanceW-1:0] issued;
    logic                 recent;
    logic                 idle;
  } stream_state_t;

  typedef struct packed {
    logic [PortIndexW-1:0] port;
    line_addr_t            last;
    stride_t               stride;
    line_addr_t            next;
  } stream_data_t;

  stream_state_t [Streams-1:0] state_q;
  stream_data_t  [Streams-1:0] data_q;

  // training queues, one per port
  logic          [  Ports-1:0] train_push;
  logic          [  Ports-1:0] train_valid;
  logic          [  Ports-1:0] train_pop;
  line_addr_t    [  Ports-1:0] train_line;
  logic          [  Ports-1:0] train_request;
  logic          [  Ports-1:0] train_grant;

  for (genvar port = 0; port < Ports; port++) begin : g_train
    logic push_ready;
    logic [$clog2(TrainDepth+1)-1:0] count;

    // a full queue loses the sample, which only delays training
    assign train_push[port] = ing_pf_valid_i[port] && ctrl_pf_enable_i;
    assign train_pop[port]  = train_grant[port];

    alq_fifo #(
        .DEPTH(TrainDepth),
        .WIDTH(LineW)
    ) u_train_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(train_push[port]),
        .push_ready_o(push_ready),
        .push_data_i (ing_pf_line_i[port]),
        .pop_valid_o (train_valid[port]),
        .pop_ready_i (train_pop[port]),
        .pop_data_o  (train_line[port]),
        .count_o     (count)
    );

    logic unused_train;
    assign unused_train = ^{push_ready, count};
  end

  // t0: one sample a cycle, never from the port whose sample is in t1, so that t1
  // always reads the stream state written by the port's previous sample
  logic                        t1_valid_q;
  logic       [PortIndexW-1:0] t1_port_q;
  line_addr_t                  t1_line_q;
  logic                        t0_take;
  logic       [PortIndexW-1:0] t0_port;
  line_addr_t                  t0_line;

  always_comb begin
    train_request = train_valid;
    if (t1_valid_q) begin
      train_request[t1_port_q] = 1'b0;
    end
  end

  alq_arb_rr #(
      .N(Ports)
  ) u_train_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(train_request),
      .grant_o  (train_grant),
      .accept_i (1'b1)
  );

  always_comb begin
    t0_port = '0;
    t0_line = '0;
    for (int port = 0; port < Ports; port++) begin
      if (train_grant[port]) begin
        t0_port = PortIndexW'(port);
        t0_line = train_line[port];
      end
    end
  end

  assign t0_take = train_grant != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= t0_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t0_take) begin
      t1_port_q <= t0_port;
      t1_line_q <= t0_line;
    end
  end

  // t1: distance from every stream of the port within the same region
  logic    [Streams-1:0] t1_near;
  logic    [Streams-1:0] t1_match;
  delta_t  [Streams-1:0] t1_delta;
  logic                  t1_hit;
  logic    [StreamW-1:0] t1_stream;
  stride_t               t1_stride;
  logic                  t1_confirm;

  for (genvar stream = 0; stream < Streams; stream++) begin : g_distance
    assign t1_delta[stream] = delta_t'({1'b0, t1_line_q[RegionLowW-1:0]}) -
        delta_t'({1'b0, data_q[stream].last[RegionLowW-1:0]});
    assign t1_near[stream] = state_q[stream].valid && data_q[stream].port == t1_port_q &&
        data_q[stream].last[LineW-1:RegionLowW] == t1_line_q[LineW-1:RegionLowW] &&
        t1_delta[stream] != '0 && t1_delta[stream] <= delta_t'(MaxStride) &&
        t1_delta[stream] >= -delta_t'(MaxStride);
    assign t1_match[stream] = t1_near[stream] &&
        t1_delta[stream] == delta_t'(data_q[stream].stride);
  end

  // a stream whose stride matches wins over one that is only near
  always_comb begin
    t1_hit = 1'b0;
    t1_confirm = 1'b0;
    t1_stream = '0;
    t1_stride = '0;
    for (int stream = Streams - 1; stream >= 0; stream--) begin
      if (t1_near[stream] && !t1_confirm) begin
        t1_hit = 1'b1;
        t1_stream = StreamW'(stream);
        t1_stride = stride_t'(t1_delta[stream]);
      end
    end
    for (int stream = Streams - 1; stream >= 0; stream--) begin
      if (t1_match[stream]) begin
        t1_confirm = 1'b1;
        t1_stream  = StreamW'(stream);
        t1_stride  = stride_t'(t1_delta[stream]);
      end
    end
  end

  logic                        t2_valid_q;
  logic                        t2_hit_q;
  logic                        t2_confirm_q;
  logic       [   StreamW-1:0] t2_stream_q;
  stride_t                     t2_stride_q;
  logic       [PortIndexW-1:0] t2_port_q;
  line_addr_t                  t2_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= t1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_valid_q) begin
      t2_hit_q <= t1_hit;
      t2_confirm_q <= t1_confirm;
      t2_stream_q <= t1_stream;
      t2_stride_q <= t1_stride;
      t2_port_q <= t1_port_q;
      t2_line_q <= t1_line_q;
    end
  end

  // t2: the stream written in t2 last cycle is not trusted, because t1 read it
  // before that write
  logic       [Streams-1:0]             t2_written_q;
  logic                                 t2_hit;
  logic       [Streams-1:0]             replaceable;
  logic                                 t2_allocate;
  logic       [StreamW-1:0]             t2_victim;
  logic       [Streams-1:0]             t2_write;
  logic                                 t2_used;
  logic       [Streams-1:0][AheadW-1:0] placed_q;

  line_addr_t                           t2_next;

  assign t2_hit  = t2_valid_q && t2_hit_q && !t2_written_q[t2_stream_q];
  assign t2_next = t2_line_q + line_addr_t'(signed'(t2_stride_q));

  always_comb begin
    for (int stream = 0; stream < Streams; stream++) begin
      replaceable[stream] = !state_q[stream].valid || state_q[stream].idle;
    end
  end

  always_comb begin
    t2_victim = '0;
    for (int stream = Streams - 1; stream >= 0; stream--) begin
      if (replaceable[stream]) begin
        t2_victim = StreamW'(stream);
      end
    end
  end

  assign t2_allocate = t2_valid_q && !t2_hit && replaceable != '0;
  assign t2_used = t2_hit && t2_confirm_q && placed_q[t2_stream_q][0];

  always_comb begin
    t2_write = '0;
    if (t2_hit) begin
      t2_write[t2_stream_q] = 1'b1;
    end else if (t2_allocate) begin
      t2_write[t2_victim] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_written_q <= '0;
    end else begin
      t2_written_q <= t2_write;
    end
  end

  // idle ticks: a stream with no sample for a whole tick becomes replaceable
  logic [IdleTickW-1:0] idle_count_q;
  logic                 idle_tick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q <= '0;
    end else begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  assign idle_tick = idle_count_q == '1;

  // issue: one confirmed stream a cycle, round robin
  logic       [   Streams-1:0] issue_request;
  logic       [   Streams-1:0] issue_grant;
  line_addr_t [   Streams-1:0] stream_advance;
  logic                        issue_take;
  line_addr_t                  issue_line;
  logic       [PortIndexW-1:0] issue_port;
  logic       [ DistanceW-1:0] issue_position;

  for (genvar stream = 0; stream < Streams; stream++) begin : g_issue_request
    // a stream being trained this cycle waits, so its pointer moves once
    assign issue_request[stream] = ctrl_pf_enable_i && state_q[stream].valid &&
        state_q[stream].conf != '0 && state_q[stream].issued < ctrl_pf_distance_i &&
        !(t2_valid_q && t2_hit_q && t2_stream_q == StreamW'(stream));
    assign stream_advance[stream] = data_q[stream].next +
        line_addr_t'(signed'(data_q[stream].stride));
  end

  alq_arb_rr #(
      .N(Streams)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(issue_request),
      .grant_o  (issue_grant),
      .accept_i (1'b1)
  );

  always_comb begin
    issue_line = '0;
    issue_port = '0;
    issue_position = '0;
    for (int stream = 0; stream < Streams; stream++) begin
      if (issue_grant[stream]) begin
        issue_line = data_q[stream].next;
        issue_port = data_q[stream].port;
        issue_position = state_q[stream].issued;
      end
    end
  end

  assign issue_take = issue_grant != '0;

  // prefetches ahead of each stream
  logic [Streams-1:0][DistanceW-1:0] ahead_count;

  for (genvar stream = 0; stream < Streams; stream++) begin : g_ahead
    assign ahead_count[stream] = state_q[stream].issued;
  end

  // stream table, training ahead of issue
  for (genvar stream = 0; stream < Streams; stream++) begin : g_stream
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[stream].valid  <= 1'b0;
        state_q[stream].conf   <= '0;
        state_q[stream].issued <= '0;
        state_q[stream].recent <= 1'b0;
        state_q[stream].idle   <= 1'b0;
      end else if (t2_write[stream]) begin
        state_q[stream].valid  <= 1'b1;
        state_q[stream].recent <= 1'b1;
        state_q[stream].idle   <= 1'b0;
        if (!t2_hit) begin
          state_q[stream].conf   <= '0;
          state_q[stream].issued <= '0;
        end else if (t2_confirm_q) begin
          state_q[stream].conf <= (state_q[stream].conf == '1) ? state_q[stream].conf :
              state_q[stream].conf + 1'b1;
          state_q[stream].issued <= (state_q[stream].issued == '0) ? '0 :
              state_q[stream].issued - 1'b1;
        end else begin
          state_q[stream].conf   <= '0;
          state_q[stream].issued <= '0;
        end
      end else if (issue_grant[stream] || idle_tick) begin
        if (issue_grant[stream]) begin
          state_q[stream].issued <= state_q[stream].issued + 1'b1;
        end
        if (idle_tick) begin
          state_q[stream].idle   <= !state_q[stream].recent;
          state_q[stream].recent <= 1'b0;
        end
      end
    end

    // the prefetch pointer restarts one stride past a sample that it no longer leads
    always_ff @(posedge clk_i) begin
      if (t2_write[stream]) begin
        data_q[stream].port   <= t2_port_q;
        data_q[stream].last   <= t2_line_q;
        data_q[stream].stride <= t2_hit ? t2_stride_q : '0;
        if (!t2_hit || !t2_confirm_q || state_q[stream].issued == '0) begin
          data_q[stream].next <= t2_next;
        end
      end else if (issue_grant[stream]) begin
        data_q[stream].next <= stream_advance[stream];
      end
    end
  end

  // i1: the chosen line goes to its bank and pipe, unless that bank is over the
  // threshold or its head is still taken
  logic                        i1_valid_q;
  line_addr_t                  i1_line_q;
  logic       [PortIndexW-1:0] i1_port_q;
  logic       [   Streams-1:0] i1_grant_q;
  logic       [ DistanceW-1:0] i1_position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i1_valid_q <= 1'b0;
    end else begin
      i1_valid_q <= issue_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_take) begin
      i1_line_q     <= issue_line;
      i1_port_q     <= issue_port;
      i1_grant_q    <= issue_grant;
      i1_position_q <= issue_position;
    end
  end

  logic [NumBanks-1:0] below_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        below_q[bank] <= FreeCountW'(Trackers) - bank_pf_free_i[bank] < ctrl_pf_threshold_i;
      end
    end
  end

  logic      [   BankW-1:0]               i1_bank;
  logic                                   i1_pipe;
  logic                                   i1_load;
  logic                                   i1_drop;
  bank_req_t                              i1_req;

  logic      [NumBanks-1:0][NumPipes-1:0] head_valid_q;
  bank_req_t [NumBanks-1:0][NumPipes-1:0] head_q;

  assign i1_bank = bank_of(i1_line_q);
  assign i1_pipe = i1_line_q[2];
  assign i1_load = i1_valid_q && ctrl_pf_enable_i && below_q[i1_bank] &&
      (!head_valid_q[i1_bank][i1_pipe] || bank_pf_req_pop_i[i1_bank][i1_pipe]);
  assign i1_drop = i1_valid_q && !i1_load;

  always_comb begin
    i1_req = '0;
    i1_req.opcode = OpPrefetch;
    i1_req.src = SrcPrefetch;
    i1_req.line = i1_line_q;
    i1_req.mask_index = PortW'(i1_port_q);
    i1_req.age = age_i;
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
      logic load;

      assign load = i1_load && i1_bank == BankW'(bank) && i1_pipe == 1'(pipe);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          head_valid_q[bank][pipe] <= 1'b0;
        end else if (load || bank_pf_req_pop_i[bank][pipe]) begin
          head_valid_q[bank][pipe] <= load;
        end
      end

      always_ff @(posedge clk_i) begin
        if (load) begin
          head_q[bank][pipe] <= i1_req;
        end
      end
    end
  end

  assign pf_bank_req_valid_o = head_valid_q;
  assign pf_bank_req_o = head_q;

  // One flag per prefetch ahead of each stream, oldest in bit 0, set when the line was
  // placed. A confirming request consumes the oldest flag, so it counts as used only when
  // its own line was placed. A request that meets its prefetch still in i1 is not counted.
  for (genvar stream = 0; stream < Streams; stream++) begin : g_placed
    logic                 consumed;
    logic                 restarted;
    logic                 placeable;
    logic [DistanceW-1:0] position;
    logic [   AheadW-1:0] kept;
    logic [   AheadW-1:0] kept_placed;

    assign consumed = t2_write[stream] && t2_hit && t2_confirm_q;
    assign restarted = t2_write[stream] && !(t2_hit && t2_confirm_q);
    assign placeable = i1_grant_q[stream] && !restarted && !(consumed && i1_position_q == '0);
    assign position = i1_position_q - DistanceW'(consumed);
    assign kept = consumed ? (placed_q[stream] >> 1) : placed_q[stream];
    assign kept_placed = placeable ? (kept | (AheadW'(1) << position)) : kept;

    // Both next values are ready before the load, which depends on a bank's late pop, so the
    // load only picks between them.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        placed_q[stream] <= '0;
      end else if (t2_write[stream] || (i1_load && placeable)) begin
        if (restarted) begin
          placed_q[stream] <= '0;
        end else begin
          placed_q[stream] <= i1_load ? kept_placed : kept;
        end
      end
    end
  end

  // events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_ctrl_issued_o  <= 1'b0;
      pf_ctrl_dropped_o <= 1'b0;
      pf_ctrl_used_o    <= 1'b0;
    end else begin
      pf_ctrl_issued_o  <= i1_load;
      pf_ctrl_dropped_o <= i1_drop;
      pf_ctrl_used_o    <= t2_used;
    end
  end

endmodule
