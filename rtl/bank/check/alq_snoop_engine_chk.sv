module alq_snoop_engine_chk
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Trackers = NumTrackers,
    parameter int unsigned Victims = NumVictims
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumPipes-1:0] pipe_snp_valid_i,
    input snp_req_t [NumPipes-1:0] pipe_snp_i,
    input logic [Trackers-1:0] busy_q,
    input port_vec_t [Trackers-1:0] wait_q,
    input port_vec_t [Trackers-1:0] targets_q,
    input logic [Ports-1:0] bank_egr_snp_valid_o,
    input snp_msg_t bank_egr_snp_o,
    input logic [Ports-1:0] egr_bank_snp_ready_i,
    input logic cur_valid_q,
    input port_vec_t cur_send_q,
    input logic [$clog2(Trackers)-1:0] cur_q,
    input logic snp_trk_done_valid_o,
    input logic [EntryW-1:0] snp_trk_done_entry_o,

    // answers and the victim id map
    input logic [Ports-1:0] srsp_snp_valid_i,
    input srsp_event_t [Ports-1:0] srsp_snp_i,
    input logic [Trackers-1:0] back_invalidate_q,
    input logic [Trackers-1:0] victim_valid_q,
    input logic [Trackers-1:0][3:0] victim_q,
    input logic [Victims-1:0][EntryW-1:0] victim_entry_q,
    input port_vec_t [Victims-1:0] snp_srsp_victim_wait_o
);

  logic armed;
  logic idle;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  assign idle = !armed;

  logic [NumPipes-1:0] load_busy;
  logic [NumPipes-1:0] bad_targets;
  logic wait_outside_targets;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      load_busy[pipe] = pipe_snp_valid_i[pipe] &&
          busy_q[pipe_snp_i[pipe].entry[$clog2(Trackers)-1:0]];
      bad_targets[pipe] = pipe_snp_valid_i[pipe] && (pipe_snp_i[pipe].targets == '0
          || (32'(pipe_snp_i[pipe].targets) >> Ports) != 0);
    end
    wait_outside_targets = 1'b0;
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      if ((wait_q[entry] & ~targets_q[entry]) != '0) begin
        wait_outside_targets = 1'b1;
      end
    end
  end

  one_snoop_per_entry :
  assert property (@(posedge clk_i) disable iff (idle) load_busy == '0);

  snoop_targets_known :
  assert property (@(posedge clk_i) disable iff (idle) bad_targets == '0);

  answers_only_from_targets :
  assert property (@(posedge clk_i) disable iff (idle) !wait_outside_targets);

  // the line sent is the one p3 gave with the snoop, read back from the tracker
  line_addr_t [Trackers-1:0] line_copy;

  always_ff @(posedge clk_i) begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      if (pipe_snp_valid_i[pipe]) begin
        line_copy[pipe_snp_i[pipe].entry[$clog2(Trackers)-1:0]] <= pipe_snp_i[pipe].line;
      end
    end
  end

  snoop_line_matches_request :
  assert property (@(posedge clk_i) disable iff (idle)
      bank_egr_snp_valid_o != '0 |-> cur_valid_q && bank_egr_snp_o.line == line_copy[cur_q]);

  // a completion is handed over in the cycle after its record is freed
  logic [Trackers-1:0] busy_past;

  always_ff @(posedge clk_i) begin
    busy_past <= busy_q;
  end

  completion_of_freed_record :
  assert property (@(posedge clk_i) disable iff (idle)
      snp_trk_done_valid_o |-> 32'(snp_trk_done_entry_o) < Trackers
      && busy_past[snp_trk_done_entry_o[$clog2(
      Trackers
  )-1:0]] && !busy_q[snp_trk_done_entry_o[$clog2(
      Trackers
  )-1:0]]);

  // a port's valid stays up with the same message until that port takes it
  for (genvar port = 0; port < Ports; port++) begin : g_port
    snoop_valid_held :
    assert property (@(posedge clk_i) disable iff (idle)
        bank_egr_snp_valid_o[port] && !egr_bank_snp_ready_i[port]
        |=> bank_egr_snp_valid_o[port] && $stable(
        bank_egr_snp_o
    ));
  end

  // every target takes the message of its record exactly once
  port_vec_t take;
  port_vec_t [Trackers-1:0] taken_q;

  assign take = port_vec_t'(bank_egr_snp_valid_o) & port_vec_t'(egr_bank_snp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (cur_valid_q && 32'(cur_q) == entry) begin
          taken_q[entry] <= taken_q[entry] | take;
        end
      end
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (pipe_snp_valid_i[pipe]) begin
          taken_q[pipe_snp_i[pipe].entry[$clog2(Trackers)-1:0]] <= '0;
        end
      end
    end
  end

  snoop_taken_once :
  assert property (@(posedge clk_i) disable iff (idle)
      take != '0 |-> cur_valid_q && (take & taken_q[cur_q]) == '0
      && (take & ~targets_q[cur_q]) == '0);

  for (genvar entry = 0; entry < Trackers; entry++) begin : g_entry
    snoop_taken_by_every_target :
    assert property (@(posedge clk_i) disable iff (idle)
        busy_past[entry] && !busy_q[entry] |-> taken_q[entry] == targets_q[entry]);
  end

  // The bank passes only answers owed by a port that took the snoop, a back-invalidation with a
  // victim entry being answered by its victim id and one without by SnpAck alone, and the ports
  // owing by victim id are those of its record.
  localparam int unsigned IndexW = $clog2(Trackers);
  localparam int unsigned VictimW = (Victims > 1) ? $clog2(Victims) : 1;

  logic [Trackers-1:0] by_victim;
  logic [Ports-1:0] answer_unowed;
  logic [Victims-1:0] victim_wait_apart;

  assign by_victim = busy_q & back_invalidate_q & victim_valid_q;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      logic [EntryW-1:0] id;
      id = srsp_snp_i[port].entry;
      answer_unowed[port] = 1'b0;
      if (srsp_snp_valid_i[port]) begin
        if (32'(id) < Trackers) begin
          answer_unowed[port] = !busy_q[id[IndexW-1:0]] || by_victim[id[IndexW-1:0]]
              || !wait_q[id[IndexW-1:0]][port] || !taken_q[id[IndexW-1:0]][port]
              || (srsp_snp_i[port].data && back_invalidate_q[id[IndexW-1:0]]);
        end else if (32'(id) >= VictimIdBase && 32'(id) < VictimIdBase + Victims) begin
          answer_unowed[port] = !snp_srsp_victim_wait_o[VictimW'(32'(id)-VictimIdBase)][port];
        end else begin
          answer_unowed[port] = 1'b1;
        end
      end
    end
    for (int unsigned victim = 0; victim < Victims; victim++) begin
      logic [IndexW-1:0] owner;
      owner = victim_entry_q[victim][IndexW-1:0];
      victim_wait_apart[victim] = snp_srsp_victim_wait_o[victim] != '0 && (32'(victim_entry_q[victim]) >= Trackers
          || !by_victim[owner] || 32'(victim_q[owner]) != victim
          || snp_srsp_victim_wait_o[victim] != (wait_q[owner] & taken_q[owner]));
    end
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      if (by_victim[entry] && (32'(victim_q[entry]) >= Victims
          || snp_srsp_victim_wait_o[victim_q[entry][VictimW-1:0]] != (wait_q[entry] & taken_q[entry]))) begin
        victim_wait_apart[0] = 1'b1;
      end
    end
  end

  // the owing ports of a record read the ports yet to take its message without the valid
  no_takers_while_idle :
  assert property (@(posedge clk_i) disable iff (idle) !cur_valid_q |-> cur_send_q == '0);

  answer_owed_by_port :
  assert property (@(posedge clk_i) disable iff (idle) answer_unowed == '0);

  victim_wait_follows_record :
  assert property (@(posedge clk_i) disable iff (idle) victim_wait_apart == '0);

endmodule

bind alq_snoop_engine alq_snoop_engine_chk #(
    .Ports   (Ports),
    .Trackers(Trackers),
    .Victims (Victims)
) u_alq_snoop_engine_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .pipe_snp_valid_i      (pipe_snp_valid_i),
    .pipe_snp_i            (pipe_snp_i),
    .busy_q                (busy_q),
    .wait_q                (wait_q),
    .targets_q             (targets_q),
    .bank_egr_snp_valid_o  (bank_egr_snp_valid_o),
    .bank_egr_snp_o        (bank_egr_snp_o),
    .egr_bank_snp_ready_i  (egr_bank_snp_ready_i),
    .cur_valid_q           (cur_valid_q),
    .cur_send_q            (cur_send_q),
    .cur_q                 (cur_q),
    .snp_trk_done_valid_o  (snp_trk_done_valid_o),
    .snp_trk_done_entry_o  (snp_trk_done_entry_o),
    .srsp_snp_valid_i      (srsp_snp_valid_i),
    .srsp_snp_i            (srsp_snp_i),
    .back_invalidate_q     (back_invalidate_q),
    .victim_valid_q        (victim_valid_q),
    .victim_q              (victim_q),
    .victim_entry_q        (victim_entry_q),
    .snp_srsp_victim_wait_o(snp_srsp_victim_wait_o)
);
