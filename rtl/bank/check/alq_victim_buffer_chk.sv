module alq_victim_buffer_chk
  import alq_pkg::*;
  import alq_data_pkg::*;
#(
    parameter  int unsigned Victims = NumVictims,
    localparam int unsigned IndexW  = $clog2(Victims)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumPipes-1:0] alloc_valid_i,
    input vb_alloc_t [NumPipes-1:0] alloc_i,
    input logic [NumPipes-1:0] refill_valid_i,
    input vb_refill_t [NumPipes-1:0] refill_i,
    input logic [NumPipes-1:0] free_valid_o,
    input logic [NumPipes-1:0][3:0] free_index_o,
    input logic [Victims-1:0] valid_q,
    input logic [Victims-1:0] done_q,
    input logic [Victims-1:0] in_flight_q,
    input logic [Victims-1:0] matchable_o,
    input line_addr_t [Victims-1:0] line_q,
    input logic free_any,
    input logic [IndexW-1:0] free_index,
    input logic freed_o,
    input logic copy_push,
    input logic copy_push_ready,
    input logic aw_push,
    input logic aw_push_ready,
    input logic w_push,
    input logic w_push_ready,
    input logic rdata_valid,
    input logic read_out_valid,
    input logic read_out_io,
    input logic mem_wr_valid_o,
    input logic mem_wr_ready_i,
    input mem_wr_req_t mem_wr_o,
    input logic mem_wdat_valid_o,
    input logic mem_wdat_ready_i,
    input mem_wr_dat_t mem_wdat_o
);

  logic checking;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(checking)
  );

  // allocation and release of entries
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    alloc_only_free_entry :
    assert property (@(posedge clk_i) disable iff (!checking)
        alloc_valid_i[pipe] |-> !valid_q[alloc_i[pipe].victim[IndexW-1:0]]);

    refill_only_matchable_entry :
    assert property (@(posedge clk_i) disable iff (!checking)
        refill_valid_i[pipe] |-> valid_q[refill_i[pipe].victim[IndexW-1:0]]);

    offered_entry_is_free :
    assert property (@(posedge clk_i) disable iff (!checking)
        free_valid_o[pipe] |-> !valid_q[free_index_o[pipe][IndexW-1:0]]);
  end

  pipes_allocate_distinct_entries :
  assert property (@(posedge clk_i) disable iff (!checking)
      alloc_valid_i == '1 |-> alloc_i[0].victim != alloc_i[1].victim);

  offers_are_distinct :
  assert property (@(posedge clk_i) disable iff (!checking)
      free_valid_o == '1 |-> free_index_o[0] != free_index_o[1]);

  // an entry is freed once, after it finished
  freed_entry_was_finished :
  assert property (@(posedge clk_i) disable iff (!checking)
      free_any |-> valid_q[free_index] && done_q[free_index]);

  freed_exactly_once :
  assert property (@(posedge clk_i) disable iff (!checking) free_any |=> !valid_q[$past(
      free_index
  )] && freed_o);

  // an entry in flight has sent its write and keeps its rows
  for (genvar victim = 0; victim < Victims; victim++) begin : g_in_flight
    in_flight_entry_is_written :
    assert property (@(posedge clk_i) disable iff (!checking)
        in_flight_q[victim] |-> valid_q[victim] && done_q[victim]);
  end

  in_flight_entry_not_freed :
  assert property (@(posedge clk_i) disable iff (!checking) free_any |-> !in_flight_q[free_index]);

  no_freed_pulse_without_free :
  assert property (@(posedge clk_i) disable iff (!checking) !free_any |=> !freed_o);

  // at most one entry may be matched for a line
  for (genvar first = 0; first < Victims; first++) begin : g_first
    for (genvar second = first + 1; second < Victims; second++) begin : g_second
      one_matchable_entry_per_line :
      assert property (@(posedge clk_i) disable iff (!checking)
          !(matchable_o[first] && matchable_o[second] && (line_q[first] == line_q[second])));
    end
  end

  // buffers were reserved before their reads started
  copy_push_has_room :
  assert property (@(posedge clk_i) disable iff (!checking) copy_push |-> copy_push_ready);

  aw_push_has_room :
  assert property (@(posedge clk_i) disable iff (!checking) aw_push |-> aw_push_ready);

  w_push_has_room :
  assert property (@(posedge clk_i) disable iff (!checking) w_push |-> w_push_ready);

  // an i/o write's beats come from the slot store
  victim_read_returns :
  assert property (@(posedge clk_i) disable iff (!checking)
      read_out_valid && !read_out_io |-> rdata_valid);

  // memory write handshakes
  aw_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!checking)
      mem_wr_valid_o && !mem_wr_ready_i |=> mem_wr_valid_o && $stable(
      mem_wr_o
  ));

  w_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!checking)
      mem_wdat_valid_o && !mem_wdat_ready_i |=> mem_wdat_valid_o && $stable(
      mem_wdat_o
  ));

  logic w_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_second_q <= 1'b0;
    end else if (mem_wdat_valid_o && mem_wdat_ready_i) begin
      w_second_q <= !mem_wdat_o.beat;
    end
  end

  w_beats_in_order :
  assert property (@(posedge clk_i) disable iff (!checking)
      mem_wdat_valid_o |-> mem_wdat_o.beat == w_second_q);

endmodule

bind alq_victim_buffer alq_victim_buffer_chk #(
    .Victims(Victims)
) u_alq_victim_buffer_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .alloc_valid_i(alloc_valid_i),
    .alloc_i(alloc_i),
    .refill_valid_i(refill_valid_i),
    .refill_i(refill_i),
    .free_valid_o(free_valid_o),
    .free_index_o(free_index_o),
    .valid_q(valid_q),
    .done_q(done_q),
    .in_flight_q(in_flight_q),
    .matchable_o(matchable_o),
    .line_q(line_q),
    .free_any(free_any),
    .free_index(free_index),
    .freed_o(freed_o),
    .copy_push(copy_push),
    .copy_push_ready(copy_push_ready),
    .aw_push(aw_push),
    .aw_push_ready(aw_push_ready),
    .w_push(w_push),
    .w_push_ready(w_push_ready),
    .rdata_valid(rdata_valid),
    .read_out_valid(read_out_valid),
    .read_out_io(read_out.io),
    .mem_wr_valid_o(mem_wr_valid_o),
    .mem_wr_ready_i(mem_wr_ready_i),
    .mem_wr_o(mem_wr_o),
    .mem_wdat_valid_o(mem_wdat_valid_o),
    .mem_wdat_ready_i(mem_wdat_ready_i),
    .mem_wdat_o(mem_wdat_o)
);
