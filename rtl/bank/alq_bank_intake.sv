module alq_bank_intake
  import alq_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned AmoSlots = 8,
    localparam int unsigned Sources = Ports + 2,
    localparam int unsigned Depth = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // queue heads of this pipe in the ingresses, the i/o port and the prefetcher
    input logic [Sources-1:0] ing_bank_req_valid_i,
    input bank_req_t [Sources-1:0] ing_bank_req_i,
    output logic [Sources-1:0] bank_ing_req_pop_o,
    input amo_value_t [Ports-1:0] ing_bank_amo_i,

    // intake heads toward the arbiter
    output logic [Sources-1:0] intake_arb_valid_o,
    output bank_req_t [Sources-1:0] intake_arb_req_o,
    input logic [Sources-1:0] arb_intake_pop_i,

    // operands of the atomic at P3, and the end of its first pass
    input logic [AmoSlotW-1:0] pipe_intake_amo_slot_i,
    output amo_value_t intake_pipe_amo_o,
    input logic pipe_intake_amo_release_i
);

  // operand slots
  logic [AmoSlots-1:0] amo_busy_q;
  logic [AmoSlots-1:0] amo_busy_next;
  amo_value_t [AmoSlots-1:0] amo_value_q;
  logic [AmoSlotW-1:0] amo_free_slot;
  logic [AmoSlots-1:0] amo_alloc;
  logic [AmoSlots-1:0] amo_release;
  logic amo_take;
  amo_value_t amo_offer;

  // atomic heads of the ports
  logic [Ports-1:0] port_atomic;
  logic [Ports-1:0] amo_allow_q;
  logic [Ports-1:0] amo_allow_next;
  logic [Ports-1:0] amo_waiting;
  logic [Ports-1:0] amo_above_q;
  logic [Ports-1:0] amo_above_next;
  logic [Ports-1:0] amo_waiting_above;
  logic [Ports-1:0] amo_candidates;
  logic [Ports-1:0] amo_pick;
  logic amo_slot_left;

  // intake fifos
  logic [Sources-1:0][CountW-1:0] intake_count_q;
  logic [Sources-1:0] intake_full;
  logic [Sources-1:0] intake_push;
  bank_req_t [Sources-1:0] intake_entry;
  bank_req_t [Sources-1:0] intake_head_q;
  bank_req_t [Sources-1:0] intake_tail_q;

  // ingress pops
  // The pop depends only on the head valid, its opcode and flops of this unit,
  // because the ingress gets it late in the cycle. An atomic is taken only
  // from the port chosen in the cycle before, which is also when its slot was
  // known to be free.
  always_comb begin
    for (int unsigned source = 0; source < Sources; source++) begin
      intake_full[source] = intake_count_q[source] == CountW'(Depth);
      intake_push[source] = init_done_i && ing_bank_req_valid_i[source] && !intake_full[source];
    end
    for (int unsigned port = 0; port < Ports; port++) begin
      // A port sends only the opcodes from ReadShared to Atomic, among which two bits mark
      // the atomic. The full compare missed the pop's budget after layout.
      port_atomic[port] = ing_bank_req_i[port].opcode[2] && ing_bank_req_i[port].opcode[0];
      if (port_atomic[port] && !amo_allow_q[port]) begin
        intake_push[port] = 1'b0;
      end
    end
  end

  assign bank_ing_req_pop_o = intake_push;
  assign amo_take = (intake_push[Ports-1:0] & port_atomic) != '0;

  // operand slot choice, from flops
  always_comb begin
    amo_free_slot = '0;
    for (int slot = AmoSlots - 1; slot >= 0; slot--) begin
      if (!amo_busy_q[slot]) begin
        amo_free_slot = AmoSlotW'(slot);
      end
    end
  end

  always_comb begin
    amo_offer = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (amo_allow_q[port]) begin
        amo_offer = amo_offer | ing_bank_amo_i[port];
      end
    end
  end

  assign amo_alloc = amo_take ? (AmoSlots'(1) << amo_free_slot) : '0;
  assign amo_release = pipe_intake_amo_release_i ? (AmoSlots'(1) << pipe_intake_amo_slot_i) : '0;
  assign amo_busy_next = (amo_busy_q | amo_alloc) & ~amo_release;
  assign amo_slot_left = amo_busy_next != '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_busy_q <= '0;
    end else if (amo_take || pipe_intake_amo_release_i) begin
      amo_busy_q <= amo_busy_next;
    end
  end

  // The free slot is written whenever a port holds the turn, taken or not,
  // so that the ingress pop does not drive the operand enables. A turn is
  // only given while a slot is free.
  for (genvar slot = 0; slot < AmoSlots; slot++) begin : g_amo_slot
    always_ff @(posedge clk_i) begin
      if ((amo_allow_q != '0) && (amo_free_slot == AmoSlotW'(slot))) begin
        amo_value_q[slot] <= amo_offer;
      end
    end
  end

  assign intake_pipe_amo_o = amo_value_q[pipe_intake_amo_slot_i];

  // Atomics that stay at their ingress head take turns, starting after the
  // port that took a slot last, this cycle's take included. With none
  // waiting the last choice is kept, so a port that sends atomics back to
  // back takes one a cycle.
  assign amo_waiting = ing_bank_req_valid_i[Ports-1:0] & port_atomic & ~intake_push[Ports-1:0];
  assign amo_above_next = amo_take ? ~((amo_allow_q << 1) - 1'b1) : amo_above_q;
  assign amo_waiting_above = amo_waiting & amo_above_next;
  assign amo_candidates = (amo_waiting_above != '0) ? amo_waiting_above : amo_waiting;
  assign amo_pick = amo_candidates & (~amo_candidates + 1'b1);

  always_comb begin
    if (!amo_slot_left) begin
      amo_allow_next = '0;
    end else if (amo_waiting != '0) begin
      amo_allow_next = amo_pick;
    end else begin
      amo_allow_next = amo_allow_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_allow_q <= '0;
      amo_above_q <= '1;
    end else begin
      amo_allow_q <= amo_allow_next;
      if (amo_take) begin
        amo_above_q <= amo_above_next;
      end
    end
  end

  // two-entry fifo per source, the head always in the same register
  for (genvar source = 0; source < Sources; source++) begin : g_source
    logic head_load;
    logic tail_load;

    always_comb begin
      intake_entry[source] = ing_bank_req_i[source];
      if (source < Ports) begin
        intake_entry[source].amo_slot = amo_free_slot;
      end
    end

    // The entry registers are enabled from the count and the grant alone,
    // because the ingress pop leaves late in the cycle. A register loaded
    // without a push lies outside the count.
    assign head_load = (intake_count_q[source] == '0) || arb_intake_pop_i[source];
    assign tail_load = !intake_full[source];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        intake_count_q[source] <= '0;
      end else if (intake_push[source] != arb_intake_pop_i[source]) begin
        intake_count_q[source] <= intake_push[source] ? intake_count_q[source] + 1'b1
            : intake_count_q[source] - 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (head_load) begin
        intake_head_q[source] <= intake_full[source] ? intake_tail_q[source] : intake_entry[source];
      end
      if (tail_load) begin
        intake_tail_q[source] <= intake_entry[source];
      end
    end

    assign intake_arb_valid_o[source] = intake_count_q[source] != '0;
    assign intake_arb_req_o[source]   = intake_head_q[source];
  end

endmodule
