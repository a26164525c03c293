module alq_bank_lookup
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Sets = NumSets,
    parameter int unsigned Ways = NumWays,
    parameter int unsigned Trackers = NumTrackers,
    parameter int unsigned Victims = NumVictims,
    parameter logic [BankW-1:0] BankId = '0,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned RowBits = (SetBits > 1) ? SetBits - 1 : 1,
    localparam int unsigned WayBits = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned TagW = LineW - 2 - SetBits,
    localparam int unsigned PlruW = Ways - 1,
    localparam int unsigned StateRowW = PlruW + Ways * $bits(dir_entry_t)
) (
    input logic clk_i,
    input logic rst_ni,

    // operations at P1, P2 and P3
    input logic p1_valid_i,
    input line_addr_t p1_line_i,
    input logic p2_valid_i,
    input pipe_op_t p2_op_i,
    input logic p3_valid_i,
    input pipe_op_t p3_op_i,
    output line_addr_t p2_line_o,

    // array rows at P2
    input logic [Ways-1:0][TagW-1:0] tag_row_i,
    input logic [StateRowW-1:0] state_row_i,

    // writes of P3, and the way held by the operation that left P3
    input logic row_write_i,
    input logic [StateRowW-1:0] row_write_data_i,
    input logic tag_write_i,
    input logic ahead_hold_valid_i,
    input logic [RowBits-1:0] ahead_hold_row_i,
    input logic [WayBits-1:0] ahead_hold_way_i,

    // tracker view
    input line_addr_t [Trackers-1:0] trk_line_i,
    input logic [Trackers-1:0] trk_tail_i,
    input logic [Trackers-1:0] trk_vlock_i,
    input line_addr_t [Trackers-1:0] trk_vline_i,
    input logic [Trackers-1:0] trk_hold_i,
    input logic [Trackers-1:0][WayW-1:0] trk_way_i,
    input logic [Trackers-1:0] trk_release_next_i,

    // victim buffer view
    input logic [Victims-1:0] data_pipe_vb_valid_i,
    input logic [Victims-1:0] data_pipe_vb_matchable_i,
    input line_addr_t [Victims-1:0] data_pipe_vb_line_i,

    input way_mask_t [Ports-1:0] ctrl_bank_port_mask_i,
    input way_mask_t [NumIoClasses-1:0] ctrl_bank_io_mask_i,

    // lookup results, registered for P3
    output logic [Ways-1:0][TagW-1:0] p3_tag_row_o,
    output logic [StateRowW-1:0] p3_row_o,
    output logic p3_set_conflict_o,
    output logic [Ways-1:0] p3_tag_match_o,
    output logic p3_victim_valid_o,
    output logic p3_victim_ahead_o,
    output logic [WayBits-1:0] p3_victim_way_o,
    output logic [Trackers-1:0] p3_tail_match_o,
    output logic p3_tail_release_o,
    output logic [EntryW-1:0] p3_tail_entry_o,
    output logic p3_vlock_o,
    output logic p3_vb_refill_o,
    output logic [3:0] p3_vb_refill_idx_o,
    output logic p3_vb_drain_o,
    output logic p3_same_line_o,
    output logic p3_behind_maint_o
);

  // State rows written at P3 reach reads issued four or more cycles later, and a tag
  // write lands in the same window. P2 merges the write leaving P3 with the three kept.
  localparam int unsigned HistDepth = 3;

  typedef struct packed {
    logic [PlruW-1:0] plru;
    dir_entry_t [Ways-1:0] dir;
  } state_row_t;

  typedef struct packed {
    logic valid;
    logic [RowBits-1:0] row;
    state_row_t data;
  } state_hist_t;

  typedef struct packed {
    logic valid;
    logic [RowBits-1:0] row;
  } alloc_hist_t;

  typedef line_fields#(SetBits) fields;

  state_row_t state_row;
  state_row_t write_row;
  state_hist_t [HistDepth-1:0] state_hist_q;
  alloc_hist_t [HistDepth-1:0] alloc_hist_q;

  // P1
  logic [Ways-1:0] p1_busy;
  logic [Ways-1:0] p2_busy_q;

  // P2
  logic p2_by_way;
  line_addr_t p2_line;
  logic [Ways-1:0] p2_tag_match;
  logic [Ways-1:0] p2_valid_ways;
  logic [Ways-1:0] p2_allowed;
  logic [Ways-1:0] p2_ahead_ways;
  logic [Ways-1:0] p2_victim_onehot;
  logic [WayBits-1:0] p2_victim_way;
  logic p2_victim_none;
  logic [PlruW-1:0] p2_plru_unused;
  logic [RowBits-1:0] p2_row_index;
  logic [RowBits-1:0] p3_row_index;
  logic p2_row_ahead;
  state_row_t p2_row;
  logic p2_set_conflict;
  logic [Trackers-1:0] p2_tail_match;
  logic [Trackers-1:0] p2_vlock_match;
  logic [EntryW-1:0] p2_tail_entry;
  logic [Victims-1:0] p2_vb_refill_match;
  logic [Victims-1:0] p2_vb_drain_match;
  logic [3:0] p2_vb_refill_idx;
  way_mask_t p2_mask;

  // P3 registers
  logic [Ways-1:0][TagW-1:0] p3_tag_row_q;
  state_row_t p3_row_q;
  logic p3_set_conflict_q;
  logic [Ways-1:0] p3_tag_match_q;
  logic p3_victim_valid_q;
  logic p3_victim_ahead_q;
  logic [WayBits-1:0] p3_victim_way_q;
  logic [Trackers-1:0] p3_tail_match_q;
  logic p3_tail_release_q;
  logic [EntryW-1:0] p3_tail_entry_q;
  logic p3_vlock_q;
  logic p3_vb_refill_q;
  logic [3:0] p3_vb_refill_idx_q;
  logic p3_vb_drain_q;
  logic p3_same_line_q;
  logic p3_behind_maint_q;

  assign state_row = state_row_i;
  assign write_row = row_write_data_i;
  assign p2_line_o = p2_line;

  // P1: ways held by tracker entries of this set
  always_comb begin
    p1_busy = '0;
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      if (trk_hold_i[entry] && fields::set_of(trk_line_i[entry]) == fields::set_of(p1_line_i)) begin
        p1_busy[trk_way_i[entry][WayBits-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_i) begin
      p2_busy_q <= p1_busy;
    end
  end

  // P2: an operation by set and way takes its line from the way's tag
  assign p2_by_way = p2_op_i.kind == KindRequest && p2_op_i.req.src == SrcMaint
      && p2_op_i.way_valid;
  assign p2_line = p2_by_way ? line_of(
      {tag_row_i[p2_op_i.way[WayBits-1:0]], fields::set_of(p2_op_i.req.line)}, BankId
  ) : p2_op_i.req.line;


  // P2: tag compare
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      p2_tag_match[way]  = (tag_row_i[way] == fields::tag_of(p2_line));
      p2_valid_ways[way] = state_row.dir[way].valid;
    end
  end

  // P2: victim choice, excluding ways held by the operations ahead
  always_comb begin
    p2_mask = ctrl_bank_io_mask_i[0];
    if (p2_op_i.req.src < SrcW'(Ports)) begin
      p2_mask = ctrl_bank_port_mask_i[p2_op_i.req.src[PortW-1:0]];
    end else if (p2_op_i.req.src == SrcIo) begin
      p2_mask = ctrl_bank_io_mask_i[p2_op_i.req.mask_index[IoClassW-1:0]];
    end else if (p2_op_i.req.src == SrcPrefetch && 32'(p2_op_i.req.mask_index) < Ports) begin
      p2_mask = ctrl_bank_port_mask_i[p2_op_i.req.mask_index];
    end
  end

  assign p2_row_index = fields::row_of(p2_op_i.req.line);
  assign p3_row_index = fields::row_of(p3_op_i.req.line);
  assign p2_row_ahead = p3_valid_i && p3_row_index == p2_row_index;

  // The victim way chosen for the operation in P3 is not excluded. Only a miss takes it, and its
  // tag write replays this operation with ReplaySetAlloc. Excluding it also when the operation in
  // P3 hits or is replayed made a miss evict a line while its set had a free way.
  always_comb begin
    p2_ahead_ways = '0;
    if (p2_row_ahead) begin
      p2_ahead_ways = p3_tag_match_q;
      if (p3_op_i.way_valid) begin
        p2_ahead_ways[p3_op_i.way[WayBits-1:0]] = 1'b1;
      end
    end
    if (ahead_hold_valid_i && ahead_hold_row_i == p2_row_index) begin
      p2_ahead_ways[ahead_hold_way_i] = 1'b1;
    end
  end

  assign p2_allowed = p2_mask[Ways-1:0] & ~p2_busy_q & ~p2_ahead_ways;

  alq_plru #(
      .WAYS(Ways)
  ) u_victim (
      .state_i     (state_row.plru),
      .valid_i     (p2_valid_ways),
      .mask_i      (p2_allowed),
      .victim_o    (p2_victim_onehot),
      .victim_way_o(p2_victim_way),
      .none_o      (p2_victim_none),
      .touch_way_i ('0),
      .state_o     (p2_plru_unused)
  );

  // P2: line against tracker entries and victim buffer
  always_comb begin
    p2_tail_entry = '0;
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      p2_tail_match[entry]  = trk_tail_i[entry] && trk_line_i[entry] == p2_line;
      p2_vlock_match[entry] = trk_vlock_i[entry] && trk_vline_i[entry] == p2_line;
      if (p2_tail_match[entry]) begin
        p2_tail_entry = p2_tail_entry | EntryW'(entry);
      end
    end
  end

  always_comb begin
    p2_vb_refill_idx = '0;
    for (int unsigned victim = 0; victim < Victims; victim++) begin
      p2_vb_refill_match[victim] = data_pipe_vb_valid_i[victim] && data_pipe_vb_matchable_i[victim]
          && data_pipe_vb_line_i[victim] == p2_line;
      p2_vb_drain_match[victim] = data_pipe_vb_valid_i[victim] && !data_pipe_vb_matchable_i[victim]
          && data_pipe_vb_line_i[victim] == p2_line;
      if (p2_vb_refill_match[victim]) begin
        p2_vb_refill_idx = p2_vb_refill_idx | 4'(victim);
      end
    end
  end

  // P2: newest copy of the row, and whether a miss retagged a way of it
  always_comb begin
    p2_row = state_row;
    p2_set_conflict = 1'b0;
    for (int k = HistDepth - 1; k >= 0; k--) begin
      if (state_hist_q[k].valid && state_hist_q[k].row == p2_row_index) begin
        p2_row = state_hist_q[k].data;
      end
      if (alloc_hist_q[k].valid && alloc_hist_q[k].row == p2_row_index) begin
        p2_set_conflict = 1'b1;
      end
    end
    if (p2_row_ahead && row_write_i) begin
      p2_row = write_row;
    end
    if (p2_row_ahead && tag_write_i) begin
      p2_set_conflict = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_i) begin
      p3_tag_row_q <= tag_row_i;
      p3_row_q <= p2_row;
      p3_set_conflict_q <= p2_set_conflict;
      p3_tag_match_q <= p2_tag_match;
      p3_victim_valid_q <= !p2_victim_none && p2_victim_onehot != '0;
      p3_victim_ahead_q <= (p2_mask[Ways-1:0] & ~p2_busy_q) != '0;
      p3_victim_way_q <= p2_victim_way;
      p3_tail_match_q <= p2_tail_match;
      p3_tail_release_q <= (p2_tail_match & trk_release_next_i) != '0;
      p3_tail_entry_q <= p2_tail_entry;
      p3_vlock_q <= p2_vlock_match != '0;
      p3_vb_refill_q <= p2_vb_refill_match != '0;
      p3_vb_refill_idx_q <= p2_vb_refill_idx;
      p3_vb_drain_q <= p2_vb_drain_match != '0;
      p3_same_line_q <= p3_valid_i && p3_op_i.req.line == p2_line;
      p3_behind_maint_q <= p3_valid_i && p3_op_i.req.line == p2_line && p3_op_i.req.src == SrcMaint;
    end
  end

  // row writes and miss allocations of the last cycles, for the merge at P2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_hist_q <= '0;
      alloc_hist_q <= '0;
    end else begin
      state_hist_q[0].valid <= row_write_i;
      state_hist_q[0].row   <= p3_row_index;
      state_hist_q[0].data  <= write_row;
      alloc_hist_q[0].valid <= tag_write_i;
      alloc_hist_q[0].row   <= p3_row_index;
      for (int unsigned k = 1; k < HistDepth; k++) begin
        state_hist_q[k] <= state_hist_q[k-1];
        alloc_hist_q[k] <= alloc_hist_q[k-1];
      end
    end
  end

  assign p3_tag_row_o = p3_tag_row_q;
  assign p3_row_o = p3_row_q;
  assign p3_set_conflict_o = p3_set_conflict_q;
  assign p3_tag_match_o = p3_tag_match_q;
  assign p3_victim_valid_o = p3_victim_valid_q;
  assign p3_victim_ahead_o = p3_victim_ahead_q;
  assign p3_victim_way_o = p3_victim_way_q;
  assign p3_tail_match_o = p3_tail_match_q;
  assign p3_tail_release_o = p3_tail_release_q;
  assign p3_tail_entry_o = p3_tail_entry_q;
  assign p3_vlock_o = p3_vlock_q;
  assign p3_vb_refill_o = p3_vb_refill_q;
  assign p3_vb_refill_idx_o = p3_vb_refill_idx_q;
  assign p3_vb_drain_o = p3_vb_drain_q;
  assign p3_same_line_o = p3_same_line_q;
  assign p3_behind_maint_o = p3_behind_maint_q;

  logic unused;
  assign unused = ^{p2_plru_unused, ctrl_bank_io_mask_i, p2_mask, p2_op_i, p3_op_i};

endmodule
