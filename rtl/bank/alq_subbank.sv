module alq_subbank
  import alq_pkg::*;
  import alq_data_pkg::*;
#(
    parameter int unsigned Sets = NumSets,
    parameter int unsigned Ways = NumWays
) (
    input logic clk_i,
    input logic rst_ni,

    // commands from the owning pipe
    input logic cmd_valid_i,
    input queue_cmd_t cmd_i,
    output logic credit_o,

    // corrected write-back of a line
    input logic scrub_valid_i,
    input logic [SetW-1:0] scrub_set_i,
    input logic [WayW-1:0] scrub_way_i,

    // next command, started by the pipe arbiter
    output logic issue_valid_o,
    output row_kind_e issue_kind_o,
    output queue_cmd_t issue_cmd_o,
    input logic start_i,

    // row data
    input logic [RowW-1:0] slot_wdata_i,
    input logic scrub_write_i,
    input logic [RowW-1:0] scrub_wdata_i,
    output logic rvalid_o,
    output logic [RowW-1:0] rdata_o,

    // atomics: a held row skips the read, and the atomic unit ends the command
    input logic atomic_forward_i,
    input logic atomic_done_i,
    input logic atomic_write_i,
    input logic [RowW-1:0] atomic_wdata_i
);

  localparam int unsigned Depth = SubbankQueueDepth;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned ScrubDepth = 4;
  localparam int unsigned ScrubPtrW = $clog2(ScrubDepth);
  localparam int unsigned WayIdxW = $clog2(Ways);
  localparam int unsigned SetsPerSubbank = (Sets > NumSubbanks) ? Sets / NumSubbanks : 1;
  localparam int unsigned Rows = SetsPerSubbank * Ways * BeatsPerLine;
  localparam int unsigned RowAddrW = $clog2(Rows);
  localparam int unsigned WideW = RowAddrW + SetW;

  if (Depth != (1 << PtrW)) begin : g_depth_check
    $error("alq_subbank: the queue depth must be a power of two");
  end

  // row address {set[high:3], way, beat}
  function automatic logic [RowAddrW-1:0] row_of(logic [SetW-1:0] set, logic [WayW-1:0] way,
                                                 logic beat);
    return RowAddrW'((WideW'(set >> SubbankW) << (WayIdxW + 1))
        | (WideW'(way & WayW'(Ways - 1)) << 1) | WideW'(beat));
  endfunction

  function automatic logic [2:0] last_phase(row_kind_e kind);
    case (kind)
      KindWriteSlot: return 3'd4;
      KindScrub: return 3'd5;
      default: return 3'd1;
    endcase
  endfunction

  queue_cmd_t [Depth-1:0] queue_q;
  logic [Depth-1:0] queue_valid_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic push;
  logic pop;
  queue_cmd_t head;
  row_kind_e head_kind;

  logic [ScrubDepth-1:0] scrub_pending_q;
  logic [ScrubDepth-1:0][SetW-1:0] scrub_set_q;
  logic [ScrubDepth-1:0][WayW-1:0] scrub_way_q;
  logic [ScrubPtrW-1:0] scrub_head_q;
  logic [ScrubPtrW-1:0] scrub_tail_q;
  logic scrub_next;
  logic scrub_push;
  logic scrub_pop;
  logic queued_write_hit;
  logic queued_scrub_hit;

  logic active_q;
  logic [2:0] phase_q;
  row_kind_e kind_q;
  logic [SetW-1:0] set_q;
  logic [WayW-1:0] way_q;
  logic beat_q;
  logic running;
  logic credit_q;

  logic sram_req;
  logic sram_write;
  logic [RowAddrW-1:0] sram_addr;
  logic [RowW-1:0] sram_wdata;

  // command queue
  assign push = cmd_valid_i;
  assign pop  = start_i && !scrub_next;
  assign head = queue_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else if (push || pop) begin
      if (push) begin
        queue_valid_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        queue_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q] <= cmd_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= pop;
    end
  end

  assign credit_o = credit_q;

  always_comb begin
    case (head.opcode)
      DaReadVictim: head_kind = KindReadVictim;
      DaReadSlot: head_kind = KindReadSlot;
      DaWriteSlot: head_kind = KindWriteSlot;
      DaSlotGrant: head_kind = KindSlotGrant;
      DaAtomic: head_kind = KindAtomicRmw;
      default: head_kind = KindReadGrant;
    endcase
  end

  // pending write-backs, one per line. A request is dropped when a write of the
  // line is queued or already running, or its line already waits. Once one
  // waits no command starts, so only the reads already started can add to it
  // (three at most, a read every other cycle over the four-cycle ecc latency).
  always_comb begin
    queued_write_hit = active_q && (kind_q == KindWriteSlot) && (set_q == scrub_set_i)
        && (way_q == scrub_way_i);
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (queue_valid_q[slot] && (queue_q[slot].opcode == DaWriteSlot)
          && (queue_q[slot].set == scrub_set_i) && (queue_q[slot].way == scrub_way_i)) begin
        queued_write_hit = 1'b1;
      end
    end
    queued_scrub_hit = 1'b0;
    for (int unsigned slot = 0; slot < ScrubDepth; slot++) begin
      if (scrub_pending_q[slot] && (scrub_set_q[slot] == scrub_set_i)
          && (scrub_way_q[slot] == scrub_way_i)) begin
        queued_scrub_hit = 1'b1;
      end
    end
  end

  assign scrub_next = scrub_pending_q[scrub_head_q];
  assign scrub_push = scrub_valid_i && !queued_write_hit && !queued_scrub_hit;
  assign scrub_pop  = start_i && scrub_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_pending_q <= '0;
      scrub_head_q <= '0;
      scrub_tail_q <= '0;
    end else if (scrub_push || scrub_pop) begin
      if (scrub_push) begin
        scrub_pending_q[scrub_tail_q] <= 1'b1;
        scrub_tail_q <= scrub_tail_q + 1'b1;
      end
      if (scrub_pop) begin
        scrub_pending_q[scrub_head_q] <= 1'b0;
        scrub_head_q <= scrub_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_push) begin
      scrub_set_q[scrub_tail_q] <= scrub_set_i;
      scrub_way_q[scrub_tail_q] <= scrub_way_i;
    end
  end

  // issue
  assign issue_valid_o = !active_q && (scrub_next || queue_valid_q[head_q]);
  assign issue_kind_o  = scrub_next ? KindScrub : head_kind;

  always_comb begin
    issue_cmd_o = head;
    if (scrub_next) begin
      issue_cmd_o.set = scrub_set_q[scrub_head_q];
      issue_cmd_o.way = scrub_way_q[scrub_head_q];
    end
  end

  // phases of the running command, an atomic's ended by the atomic unit
  assign running = (kind_q == KindAtomicRmw) ? !atomic_done_i : (phase_q != last_phase(kind_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q  <= '0;
    end else if (start_i || active_q) begin
      active_q <= start_i || running;
      phase_q  <= start_i ? 3'd1 : phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      kind_q <= issue_kind_o;
      set_q  <= issue_cmd_o.set;
      way_q  <= issue_cmd_o.way;
      beat_q <= issue_cmd_o.amo_offset[LineOffW-1];
    end
  end

  // row operations
  always_comb begin
    sram_req   = 1'b0;
    sram_write = 1'b0;
    sram_addr  = row_of(set_q, way_q, 1'b0);
    sram_wdata = slot_wdata_i;
    if (start_i) begin
      sram_req  = is_read_kind(issue_kind_o);
      sram_addr = row_of(issue_cmd_o.set, issue_cmd_o.way, 1'b0);
      if (issue_kind_o == KindAtomicRmw) begin
        sram_req  = !atomic_forward_i;
        sram_addr = row_of(issue_cmd_o.set, issue_cmd_o.way, issue_cmd_o.amo_offset[LineOffW-1]);
      end
    end else if (active_q) begin
      case (kind_q)
        KindWriteSlot: begin
          sram_req   = (phase_q == 3'd3) || (phase_q == 3'd4);
          sram_write = 1'b1;
          sram_addr  = row_of(set_q, way_q, phase_q == 3'd4);
        end
        KindScrub: begin
          sram_req   = (phase_q == 3'd1) || (scrub_write_i && (phase_q >= 3'd4));
          sram_write = (phase_q >= 3'd4);
          sram_addr  = row_of(set_q, way_q, phase_q[0]);
          sram_wdata = scrub_wdata_i;
        end
        KindSlotGrant: ;
        KindAtomicRmw: begin
          sram_req   = atomic_done_i && atomic_write_i;
          sram_write = 1'b1;
          sram_addr  = row_of(set_q, way_q, beat_q);
          sram_wdata = atomic_wdata_i;
        end
        default: begin
          sram_req  = (phase_q == 3'd1);
          sram_addr = row_of(set_q, way_q, 1'b1);
        end
      endcase
    end
  end

  alq_sram_sp #(
      .DEPTH(Rows),
      .WIDTH(RowW)
  ) u_sram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(sram_req),
      .write_i(sram_write),
      .addr_i(sram_addr),
      .wdata_i(sram_wdata),
      .rvalid_o(rvalid_o),
      .rdata_o(rdata_o)
  );

endmodule
