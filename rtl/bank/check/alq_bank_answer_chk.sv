module alq_bank_answer_chk
  import alq_pkg::*;
#(
    parameter  int unsigned Ports = NumPorts,
    localparam int unsigned Txns  = 1 << TxnW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Ports+1:0][NumPipes-1:0] ing_bank_req_valid_i,
    input bank_req_t [Ports+1:0][NumPipes-1:0] ing_bank_req_i,
    input logic [Ports+1:0][NumPipes-1:0] bank_ing_req_pop_o,
    input logic [NumPipes-1:0] bank_egr_rsp_valid_o,
    input bank_rsp_t [NumPipes-1:0] bank_egr_rsp_o,
    input logic [NumPipes-1:0] egr_bank_rsp_ready_i,
    input logic [NumPipes-1:0] bank_egr_dat_valid_o,
    input bank_dat_t [NumPipes-1:0] bank_egr_dat_o,
    input logic [NumPipes-1:0] egr_bank_dat_ready_i
);

  logic idle;

  // the proofs apply reset in their first cycle and keep no history before it
`ifdef FORMAL
  assign idle = !rst_ni;
`else
  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  assign idle = !armed;
`endif

  // open requests of each port by txn, opened at the pop and closed by the answer
  logic [Ports-1:0][Txns-1:0] open_q;
  logic [Ports-1:0][Txns-1:0] opened;
  logic [Ports-1:0][Txns-1:0] answered;
  logic reopened;
  logic unexpected;
  logic pop_unpresented;

  always_comb begin
    opened = '0;
    answered = '0;
    reopened = 1'b0;
    unexpected = 1'b0;
    pop_unpresented = 1'b0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (bank_ing_req_pop_o[port][pipe]) begin
          if (opened[port][ing_bank_req_i[port][pipe].txn]
              || open_q[port][ing_bank_req_i[port][pipe].txn]) begin
            reopened = 1'b1;
          end
          opened[port][ing_bank_req_i[port][pipe].txn] = 1'b1;
        end
      end
    end
    for (int unsigned source = 0; source < Ports + 2; source++) begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (bank_ing_req_pop_o[source][pipe] && !ing_bank_req_valid_i[source][pipe]) begin
          pop_unpresented = 1'b1;
        end
      end
    end
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      if (bank_egr_rsp_valid_o[pipe] && egr_bank_rsp_ready_i[pipe]) begin
        if (32'(bank_egr_rsp_o[pipe].dst) >= Ports
            || answered[bank_egr_rsp_o[pipe].dst][bank_egr_rsp_o[pipe].msg.txn]
            || !open_q[bank_egr_rsp_o[pipe].dst][bank_egr_rsp_o[pipe].msg.txn]) begin
          unexpected = 1'b1;
        end else begin
          answered[bank_egr_rsp_o[pipe].dst][bank_egr_rsp_o[pipe].msg.txn] = 1'b1;
        end
      end
      if (bank_egr_dat_valid_o[pipe] && egr_bank_dat_ready_i[pipe] && !bank_egr_dat_o[pipe].to_io
          && !bank_egr_dat_o[pipe].msg.beat) begin
        if (32'(bank_egr_dat_o[pipe].dst) >= Ports
            || answered[bank_egr_dat_o[pipe].dst][bank_egr_dat_o[pipe].msg.txn]
            || !open_q[bank_egr_dat_o[pipe].dst][bank_egr_dat_o[pipe].msg.txn]) begin
          unexpected = 1'b1;
        end else begin
          answered[bank_egr_dat_o[pipe].dst][bank_egr_dat_o[pipe].msg.txn] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= (open_q & ~answered) | opened;
    end
  end

`ifndef FORMAL
  request_txn_not_reused :
  assert property (@(posedge clk_i) disable iff (idle) !reopened);

  pop_only_presented_request :
  assert property (@(posedge clk_i) disable iff (idle) !pop_unpresented);

  answer_once_to_open_request :
  assert property (@(posedge clk_i) disable iff (idle) !unexpected);
`else
  always_comb begin
    if (!idle) begin
      pop_only_presented_request : assert (!pop_unpresented);
      answer_once_to_open_request : assert (!unexpected);
    end
  end
`endif

endmodule

bind alq_bank alq_bank_answer_chk #(
    .Ports(Ports)
) u_alq_bank_answer_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .ing_bank_req_valid_i(ing_bank_req_valid_i),
    .ing_bank_req_i      (ing_bank_req_i),
    .bank_ing_req_pop_o  (bank_ing_req_pop_o),
    .bank_egr_rsp_valid_o(bank_egr_rsp_valid_o),
    .bank_egr_rsp_o      (bank_egr_rsp_o),
    .egr_bank_rsp_ready_i(egr_bank_rsp_ready_i),
    .bank_egr_dat_valid_o(bank_egr_dat_valid_o),
    .bank_egr_dat_o      (bank_egr_dat_o),
    .egr_bank_dat_ready_i(egr_bank_dat_ready_i)
);
