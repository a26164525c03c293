module alq_bank_srsp
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter logic [BankW-1:0] BankId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Ports-1:0] ing_bank_srsp_valid_i,
    input srsp_msg_t [Ports-1:0] ing_bank_srsp_i,
    output logic [Ports-1:0] bank_ing_srsp_ready_o,

    // data flits, one a cycle
    output logic srsp_data_valid_o,
    output srsp_msg_t srsp_data_o,
    input logic data_srsp_ready_i,

    // registered events
    output logic [Ports-1:0] srsp_trk_ack_valid_o,
    output logic [Ports-1:0][EntryW-1:0] srsp_trk_ack_entry_o,
    output logic [Ports-1:0] srsp_snp_valid_o,
    output srsp_event_t [Ports-1:0] srsp_snp_o,
    output logic srsp_err_valid_o
);

  logic [Ports-1:0] is_data;
  logic [Ports-1:0] data_pick;
  logic [Ports-1:0] accept;
  logic [Ports-1:0] own_bank;
  logic [Ports-1:0] ack;
  logic [Ports-1:0] response;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      is_data[port]  = ing_bank_srsp_i[port].opcode inside {SrspSnpData, SrspWbData};
      own_bank[port] = ing_bank_srsp_i[port].id[IdW-1-:BankW] == BankId;
    end
  end

  // data flits share the slot write port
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

  assign srsp_data_valid_o = data_pick != '0;
  assign bank_ing_srsp_ready_o = ~is_data | (data_pick & {Ports{data_srsp_ready_i}});
  assign accept = ing_bank_srsp_valid_i & bank_ing_srsp_ready_o;

  // a snoop answer counts once, on its last flit
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      ack[port] = accept[port] && own_bank[port] && ing_bank_srsp_i[port].opcode == SrspCompAck;
      response[port] = accept[port] && own_bank[port]
          && (ing_bank_srsp_i[port].opcode == SrspSnpAck
              || (ing_bank_srsp_i[port].opcode == SrspSnpData && ing_bank_srsp_i[port].beat));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srsp_trk_ack_valid_o <= '0;
      srsp_snp_valid_o <= '0;
      srsp_err_valid_o <= 1'b0;
    end else begin
      srsp_trk_ack_valid_o <= ack;
      srsp_snp_valid_o <= response;
      srsp_err_valid_o <= (accept & ~own_bank) != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < Ports; port++) begin
      if (accept[port]) begin
        srsp_trk_ack_entry_o[port] <= ing_bank_srsp_i[port].id[EntryW-1:0];
        srsp_snp_o[port].entry <= ing_bank_srsp_i[port].id[EntryW-1:0];
        srsp_snp_o[port].data <= ing_bank_srsp_i[port].opcode == SrspSnpData;
        srsp_snp_o[port].dirty <= ing_bank_srsp_i[port].dirty;
        srsp_snp_o[port].keep_shared <= ing_bank_srsp_i[port].keep_shared;
      end
    end
  end

endmodule
