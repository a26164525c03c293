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

    input logic [NumBanks-1:0] io_bank_commit_valid_o
);

  // the first edge can come before reset, with random state, so checks start at reset
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  // nothing is taken before initialisation ends
  a_ready_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed)
      !init_done_i |-> !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o);

  // request heads
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
      a_head_stable :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !armed)
          io_bank_req_valid_o[bank][pipe] && !bank_io_req_pop_i[bank][pipe]
          |=> io_bank_req_valid_o[bank][pipe] && $stable(
          io_bank_req_o[bank][pipe]
      ));
      a_pop_valid :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !armed)
          bank_io_req_pop_i[bank][pipe] |-> io_bank_req_valid_o[bank][pipe]);
      a_head_queue :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !armed)
          io_bank_req_valid_o[bank][pipe]
          |-> bank_of(
          io_bank_req_o[bank][pipe].line
      ) == BankW'(bank) && io_bank_req_o[bank][pipe].line[2] == 1'(pipe) &&
          io_bank_req_o[bank][pipe].src == SrcIo);
      a_full_is_write :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !armed)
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
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed) $onehot0(write_shown));
  a_one_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed) $onehot0(
      io_bank_commit_valid_o
  ));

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
    .io_bank_commit_valid_o(io_bank_commit_valid_o)
);
