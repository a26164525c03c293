module alq_bank_srsp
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

    input logic [Ports-1:0] ing_bank_srsp_valid_i,
    input srsp_msg_t [Ports-1:0] ing_bank_srsp_i,
    output logic [Ports-1:0] bank_ing_srsp_ready_o,

    // ports that each entry and victim entry waits for
    input port_vec_t [Trackers-1:0] trk_srsp_ack_wait_i,
    input port_vec_t [Trackers-1:0] trk_srsp_wb_wait_i,
    input port_vec_t [Trackers-1:0] snp_srsp_wait_i,
    input logic [Trackers-1:0] snp_srsp_takes_data_i,
    input port_vec_t [Victims-1:0] snp_srsp_victim_wait_i,

    // data flits, one a cycle
    output logic srsp_data_valid_o,
    output srsp_msg_t srsp_data_o,
    input logic data_srsp_ready_i,

    // registered events
    output logic [Ports-1:0] srsp_trk_ack_valid_o,
    output logic [Ports-1:0][EntryW-1:0] srsp_trk_ack_entry_o,
    output logic srsp_trk_wb_valid_o,
    output logic [EntryW-1:0] srsp_trk_wb_entry_o,
    output logic [Ports-1:0] srsp_snp_valid_o,
    output srsp_event_t [Ports-1:0] srsp_snp_o,

    // reports of dropped messages
    output logic srsp_err_valid_o,
    output logic [PortW-1:0] srsp_err_port_o,
    input logic err_srsp_take_i
);

  localparam int unsigned Ids = 1 << EntryW;
  localparam int unsigned ErrCountW = 4;
  localparam logic [ErrCountW-1:0] ErrCountMax = '1;

  port_vec_t [Ids-1:0] ack_wait;
  port_vec_t [Ids-1:0] wb_wait;
  port_vec_t [Ids-1:0] snoop_wait;
  logic [Ids-1:0] snoop_data;

  logic [Ports-1:0] is_data;
  logic [Ports-1:0] data_pick;
  logic [Ports-1:0] accept;
  logic [Ports-1:0] own_bank;
  logic [Ports-1:0] second_beat;
  logic [Ports-1:0] clash;
  logic [Ports-1:0] expected;
  logic [Ports-1:0] repeated;
  logic [Ports-1:0] take;
  logic [Ports-1:0] ack;
  logic [Ports-1:0] response;
  logic [Ports-1:0] wb_first;
  logic [Ports-1:0] dropped;

  // first beat of each port's open data message, with its decision
  logic [Ports-1:0] pending_q;
  logic [Ports-1:0] pending_take_q;
  srsp_op_e [Ports-1:0] pending_opcode_q;
  msg_id_t [Ports-1:0] pending_id_q;

  // waiting ports by id, zero for ids that name nothing
  for (genvar id = 0; id < Ids; id++) begin : g_id
    if (id < Trackers) begin : g_entry
      assign ack_wait[id] = trk_srsp_ack_wait_i[id];
      assign wb_wait[id] = trk_srsp_wb_wait_i[id];
      assign snoop_wait[id] = snp_srsp_wait_i[id];
      assign snoop_data[id] = snp_srsp_takes_data_i[id];
    end else if (id >= VictimIdBase && id < VictimIdBase + Victims) begin : g_victim
      assign ack_wait[id] = '0;
      assign wb_wait[id] = '0;
      assign snoop_wait[id] = snp_srsp_victim_wait_i[id-VictimIdBase];
      assign snoop_data[id] = 1'b1;
    end else begin : g_none
      assign ack_wait[id] = '0;
      assign wb_wait[id] = '0;
      assign snoop_wait[id] = '0;
      assign snoop_data[id] = 1'b0;
    end
  end

  // A message is taken only when its id names a transaction that waits for it from this port. A
  // repeat of the message the port gave in the previous cycle is not, because that message has
  // not yet reached the waiting state. While a taken first beat waits for its second, no other
  // data flit and no SnpAck for the same snoop is taken from the port.
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      logic [EntryW-1:0] index;
      index = ing_bank_srsp_i[port].id[EntryW-1:0];
      is_data[port] = ing_bank_srsp_i[port].opcode inside {SrspSnpData, SrspWbData};
      own_bank[port] = ing_bank_srsp_i[port].id[IdW-1-:BankW] == BankId;
      second_beat[port] = pending_q[port] && is_data[port] && ing_bank_srsp_i[port].beat
          && ing_bank_srsp_i[port].opcode == pending_opcode_q[port]
          && ing_bank_srsp_i[port].id == pending_id_q[port];
      clash[port] = pending_q[port] && pending_take_q[port] && !second_beat[port]
          && (is_data[port] || (ing_bank_srsp_i[port].opcode == SrspSnpAck
              && pending_opcode_q[port] == SrspSnpData
              && ing_bank_srsp_i[port].id == pending_id_q[port]));
      unique case (ing_bank_srsp_i[port].opcode)
        SrspCompAck: begin
          expected[port] = ack_wait[index][port];
          repeated[port] = srsp_trk_ack_valid_o[port] && srsp_trk_ack_entry_o[port] == index;
        end
        SrspWbData: begin
          expected[port] = wb_wait[index][port] && !ing_bank_srsp_i[port].beat;
          repeated[port] = srsp_trk_wb_valid_o && srsp_trk_wb_entry_o == index;
        end
        default: begin
          expected[port] = snoop_wait[index][port]
              && (!is_data[port] || (snoop_data[index] && !ing_bank_srsp_i[port].beat));
          repeated[port] = srsp_snp_valid_o[port] && srsp_snp_o[port].entry == index;
        end
      endcase
      take[port] = second_beat[port] ? pending_take_q[port]
          : own_bank[port] && expected[port] && !repeated[port] && !clash[port];
    end
  end

  // Data flits share the slot write port. A dropped flit still waits for its turn and for room
  // in the data path, so that its credit returns as for a taken one, but it is not passed on.
  alq_arb_rr #(
      .N(Ports)
  ) u_data_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ing_bank_srsp_valid_i & is_data),
      .grant_o  (data_pick),
      .accept_i (data_srsp_ready_i)
  );

  always_comb begin
    srsp_data_o = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (data_pick[port]) begin
        srsp_data_o = ing_bank_srsp_i[port];
      end
    end
  end

  assign srsp_data_valid_o = (data_pick & take) != '0;
  assign bank_ing_srsp_ready_o = ~is_data | (data_pick & {Ports{data_srsp_ready_i}});
  assign accept = ing_bank_srsp_valid_i & bank_ing_srsp_ready_o;

  // a snoop answer counts once, on its last flit, and WbData on its first
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      ack[port] = accept[port] && take[port] && ing_bank_srsp_i[port].opcode == SrspCompAck;
      response[port] = accept[port] && take[port]
          && (ing_bank_srsp_i[port].opcode == SrspSnpAck
              || (ing_bank_srsp_i[port].opcode == SrspSnpData && ing_bank_srsp_i[port].beat));
      wb_first[port] = accept[port] && take[port] && ing_bank_srsp_i[port].opcode == SrspWbData
          && !ing_bank_srsp_i[port].beat;
      dropped[port] = accept[port] && !take[port] && !second_beat[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srsp_trk_ack_valid_o <= '0;
      srsp_trk_wb_valid_o <= 1'b0;
      srsp_snp_valid_o <= '0;
    end else begin
      srsp_trk_ack_valid_o <= ack;
      srsp_trk_wb_valid_o <= wb_first != '0;
      srsp_snp_valid_o <= response;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < Ports; port++) begin
      if (ack[port]) begin
        srsp_trk_ack_entry_o[port] <= ing_bank_srsp_i[port].id[EntryW-1:0];
      end
      if (wb_first[port]) begin
        srsp_trk_wb_entry_o <= ing_bank_srsp_i[port].id[EntryW-1:0];
      end
      if (response[port]) begin
        srsp_snp_o[port].entry <= ing_bank_srsp_i[port].id[EntryW-1:0];
        srsp_snp_o[port].data <= ing_bank_srsp_i[port].opcode == SrspSnpData;
        srsp_snp_o[port].dirty <= ing_bank_srsp_i[port].dirty;
        srsp_snp_o[port].keep_shared <= ing_bank_srsp_i[port].keep_shared;
      end
    end
  end

  // A first beat stays open until its second beat, which takes its decision. A dropped first beat
  // gives way to the port's next first beat, so that one stray flit cannot block the port.
  logic [Ports-1:0] open_first;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      open_first[port] = accept[port] && is_data[port] && !ing_bank_srsp_i[port].beat
          && !(pending_q[port] && pending_take_q[port]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      pending_take_q <= '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (open_first[port]) begin
          pending_q[port] <= 1'b1;
          pending_take_q[port] <= take[port];
        end else if (accept[port] && second_beat[port]) begin
          pending_q[port] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < Ports; port++) begin
      if (open_first[port]) begin
        pending_opcode_q[port] <= ing_bank_srsp_i[port].opcode;
        pending_id_q[port] <= ing_bank_srsp_i[port].id;
      end
    end
  end

  // reports waiting per port, up to 15; a drop beyond that is not reported
  logic [Ports-1:0][ErrCountW-1:0] err_count_q;
  logic [Ports-1:0] err_waiting;
  logic [Ports-1:0] err_pick;
  logic [Ports-1:0] err_sent;

  for (genvar port = 0; port < Ports; port++) begin : g_err
    assign err_waiting[port] = err_count_q[port] != '0;
    assign err_sent[port] = err_pick[port] && err_srsp_take_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_count_q[port] <= '0;
      end else if (dropped[port] && !err_sent[port] && err_count_q[port] != ErrCountMax) begin
        err_count_q[port] <= err_count_q[port] + 1'b1;
      end else if (err_sent[port] && !dropped[port]) begin
        err_count_q[port] <= err_count_q[port] - 1'b1;
      end
    end
  end

  alq_arb_rr #(
      .N(Ports)
  ) u_err_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(err_waiting),
      .grant_o  (err_pick),
      .accept_i (err_srsp_take_i)
  );

  always_comb begin
    srsp_err_port_o = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      srsp_err_port_o = srsp_err_port_o | (PortW'(port) & {PortW{err_pick[port]}});
    end
  end

  assign srsp_err_valid_o = err_waiting != '0;

endmodule
