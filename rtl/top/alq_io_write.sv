module alq_io_write
  import alq_pkg::*;
  import alq_io_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input age_t age_i,

    // aw and w
    input  logic                    aw_valid_i,
    input  io_burst_t               aw_burst_i,
    output logic                    aw_ready_o,
    input  logic                    w_valid_i,
    input  logic      [IoDataW-1:0] w_data_i,
    input  logic      [IoBytes-1:0] w_strb_i,
    input  logic                    w_last_i,
    output logic                    w_ready_o,

    // b
    output logic             b_valid_o,
    output logic [IoIdW-1:0] b_id_o,
    output logic [      1:0] b_resp_o,
    input  logic             b_ready_i,

    // line request, held until its bank pops it
    output logic         wr_req_valid_o,
    output io_line_req_t wr_req_o,
    input  logic         wr_req_pop_i,

    // acceptance, ready and commit
    input  logic       [NumBanks-1:0] bank_io_accept_valid_i,
    input  logic       [NumBanks-1:0] bank_io_ready_valid_i,
    input  io_ready_t  [NumBanks-1:0] bank_io_ready_i,
    output logic       [NumBanks-1:0] io_bank_commit_valid_o,
    output io_commit_t                io_bank_commit_o,
    input  logic       [NumBanks-1:0] bank_io_commit_ready_i
);

  localparam int unsigned AwDepth = 4;
  localparam int unsigned IoIds = 1 << IoIdW;
  localparam int unsigned BDepth = 16;
  localparam int unsigned BCountW = $clog2(BDepth + 1);
  localparam int unsigned CommitDepth = 4;
  localparam int unsigned CommitCountW = $clog2(CommitDepth + 1);
  localparam int unsigned HalfBytes = BeatW / 8;

  // no fill level is needed from the queues, nor a valid from the strobe buffer
  /* verilator lint_off PINCONNECTEMPTY */

  typedef struct packed {
    line_addr_t          line;
    logic [IoClassW-1:0] io_class;
    logic                full;
    logic                last;
    logic [IoIdW-1:0]    id;
    age_t                age;
  } wr_record_t;

  typedef struct packed {
    txn_t              tag;
    logic              beat;
    logic [BankW-1:0]  bank;
    logic              fail;
    logic              last;
    logic [IoIdW-1:0]  id;
    logic [EntryW-1:0] entry;
  } commit_meta_t;

  typedef struct packed {
    txn_t             tag;
    logic [BankW-1:0] bank;
    logic             fail;
    logic             last;
    logic [IoIdW-1:0] id;
    io_commit_t       commit;
  } commit_beat_t;

  // burst queue
  logic      aw_space;
  logic      aw_head_valid;
  io_burst_t aw_head;
  logic      aw_pop;

  alq_fifo #(
      .DEPTH(AwDepth),
      .WIDTH($bits(io_burst_t))
  ) u_aw_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_valid_i && init_done_i),
      .push_ready_o(aw_space),
      .push_data_i (aw_burst_i),
      .pop_valid_o (aw_head_valid),
      .pop_ready_i (aw_pop),
      .pop_data_o  (aw_head),
      .count_o     ()
  );

  assign aw_ready_o = init_done_i && aw_space;

  // tags, taken by a line at its first beat and freed by its commit, lowest first
  logic [IoTags-1:0] free_q;
  logic              tag_free;
  txn_t              free_tag;
  logic              line_start;
  logic              commit_done;
  txn_t              commit_tag;

  assign tag_free = free_q != '0;

  always_comb begin
    free_tag = '0;
    for (int tag = IoTags - 1; tag >= 0; tag--) begin
      if (free_q[tag]) begin
        free_tag = TxnW'(tag);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      for (int tag = 0; tag < IoTags; tag++) begin
        if (line_start && (free_tag == TxnW'(tag))) begin
          free_q[tag] <= 1'b0;
        end else if (commit_done && (commit_tag == TxnW'(tag))) begin
          free_q[tag] <= 1'b1;
        end
      end
    end
  end

  // line assembly
  logic                 burst_open_q;
  logic                 line_open_q;
  logic [    PageW-1:0] beat_addr_q;
  logic [LineBytes-1:0] line_strobe_q;
  logic [    PageW-1:0] beat_addr;
  logic [    PageW-1:0] next_addr;
  logic                 beat_line_end;
  logic                 w_fire;
  logic                 line_record;
  txn_t                 line_tag_q;
  txn_t                 beat_tag;
  logic [ QuarterW-1:0] beat_quarter;
  logic [LineBytes-1:0] beat_strobe;
  logic [LineBytes-1:0] line_strobe;
  logic [HalfBytes-1:0] half_strobe;
  logic [    BeatW-1:0] beat_mask;

  assign beat_addr = burst_open_q ? beat_addr_q : aw_head.addr[PageW-1:0];
  assign next_addr = next_beat_addr(beat_addr, aw_head.size, aw_head.len, aw_head.burst);
  assign beat_line_end = w_last_i || (beat_addr[PageW-1:LineOffW] != next_addr[PageW-1:LineOffW]);

  // W needs no init_done term, since no burst is queued before initialisation
  // ends, and the input has too little of its budget left to reach this output
  assign w_ready_o = aw_head_valid && (line_open_q || tag_free);
  assign w_fire = w_valid_i && w_ready_o;
  assign aw_pop = w_fire && w_last_i;
  assign line_start = w_fire && !line_open_q;
  assign line_record = w_fire && beat_line_end;

  assign beat_tag = line_open_q ? line_tag_q : free_tag;
  assign beat_quarter = beat_addr[LineOffW-1:LineOffW-QuarterW];
  assign beat_strobe = LineBytes'(w_strb_i) << (IoBytes * beat_quarter);
  assign line_strobe = (line_open_q ? line_strobe_q : '0) | beat_strobe;
  assign half_strobe = beat_quarter[0] ? {w_strb_i, IoBytes'(0)} : {IoBytes'(0), w_strb_i};

  always_comb begin
    for (int byte_index = 0; byte_index < HalfBytes; byte_index++) begin
      beat_mask[byte_index*8+:8] = {8{half_strobe[byte_index]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q <= 1'b0;
      line_open_q  <= 1'b0;
    end else if (w_fire) begin
      burst_open_q <= !w_last_i;
      line_open_q  <= !beat_line_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_fire) begin
      beat_addr_q   <= next_addr;
      line_strobe_q <= line_strobe;
    end
    if (line_start) begin
      line_tag_q <= free_tag;
    end
  end

  // line buffers, a row per tag and half line
  logic                            data_read;
  logic         [          TxnW:0] data_raddr;
  logic                            data_rvalid;
  logic         [       BeatW-1:0] data_rdata;
  logic         [   LineBytes-1:0] strobe_rdata;
  commit_meta_t                    read_meta;
  commit_meta_t                    out_meta;
  logic         [CommitCountW-1:0] commit_count;
  logic                            read_space;

  alq_io_line_buffer #(
      .DEPTH      (2 * IoTags),
      .WIDTH      (BeatW),
      .META_WIDTH ($bits(commit_meta_t)),
      .WRITE_MASK (1'b1),
      .QUEUE_DEPTH(CommitDepth)
  ) u_data_buffer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (data_read),
      .raddr_i      (data_raddr),
      .rmeta_i      (read_meta),
      .rvalid_o     (data_rvalid),
      .rdata_o      (data_rdata),
      .rmeta_o      (out_meta),
      .queue_count_i(commit_count),
      .room_o       (read_space),
      .write_i      (w_fire),
      .waddr_i      ({beat_tag, beat_quarter[1]}),
      .wdata_i      ({2{w_data_i}}),
      .wmask_i      (beat_mask)
  );

  alq_rf_1r1w #(
      .DEPTH(IoTags),
      .WIDTH(LineBytes)
  ) u_strobe_rf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .read_i  (data_read),
      .raddr_i (data_raddr[TxnW:1]),
      .rvalid_o(),
      .rdata_o (strobe_rdata),
      .write_i (line_record),
      .waddr_i (beat_tag),
      .wdata_i (line_strobe),
      .wmask_i ('1)
  );

  // line records
  wr_record_t record_q[IoTags];

  always_ff @(posedge clk_i) begin
    if (line_record) begin
      record_q[beat_tag] <= '{
          line: {aw_head.addr[PaW-1:PageW], beat_addr[PageW-1:LineOffW]},
          io_class: aw_head.io_class,
          full: &line_strobe,
          last: w_last_i,
          id: aw_head.id,
          age: age_i
      };
    end
  end

  // send in the order of the lines' last beats, one write at a time, and never
  // to a line with an older write between its send and its commit
  logic              send_valid;
  txn_t              send_tag;
  logic              send_fresh_q;
  logic              send_hazard_q;
  logic [IoTags-1:0] sent_q;
  logic [IoTags-1:0] line_match;

  alq_fifo #(
      .DEPTH(IoTags),
      .WIDTH(TxnW)
  ) u_send_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(line_record),
      .push_ready_o(),
      .push_data_i (beat_tag),
      .pop_valid_o (send_valid),
      .pop_ready_i (wr_req_pop_i),
      .pop_data_o  (send_tag),
      .count_o     ()
  );

  always_comb begin
    for (int tag = 0; tag < IoTags; tag++) begin
      line_match[tag] = sent_q[tag] && (record_q[tag].line == record_q[send_tag].line);
    end
  end

  // the compare is registered, so a hazard seen one cycle late is only conservative
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_fresh_q  <= 1'b0;
      send_hazard_q <= 1'b0;
    end else begin
      send_fresh_q  <= send_valid && !wr_req_pop_i;
      send_hazard_q <= |line_match;
    end
  end

  // A write popped by a bank is accepted there when it takes its tracker entry, and the next
  // write to that bank waits for it. Younger writes then never hold the entries that the oldest
  // uncommitted write needs.
  logic [NumBanks-1:0] accept_wait_q;
  logic [BankW-1:0] send_bank;

  assign send_bank = bank_of(record_q[send_tag].line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_wait_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (wr_req_pop_i && send_bank == BankW'(bank)) begin
          accept_wait_q[bank] <= 1'b1;
        end else if (bank_io_accept_valid_i[bank]) begin
          accept_wait_q[bank] <= 1'b0;
        end
      end
    end
  end

  assign wr_req_valid_o = send_valid && send_fresh_q && !send_hazard_q && !accept_wait_q[send_bank];
  assign wr_req_o = '{
          line: record_q[send_tag].line,
          tag: send_tag,
          io_class: record_q[send_tag].io_class,
          full: record_q[send_tag].full,
          age: record_q[send_tag].age
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      for (int tag = 0; tag < IoTags; tag++) begin
        if (wr_req_pop_i && (send_tag == TxnW'(tag))) begin
          sent_q[tag] <= 1'b1;
        end else if (commit_done && (commit_tag == TxnW'(tag))) begin
          sent_q[tag] <= 1'b0;
        end
      end
    end
  end

  // ready from the banks
  logic [IoTags-1:0]               ready_q;
  logic [IoTags-1:0]               fail_q;
  logic [IoTags-1:0][  EntryW-1:0] entry_q;
  logic [IoTags-1:0][NumBanks-1:0] ready_hit;

  always_comb begin
    for (int tag = 0; tag < IoTags; tag++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        ready_hit[tag][bank] = bank_io_ready_valid_i[bank]
            && (bank_io_ready_i[bank].txn == TxnW'(tag));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      for (int tag = 0; tag < IoTags; tag++) begin
        if (line_record && (beat_tag == TxnW'(tag))) begin
          ready_q[tag] <= 1'b0;
        end else if (ready_hit[tag] != '0) begin
          ready_q[tag] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int tag = 0; tag < IoTags; tag++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (ready_hit[tag][bank]) begin
          entry_q[tag] <= bank_io_ready_i[bank].entry;
          fail_q[tag]  <= bank_io_ready_i[bank].status != StatusOk;
        end
      end
    end
  end

  // order within an id: a line waits until the previous line of its id has
  // started its commit read, and the commit queue keeps that order
  logic [IoTags-1:0] id_wait;
  logic              issue;
  txn_t              issue_tag;

  alq_io_id_chain #(
      .Tags(IoTags),
      .TagW(TxnW)
  ) u_id_chain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .record_i     (line_record),
      .record_tag_i (beat_tag),
      .record_id_i  (aw_head.id),
      .release_i    (issue),
      .release_tag_i(issue_tag),
      .release_id_i (record_q[issue_tag].id),
      .wait_o       (id_wait)
  );

  // commit reads, two rows a line, round robin over the lines free to go
  logic [IoTags-1:0] issued_q;
  logic [IoTags-1:0] issue_request;
  logic [IoTags-1:0] issue_grant;
  logic              read_beat_q;
  txn_t              read_tag_q;
  txn_t              read_tag;

  assign issue_request = sent_q & ready_q & ~id_wait & ~issued_q;

  alq_arb_rr #(
      .N(IoTags)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(issue_request),
      .grant_o  (issue_grant),
      .accept_i (issue)
  );

  always_comb begin
    issue_tag = '0;
    for (int tag = 0; tag < IoTags; tag++) begin
      if (issue_grant[tag]) begin
        issue_tag = issue_tag | TxnW'(tag);
      end
    end
  end

  assign data_read = read_space && (read_beat_q || (issue_request != '0));
  assign issue = data_read && !read_beat_q;
  assign read_tag = read_beat_q ? read_tag_q : issue_tag;
  assign data_raddr = {read_tag, read_beat_q};

  assign read_meta = '{
          tag: read_tag,
          beat: read_beat_q,
          bank: bank_of(record_q[read_tag].line),
          fail: fail_q[read_tag],
          last: record_q[read_tag].last,
          id: record_q[read_tag].id,
          entry: entry_q[read_tag]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_beat_q <= 1'b0;
    end else if (data_read) begin
      read_beat_q <= !read_beat_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_tag_q <= issue_tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      for (int tag = 0; tag < IoTags; tag++) begin
        if (issue && (issue_tag == TxnW'(tag))) begin
          issued_q[tag] <= 1'b1;
        end else if (commit_done && (commit_tag == TxnW'(tag))) begin
          issued_q[tag] <= 1'b0;
        end
      end
    end
  end

  // commit beats waiting for their bank; the oldest is moved into a register
  // that drives the bank, because the queue's read mux is too slow for the
  // output budget
  logic         [HalfBytes-1:0] out_strobe;
  commit_beat_t                 out_beat;
  logic                         queued_valid;
  commit_beat_t                 queued;
  logic                         head_load;
  logic                         head_valid;
  // the tag is read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  commit_beat_t                 head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         commit_show;
  logic                         commit_accept;
  logic                         b_space;

  assign out_strobe = out_meta.beat ? strobe_rdata[HalfBytes+:HalfBytes]
                                    : strobe_rdata[0+:HalfBytes];
  assign out_beat = '{
          tag: out_meta.tag,
          bank: out_meta.bank,
          fail: out_meta.fail,
          last: out_meta.last,
          id: out_meta.id,
          commit: '{
              entry: out_meta.entry,
              beat: out_meta.beat,
              strobe: out_strobe,
              data: data_rdata
          }
      };

  alq_fifo #(
      .DEPTH(CommitDepth),
      .WIDTH($bits(commit_beat_t))
  ) u_commit_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(data_rvalid),
      .push_ready_o(),
      .push_data_i (out_beat),
      .pop_valid_o (queued_valid),
      .pop_ready_i (head_load),
      .pop_data_o  (queued),
      .count_o     (commit_count)
  );

  alq_io_out_reg #(
      .WIDTH($bits(commit_beat_t))
  ) u_commit_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queued_valid),
      .in_data_i  (queued),
      .in_take_o  (head_load),
      .out_valid_o(head_valid),
      .out_data_o (head),
      .out_done_i (commit_accept)
  );

  // a burst's last beat is held back while the b queue is full, which only the
  // master can clear
  assign commit_show = head_valid && !(head.commit.beat && head.last && !b_space);
  assign commit_accept = commit_show && bank_io_commit_ready_i[head.bank];
  assign commit_done = commit_accept && head.commit.beat;
  assign commit_tag = head.tag;
  assign io_bank_commit_o = head.commit;

  always_comb begin
    io_bank_commit_valid_o = '0;
    io_bank_commit_valid_o[head.bank] = commit_show;
  end

  // b, with a failure flag per id because the lines of bursts of different ids
  // commit interleaved
  logic [  IoIds-1:0] burst_fail_q;
  logic               head_fail;
  logic               b_push;
  logic               b_push_q;
  logic [  IoIdW+1:0] b_entry_q;
  logic [BCountW-1:0] b_count;

  assign head_fail = burst_fail_q[head.id] || head.fail;
  assign b_push = commit_done && head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_fail_q <= '0;
    end else if (commit_done) begin
      burst_fail_q[head.id] <= !head.last && head_fail;
    end
  end

  // the response enters the b queue a cycle after its commit, because the
  // commit ready arrives too late for the queue's slot enables; the room
  // counts the response on its way
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_push_q <= 1'b0;
    end else begin
      b_push_q <= b_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_push) begin
      b_entry_q <= {head.id, head_fail ? RespSlvErr : RespOkay};
    end
  end

  assign b_space = (BCountW'(b_count) + BCountW'(b_push_q)) < BCountW'(BDepth);

  alq_fifo #(
      .DEPTH(BDepth),
      .WIDTH(IoIdW + 2)
  ) u_b_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(b_push_q),
      .push_ready_o(),
      .push_data_i (b_entry_q),
      .pop_valid_o (b_valid_o),
      .pop_ready_i (b_ready_i),
      .pop_data_o  ({b_id_o, b_resp_o}),
      .count_o     (b_count)
  );

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
