module alq_port_egress_chk
  import alq_pkg::*;
#(
    parameter int unsigned DatDepth = 12,
    localparam int unsigned Lanes = NumBanks * NumPipes,
    localparam int unsigned DatCountW = $clog2(DatDepth + 1),
    localparam int unsigned CreditCountW = $clog2(MaxL1Credits + 1),
    localparam int unsigned GrantIds = 1 << IdW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [    Lanes-1:0] bank_egr_dat_valid_i,
    input dat_msg_t [    Lanes-1:0] bank_egr_dat_i,
    input logic     [    Lanes-1:0] egr_bank_dat_ready_o,
    input logic     [          1:0] dat_write,
    input logic     [DatCountW-1:0] dat_count_q,
    input logic     [DatCountW-1:0] dat_space,

    input logic     [   Lanes-1:0] bank_egr_rsp_valid_i,
    input rsp_msg_t [   Lanes-1:0] bank_egr_rsp_i,
    input logic     [   Lanes-1:0] egr_bank_rsp_ready_o,
    input logic     [NumBanks-1:0] bank_egr_snp_valid_i,
    input snp_msg_t [NumBanks-1:0] bank_egr_snp_i,
    input logic     [NumBanks-1:0] egr_bank_snp_ready_o,

    input logic                       egr_l1_dat_valid_o,
    input msg_id_t                    egr_l1_dat_id,
    input logic                       egr_l1_dat_beat,
    input logic                       l1_egr_dat_credit_i,
    input logic    [CreditCountW-1:0] dat_credits,
    input logic                       egr_l1_rsp_valid_o,
    input logic                       l1_egr_rsp_credit_i,
    input logic    [CreditCountW-1:0] rsp_credits,
    input logic                       egr_l1_snp_valid_o,
    input logic                       l1_egr_snp_credit_i,
    input logic    [CreditCountW-1:0] snp_credits
);

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  // grants whose beat 0 has left
  logic [GrantIds-1:0] grant_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_open_q <= '0;
    end else if (egr_l1_dat_valid_o) begin
      grant_open_q[egr_l1_dat_id] <= !egr_l1_dat_beat;
    end
  end

  // credits
  a_dat_credit :
  assert property (@(posedge clk_i) disable iff (!armed) egr_l1_dat_valid_o |-> dat_credits != '0);
  a_rsp_credit :
  assert property (@(posedge clk_i) disable iff (!armed) egr_l1_rsp_valid_o |-> rsp_credits != '0);
  a_snp_credit :
  assert property (@(posedge clk_i) disable iff (!armed) egr_l1_snp_valid_o |-> snp_credits != '0);
  a_dat_credit_limit :
  assert property (@(posedge clk_i) disable iff (!armed)
      l1_egr_dat_credit_i && !egr_l1_dat_valid_o |-> dat_credits < CreditCountW'(MaxL1Credits));
  a_rsp_credit_limit :
  assert property (@(posedge clk_i) disable iff (!armed)
      l1_egr_rsp_credit_i && !egr_l1_rsp_valid_o |-> rsp_credits < CreditCountW'(MaxL1Credits));
  a_snp_credit_limit :
  assert property (@(posedge clk_i) disable iff (!armed)
      l1_egr_snp_credit_i && !egr_l1_snp_valid_o |-> snp_credits < CreditCountW'(MaxL1Credits));

  // beats of a grant in order
  a_beat0_first :
  assert property (@(posedge clk_i) disable iff (!armed)
      egr_l1_dat_valid_o && !egr_l1_dat_beat |-> !grant_open_q[egr_l1_dat_id]);
  a_beat1_second :
  assert property (@(posedge clk_i) disable iff (!armed)
      egr_l1_dat_valid_o && egr_l1_dat_beat |-> grant_open_q[egr_l1_dat_id]);

  // dat buffer
  a_dat_count :
  assert property (@(posedge clk_i) disable iff (!armed) dat_count_q <= DatCountW'(DatDepth));
  a_dat_write_order :
  assert property (@(posedge clk_i) disable iff (!armed) dat_write[1] |-> dat_write[0]);
  a_dat_write_room :
  assert property (@(posedge clk_i) disable iff (!armed) $countones(
      egr_bank_dat_ready_o
  ) <= int'(dat_space));
  a_lane_ready_valid :
  assert property (@(posedge clk_i) disable iff (!armed)
      (egr_bank_dat_ready_o & ~bank_egr_dat_valid_i) == '0);
  a_lane_not_held :
  assert property (@(posedge clk_i) disable iff (!armed) $countones(
      bank_egr_dat_valid_i
  ) <= 2 && $countones(
      bank_egr_dat_valid_i
  ) <= int'(dat_space) |-> egr_bank_dat_ready_o == bank_egr_dat_valid_i);

  // bank side handshakes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    a_lane_stable :
    assert property (@(posedge clk_i) disable iff (!armed)
        bank_egr_dat_valid_i[lane] && !egr_bank_dat_ready_o[lane]
        |=> bank_egr_dat_valid_i[lane] && $stable(
        bank_egr_dat_i[lane]
    ));
    a_rsp_stable :
    assert property (@(posedge clk_i) disable iff (!armed)
        bank_egr_rsp_valid_i[lane] && !egr_bank_rsp_ready_o[lane]
        |=> bank_egr_rsp_valid_i[lane] && $stable(
        bank_egr_rsp_i[lane]
    ));
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    a_snp_stable :
    assert property (@(posedge clk_i) disable iff (!armed)
        bank_egr_snp_valid_i[bank] && !egr_bank_snp_ready_o[bank]
        |=> bank_egr_snp_valid_i[bank] && $stable(
        bank_egr_snp_i[bank]
    ));
  end

  a_rsp_ready_valid :
  assert property (@(posedge clk_i) disable iff (!armed) $onehot0(
      egr_bank_rsp_ready_o
  ) && (egr_bank_rsp_ready_o & ~bank_egr_rsp_valid_i) == '0);
  a_snp_ready_valid :
  assert property (@(posedge clk_i) disable iff (!armed) $onehot0(
      egr_bank_snp_ready_o
  ) && (egr_bank_snp_ready_o & ~bank_egr_snp_valid_i) == '0);

endmodule

bind alq_port_egress alq_port_egress_chk #(
    .DatDepth(DatDepth)
) u_alq_port_egress_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .bank_egr_dat_valid_i(bank_egr_dat_valid_i),
    .bank_egr_dat_i      (bank_egr_dat_i),
    .egr_bank_dat_ready_o(egr_bank_dat_ready_o),
    .dat_write           (dat_write),
    .dat_count_q         (dat_count_q),
    .dat_space           (dat_space),
    .bank_egr_rsp_valid_i(bank_egr_rsp_valid_i),
    .bank_egr_rsp_i      (bank_egr_rsp_i),
    .egr_bank_rsp_ready_o(egr_bank_rsp_ready_o),
    .bank_egr_snp_valid_i(bank_egr_snp_valid_i),
    .bank_egr_snp_i      (bank_egr_snp_i),
    .egr_bank_snp_ready_o(egr_bank_snp_ready_o),
    .egr_l1_dat_valid_o  (egr_l1_dat_valid_o),
    .egr_l1_dat_id       (egr_l1_dat_o.id),
    .egr_l1_dat_beat     (egr_l1_dat_o.beat),
    .l1_egr_dat_credit_i (l1_egr_dat_credit_i),
    .dat_credits         (dat_credits),
    .egr_l1_rsp_valid_o  (egr_l1_rsp_valid_o),
    .l1_egr_rsp_credit_i (l1_egr_rsp_credit_i),
    .rsp_credits         (rsp_credits),
    .egr_l1_snp_valid_o  (egr_l1_snp_valid_o),
    .l1_egr_snp_credit_i (l1_egr_snp_credit_i),
    .snp_credits         (snp_credits)
);
