module alq_slot_store_chk
  import alq_pkg::*;
  import alq_data_pkg::*;
#(
    parameter int unsigned Trackers = NumTrackers
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumPipes-1:0] clear_valid_i,
    input logic [NumPipes-1:0][EntryW-1:0] clear_entry_i,
    input logic mem_valid_i,
    input logic write_valid,
    input slot_src_e write_src,
    input logic [EntryW-1:0] write_entry,
    input logic write_beat,
    input logic rdata_valid,
    input logic read_i,
    input logic [EntryW-1:0] read_entry_i,
    input logic [2:0] event_valid_o,
    input slot_src_e event_src,
    input logic [EntryW-1:0] event_entry
);

  logic checking;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(checking)
  );

  localparam int unsigned NumSources = 4;

  logic [Trackers-1:0][NumSources-1:0][BeatsPerLine-1:0] shadow_q;
  logic [Trackers-1:0][NumSources-1:0][BeatsPerLine-1:0] shadow_next;
  logic event_valid;

  assign event_valid = (event_valid_o != '0);

  // beats written per entry and source since the last event or clear
  always_comb begin
    shadow_next = shadow_q;
    if (write_valid && (32'(write_entry) < Trackers)) begin
      shadow_next[write_entry][write_src][write_beat] = 1'b1;
    end
    if (event_valid) begin
      shadow_next[event_entry][event_src] = '0;
    end
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      if (clear_valid_i[pipe]) begin
        shadow_next[clear_entry_i[pipe]] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else begin
      shadow_q <= shadow_next;
    end
  end

  no_event_without_both_beats :
  assert property (@(posedge clk_i) disable iff (!checking)
      event_valid |-> shadow_q[event_entry][event_src] == '1);

  one_event_a_cycle :
  assert property (@(posedge clk_i) disable iff (!checking) $onehot0(event_valid_o));

  memory_data_always_written :
  assert property (@(posedge clk_i) disable iff (!checking)
      mem_valid_i |-> write_valid && (write_src == SlotMemFill));

  entries_in_range :
  assert property (@(posedge clk_i) disable iff (!checking)
      (!read_i || (32'(read_entry_i) < Trackers)) && (!write_valid || (32'(write_entry) < Trackers)));

  slot_read_returns :
  assert property (@(posedge clk_i) disable iff (!checking) read_i |-> ##3 rdata_valid);

endmodule

bind alq_slot_store alq_slot_store_chk #(
    .Trackers(Trackers)
) u_alq_slot_store_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_valid_i(clear_valid_i),
    .clear_entry_i(clear_entry_i),
    .mem_valid_i(mem_valid_i),
    .write_valid(write_valid && !commit_write),
    .write_src(write_beat.src),
    .write_entry(write_beat.entry),
    .write_beat(write_beat.beat),
    .rdata_valid(rdata_valid),
    .read_i(read_i),
    .read_entry_i(read_entry_i),
    .event_valid_o(event_valid_o),
    .event_src(event_q.src),
    .event_entry(event_q.entry)
);
