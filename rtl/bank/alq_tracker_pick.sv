module alq_tracker_pick
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Trackers = NumTrackers
) (
    input logic clk_i,
    input logic rst_ni,

    // entries waiting to re-enter and what they carry
    input logic [Trackers-1:0] eligible_i,
    input line_addr_t [Trackers-1:0] line_i,
    input op_kind_e [Trackers-1:0] kind_i,
    input bank_op_e [Trackers-1:0] opcode_i,
    input logic [Trackers-1:0][SrcW-1:0] src_i,
    input txn_t [Trackers-1:0] txn_i,
    input logic [Trackers-1:0][PortW-1:0] mask_index_i,
    input logic [Trackers-1:0] io_full_i,
    input logic [Trackers-1:0] way_valid_i,
    input logic [Trackers-1:0][WayW-1:0] way_i,
    input logic [Trackers-1:0] fill_error_i,
    input snp_result_t [Trackers-1:0] snp_trk_result_i,
    input port_vec_t [Trackers-1:0] snp_trk_targets_i,

    output logic [NumPipes-1:0][Trackers-1:0] pick_o,
    output logic [NumPipes-1:0] trk_pipe_valid_o,
    output pipe_op_t [NumPipes-1:0] trk_pipe_op_o,
    input logic [NumPipes-1:0] pipe_trk_take_i
);

  logic [NumPipes-1:0][EntryW-1:0] pick_entry;

  // re-entry pick_o per pipe
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pick
    logic [Trackers-1:0] request;

    always_comb begin
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        request[entry] = eligible_i[entry] && line_i[entry][2] == 1'(pipe);
      end
    end

    alq_arb_rr #(
        .N(Trackers)
    ) u_pick (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .request_i(request),
        .grant_o  (pick_o[pipe]),
        .accept_i (pipe_trk_take_i[pipe])
    );

    always_comb begin
      pick_entry[pipe] = '0;
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (pick_o[pipe][entry]) begin
          pick_entry[pipe] = pick_entry[pipe] | EntryW'(entry);
        end
      end
    end

    always_comb begin
      trk_pipe_op_o[pipe] = '0;
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (pick_o[pipe][entry]) begin
          trk_pipe_op_o[pipe].kind = kind_i[entry];
          trk_pipe_op_o[pipe].req.opcode = opcode_i[entry];
          trk_pipe_op_o[pipe].req.src = src_i[entry];
          trk_pipe_op_o[pipe].req.line = line_i[entry];
          trk_pipe_op_o[pipe].req.txn = txn_i[entry];
          trk_pipe_op_o[pipe].req.mask_index = mask_index_i[entry];
          trk_pipe_op_o[pipe].req.io_full = io_full_i[entry];
          trk_pipe_op_o[pipe].way_valid = way_valid_i[entry];
          trk_pipe_op_o[pipe].way = way_i[entry];
          trk_pipe_op_o[pipe].fill_error = fill_error_i[entry];
          trk_pipe_op_o[pipe].snoop_data = snp_trk_result_i[entry].data;
          trk_pipe_op_o[pipe].snoop_dirty = snp_trk_result_i[entry].dirty;
          trk_pipe_op_o[pipe].snoop_keep = snp_trk_result_i[entry].keep;
          trk_pipe_op_o[pipe].snoop_targets = snp_trk_targets_i[entry];
        end
      end
      trk_pipe_op_o[pipe].entry = pick_entry[pipe];
    end

    assign trk_pipe_valid_o[pipe] = request != '0;
  end

endmodule
