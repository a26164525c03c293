module alq_snoop_engine
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Trackers = NumTrackers,
    parameter int unsigned Victims = NumVictims,
    parameter logic [BankW-1:0] BankId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // snoops from P3
    input logic [NumPipes-1:0] pipe_snp_valid_i,
    input snp_req_t [NumPipes-1:0] pipe_snp_i,

    // line and victim line of every tracker entry
    input line_addr_t [Trackers-1:0] trk_snp_line_i,
    input line_addr_t [Trackers-1:0] trk_snp_vline_i,

    // multicast toward the port egresses
    output logic [Ports-1:0] bank_egr_snp_valid_o,
    output snp_msg_t bank_egr_snp_o,
    input logic [Ports-1:0] egr_bank_snp_ready_i,

    // responses, one per port and cycle
    input logic [Ports-1:0] srsp_snp_valid_i,
    input srsp_event_t [Ports-1:0] srsp_snp_i,

    // completion toward the tracker and the victim buffer
    output logic snp_trk_done_valid_o,
    output logic [EntryW-1:0] snp_trk_done_entry_o,
    output logic snp_trk_done_back_invalidate_o,
    output snp_result_t [Trackers-1:0] snp_trk_result_o,
    output port_vec_t [Trackers-1:0] snp_trk_targets_o,
    output logic trk_data_vb_release_valid_o,
    output logic [3:0] trk_data_vb_release_o,

    // ports that took a snoop and owe its answer, by record and by victim id
    output port_vec_t [Trackers-1:0] snp_srsp_wait_o,
    output logic [Trackers-1:0] snp_srsp_takes_data_o,
    output port_vec_t [Victims-1:0] snp_srsp_victim_wait_o,

    output logic snp_sent_o
);

  localparam int unsigned IndexW = (Trackers > 1) ? $clog2(Trackers) : 1;

  logic [Trackers-1:0] busy_q;
  logic [Trackers-1:0] unsent_q;
  port_vec_t [Trackers-1:0] wait_q;
  port_vec_t [Trackers-1:0] targets_q;
  snp_op_e [Trackers-1:0] opcode_q;
  logic [Trackers-1:0] back_invalidate_q;
  logic [Trackers-1:0] victim_valid_q;
  logic [Trackers-1:0][3:0] victim_q;
  snp_result_t [Trackers-1:0] result_q;
  logic [Victims-1:0][EntryW-1:0] victim_entry_q;
  port_vec_t [Victims-1:0] victim_wait_q;
  port_vec_t sent_q;
  logic [EntryW-1:0] sent_id_q;

  // message in flight
  logic cur_valid_q;
  logic [IndexW-1:0] cur_q;
  port_vec_t cur_send_q;
  snp_op_e cur_opcode_q;
  logic [EntryW-1:0] cur_id_q;
  line_addr_t cur_line_q;
  logic cur_free;

  logic [Trackers-1:0] send_request;
  logic [Trackers-1:0] send_pick;

  // The next message is kept as nets of its own, so that synthesis cannot fold the load enable,
  // which follows the late egress ready, into the select among the records.
  (* keep *) logic [IndexW-1:0] send_index;
  (* keep *) snp_op_e send_opcode;
  (* keep *) logic [EntryW-1:0] send_id;
  (* keep *) line_addr_t send_line;

  logic [Trackers-1:0] complete;
  logic [Trackers-1:0] done_pick;
  logic [IndexW-1:0] done_index;
  logic done_back_invalidate;
  logic done_victim_valid;
  logic [3:0] done_victim;
  port_vec_t sent;
  port_vec_t unsent_ports;
  logic [Ports-1:0][IndexW-1:0] record;

  // completion registers
  logic done_valid_q;
  logic [EntryW-1:0] done_entry_q;
  logic done_back_invalidate_q;
  logic vb_release_valid_q;
  logic [3:0] vb_release_q;

  // Response id to record. The bank passes only answers that a record waits for, so a victim id
  // always finds its map entry loaded.
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      record[port] = srsp_snp_i[port].entry[IndexW-1:0];
      if (32'(srsp_snp_i[port].entry) >= VictimIdBase
          && 32'(srsp_snp_i[port].entry) < VictimIdBase + Victims) begin
        record[port] = victim_entry_q[4'(srsp_snp_i[port].entry-EntryW'(VictimIdBase))][IndexW-1:0];
      end
    end
  end

  assign sent = cur_valid_q ? (cur_send_q & port_vec_t'(egr_bank_snp_ready_i)) : '0;
  assign unsent_ports = cur_send_q & ~sent;

  // The message register keeps the ports that have yet to take it and is free once the last
  // of them takes it, so the next message is loaded in that same cycle.
  assign cur_free = !cur_valid_q || unsent_ports == '0;

  for (genvar entry = 0; entry < Trackers; entry++) begin : g_record
    logic [NumPipes-1:0] load;
    snp_req_t request;
    port_vec_t answered;
    logic data;
    logic dirty;
    port_vec_t keep;
    logic in_flight;

    always_comb begin
      request = '0;
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        load[pipe] = pipe_snp_valid_i[pipe] && pipe_snp_i[pipe].entry == EntryW'(entry);
        if (load[pipe]) begin
          request = pipe_snp_i[pipe];
        end
      end
    end

    always_comb begin
      answered = '0;
      data = 1'b0;
      dirty = 1'b0;
      keep = '0;
      for (int unsigned port = 0; port < Ports; port++) begin
        if (srsp_snp_valid_i[port] && record[port] == IndexW'(entry)) begin
          answered[port] = 1'b1;
          data = data || srsp_snp_i[port].data;
          dirty = dirty || srsp_snp_i[port].dirty;
          keep[port] = srsp_snp_i[port].keep_shared;
        end
      end
    end

    logic unused;
    assign unused = ^{request.entry, request.line};

    // a record completes only after its message has left, also when a port answers early
    assign in_flight = cur_valid_q && cur_q == IndexW'(entry);
    assign complete[entry] = busy_q[entry] && !unsent_q[entry] && !in_flight && wait_q[entry] == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[entry]   <= 1'b0;
        unsent_q[entry] <= 1'b0;
        wait_q[entry]   <= '0;
        result_q[entry] <= '0;
      end else if (load != '0) begin
        busy_q[entry]   <= 1'b1;
        unsent_q[entry] <= 1'b1;
        wait_q[entry]   <= request.targets;
        result_q[entry] <= '0;
      end else begin
        if (done_pick[entry]) begin
          busy_q[entry] <= 1'b0;
        end
        if (cur_free && send_pick[entry]) begin
          unsent_q[entry] <= 1'b0;
        end
        wait_q[entry] <= wait_q[entry] & ~answered;
        if (answered != '0) begin
          result_q[entry].data  <= result_q[entry].data || data;
          result_q[entry].dirty <= result_q[entry].dirty || dirty;
          result_q[entry].keep  <= result_q[entry].keep | keep;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (load != '0) begin
        targets_q[entry] <= request.targets;
        opcode_q[entry] <= request.opcode;
        back_invalidate_q[entry] <= request.back_invalidate;
        victim_valid_q[entry] <= request.victim_valid;
        victim_q[entry] <= request.victim;
      end
    end

    assign send_request[entry] = busy_q[entry] && unsent_q[entry];

    // A port owes an answer once its egress has taken the message, and a back-invalidation sent with
    // a victim id is answered by that id only. One sent with the entry id goes to S holders alone,
    // which answer without data. The ports yet to take the message are zero while the message
    // register is idle, so its valid, which drives the egresses, is left out.
    assign snp_srsp_wait_o[entry] = (busy_q[entry] && !unsent_q[entry]
        && !(back_invalidate_q[entry] && victim_valid_q[entry])) ?
        (wait_q[entry] & ~(cur_q == IndexW'(entry) ? cur_send_q : '0)) : '0;
    assign snp_srsp_takes_data_o[entry] = busy_q[entry] && !back_invalidate_q[entry];
    assign snp_trk_result_o[entry] = result_q[entry];
    assign snp_trk_targets_o[entry] = targets_q[entry];
  end

  // victim id map
  always_ff @(posedge clk_i) begin
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      if (pipe_snp_valid_i[pipe] && pipe_snp_i[pipe].back_invalidate
          && pipe_snp_i[pipe].victim_valid) begin
        victim_entry_q[pipe_snp_i[pipe].victim] <= pipe_snp_i[pipe].entry;
      end
    end
  end

  // The takes of each cycle are registered once, so that the late egress ready does not fan out
  // to every victim id, and they count as owed from that register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      sent_q <= sent;
    end
  end

  always_ff @(posedge clk_i) begin
    sent_id_q <= cur_id_q;
  end

  // ports that took a back-invalidation and owe its answer, by victim id
  for (genvar victim = 0; victim < Victims; victim++) begin : g_victim
    logic [NumPipes-1:0] load;
    port_vec_t owed;
    port_vec_t answered;

    always_comb begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        load[pipe] = pipe_snp_valid_i[pipe] && pipe_snp_i[pipe].back_invalidate
            && pipe_snp_i[pipe].victim_valid && pipe_snp_i[pipe].victim == 4'(victim);
      end
      owed = victim_wait_q[victim];
      if (sent_id_q == EntryW'(VictimIdBase + victim)) begin
        owed = owed | sent_q;
      end
      answered = '0;
      for (int unsigned port = 0; port < Ports; port++) begin
        answered[port] = srsp_snp_valid_i[port]
            && srsp_snp_i[port].entry == EntryW'(VictimIdBase + victim);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        victim_wait_q[victim] <= '0;
      end else if (load != '0) begin
        victim_wait_q[victim] <= '0;
      end else begin
        victim_wait_q[victim] <= owed & ~answered;
      end
    end

    assign snp_srsp_victim_wait_o[victim] = owed;
  end

  // next message
  alq_arb_rr #(
      .N(Trackers)
  ) u_send_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(send_request),
      .grant_o  (send_pick),
      .accept_i (cur_free)
  );

  // the line is read from the tracker, which holds it unchanged while the entry snoops
  always_comb begin
    send_index = '0;
    send_opcode = snp_op_e'('0);
    send_id = '0;
    send_line = '0;
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      // The index is and-or encoded, as the completed entry is below, to keep cur_q out of
      // state machine extraction.
      send_index = send_index | (IndexW'(entry) & {IndexW{send_pick[entry]}});
      if (send_pick[entry]) begin
        send_opcode = snp_op_e'(send_opcode | opcode_q[entry]);
        send_line = send_line | (back_invalidate_q[entry] ? trk_snp_vline_i[entry]
            : trk_snp_line_i[entry]);
        send_id = send_id | (back_invalidate_q[entry] && victim_valid_q[entry] ?
            EntryW'(VictimIdBase) + EntryW'(victim_q[entry]) : EntryW'(entry));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_send_q  <= '0;
    end else if (cur_free) begin
      cur_valid_q <= send_request != '0;
      cur_send_q  <= '0;
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (send_pick[entry]) begin
          cur_send_q <= targets_q[entry];
        end
      end
    end else begin
      cur_valid_q <= unsent_ports != '0;
      cur_send_q  <= unsent_ports;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_free && send_request != '0) begin
      cur_q <= send_index;
      cur_opcode_q <= send_opcode;
      cur_id_q <= send_id;
      cur_line_q <= send_line;
    end
  end

  always_comb begin
    bank_egr_snp_o = '0;
    bank_egr_snp_o.opcode = cur_opcode_q;
    bank_egr_snp_o.line = cur_line_q;
    bank_egr_snp_o.id = {BankId, cur_id_q};
  end

  assign bank_egr_snp_valid_o = cur_valid_q ? cur_send_q[Ports-1:0] : '0;
  // the sent event leaves a flop, so the egress ready ends inside this unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_sent_o <= 1'b0;
    end else begin
      snp_sent_o <= cur_valid_q && unsent_ports == '0;
    end
  end

  // completions, one a cycle, handed over from registers
  alq_arb_rr #(
      .N(Trackers)
  ) u_done_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(complete),
      .grant_o  (done_pick),
      .accept_i (1'b1)
  );

  always_comb begin
    done_index = '0;
    done_back_invalidate = 1'b0;
    done_victim_valid = 1'b0;
    done_victim = '0;
    // and-or encoder of the one-hot pick: a priority mux of constants here is taken by
    // synthesis for a state machine, and its extraction stalls the whole-bank run
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      done_index = done_index | (IndexW'(entry) & {IndexW{done_pick[entry]}});
      done_back_invalidate = done_back_invalidate | (back_invalidate_q[entry] & done_pick[entry]);
      done_victim_valid = done_victim_valid | (victim_valid_q[entry] & done_pick[entry]);
      done_victim = done_victim | (victim_q[entry] & {4{done_pick[entry]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      vb_release_valid_q <= 1'b0;
    end else begin
      done_valid_q <= complete != '0;
      vb_release_valid_q <= complete != '0 && done_back_invalidate && done_victim_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (complete != '0) begin
      done_entry_q <= EntryW'(done_index);
      done_back_invalidate_q <= done_back_invalidate;
      vb_release_q <= done_victim;
    end
  end

  assign snp_trk_done_valid_o = done_valid_q;
  assign snp_trk_done_entry_o = done_entry_q;
  assign snp_trk_done_back_invalidate_o = done_valid_q && done_back_invalidate_q;
  assign trk_data_vb_release_valid_o = vb_release_valid_q;
  assign trk_data_vb_release_o = vb_release_q;

endmodule
