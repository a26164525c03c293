module alq_tracker_bypass
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Trackers = NumTrackers
) (
    input trk_cmd_t [NumPipes-1:0] pipe_trk_cmd_i,
    input trk_phase_e [Trackers-1:0] phase_i,
    input logic [Trackers-1:0] head_i,
    input bank_op_e [Trackers-1:0] opcode_i,
    input line_addr_t [Trackers-1:0] line_i,
    input logic [Trackers-1:0][EntryW-1:0] prev_i,
    input logic [Trackers-1:0] has_next_i,

    output logic [NumPipes-1:0][Trackers-1:0] bypass_hit_o,
    output logic [NumPipes-1:0] bypass_any_o,
    output logic [NumPipes-1:0][EntryW-1:0] bypass_entry_o,
    output logic [NumPipes-1:0][EntryW-1:0] bypass_prev_o,
    output logic [NumPipes-1:0] bypass_has_next_o,
    output logic [NumPipes-1:0] trk_pipe_bypass_tail_valid_o,
    output logic [NumPipes-1:0][EntryW-1:0] trk_pipe_bypass_tail_o
);

  logic [NumPipes-1:0] bypass_request;
  logic [NumPipes-1:0][Trackers-1:0] bypass_match;

  // bypass search, at most one i/o write per line is in the bank
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_bypass
    assign bypass_request[pipe] = pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].repost
        && pipe_trk_cmd_i[pipe].io_bypass;

    // the command's line comes straight from its p3 register, so the search runs early and the
    // late request only gates its result
    always_comb begin
      bypass_entry_o[pipe] = '0;
      bypass_prev_o[pipe] = '0;
      bypass_has_next_o[pipe] = 1'b0;
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        bypass_match[pipe][entry] = phase_i[entry] == PhaseChained && !head_i[entry]
            && opcode_i[entry] == OpIoWrite && line_i[entry] == pipe_trk_cmd_i[pipe].line;
        if (bypass_match[pipe][entry]) begin
          bypass_entry_o[pipe] = bypass_entry_o[pipe] | EntryW'(entry);
          bypass_prev_o[pipe] = bypass_prev_o[pipe] | prev_i[entry];
          bypass_has_next_o[pipe] = bypass_has_next_o[pipe] | has_next_i[entry];
        end
      end
    end

    assign bypass_hit_o[pipe] = bypass_request[pipe] ? bypass_match[pipe] : '0;
    assign bypass_any_o[pipe] = bypass_request[pipe] && bypass_match[pipe] != '0;

    // the write's predecessor becomes the tail when the write was the tail
    assign trk_pipe_bypass_tail_valid_o[pipe] = bypass_any_o[pipe] && !bypass_has_next_o[pipe];
    assign trk_pipe_bypass_tail_o[pipe] = bypass_prev_o[pipe];
  end

endmodule
