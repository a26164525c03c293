module alq_io_read
  import alq_pkg::*;
  import alq_io_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input age_t age_i,

    // ar
    input  logic      ar_valid_i,
    input  io_burst_t ar_burst_i,
    output logic      ar_ready_o,

    // r
    output logic               r_valid_o,
    output logic [  IoIdW-1:0] r_id_o,
    output logic [IoDataW-1:0] r_data_o,
    output logic [        1:0] r_resp_o,
    output logic               r_last_o,
    input  logic               r_ready_i,

    // line requests toward the bank queues
    output logic         rd_req_valid_o,
    output io_line_req_t rd_req_o,
    input  logic         rd_req_ready_i,

    // line data from the i/o egress, whose opcode and grant id carry nothing here
    input  logic     egr_io_dat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dat_msg_t egr_io_dat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     io_egr_dat_credit_o
);

  localparam int unsigned SplitDepth = 4;
  localparam int unsigned ReturnDepth = 16;
  localparam int unsigned RDepth = 8;
  localparam int unsigned RCountW = $clog2(RDepth + 1);
  localparam int unsigned RfLatency = 3;
  localparam int unsigned MetaCountW = $clog2(RfLatency + 1);
  localparam int unsigned RowW = BeatW + WordsPerBeat + 1;

  // no fill level is needed from the burst queues, nor a count from the credits
  /* verilator lint_off PINCONNECTEMPTY */

  typedef struct packed {
    logic             error;
    beat_poison_t     poison;
    logic [BeatW-1:0] data;
  } rd_row_t;

  typedef struct packed {
    logic [IoIdW-1:0] id;
    logic             last;
    logic             upper;
    logic [1:0]       words;
  } rd_meta_t;

  typedef struct packed {
    logic [IoIdW-1:0]   id;
    logic [IoDataW-1:0] data;
    logic [1:0]         resp;
    logic               last;
  } r_beat_t;

  // ring pointers: lines requested, lines returned
  logic      [IoPtrW-1:0] alloc_ptr_q;
  logic      [IoPtrW-1:0] head_ptr_q;

  // burst queues, one for the split and one for the return
  logic                   split_space;
  logic                   return_space;
  logic                   ar_fire;
  // the split needs no id and the return no class
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   split_valid;
  io_burst_t              split_head;
  logic                   split_pop;
  logic                   return_valid;
  io_burst_t              return_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   return_pop;

  assign ar_ready_o = init_done_i && split_space && return_space;
  assign ar_fire = ar_valid_i && ar_ready_o;

  alq_fifo #(
      .DEPTH(SplitDepth),
      .WIDTH($bits(io_burst_t))
  ) u_split_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ar_fire),
      .push_ready_o(split_space),
      .push_data_i (ar_burst_i),
      .pop_valid_o (split_valid),
      .pop_ready_i (split_pop),
      .pop_data_o  (split_head),
      .count_o     ()
  );

  alq_fifo #(
      .DEPTH(ReturnDepth),
      .WIDTH($bits(io_burst_t))
  ) u_return_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ar_fire),
      .push_ready_o(return_space),
      .push_data_i (ar_burst_i),
      .pop_valid_o (return_valid),
      .pop_ready_i (return_pop),
      .pop_data_o  (return_head),
      .count_o     ()
  );

  // split, one beat a cycle, a line request where a line starts
  logic               split_open_q;
  logic               split_line_open_q;
  logic [  PageW-1:0] split_addr_q;
  logic [AxiLenW-1:0] split_count_q;
  logic [  PageW-1:0] split_addr;
  logic [  PageW-1:0] split_next;
  logic               split_last;
  logic               split_line_end;
  logic               ring_free;
  logic               split_step;

  assign split_addr = split_open_q ? split_addr_q : split_head.addr[PageW-1:0];
  assign split_next = next_beat_addr(split_addr, split_head.size, split_head.len, split_head.burst);
  assign split_last = (split_open_q ? split_count_q : '0) == split_head.len;
  assign split_line_end = split_last
      || (split_addr[PageW-1:LineOffW] != split_next[PageW-1:LineOffW]);
  assign ring_free = (alloc_ptr_q - head_ptr_q) != IoPtrW'(IoTags);

  assign rd_req_valid_o = split_valid && !split_line_open_q && ring_free;
  assign split_step = split_valid && (split_line_open_q || (ring_free && rd_req_ready_i));
  assign split_pop = split_step && split_last;

  assign rd_req_o = '{
          line: {split_head.addr[PaW-1:PageW], split_addr[PageW-1:LineOffW]},
          tag: alloc_ptr_q[TxnW-1:0],
          io_class: split_head.io_class,
          full: 1'b0,
          age: age_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_open_q      <= 1'b0;
      split_line_open_q <= 1'b0;
    end else if (split_step) begin
      split_open_q      <= !split_last;
      split_line_open_q <= !split_line_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_step) begin
      split_addr_q  <= split_next;
      split_count_q <= (split_open_q ? split_count_q : '0) + AxiLenW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
    end else if (split_step && !split_line_open_q) begin
      alloc_ptr_q <= alloc_ptr_q + IoPtrW'(1);
    end
  end

  // line data, a row per tag and half line; every beat has its row, so each
  // arrival returns its credit at once
  logic                      data_read;
  logic    [    TxnW:0]      data_raddr;
  logic                      data_rvalid;
  rd_row_t                   data_rrow;
  rd_row_t                   arrive_row;
  logic    [IoTags-1:0][1:0] arrived_q;

  assign arrive_row = '{
          error: egr_io_dat_i.status != StatusOk,
          poison: egr_io_dat_i.poison,
          data: egr_io_dat_i.data
      };

  alq_rf_1r1w #(
      .DEPTH(2 * IoTags),
      .WIDTH(RowW)
  ) u_data_rf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .read_i  (data_read),
      .raddr_i (data_raddr),
      .rvalid_o(data_rvalid),
      .rdata_o (data_rrow),
      .write_i (egr_io_dat_valid_i),
      .waddr_i ({egr_io_dat_i.txn, egr_io_dat_i.beat}),
      .wdata_i (arrive_row),
      .wmask_i ('1)
  );

  alq_credit_rx #(
      .CREDITS(IoDatCredits)
  ) u_dat_credit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (init_done_i),
      .free_i         (egr_io_dat_valid_i),
      .credit_return_o(io_egr_dat_credit_o),
      .pending_o      ()
  );

  // return, one beat a cycle in burst order
  logic                      return_open_q;
  logic     [     PageW-1:0] return_addr_q;
  logic     [   AxiLenW-1:0] return_count_q;
  logic     [     PageW-1:0] return_addr;
  logic     [     PageW-1:0] return_next;
  logic                      return_last;
  logic                      return_line_end;
  logic     [  QuarterW-1:0] return_quarter;
  txn_t                      return_tag;
  logic                      return_arrived;
  logic                      return_step;
  logic                      line_free;
  logic     [   RCountW-1:0] r_count;
  logic     [MetaCountW-1:0] r_inflight;
  logic                      r_space;
  rd_meta_t                  return_meta;
  rd_meta_t                  out_meta;

  assign return_addr = return_open_q ? return_addr_q : return_head.addr[PageW-1:0];
  assign return_next = next_beat_addr(
      return_addr, return_head.size, return_head.len, return_head.burst
  );
  assign return_last = (return_open_q ? return_count_q : '0) == return_head.len;
  assign return_line_end = return_last
      || (return_addr[PageW-1:LineOffW] != return_next[PageW-1:LineOffW]);
  assign return_quarter = return_addr[LineOffW-1:LineOffW-QuarterW];
  assign return_tag = head_ptr_q[TxnW-1:0];
  // a line's last beat also waits for the half it does not read, because its
  // tag is freed with that beat and a late beat would land in the next line
  assign return_arrived = (head_ptr_q != alloc_ptr_q) && (return_line_end
      ? (arrived_q[return_tag] == '1) : arrived_q[return_tag][return_quarter[1]]);

  assign r_space = (r_count + RCountW'(r_inflight)) < RCountW'(RDepth);
  assign return_step = return_valid && return_arrived && r_space;
  assign return_pop = return_step && return_last;
  assign line_free = return_step && return_line_end;
  assign data_read = return_step;
  assign data_raddr = {return_tag, return_quarter[1]};

  // a beat of 16 bytes reads both words of its quarter unless it starts in the upper one
  assign return_meta = '{
          id: return_head.id,
          last: return_last,
          upper: return_quarter[0],
          words: {return_addr[3] || (return_head.size == AxiSizeW'(4)), !return_addr[3]}
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_open_q <= 1'b0;
    end else if (return_step) begin
      return_open_q <= !return_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (return_step) begin
      return_addr_q  <= return_next;
      return_count_q <= (return_open_q ? return_count_q : '0) + AxiLenW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ptr_q <= '0;
    end else if (line_free) begin
      head_ptr_q <= head_ptr_q + IoPtrW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else begin
      for (int tag = 0; tag < IoTags; tag++) begin
        for (int beat = 0; beat < BeatsPerLine; beat++) begin
          if (egr_io_dat_valid_i && (egr_io_dat_i.txn == TxnW'(tag))
              && (egr_io_dat_i.beat == 1'(beat))) begin
            arrived_q[tag][beat] <= 1'b1;
          end else if (line_free && (return_tag == TxnW'(tag))) begin
            arrived_q[tag][beat] <= 1'b0;
          end
        end
      end
    end
  end

  alq_delay_line #(
      .STAGES(RfLatency),
      .WIDTH ($bits(rd_meta_t))
  ) u_meta_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(data_read),
      .data_i (return_meta),
      .data_o (out_meta),
      .count_o(r_inflight)
  );

  // r beats
  logic    [1:0] out_poison;
  r_beat_t       out_beat;
  r_beat_t       r_head;

  assign out_poison = out_meta.upper ? data_rrow.poison[3:2] : data_rrow.poison[1:0];
  assign out_beat = '{
          id: out_meta.id,
          data: out_meta.upper ? data_rrow.data[IoDataW+:IoDataW] : data_rrow.data[0+:IoDataW],
          resp: (data_rrow.error || ((out_poison & out_meta.words) != '0)) ? RespSlvErr : RespOkay,
          last: out_meta.last
      };

  alq_fifo #(
      .DEPTH(RDepth),
      .WIDTH($bits(r_beat_t))
  ) u_r_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(data_rvalid),
      .push_ready_o(),
      .push_data_i (out_beat),
      .pop_valid_o (r_valid_o),
      .pop_ready_i (r_ready_i),
      .pop_data_o  (r_head),
      .count_o     (r_count)
  );

  assign r_id_o   = r_head.id;
  assign r_data_o = r_head.data;
  assign r_resp_o = r_head.resp;
  assign r_last_o = r_head.last;

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
