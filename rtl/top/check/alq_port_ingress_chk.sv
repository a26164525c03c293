module alq_port_ingress_chk
  import alq_pkg::*;
#(
    localparam int unsigned Entries = L2ReqCredits,
    localparam int unsigned EntryIndexW = $clog2(Entries),
    localparam int unsigned Queues = NumBanks * NumPipes,
    localparam int unsigned QueueCountW = $clog2(Entries + 1),
    localparam int unsigned SrspCountW = $clog2(L2SrspCredits + 1),
    localparam int unsigned SrspQueueCountW = $clog2(L2SrspCredits)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input logic l1_ing_req_valid_i,
    input logic ing_l1_req_credit_o,
    input logic req_store,
    input logic req_drop,
    input logic [Entries-1:0] entry_free_q,
    input logic [Entries-1:0] entry_release,
    input logic [QueueCountW-1:0] req_credit_pending,

    input logic [Queues-1:0] queue_push,
    input logic [Queues-1:0] queue_push_ready,
    input logic [Queues-1:0][QueueCountW-1:0] queue_count,
    input logic [Queues-1:0] head_valid_q,
    input bank_req_t [Queues-1:0] head_q,
    input logic [Queues-1:0][EntryIndexW-1:0] head_entry_q,

    input logic      [NumBanks-1:0][NumPipes-1:0] ing_bank_req_valid_o,
    input bank_req_t [NumBanks-1:0][NumPipes-1:0] ing_bank_req_o,
    input logic      [NumBanks-1:0][NumPipes-1:0] bank_ing_req_pop_i,

    input amo_value_t ing_bank_amo_o,
    input logic amo_push,
    input logic amo_push_ready,
    input logic amo_offer_taken,
    input logic amo_offer_valid_q,
    input logic [QueueCountW-1:0] amo_count,
    input bank_req_t entry_q[Entries],

    input logic l1_ing_srsp_valid_i,
    input logic ing_l1_srsp_credit_o,
    input logic srsp_push,
    input logic [SrspQueueCountW-1:0] srsp_count,
    input logic [NumBanks-1:0] srsp_head_valid_q,
    input logic [SrspCountW-1:0] srsp_credit_pending,

    input logic      [NumBanks-1:0] ing_bank_srsp_valid_o,
    input srsp_msg_t                ing_bank_srsp_o,
    input logic      [NumBanks-1:0] bank_ing_srsp_ready_i,

    input logic        ing_ctrl_err_valid_o,
    input err_report_t ing_ctrl_err_o,
    input logic        ctrl_ing_err_ready_i
);

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  // credits held by the l1
  logic [QueueCountW-1:0] req_held_q;
  logic [SrspCountW-1:0] srsp_held_q;
  logic req_send;
  logic srsp_send;

  assign req_send  = l1_ing_req_valid_i && init_done_i;
  assign srsp_send = l1_ing_srsp_valid_i && init_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q  <= '0;
      srsp_held_q <= '0;
    end else begin
      req_held_q  <= req_held_q + QueueCountW'(ing_l1_req_credit_o) - QueueCountW'(req_send);
      srsp_held_q <= srsp_held_q + SrspCountW'(ing_l1_srsp_credit_o) - SrspCountW'(srsp_send);
    end
  end

  function automatic int unsigned queued(logic [Queues-1:0][QueueCountW-1:0] count);
    int unsigned total = 0;
    for (int queue = 0; queue < Queues; queue++) begin
      total += int'(count[queue]);
    end
    return total;
  endfunction

  // reset and initialisation
  a_no_req_before_init :
  assert property (@(posedge clk_i) disable iff (!armed) !init_done_i |-> !req_store && !req_drop);
  a_no_srsp_before_init :
  assert property (@(posedge clk_i) disable iff (!armed) !init_done_i |-> !srsp_push);
  a_no_credit_before_init :
  assert property (@(posedge clk_i) disable iff (!armed)
      !init_done_i |-> !ing_l1_req_credit_o && !ing_l1_srsp_credit_o);

  // l1 obligations
  a_req_needs_credit :
  assert property (@(posedge clk_i) disable iff (!armed) req_send |-> req_held_q != '0);
  a_srsp_needs_credit :
  assert property (@(posedge clk_i) disable iff (!armed) srsp_send |-> srsp_held_q != '0);

  // credit and entry accounting
  a_req_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!armed)
      int'(req_held_q) + int'(req_credit_pending) + $countones(
      ~entry_free_q
  ) == Entries);
  a_srsp_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!armed)
      int'(srsp_held_q) + int'(srsp_credit_pending) + int'(srsp_count) + int'(srsp_head_valid_q != '0)
      == L2SrspCredits);
  a_entries_queued :
  assert property (@(posedge clk_i) disable iff (!armed) $countones(
      ~entry_free_q
  ) == queued(
      queue_count
  ) + $countones(
      head_valid_q
  ));
  a_release_in_use :
  assert property (@(posedge clk_i) disable iff (!armed) (entry_release & entry_free_q) == '0);
  a_queue_push_ready :
  assert property (@(posedge clk_i) disable iff (!armed) (queue_push & ~queue_push_ready) == '0);
  a_one_push :
  assert property (@(posedge clk_i) disable iff (!armed) $onehot0(queue_push));

  // queue heads
  for (genvar queue = 0; queue < Queues; queue++) begin : g_head
    a_head_copy :
    assert property (@(posedge clk_i) disable iff (!armed)
        head_valid_q[queue] |-> !entry_free_q[head_entry_q[queue]]
        && head_q[queue] == entry_q[head_entry_q[queue]]);
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
      a_pop_valid :
      assert property (@(posedge clk_i) disable iff (!armed)
          bank_ing_req_pop_i[bank][pipe] |-> ing_bank_req_valid_o[bank][pipe]);
      a_head_stable :
      assert property (@(posedge clk_i) disable iff (!armed)
          ing_bank_req_valid_o[bank][pipe] && !bank_ing_req_pop_i[bank][pipe]
          |=> ing_bank_req_valid_o[bank][pipe] && $stable(
          ing_bank_req_o[bank][pipe]
      ));
      a_head_routed :
      assert property (@(posedge clk_i) disable iff (!armed)
          ing_bank_req_valid_o[bank][pipe]
          |-> bank_of(
          ing_bank_req_o[bank][pipe].line
      ) == bank && ing_bank_req_o[bank][pipe].line[2] == pipe);
    end
  end

  // atomic operands
  logic [NumBanks-1:0][NumPipes-1:0] atomic_offered;
  logic [Entries-1:0] entry_atomic;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      entry_atomic[entry] = entry_q[entry].opcode == OpAtomic;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_offer_bank
    for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_offer_pipe
      assign atomic_offered[bank][pipe] = ing_bank_req_valid_o[bank][pipe]
          && ing_bank_req_o[bank][pipe].opcode == OpAtomic;
    end
  end

  a_amo_push_ready :
  assert property (@(posedge clk_i) disable iff (!armed) amo_push |-> amo_push_ready);
  a_amo_one_offered :
  assert property (@(posedge clk_i) disable iff (!armed) $onehot0(atomic_offered));
  a_amo_pop_offered :
  assert property (@(posedge clk_i) disable iff (!armed)
      amo_offer_taken == ((atomic_offered & bank_ing_req_pop_i) != '0));
  a_amo_offer_held :
  assert property (@(posedge clk_i) disable iff (!armed)
      amo_offer_valid_q == (atomic_offered != '0));
  a_amo_count :
  assert property (@(posedge clk_i) disable iff (!armed)
      int'(amo_count) + int'(amo_offer_valid_q) == $countones(
      entry_atomic & ~entry_free_q
  ));
  a_amo_stable :
  assert property (@(posedge clk_i) disable iff (!armed)
      atomic_offered != '0 && !amo_offer_taken |=> $stable(
      ing_bank_amo_o
  ));

  // srsp handshake
  a_srsp_one_bank :
  assert property (@(posedge clk_i) disable iff (!armed) $onehot0(ing_bank_srsp_valid_o));
  a_srsp_routed :
  assert property (@(posedge clk_i) disable iff (!armed)
      ing_bank_srsp_valid_o != '0
      |-> ing_bank_srsp_valid_o[ing_bank_srsp_o.id[IdW-1-:BankW]]);
  a_srsp_stable :
  assert property (@(posedge clk_i) disable iff (!armed)
      (ing_bank_srsp_valid_o & ~bank_ing_srsp_ready_i) != '0
      |=> $stable(
      ing_bank_srsp_valid_o
  ) && $stable(
      ing_bank_srsp_o
  ));

  // error report handshake
  a_err_stable :
  assert property (@(posedge clk_i) disable iff (!armed)
      ing_ctrl_err_valid_o && !ctrl_ing_err_ready_i
      |=> ing_ctrl_err_valid_o && $stable(
      ing_ctrl_err_o
  ));

endmodule

bind alq_port_ingress alq_port_ingress_chk u_alq_port_ingress_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .init_done_i          (init_done_i),
    .l1_ing_req_valid_i   (l1_ing_req_valid_i),
    .ing_l1_req_credit_o  (ing_l1_req_credit_o),
    .req_store            (req_store),
    .req_drop             (req_drop),
    .entry_free_q         (entry_free_q),
    .entry_release        (entry_release),
    .req_credit_pending   (req_credit_pending),
    .queue_push           (queue_push),
    .queue_push_ready     (queue_push_ready),
    .queue_count          (queue_count),
    .head_valid_q         (head_valid_q),
    .head_q               (head_q),
    .head_entry_q         (head_entry_q),
    .ing_bank_req_valid_o (ing_bank_req_valid_o),
    .ing_bank_req_o       (ing_bank_req_o),
    .bank_ing_req_pop_i   (bank_ing_req_pop_i),
    .ing_bank_amo_o       (ing_bank_amo_o),
    .amo_push             (amo_push),
    .amo_push_ready       (amo_push_ready),
    .amo_offer_taken      (amo_offer_taken),
    .amo_offer_valid_q    (amo_offer_valid_q),
    .amo_count            (amo_count),
    .entry_q              (entry_q),
    .l1_ing_srsp_valid_i  (l1_ing_srsp_valid_i),
    .ing_l1_srsp_credit_o (ing_l1_srsp_credit_o),
    .srsp_push            (srsp_push),
    .srsp_count           (srsp_count_q),
    .srsp_head_valid_q    (srsp_head_valid_q),
    .srsp_credit_pending  (srsp_credit_pending),
    .ing_bank_srsp_valid_o(ing_bank_srsp_valid_o),
    .ing_bank_srsp_o      (ing_bank_srsp_o),
    .bank_ing_srsp_ready_i(bank_ing_srsp_ready_i),
    .ing_ctrl_err_valid_o (ing_ctrl_err_valid_o),
    .ing_ctrl_err_o       (ing_ctrl_err_o),
    .ctrl_ing_err_ready_i (ctrl_ing_err_ready_i)
);
