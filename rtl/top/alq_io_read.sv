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

    // line data from the i/o egress, of whose grant id only the bank is read
    input  logic     egr_io_dat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dat_msg_t egr_io_dat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     io_egr_dat_credit_o
);

  localparam int unsigned SplitDepth = 4;
  localparam int unsigned RDepth = 8;
  localparam int unsigned RCountW = $clog2(RDepth + 1);
  localparam int unsigned RowW = BeatW + WordsPerBeat + 1;

  typedef logic [IoReadTagW-1:0] rd_tag_t;

  // no fill level is needed from the burst queue, nor a count from the credits
  /* verilator lint_off PINCONNECTEMPTY */

  typedef struct packed {
    logic             error;
    beat_poison_t     poison;
    logic [BeatW-1:0] data;
  } rd_row_t;

  // where a line's beats start in its burst
  typedef struct packed {
    logic [IoIdW-1:0]    id;
    logic [PageW-1:0]    addr;
    logic [AxiLenW-1:0]  count;
    logic [AxiLenW-1:0]  len;
    logic [AxiSizeW-1:0] size;
    logic [1:0]          burst;
  } rd_line_t;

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

  // burst queue
  logic      split_space;
  logic      split_valid;
  // the split needs no class from the queue, which is sent with the request
  io_burst_t split_head;
  logic      split_pop;

  assign ar_ready_o = init_done_i && split_space;

  alq_fifo #(
      .DEPTH(SplitDepth),
      .WIDTH($bits(io_burst_t))
  ) u_split_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ar_valid_i && ar_ready_o),
      .push_ready_o(split_space),
      .push_data_i (ar_burst_i),
      .pop_valid_o (split_valid),
      .pop_ready_i (split_pop),
      .pop_data_o  (split_head),
      .count_o     ()
  );

  // tags, taken by a line request and freed by the line's last r beat, lowest first
  logic       [IoReadTags-1:0]             free_q;
  logic                                    tag_free;
  rd_tag_t                                 free_tag;
  logic                                    request;
  logic                                    line_free;
  rd_tag_t                                 cur_tag_q;

  // the low bits of a tag are the request's txn, which must be unique in its
  // bank, and the bank's upper bit per txn tells the two tags of a txn apart
  logic       [     BankW-1:0]             request_bank;
  line_addr_t                              request_line;
  logic       [     BankW-1:0]             tag_bank_q   [IoReadTags];
  logic       [  NumBanks-1:0][IoTags-1:0] txn_busy;
  logic       [  NumBanks-1:0][IoTags-1:0] upper_q;
  logic       [  NumBanks-1:0]             bank_open;
  rd_tag_t    [  NumBanks-1:0]             bank_tag;

  assign request_bank = bank_of(request_line);

  always_comb begin
    txn_busy = '0;
    for (int tag = 0; tag < IoReadTags; tag++) begin
      if (!free_q[tag]) begin
        txn_busy[tag_bank_q[tag]][tag%IoTags] = 1'b1;
      end
    end
  end

  // the lowest open tag of every bank comes from registers only, so that the
  // request's bank, which may come straight from AR, meets just a final select
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_open[bank] = 1'b0;
      bank_tag[bank]  = '0;
      for (int tag = IoReadTags - 1; tag >= 0; tag--) begin
        if (free_q[tag] && !txn_busy[bank][tag%IoTags]) begin
          bank_open[bank] = 1'b1;
          bank_tag[bank]  = IoReadTagW'(tag);
        end
      end
    end
  end

  assign tag_free = bank_open[request_bank];
  assign free_tag = bank_tag[request_bank];

  always_ff @(posedge clk_i) begin
    if (request) begin
      tag_bank_q[free_tag]                      <= request_bank;
      upper_q[request_bank][free_tag[TxnW-1:0]] <= free_tag[TxnW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      for (int tag = 0; tag < IoReadTags; tag++) begin
        if (request && (free_tag == IoReadTagW'(tag))) begin
          free_q[tag] <= 1'b0;
        end else if (line_free && (cur_tag_q == IoReadTagW'(tag))) begin
          free_q[tag] <= 1'b1;
        end
      end
    end
  end

  // Split one line a cycle, so that requests run ahead of the R beats and a
  // late miss is hidden behind the lines already in the buffer. The beats of a
  // line are counted from its first beat, which only a burst's first line can
  // start inside a line.
  logic                split_open_q;
  logic                split_rest_q;
  logic [   PageW-1:0] split_addr_q;
  logic [ AxiLenW-1:0] split_count_q;
  logic [   PageW-1:0] split_addr;
  logic [ AxiLenW-1:0] split_count;
  logic [LineOffW-1:0] split_offset;
  logic [  LineOffW:0] split_beats;
  logic [   PageW-1:0] split_wrap_mask;
  logic [   PageW-1:0] split_line_next;
  logic [   PageW-1:0] split_next;
  logic                split_last;

  assign split_addr = split_open_q ? split_addr_q : split_head.addr[PageW-1:0];
  assign split_count = split_open_q ? split_count_q : '0;
  assign split_offset = split_addr[LineOffW-1:0]
      & ~((LineOffW'(1) << split_head.size) - LineOffW'(1));
  assign split_beats = ((LineOffW + 1)'(LineBytes) - (LineOffW + 1)'(split_offset))
      >> split_head.size;
  assign split_wrap_mask = ((PageW'(split_head.len) + PageW'(1)) << split_head.size) - PageW'(1);

  // a fixed burst, and a wrapping one of at most a line, stay in one line
  assign split_last = (split_head.burst == BurstFixed)
      || ((split_head.burst == BurstWrap) && (split_wrap_mask[PageW-1:LineOffW] == '0))
      || (AxiLenW'(split_beats) > (split_head.len - split_count));

  assign split_line_next = {split_addr[PageW-1:LineOffW] + 1'b1, LineOffW'(0)};
  assign split_next = (split_head.burst == BurstWrap)
      ? ((split_addr & ~split_wrap_mask) | (split_line_next & split_wrap_mask))
      : split_line_next;

  assign request_line = {split_head.addr[PaW-1:PageW], split_addr[PageW-1:LineOffW]};
  assign rd_req_valid_o = split_valid && tag_free && !split_rest_q;
  assign request = rd_req_valid_o && rd_req_ready_i;
  assign split_pop = request && split_last;

  assign rd_req_o = '{
          line: request_line,
          tag: free_tag[TxnW-1:0],
          io_class: split_head.io_class,
          full: 1'b0,
          age: age_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_open_q <= 1'b0;
    end else if (request) begin
      split_open_q <= !split_last;
    end
  end

  // the egress returns half a line a cycle, so a line every other cycle is
  // requested, and a faster split would only queue data in the banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_rest_q <= 1'b0;
    end else begin
      split_rest_q <= request;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request) begin
      split_addr_q  <= split_next;
      split_count_q <= split_count + AxiLenW'(split_beats);
    end
  end

  // line records
  rd_line_t record_q[IoReadTags];

  always_ff @(posedge clk_i) begin
    if (request) begin
      record_q[free_tag] <= '{
          id: split_head.id,
          addr: split_addr,
          count: split_count,
          len: split_head.len,
          size: split_head.size,
          burst: split_head.burst
      };
    end
  end

  // line data, a row per tag and half line; every beat has its row, so each
  // arrival returns its credit at once
  logic                           data_read;
  logic     [  IoReadTagW:0]      data_raddr;
  logic                           data_rvalid;
  rd_row_t                        data_rrow;
  rd_meta_t                       return_meta;
  rd_meta_t                       out_meta;
  logic     [   RCountW-1:0]      r_count;
  logic                           r_space;
  rd_row_t                        arrive_row;
  logic     [IoReadTags-1:0][1:0] arrived_q;
  logic     [     BankW-1:0]      arrive_bank;
  rd_tag_t                        arrive_tag;

  assign arrive_bank = egr_io_dat_i.id[IdW-1-:BankW];
  assign arrive_tag = {upper_q[arrive_bank][egr_io_dat_i.txn], egr_io_dat_i.txn};

  assign arrive_row = '{
          error: egr_io_dat_i.status != StatusOk,
          poison: egr_io_dat_i.poison,
          data: egr_io_dat_i.data
      };

  alq_io_line_buffer #(
      .DEPTH      (2 * IoReadTags),
      .WIDTH      (RowW),
      .META_WIDTH ($bits(rd_meta_t)),
      .QUEUE_DEPTH(RDepth)
  ) u_data_buffer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (data_read),
      .raddr_i      (data_raddr),
      .rmeta_i      (return_meta),
      .rvalid_o     (data_rvalid),
      .rdata_o      (data_rrow),
      .rmeta_o      (out_meta),
      .queue_count_i(r_count),
      .room_o       (r_space),
      .write_i      (egr_io_dat_valid_i),
      .waddr_i      ({arrive_tag, egr_io_dat_i.beat}),
      .wdata_i      (arrive_row),
      .wmask_i      ('1)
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else begin
      for (int tag = 0; tag < IoReadTags; tag++) begin
        for (int beat = 0; beat < BeatsPerLine; beat++) begin
          if (egr_io_dat_valid_i && (arrive_tag == IoReadTagW'(tag))
              && (egr_io_dat_i.beat == 1'(beat))) begin
            arrived_q[tag][beat] <= 1'b1;
          end else if (line_free && (cur_tag_q == IoReadTagW'(tag))) begin
            arrived_q[tag][beat] <= 1'b0;
          end
        end
      end
    end
  end

  // order within an id: a line waits until the previous line of its id has
  // been taken for return, and lines are returned in the order taken
  logic    [IoReadTags-1:0] id_wait;
  logic                     take;
  rd_tag_t                  take_tag;

  alq_io_id_chain #(
      .Tags(IoReadTags),
      .TagW(IoReadTagW)
  ) u_id_chain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .record_i     (request),
      .record_tag_i (free_tag),
      .record_id_i  (split_head.id),
      .release_i    (take),
      .release_tag_i(take_tag),
      .release_id_i (record_q[take_tag].id),
      .wait_o       (id_wait)
  );

  // next line, round robin over the lines that have arrived and are free to go
  logic    [IoReadTags-1:0] taken_q;
  logic    [IoReadTags-1:0] take_request;
  logic    [IoReadTags-1:0] take_grant;
  logic                     next_valid_q;
  rd_tag_t                  next_tag_q;
  logic                     load;

  always_comb begin
    for (int tag = 0; tag < IoReadTags; tag++) begin
      take_request[tag] = !free_q[tag] && !taken_q[tag] && !id_wait[tag] && (arrived_q[tag] == '1);
    end
  end

  alq_arb_rr #(
      .N(IoReadTags)
  ) u_take_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(take_request),
      .grant_o  (take_grant),
      .accept_i (take)
  );

  always_comb begin
    take_tag = '0;
    for (int tag = 0; tag < IoReadTags; tag++) begin
      if (take_grant[tag]) begin
        take_tag = take_tag | IoReadTagW'(tag);
      end
    end
  end

  assign take = (take_request != '0) && (!next_valid_q || load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      for (int tag = 0; tag < IoReadTags; tag++) begin
        if (take && (take_tag == IoReadTagW'(tag))) begin
          taken_q[tag] <= 1'b1;
        end else if (line_free && (cur_tag_q == IoReadTagW'(tag))) begin
          taken_q[tag] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
    end else if (take || load) begin
      next_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      next_tag_q <= take_tag;
    end
  end

  // return of the current line, one beat a cycle; the next line is loaded as
  // the current one ends, and lines of different ids interleave only there
  logic                    cur_valid_q;
  rd_line_t                cur_q;
  logic     [   PageW-1:0] cur_next;
  logic                    cur_last;
  logic                    cur_line_end;
  logic     [QuarterW-1:0] cur_quarter;
  logic                    step;

  assign cur_next = next_beat_addr(cur_q.addr, cur_q.size, cur_q.len, cur_q.burst);
  assign cur_last = cur_q.count == cur_q.len;
  assign cur_line_end = cur_last || (cur_q.addr[PageW-1:LineOffW] != cur_next[PageW-1:LineOffW]);
  assign cur_quarter = cur_q.addr[LineOffW-1:LineOffW-QuarterW];

  assign step = cur_valid_q && r_space;
  assign line_free = step && cur_line_end;
  assign load = next_valid_q && (!cur_valid_q || line_free);
  assign data_read = step;
  assign data_raddr = {cur_tag_q, cur_quarter[1]};

  // a beat of 16 bytes reads both words of its quarter unless it starts in the upper one
  assign return_meta = '{
          id: cur_q.id,
          last: cur_last,
          upper: cur_quarter[0],
          words: {cur_q.addr[3] || (cur_q.size == AxiSizeW'(4)), !cur_q.addr[3]}
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (load || line_free) begin
      cur_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cur_tag_q <= next_tag_q;
      cur_q     <= record_q[next_tag_q];
    end else if (step) begin
      cur_q.addr  <= cur_next;
      cur_q.count <= cur_q.count + AxiLenW'(1);
    end
  end

  // r beats, the oldest in a register that drives the channel
  logic    [1:0] out_poison;
  r_beat_t       out_beat;
  logic          r_queued_valid;
  r_beat_t       r_queued;
  logic          r_load;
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
      .pop_valid_o (r_queued_valid),
      .pop_ready_i (r_load),
      .pop_data_o  (r_queued),
      .count_o     (r_count)
  );

  alq_io_out_reg #(
      .WIDTH($bits(r_beat_t))
  ) u_r_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (r_queued_valid),
      .in_data_i  (r_queued),
      .in_take_o  (r_load),
      .out_valid_o(r_valid_o),
      .out_data_o (r_head),
      .out_done_i (r_valid_o && r_ready_i)
  );

  assign r_id_o   = r_head.id;
  assign r_data_o = r_head.data;
  assign r_resp_o = r_head.resp;
  assign r_last_o = r_head.last;

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
