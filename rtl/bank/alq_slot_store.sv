module alq_slot_store
  import alq_pkg::*;
  import alq_data_pkg::*;
#(
    parameter int unsigned Trackers = NumTrackers
) (
    input logic clk_i,
    input logic rst_ni,

    // the tracker allocates an entry
    input logic [NumPipes-1:0] clear_valid_i,
    input logic [NumPipes-1:0][EntryW-1:0] clear_entry_i,

    // writers, memory first and never stalled
    input logic mem_valid_i,
    input mem_rd_dat_t mem_i,
    input logic [NumPipes-1:0] fill_valid_i,
    input slot_beat_t [NumPipes-1:0] fill_i,
    output logic [NumPipes-1:0] fill_ready_o,
    input logic copy_valid_i,
    input slot_beat_t copy_i,
    output logic copy_ready_o,
    input logic srsp_valid_i,
    input slot_beat_t srsp_i,
    output logic srsp_ready_o,

    // i/o write commits, merged over the slot under their strobes
    input logic commit_valid_i,
    input io_commit_t commit_i,
    output logic commit_ready_o,
    output logic commit_done_valid_o,
    output logic [EntryW-1:0] commit_done_entry_o,

    // read port for the sub-bank commands
    input logic read_i,
    input logic [EntryW-1:0] read_entry_i,
    input logic read_beat_i,
    output stored_beat_t rdata_o,

    // both beats of one source written
    output logic [2:0] event_valid_o,
    output slot_event_t [2:0] event_o
);

  localparam int unsigned Rows = Trackers * BeatsPerLine;
  localparam int unsigned AddrW = $clog2(Rows);
  localparam int unsigned TrackerW = $clog2(Trackers);
  localparam int unsigned BeatBytes = BeatW / 8;
  localparam int unsigned WordBytes = WordW / 8;
  localparam int unsigned NumSources = 4;
  localparam int unsigned NumLocal = NumPipes + 1;

  logic [Trackers-1:0][LineBytes-1:0] mask_q;
  logic [Trackers-1:0][NumSources-1:0][BeatsPerLine-1:0] seen_q;
  logic [Trackers-1:0][NumSources-1:0] poisoned_q;
  logic [Trackers-1:0] error_q;

  logic [NumLocal-1:0] local_valid;
  slot_beat_t [NumLocal-1:0] local_beat;
  logic [NumLocal-1:0] local_grant;
  logic local_any;

  logic write_valid;
  slot_beat_t write_beat;
  logic write_error;
  logic [BeatBytes-1:0] filled;
  stored_beat_t write_mask;
  logic [$clog2(NumSources)-1:0] write_src;
  logic [EntryW-1:0] write_entry;
  logic [TrackerW-1:0] write_index;
  logic complete;

  logic rdata_valid;
  logic event_valid_q;
  slot_event_t event_q;

  // commits
  logic commit_write;
  stored_beat_t commit_mask;
  logic commit_done_q;
  logic [EntryW-1:0] commit_entry_q;

  // write port arbitration
  assign local_valid = {copy_valid_i, fill_valid_i};
  assign local_beat  = {copy_i, fill_i};
  assign local_any   = (local_valid != '0);

  alq_arb_rr #(
      .N(NumLocal)
  ) u_arbiter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(local_valid),
      .grant_o(local_grant),
      .accept_i(!mem_valid_i && !commit_valid_i)
  );

  // commits go right after memory data, so a ready write never waits behind fills
  assign commit_ready_o = !mem_valid_i;
  assign commit_write   = commit_valid_i && !mem_valid_i;
  assign fill_ready_o   = (mem_valid_i || commit_valid_i) ? '0 : local_grant[NumPipes-1:0];
  assign copy_ready_o   = !mem_valid_i && !commit_valid_i && local_grant[NumPipes];
  assign srsp_ready_o   = !mem_valid_i && !commit_valid_i && !local_any;

  always_comb begin
    write_beat  = srsp_i;
    write_error = 1'b0;
    if (mem_valid_i) begin
      write_beat.src = SlotMemFill;
      write_beat.entry = mem_i.entry;
      write_beat.beat = mem_i.beat;
      write_beat.poison = mem_i.poison;
      write_beat.data = mem_i.data;
      write_error = mem_i.error;
    end else if (commit_valid_i) begin
      write_beat.src = SlotSrspData;
      write_beat.entry = commit_i.entry;
      write_beat.beat = commit_i.beat;
      write_beat.poison = '0;
      write_beat.data = commit_i.data;
    end else begin
      for (int unsigned index = 0; index < NumLocal; index++) begin
        if (local_grant[index]) begin
          write_beat = local_beat[index];
        end
      end
    end
  end

  assign write_valid = mem_valid_i || commit_valid_i || local_any || srsp_valid_i;
  assign write_src = write_beat.src;
  assign write_entry = write_beat.entry;
  assign write_index = write_entry[TrackerW-1:0];

  // only bytes that are still empty are written, so data already in the slot is newer
  assign filled = mask_q[write_index][write_beat.beat*BeatBytes+:BeatBytes];

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < BeatBytes; byte_index++) begin
      write_mask.data[byte_index*8+:8] = {8{!filled[byte_index]}};
    end
    for (int unsigned word = 0; word < WordsPerBeat; word++) begin
      write_mask.poison[word] = (filled[word*WordBytes+:WordBytes] != '1)
          && (write_beat.poison[word] || (filled[word*WordBytes+:WordBytes] == '0));
    end
  end

  // strobed bytes replace the slot, and a word clears its poison only when fully written
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < BeatBytes; byte_index++) begin
      commit_mask.data[byte_index*8+:8] = {8{commit_i.strobe[byte_index]}};
    end
    for (int unsigned word = 0; word < WordsPerBeat; word++) begin
      commit_mask.poison[word] = (commit_i.strobe[word*WordBytes+:WordBytes] == '1);
    end
  end

  alq_rf_1r1w #(
      .DEPTH(Rows),
      .WIDTH($bits(stored_beat_t)),
      .WRITE_MASK(1'b1)
  ) u_rf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_i(read_i),
      .raddr_i(AddrW'({read_entry_i, read_beat_i})),
      .rvalid_o(rdata_valid),
      .rdata_o(rdata_o),
      .write_i(write_valid),
      .waddr_i(AddrW'({write_entry, write_beat.beat})),
      .wdata_i({write_beat.poison, write_beat.data}),
      .wmask_i(commit_write ? commit_mask : write_mask)
  );

  // per-entry state
  assign complete = write_valid && !commit_write && seen_q[write_index][write_src][!write_beat.beat];

  for (genvar entry = 0; entry < Trackers; entry++) begin : g_entry
    logic clear_hit;
    logic write_hit;

    assign clear_hit = ((clear_valid_i[0] && (clear_entry_i[0] == EntryW'(entry)))
        || (clear_valid_i[1] && (clear_entry_i[1] == EntryW'(entry))));
    assign write_hit = write_valid && !commit_write && (write_entry == EntryW'(entry));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q[entry] <= '0;
        seen_q[entry] <= '0;
        poisoned_q[entry] <= '0;
        error_q[entry] <= 1'b0;
      end else if (clear_hit || write_hit) begin
        if (clear_hit) begin
          mask_q[entry] <= '0;
          seen_q[entry] <= '0;
          poisoned_q[entry] <= '0;
          error_q[entry] <= 1'b0;
        end else begin
          mask_q[entry][write_beat.beat*BeatBytes+:BeatBytes] <= '1;
          seen_q[entry][write_src] <= complete ? '0 : (seen_q[entry][write_src] | (2'b1 << write_beat.beat));
          poisoned_q[entry][write_src] <= !complete
              && (poisoned_q[entry][write_src] || (write_beat.poison != '0));
          if (write_src == SlotMemFill) begin
            error_q[entry] <= !complete && (error_q[entry] || write_error);
          end
        end
      end
    end
  end

  // events, a cycle after the second write so that a read issued next sees it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= complete;
    end
  end

  always_ff @(posedge clk_i) begin
    if (complete) begin
      event_q.src <= write_beat.src;
      event_q.entry <= write_entry;
      event_q.error <= (write_src == SlotMemFill) && (error_q[write_index] || write_error);
      event_q.poisoned <= poisoned_q[write_index][write_src] || (write_beat.poison != '0);
    end
  end

  always_comb begin
    event_valid_o = '0;
    case (event_q.src)
      SlotMemFill: event_valid_o[0] = event_valid_q;
      SlotSrspData: event_valid_o[1] = event_valid_q;
      default: event_valid_o[2] = event_valid_q;
    endcase
  end

  assign event_o = {3{event_q}};

  // a commit is done a cycle after its second beat, so that a read issued next sees it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_done_q <= 1'b0;
    end else begin
      commit_done_q <= commit_write && commit_i.beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_write && commit_i.beat) begin
      commit_entry_q <= commit_i.entry;
    end
  end

  assign commit_done_valid_o = commit_done_q;
  assign commit_done_entry_o = commit_entry_q;

endmodule
