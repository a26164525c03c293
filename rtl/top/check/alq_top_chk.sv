module alq_top_chk
  import alq_pkg::*;
#(
    parameter int unsigned Ports = NumPorts
) (
    input logic clk_i,
    input logic rst_n,
    input logic init_done_q,

    input logic [Ports-1:0] l2_l1_req_credit_o,
    input logic [Ports-1:0] l2_l1_srsp_credit_o,
    input logic [Ports-1:0] l2_l1_rsp_valid_o,
    input logic [Ports-1:0] l2_l1_dat_valid_o,
    input logic [Ports-1:0] l2_l1_snp_valid_o,

    input logic [NumBanks-1:0][NumPipes-1:0] bank_egr_rsp_valid,
    input bank_rsp_t [NumBanks-1:0][NumPipes-1:0] bank_egr_rsp,
    input logic [NumBanks-1:0][NumPipes-1:0] bank_egr_dat_valid,
    input bank_dat_t [NumBanks-1:0][NumPipes-1:0] bank_egr_dat,

    input logic s_io_axi_awready,
    input logic s_io_axi_wready,
    input logic s_io_axi_arready,
    input logic s_io_axi_bvalid,
    input logic s_io_axi_bready,
    input logic [IoIdW-1:0] s_io_axi_bid,
    input logic [1:0] s_io_axi_bresp,
    input logic s_io_axi_rvalid,
    input logic s_io_axi_rready,
    input logic [IoIdW-1:0] s_io_axi_rid,
    input logic [1:0] s_io_axi_rresp,
    input logic s_io_axi_rlast
);

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .armed_o(armed)
  );

  // nothing moves before initialisation ends
  a_quiet_before_init :
  assert property (@(posedge clk_i) disable iff (!armed)
      !init_done_q |-> l2_l1_req_credit_o == '0 && l2_l1_srsp_credit_o == '0
          && l2_l1_rsp_valid_o == '0 && l2_l1_dat_valid_o == '0 && l2_l1_snp_valid_o == '0);
  a_io_closed_before_init :
  assert property (@(posedge clk_i) disable iff (!armed)
      !init_done_q |-> !s_io_axi_awready && !s_io_axi_wready && !s_io_axi_arready);

  // bank messages name a port that exists
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
      a_rsp_dst :
      assert property (@(posedge clk_i) disable iff (!armed)
          bank_egr_rsp_valid[bank][pipe] |-> int'(bank_egr_rsp[bank][pipe].dst) < Ports);
      a_dat_dst :
      assert property (@(posedge clk_i) disable iff (!armed)
          bank_egr_dat_valid[bank][pipe] && !bank_egr_dat[bank][pipe].to_io
          |-> int'(bank_egr_dat[bank][pipe].dst) < Ports);
    end
  end

  // i/o slave responses hold until taken
  a_io_b_stable :
  assert property (@(posedge clk_i) disable iff (!armed)
      s_io_axi_bvalid && !s_io_axi_bready
      |=> s_io_axi_bvalid && $stable(
      s_io_axi_bid
  ) && $stable(
      s_io_axi_bresp
  ));
  a_io_r_stable :
  assert property (@(posedge clk_i) disable iff (!armed)
      s_io_axi_rvalid && !s_io_axi_rready
      |=> s_io_axi_rvalid && $stable(
      s_io_axi_rid
  ) && $stable(
      s_io_axi_rresp
  ) && $stable(
      s_io_axi_rlast
  ));

endmodule

bind alq_top alq_top_chk #(
    .Ports(Ports)
) u_alq_top_chk (
    .clk_i              (clk_i),
    .rst_n              (rst_n),
    .init_done_q        (init_done_q),
    .l2_l1_req_credit_o (l2_l1_req_credit_o),
    .l2_l1_srsp_credit_o(l2_l1_srsp_credit_o),
    .l2_l1_rsp_valid_o  (l2_l1_rsp_valid_o),
    .l2_l1_dat_valid_o  (l2_l1_dat_valid_o),
    .l2_l1_snp_valid_o  (l2_l1_snp_valid_o),
    .bank_egr_rsp_valid (bank_egr_rsp_valid),
    .bank_egr_rsp       (bank_egr_rsp),
    .bank_egr_dat_valid (bank_egr_dat_valid),
    .bank_egr_dat       (bank_egr_dat),
    .s_io_axi_awready   (s_io_axi_awready),
    .s_io_axi_wready    (s_io_axi_wready),
    .s_io_axi_arready   (s_io_axi_arready),
    .s_io_axi_bvalid    (s_io_axi_bvalid),
    .s_io_axi_bready    (s_io_axi_bready),
    .s_io_axi_bid       (s_io_axi_bid),
    .s_io_axi_bresp     (s_io_axi_bresp),
    .s_io_axi_rvalid    (s_io_axi_rvalid),
    .s_io_axi_rready    (s_io_axi_rready),
    .s_io_axi_rid       (s_io_axi_rid),
    .s_io_axi_rresp     (s_io_axi_rresp),
    .s_io_axi_rlast     (s_io_axi_rlast)
);
