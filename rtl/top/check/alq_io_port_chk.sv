module alq_io_port_chk
  import alq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input logic s_axi_awready_o,
    input logic s_axi_wready_o,
    input logic s_axi_arready_o,

    input logic      [NumBanks-1:0][NumPipes-1:0] io_bank_req_valid_o,
    input bank_req_t [NumBanks-1:0][NumPipes-1:0] io_bank_req_o,
    input logic      [NumBanks-1:0][NumPipes-1:0] bank_io_req_pop_i,

    input logic [NumBanks-1:0] io_bank_commit_valid_o,

    input logic [NumBanks-1:0] bank_io_accept_valid_i,
    input txn_t [NumBanks-1:0] bank_io_accept_txn_i
);

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  // nothing is taken before initialisation ends
  a_ready_after_init :
  assert property (@(posedge clk_i) disable iff (!armed)
      !init_done_i |-> !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o);

  // request heads
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
      a_head_stable :
      assert property (@(posedge clk_i) disable iff (!armed)
          io_bank_req_valid_o[bank][pipe] && !bank_io_req_pop_i[bank][pipe]
          |=> io_bank_req_valid_o[bank][pipe] && $stable(
          io_bank_req_o[bank][pipe]
      ));
      a_pop_valid :
      assert property (@(posedge clk_i) disable iff (!armed)
          bank_io_req_pop_i[bank][pipe] |-> io_bank_req_valid_o[bank][pipe]);
      a_head_queue :
      assert property (@(posedge clk_i) disable iff (!armed)
          io_bank_req_valid_o[bank][pipe]
          |-> bank_of(
          io_bank_req_o[bank][pipe].line
      ) == BankW'(bank) && io_bank_req_o[bank][pipe].line[2] == 1'(pipe) &&
          io_bank_req_o[bank][pipe].src == SrcIo);
      a_full_is_write :
      assert property (@(posedge clk_i) disable iff (!armed)
          io_bank_req_valid_o[bank][pipe] && io_bank_req_o[bank][pipe].io_full
          |-> io_bank_req_o[bank][pipe].opcode == OpIoWrite);
    end
  end

  // one write at a time is shown to the banks
  logic [NumBanks*NumPipes-1:0] write_shown;

  always_comb begin
    for (int queue = 0; queue < NumBanks * NumPipes; queue++) begin
      write_shown[queue] = io_bank_req_valid_o[queue/NumPipes][queue%NumPipes]
          && (io_bank_req_o[queue/NumPipes][queue%NumPipes].opcode == OpIoWrite);
    end
  end

  a_one_write_shown :
  assert property (@(posedge clk_i) disable iff (!armed) $onehot0(write_shown));
  a_one_commit :
  assert property (@(posedge clk_i) disable iff (!armed) $onehot0(io_bank_commit_valid_o));

  // a write popped by a bank waits there for its tracker entry, and no other write is shown to
  // that bank meanwhile
  logic [NumBanks-1:0] accept_wait_q;
  txn_t [NumBanks-1:0] accept_tag_q;
  logic [NumBanks-1:0] write_popped;
  txn_t [NumBanks-1:0] popped_tag;
  logic [NumBanks-1:0] write_offered;

  always_comb begin
    write_popped  = '0;
    popped_tag    = '0;
    write_offered = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (io_bank_req_valid_o[bank][pipe] && io_bank_req_o[bank][pipe].opcode == OpIoWrite) begin
          write_offered[bank] = 1'b1;
          if (bank_io_req_pop_i[bank][pipe]) begin
            write_popped[bank] = 1'b1;
            popped_tag[bank]   = io_bank_req_o[bank][pipe].txn;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_wait_q <= '0;
      accept_tag_q  <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (write_popped[bank]) begin
          accept_wait_q[bank] <= 1'b1;
          accept_tag_q[bank]  <= popped_tag[bank];
        end else if (bank_io_accept_valid_i[bank]) begin
          accept_wait_q[bank] <= 1'b0;
        end
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_accept
    a_accept_after_pop :
    assert property (@(posedge clk_i) disable iff (!armed)
        bank_io_accept_valid_i[bank]
        |-> accept_wait_q[bank] && bank_io_accept_txn_i[bank] == accept_tag_q[bank]);
    a_write_held_until_accepted :
    assert property (@(posedge clk_i) disable iff (!armed)
        accept_wait_q[bank] |-> !write_offered[bank]);
  end

endmodule

bind alq_io_port alq_io_port_chk u_alq_io_port_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .init_done_i           (init_done_i),
    .s_axi_awready_o       (s_axi_awready_o),
    .s_axi_wready_o        (s_axi_wready_o),
    .s_axi_arready_o       (s_axi_arready_o),
    .io_bank_req_valid_o   (io_bank_req_valid_o),
    .io_bank_req_o         (io_bank_req_o),
    .bank_io_req_pop_i     (bank_io_req_pop_i),
    .io_bank_commit_valid_o(io_bank_commit_valid_o),
    .bank_io_accept_valid_i(bank_io_accept_valid_i),
    .bank_io_accept_txn_i  (bank_io_accept_txn_i)
);
