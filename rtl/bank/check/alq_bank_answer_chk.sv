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
    input logic [NumPipes-1:0] egr_bank_dat_ready_i,
    input logic [Ports-1:0] bank_egr_snp_valid_o,
    input snp_msg_t bank_egr_snp_o,
    input logic [Ports-1:0] egr_bank_snp_ready_i,
    input logic [Ports-1:0] ing_bank_srsp_valid_i,
    input srsp_msg_t [Ports-1:0] ing_bank_srsp_i,
    input logic [Ports-1:0] bank_ing_srsp_ready_o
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

  // holders of one watched line, as the grants, snoop answers, Evicts and WriteBacks at the
  // ports give them
  typedef enum logic [1:0] {
    HoldNone      = 2'd0,
    HoldShared    = 2'd1,
    HoldExclusive = 2'd2
  } hold_e;

  line_addr_t watch_q;
  line_addr_t watch;
  hold_e [Ports-1:0] hold_q;
  hold_e [Ports-1:0] hold_next;
  logic [Ports-1:0][Txns-1:0] watch_open_q;
  logic [Ports-1:0][Txns-1:0] watch_opened;
  logic [Ports-1:0] snoop_open_q;
  logic [Ports-1:0] snoop_opened;
  logic [Ports-1:0] snoop_closed;
  logic [Ports-1:0] released_in_snoop_q;
  msg_id_t [Ports-1:0] snoop_id_q;
  snp_op_e [Ports-1:0] snoop_op_q;
  logic [Ports-1:0] released;
  logic [Ports-1:0] shared_granted;
  logic [Ports-1:0] exclusive_granted;
  logic [Ports-1:0] holding;
  logic [Ports-1:0] owning;
  logic record_idle;
  logic retarget;
  line_addr_t retarget_line;
  logic exclusive_beside_holder;
  logic shared_beside_owner;
  logic snoop_reissued;

  assign record_idle = hold_q == '0 && watch_open_q == '0 && snoop_open_q == '0;

  // in simulation an idle record moves to the line of the next read taken, so that traffic
  // on hot lines is watched
  always_comb begin
    retarget = 1'b0;
    retarget_line = watch_q;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (!retarget && bank_ing_req_pop_o[port][pipe]
            && ing_bank_req_i[port][pipe].opcode inside {OpReadShared, OpReadUnique, OpUpgrade}) begin
          retarget = 1'b1;
          retarget_line = ing_bank_req_i[port][pipe].line;
        end
      end
    end
  end

`ifdef FORMAL
  // The watched line is loaded from a free value in the reset cycle and held from then on. The
  // proof script makes the undriven watch_free a free input. A register that only holds an
  // undefined first value is removed by the optimiser, and every compare with it then becomes
  // a separate unknown.
  line_addr_t watch_free;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q <= watch_free;
    end
  end

  assign watch = watch_q;
`else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= '0;
    end else if (record_idle && retarget) begin
      watch_q <= retarget_line;
    end
  end

  assign watch = (record_idle && retarget) ? retarget_line : watch_q;
`endif

  // requests, grants and snoops of the watched line
  always_comb begin
    watch_opened = '0;
    released = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        if (bank_ing_req_pop_o[port][pipe] && ing_bank_req_i[port][pipe].line == watch) begin
          watch_opened[port][ing_bank_req_i[port][pipe].txn] = 1'b1;
          if (ing_bank_req_i[port][pipe].opcode inside {OpEvict, OpWriteBack}) begin
            released[port] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    shared_granted = '0;
    exclusive_granted = '0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (bank_egr_rsp_valid_o[pipe] && egr_bank_rsp_ready_i[pipe]
            && bank_egr_rsp_o[pipe].dst == PortW'(port)
            && bank_egr_rsp_o[pipe].msg.opcode == RspGrantMNoData
            && bank_egr_rsp_o[pipe].msg.status == StatusOk
            && watch_open_q[port][bank_egr_rsp_o[pipe].msg.txn]) begin
          exclusive_granted[port] = 1'b1;
        end
        if (bank_egr_dat_valid_o[pipe] && egr_bank_dat_ready_i[pipe]
            && !bank_egr_dat_o[pipe].to_io && !bank_egr_dat_o[pipe].msg.beat
            && bank_egr_dat_o[pipe].dst == PortW'(port)
            && bank_egr_dat_o[pipe].msg.status == StatusOk
            && watch_open_q[port][bank_egr_dat_o[pipe].msg.txn]) begin
          if (bank_egr_dat_o[pipe].msg.opcode == DatGrantS) begin
            shared_granted[port] = 1'b1;
          end else begin
            exclusive_granted[port] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    snoop_opened   = '0;
    snoop_closed   = '0;
    snoop_reissued = 1'b0;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (bank_egr_snp_valid_o[port] && egr_bank_snp_ready_i[port]
          && bank_egr_snp_o.line == watch) begin
        snoop_opened[port] = 1'b1;
        snoop_reissued |= snoop_open_q[port];
      end
      if (ing_bank_srsp_valid_i[port] && bank_ing_srsp_ready_o[port] && snoop_open_q[port]
          && ing_bank_srsp_i[port].opcode inside {SrspSnpAck, SrspSnpData}
          && !ing_bank_srsp_i[port].beat && ing_bank_srsp_i[port].id == snoop_id_q[port]) begin
        snoop_closed[port] = 1'b1;
      end
    end
  end

  // a holder leaves by Evict, WriteBack or its snoop answer, and a grant takes effect as it
  // leaves the bank
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      hold_next[port] = hold_q[port];
      // a holder whose Evict or WriteBack crossed the snoop keeps nothing, whatever it answers
      if (snoop_closed[port]) begin
        hold_next[port] = (snoop_op_q[port] == SnpDown && ing_bank_srsp_i[port].keep_shared
            && !released_in_snoop_q[port]) ? HoldShared : HoldNone;
      end
      if (released[port]) begin
        hold_next[port] = HoldNone;
      end
      if (shared_granted[port]) begin
        hold_next[port] = HoldShared;
      end
      if (exclusive_granted[port]) begin
        hold_next[port] = HoldExclusive;
      end
    end
  end

  // every other port counts, with the grants of this cycle
  always_comb begin
    exclusive_beside_holder = 1'b0;
    shared_beside_owner = 1'b0;
    for (int unsigned port = 0; port < Ports; port++) begin
      holding[port] = hold_q[port] != HoldNone || shared_granted[port] || exclusive_granted[port];
      owning[port]  = hold_q[port] == HoldExclusive || exclusive_granted[port];
    end
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned other = 0; other < Ports; other++) begin
        if (other != port && exclusive_granted[port] && holding[other]) begin
          exclusive_beside_holder = 1'b1;
        end
        if (other != port && shared_granted[port] && owning[other]) begin
          shared_beside_owner = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '{default: HoldNone};
      watch_open_q <= '0;
      snoop_open_q <= '0;
      released_in_snoop_q <= '0;
    end else begin
      hold_q <= hold_next;
      watch_open_q <= (watch_open_q & ~answered) | watch_opened;
      snoop_open_q <= (snoop_open_q & ~snoop_closed) | snoop_opened;
      released_in_snoop_q <= (~snoop_opened & (released_in_snoop_q | (released & snoop_open_q)))
          | (snoop_opened & released);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < Ports; port++) begin
      if (snoop_opened[port]) begin
        snoop_id_q[port] <= bank_egr_snp_o.id;
        snoop_op_q[port] <= bank_egr_snp_o.opcode;
      end
    end
  end

`ifndef FORMAL
  request_txn_not_reused :
  assert property (@(posedge clk_i) disable iff (idle) !reopened);

  pop_only_presented_request :
  assert property (@(posedge clk_i) disable iff (idle) !pop_unpresented);

  answer_once_to_open_request :
  assert property (@(posedge clk_i) disable iff (idle) !unexpected);

  exclusive_grant_to_sole_holder :
  assert property (@(posedge clk_i) disable iff (idle) !exclusive_beside_holder);

  shared_grant_beside_no_owner :
  assert property (@(posedge clk_i) disable iff (idle) !shared_beside_owner);

  one_snoop_per_holder_and_line :
  assert property (@(posedge clk_i) disable iff (idle) !snoop_reissued);
`else
  always_comb begin
    if (!idle) begin
      pop_only_presented_request : assert (!pop_unpresented);
      answer_once_to_open_request : assert (!unexpected);
      exclusive_grant_to_sole_holder : assert (!exclusive_beside_holder);
      shared_grant_beside_no_owner : assert (!shared_beside_owner);
      one_snoop_per_holder_and_line : assert (!snoop_reissued);
    end
  end
`endif

endmodule

bind alq_bank alq_bank_answer_chk #(
    .Ports(Ports)
) u_alq_bank_answer_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ing_bank_req_valid_i (ing_bank_req_valid_i),
    .ing_bank_req_i       (ing_bank_req_i),
    .bank_ing_req_pop_o   (bank_ing_req_pop_o),
    .bank_egr_rsp_valid_o (bank_egr_rsp_valid_o),
    .bank_egr_rsp_o       (bank_egr_rsp_o),
    .egr_bank_rsp_ready_i (egr_bank_rsp_ready_i),
    .bank_egr_dat_valid_o (bank_egr_dat_valid_o),
    .bank_egr_dat_o       (bank_egr_dat_o),
    .egr_bank_dat_ready_i (egr_bank_dat_ready_i),
    .bank_egr_snp_valid_o (bank_egr_snp_valid_o),
    .bank_egr_snp_o       (bank_egr_snp_o),
    .egr_bank_snp_ready_i (egr_bank_snp_ready_i),
    .ing_bank_srsp_valid_i(ing_bank_srsp_valid_i),
    .ing_bank_srsp_i      (ing_bank_srsp_i),
    .bank_ing_srsp_ready_o(bank_ing_srsp_ready_o)
);
