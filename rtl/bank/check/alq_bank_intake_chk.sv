module alq_bank_intake_chk
  import alq_pkg::*;
#(
    parameter int unsigned Ports = 8,
    parameter int unsigned AmoSlots = 8,
    localparam int unsigned Sources = Ports + 2,
    localparam int unsigned Depth = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Sources-1:0] ing_bank_req_valid_i,
    input bank_req_t [Ports-1:0] ing_bank_req_i,
    input logic [Sources-1:0] bank_ing_req_pop_o,
    input logic [Sources-1:0] intake_arb_valid_o,
    input bank_req_t [Sources-1:0] intake_arb_req_o,
    input logic [Sources-1:0] arb_intake_pop_i,
    input logic [Sources-1:0][CountW-1:0] intake_count_q,
    input bank_req_t [Sources-1:0] intake_entry,
    input logic [Ports-1:0] port_atomic,
    input logic [Ports-1:0] amo_allow_q,
    input logic amo_take,
    input logic [AmoSlots-1:0] amo_busy_q,
    input logic [AmoSlotW-1:0] pipe_intake_amo_slot_i,
    input logic pipe_intake_amo_release_i
);

  localparam int unsigned WaitCountW = $clog2(Ports + 1);

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  // fifo handshakes
  for (genvar source = 0; source < Sources; source++) begin : g_source
    pop_valid_head :
    assert property (@(posedge clk_i) disable iff (!armed)
        bank_ing_req_pop_o[source] |-> ing_bank_req_valid_i[source]);
    no_push_when_full :
    assert property (@(posedge clk_i) disable iff (!armed)
        bank_ing_req_pop_o[source] |-> intake_count_q[source] < CountW'(Depth));
    no_pop_when_empty :
    assert property (@(posedge clk_i) disable iff (!armed)
        arb_intake_pop_i[source] |-> intake_arb_valid_o[source]);

    // A shadow copy of the fifo, written and read by its own pointers, holds
    // every entry in push order, so the head must match its oldest entry.
    bank_req_t shadow_q[Depth];
    logic [$clog2(Depth)-1:0] shadow_write_q;
    logic [$clog2(Depth)-1:0] shadow_read_q;
    logic [CountW-1:0] shadow_count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_write_q <= '0;
        shadow_read_q  <= '0;
        shadow_count_q <= '0;
      end else begin
        if (bank_ing_req_pop_o[source]) begin
          shadow_write_q <= shadow_write_q + 1'b1;
        end
        if (arb_intake_pop_i[source]) begin
          shadow_read_q <= shadow_read_q + 1'b1;
        end
        shadow_count_q <= shadow_count_q + CountW'(bank_ing_req_pop_o[source])
            - CountW'(arb_intake_pop_i[source]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (bank_ing_req_pop_o[source]) begin
        shadow_q[shadow_write_q] <= intake_entry[source];
      end
    end

    order_kept :
    assert property (@(posedge clk_i) disable iff (!armed)
        intake_arb_valid_o[source] |-> intake_arb_req_o[source] == shadow_q[shadow_read_q]);
    count_kept :
    assert property (@(posedge clk_i) disable iff (!armed)
        intake_count_q[source] == shadow_count_q);
  end

  // operand slots
  one_atomic_allowed :
  assert property (@(posedge clk_i) disable iff (!armed) $onehot0(amo_allow_q));
  atomic_only_when_allowed :
  assert property (@(posedge clk_i) disable iff (!armed)
      (bank_ing_req_pop_o[Ports-1:0] & port_atomic & ~amo_allow_q) == '0);
  slot_free_on_take :
  assert property (@(posedge clk_i) disable iff (!armed) amo_take |-> amo_busy_q != '1);
  release_busy_slot :
  assert property (@(posedge clk_i) disable iff (!armed)
      pipe_intake_amo_release_i |-> amo_busy_q[pipe_intake_amo_slot_i]);

  for (genvar source = 0; source < Ports; source++) begin : g_port
    port_opcode_known :
    assert property (@(posedge clk_i) disable iff (!armed)
        ing_bank_req_valid_i[source] |-> ing_bank_req_i[source].opcode inside {
        OpReadShared, OpReadUnique, OpUpgrade, OpWriteBack, OpEvict, OpAtomic});

    granted_atomic_holds_slot :
    assert property (@(posedge clk_i) disable iff (!armed)
        arb_intake_pop_i[source] && intake_arb_req_o[source].opcode == OpAtomic
        |-> amo_busy_q[intake_arb_req_o[source].amo_slot]);

    // an atomic left at its ingress head sees at most one take by each other port
    logic waiting;
    logic [WaitCountW-1:0] passed_q;

    assign waiting = ing_bank_req_valid_i[source] && port_atomic[source]
        && !bank_ing_req_pop_o[source];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q <= '0;
      end else if (!waiting) begin
        passed_q <= '0;
      end else if (amo_take && passed_q != '1) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    atomic_wait_bounded :
    assert property (@(posedge clk_i) disable iff (!armed) passed_q < WaitCountW'(Ports));
  end

endmodule

bind alq_bank_intake alq_bank_intake_chk #(
    .Ports   (Ports),
    .AmoSlots(AmoSlots)
) u_alq_bank_intake_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .ing_bank_req_valid_i     (ing_bank_req_valid_i),
    .ing_bank_req_i           (ing_bank_req_i[Ports-1:0]),
    .bank_ing_req_pop_o       (bank_ing_req_pop_o),
    .intake_arb_valid_o       (intake_arb_valid_o),
    .intake_arb_req_o         (intake_arb_req_o),
    .arb_intake_pop_i         (arb_intake_pop_i),
    .intake_count_q           (intake_count_q),
    .intake_entry             (intake_entry),
    .port_atomic              (port_atomic),
    .amo_allow_q              (amo_allow_q),
    .amo_take                 (amo_take),
    .amo_busy_q               (amo_busy_q),
    .pipe_intake_amo_slot_i   (pipe_intake_amo_slot_i),
    .pipe_intake_amo_release_i(pipe_intake_amo_release_i)
);
