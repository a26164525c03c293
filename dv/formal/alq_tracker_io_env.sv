module alq_tracker_io_env
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Trackers = NumTrackers,
    localparam int unsigned IndexW = (Trackers > 1) ? $clog2(Trackers) : 1
) (
    input logic rst_ni,
    input trk_phase_e [Trackers-1:0] phase_i,
    input logic [Trackers-1:0] reenter_i,
    input logic [Trackers-1:0] io_mem_q,
    input logic [Trackers-1:0] io_ready_q,
    input logic io_offer_valid_q,
    input logic [EntryW-1:0] io_offer_entry_q
);

  // induction helpers: memory writes and offers belong to waiting i/o writes
  always_comb begin
    if (rst_ni) begin
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (io_mem_q[entry] || io_ready_q[entry]) begin
          assert (phase_i[entry] == PhaseWbData && !reenter_i[entry]);
        end
      end
      if (io_offer_valid_q) begin
        assert (32'(io_offer_entry_q) < Trackers);
        assert (phase_i[io_offer_entry_q[IndexW-1:0]] == PhaseWbData);
      end
    end
  end

endmodule

bind alq_tracker_io alq_tracker_io_env #(
    .Trackers(Trackers)
) u_alq_tracker_io_env (
    .rst_ni          (rst_ni),
    .phase_i         (phase_i),
    .reenter_i       (reenter_i),
    .io_mem_q        (io_mem_q),
    .io_ready_q      (io_ready_q),
    .io_offer_valid_q(io_offer_valid_q),
    .io_offer_entry_q(io_offer_entry_q)
);
