module alq_io_read_chk
  import alq_pkg::*;
  import alq_io_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [IoReadTags-1:0]      free_q,
    input logic [IoReadTags-1:0][1:0] arrived_q,
    input logic [IoReadTags-1:0]      taken_q,
    input logic                       next_valid_q,
    input logic [IoReadTagW-1:0]      next_tag_q,
    input logic                       cur_valid_q,
    input logic [IoReadTagW-1:0]      cur_tag_q,

    input logic                  rd_req_valid_o,
    input logic                  rd_req_ready_i,
    input logic                  request,
    input txn_t                  free_txn,
    input logic [     BankW-1:0] request_bank,
    input logic                  egr_io_dat_valid_i,
    input logic [IoReadTagW-1:0] arrive_tag,
    input logic [     BankW-1:0] arrive_bank,
    input logic [     BankW-1:0] tag_bank_q         [IoReadTags],
    input logic                  egr_io_dat_beat,
    input logic                  io_egr_dat_credit_o,
    input logic                  data_rvalid,
    input logic [           3:0] r_count,
    input logic                  r_load
);

  localparam int unsigned CreditCountW = $clog2(MaxL1Credits + 1);

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  // line states
  a_taken_held :
  assert property (@(posedge clk_i) disable iff (!armed) (taken_q & free_q) == '0);
  a_next_taken :
  assert property (@(posedge clk_i) disable iff (!armed) next_valid_q |-> taken_q[next_tag_q]);
  a_cur_taken :
  assert property (@(posedge clk_i) disable iff (!armed) cur_valid_q |-> taken_q[cur_tag_q]);
  a_next_cur :
  assert property (@(posedge clk_i) disable iff (!armed)
      next_valid_q && cur_valid_q |-> next_tag_q != cur_tag_q);
  a_request_room :
  assert property (@(posedge clk_i) disable iff (!armed) rd_req_valid_o |-> free_q != '0);

  // a txn is requested in a bank only while no line of that bank holds it
  logic txn_reused;

  always_comb begin
    txn_reused = 1'b0;
    for (int tag = 0; tag < IoReadTags; tag++) begin
      if (!free_q[tag] && tag_bank_q[tag] == request_bank && TxnW'(tag) == free_txn) begin
        txn_reused = 1'b1;
      end
    end
  end

  a_txn_unique_in_bank :
  assert property (@(posedge clk_i) disable iff (!armed) request |-> !txn_reused);

  // data only for a requested line of the bank that sends it, each beat once
  a_dat_live :
  assert property (@(posedge clk_i) disable iff (!armed)
      egr_io_dat_valid_i |-> !free_q[arrive_tag] && tag_bank_q[arrive_tag] == arrive_bank);
  a_dat_once :
  assert property (@(posedge clk_i) disable iff (!armed)
      egr_io_dat_valid_i |-> !arrived_q[arrive_tag][egr_io_dat_beat]);

  // credits held by the egress never exceed the port's
  logic [CreditCountW-1:0] credits_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_out_q <= '0;
    end else if (io_egr_dat_credit_o != egr_io_dat_valid_i) begin
      credits_out_q <= io_egr_dat_credit_o ? credits_out_q + 1'b1 : credits_out_q - 1'b1;
    end
  end

  a_dat_credit :
  assert property (@(posedge clk_i) disable iff (!armed)
      egr_io_dat_valid_i |-> credits_out_q != '0);
  a_credit_limit :
  assert property (@(posedge clk_i) disable iff (!armed)
      credits_out_q <= CreditCountW'(IoDatCredits));

  // r queue
  a_r_room :
  assert property (@(posedge clk_i) disable iff (!armed) data_rvalid |-> r_count < 4'd8 || r_load);
  a_request_held :
  assert property (@(posedge clk_i) disable iff (!armed)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o);

endmodule

bind alq_io_read alq_io_read_chk u_alq_io_read_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .free_q             (free_q),
    .arrived_q          (arrived_q),
    .taken_q            (taken_q),
    .next_valid_q       (next_valid_q),
    .next_tag_q         (next_tag_q),
    .cur_valid_q        (cur_valid_q),
    .cur_tag_q          (cur_tag_q),
    .rd_req_valid_o     (rd_req_valid_o),
    .rd_req_ready_i     (rd_req_ready_i),
    .request            (request),
    .free_txn           (free_tag[TxnW-1:0]),
    .request_bank       (request_bank),
    .egr_io_dat_valid_i (egr_io_dat_valid_i),
    .arrive_tag         (arrive_tag),
    .arrive_bank        (arrive_bank),
    .tag_bank_q         (tag_bank_q),
    .egr_io_dat_beat    (egr_io_dat_i.beat),
    .io_egr_dat_credit_o(io_egr_dat_credit_o),
    .data_rvalid        (data_rvalid),
    .r_count            (r_count),
    .r_load             (r_load)
);
