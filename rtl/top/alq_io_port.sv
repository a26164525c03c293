module alq_io_port
  import alq_pkg::*;
  import alq_io_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input age_t age_i,

    // aw
    input  logic [   IoIdW-1:0] s_axi_awid_i,
    input  logic [     PaW-1:0] s_axi_awaddr_i,
    input  logic [ AxiLenW-1:0] s_axi_awlen_i,
    input  logic [AxiSizeW-1:0] s_axi_awsize_i,
    input  logic [         1:0] s_axi_awburst_i,
    input  logic                s_axi_awlock_i,
    input  logic [         3:0] s_axi_awcache_i,
    input  logic [         2:0] s_axi_awprot_i,
    input  logic [         3:0] s_axi_awqos_i,
    input  logic [ IoUserW-1:0] s_axi_awuser_i,
    input  logic                s_axi_awvalid_i,
    output logic                s_axi_awready_o,

    // w
    input  logic [IoDataW-1:0] s_axi_wdata_i,
    input  logic [IoBytes-1:0] s_axi_wstrb_i,
    input  logic               s_axi_wlast_i,
    input  logic               s_axi_wvalid_i,
    output logic               s_axi_wready_o,

    // b
    output logic [IoIdW-1:0] s_axi_bid_o,
    output logic [      1:0] s_axi_bresp_o,
    output logic             s_axi_bvalid_o,
    input  logic             s_axi_bready_i,

    // ar
    input  logic [   IoIdW-1:0] s_axi_arid_i,
    input  logic [     PaW-1:0] s_axi_araddr_i,
    input  logic [ AxiLenW-1:0] s_axi_arlen_i,
    input  logic [AxiSizeW-1:0] s_axi_arsize_i,
    input  logic [         1:0] s_axi_arburst_i,
    input  logic                s_axi_arlock_i,
    input  logic [         3:0] s_axi_arcache_i,
    input  logic [         2:0] s_axi_arprot_i,
    input  logic [         3:0] s_axi_arqos_i,
    input  logic [ IoUserW-1:0] s_axi_aruser_i,
    input  logic                s_axi_arvalid_i,
    output logic                s_axi_arready_o,

    // r
    output logic [  IoIdW-1:0] s_axi_rid_o,
    output logic [IoDataW-1:0] s_axi_rdata_o,
    output logic [        1:0] s_axi_rresp_o,
    output logic               s_axi_rlast_o,
    output logic               s_axi_rvalid_o,
    input  logic               s_axi_rready_i,

    // request queue heads, one per bank and pipe
    output logic      [NumBanks-1:0][NumPipes-1:0] io_bank_req_valid_o,
    output bank_req_t [NumBanks-1:0][NumPipes-1:0] io_bank_req_o,
    input  logic      [NumBanks-1:0][NumPipes-1:0] bank_io_req_pop_i,

    // write acceptance, ready and commit
    input  logic       [NumBanks-1:0] bank_io_accept_valid_i,
    // the tag is read by the checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  txn_t       [NumBanks-1:0] bank_io_accept_txn_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [NumBanks-1:0] bank_io_ready_valid_i,
    input  io_ready_t  [NumBanks-1:0] bank_io_ready_i,
    output logic       [NumBanks-1:0] io_bank_commit_valid_o,
    output io_commit_t                io_bank_commit_o,
    input  logic       [NumBanks-1:0] bank_io_commit_ready_i,

    // read data from the i/o egress
    input  logic     egr_io_dat_valid_i,
    input  dat_msg_t egr_io_dat_i,
    output logic     io_egr_dat_credit_o
);

  localparam int unsigned Queues = NumBanks * NumPipes;
  localparam int unsigned QueueW = $clog2(Queues);
  localparam int unsigned ReadQueueDepth = 4;

  // exclusive accesses are performed as normal ones and answered OKAY, and
  // every access is coherent, so these fields are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic attributes_unused;
  assign attributes_unused = ^{s_axi_awlock_i, s_axi_awcache_i, s_axi_awprot_i, s_axi_awqos_i,
                               s_axi_arlock_i, s_axi_arcache_i, s_axi_arprot_i, s_axi_arqos_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // writes
  io_burst_t    aw_burst;
  logic         wr_req_valid;
  io_line_req_t wr_req;
  logic         wr_req_pop;

  assign aw_burst = '{
          id: s_axi_awid_i,
          addr: s_axi_awaddr_i,
          len: s_axi_awlen_i,
          size: s_axi_awsize_i,
          burst: s_axi_awburst_i,
          io_class: s_axi_awuser_i
      };

  alq_io_write u_write (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .init_done_i           (init_done_i),
      .age_i                 (age_i),
      .aw_valid_i            (s_axi_awvalid_i),
      .aw_burst_i            (aw_burst),
      .aw_ready_o            (s_axi_awready_o),
      .w_valid_i             (s_axi_wvalid_i),
      .w_data_i              (s_axi_wdata_i),
      .w_strb_i              (s_axi_wstrb_i),
      .w_last_i              (s_axi_wlast_i),
      .w_ready_o             (s_axi_wready_o),
      .b_valid_o             (s_axi_bvalid_o),
      .b_id_o                (s_axi_bid_o),
      .b_resp_o              (s_axi_bresp_o),
      .b_ready_i             (s_axi_bready_i),
      .wr_req_valid_o        (wr_req_valid),
      .wr_req_o              (wr_req),
      .wr_req_pop_i          (wr_req_pop),
      .bank_io_accept_valid_i(bank_io_accept_valid_i),
      .bank_io_ready_valid_i (bank_io_ready_valid_i),
      .bank_io_ready_i       (bank_io_ready_i),
      .io_bank_commit_valid_o(io_bank_commit_valid_o),
      .io_bank_commit_o      (io_bank_commit_o),
      .bank_io_commit_ready_i(bank_io_commit_ready_i)
  );

  // reads
  io_burst_t    ar_burst;
  logic         rd_req_valid;
  io_line_req_t rd_req;
  logic         rd_req_ready;

  assign ar_burst = '{
          id: s_axi_arid_i,
          addr: s_axi_araddr_i,
          len: s_axi_arlen_i,
          size: s_axi_arsize_i,
          burst: s_axi_arburst_i,
          io_class: s_axi_aruser_i
      };

  alq_io_read u_read (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .age_i              (age_i),
      .ar_valid_i         (s_axi_arvalid_i),
      .ar_burst_i         (ar_burst),
      .ar_ready_o         (s_axi_arready_o),
      .r_valid_o          (s_axi_rvalid_o),
      .r_id_o             (s_axi_rid_o),
      .r_data_o           (s_axi_rdata_o),
      .r_resp_o           (s_axi_rresp_o),
      .r_last_o           (s_axi_rlast_o),
      .r_ready_i          (s_axi_rready_i),
      .rd_req_valid_o     (rd_req_valid),
      .rd_req_o           (rd_req),
      .rd_req_ready_i     (rd_req_ready),
      .egr_io_dat_valid_i (egr_io_dat_valid_i),
      .egr_io_dat_i       (egr_io_dat_i),
      .io_egr_dat_credit_o(io_egr_dat_credit_o)
  );

  // request queues, reads queued per bank and pipe. Each queue drives its bank
  // from a head register, and the single write in flight is loaded into the
  // head register of its queue ahead of the reads. A head once loaded stays
  // until its bank pops it.
  logic [QueueW-1:0] rd_queue;
  logic [QueueW-1:0] wr_queue;
  logic [Queues-1:0] rd_push_ready;
  logic [Queues-1:0] wr_load;
  logic [Queues-1:0] wr_pop;
  logic              wr_loaded_q;

  assign rd_queue = {bank_of(rd_req.line), rd_req.line[2]};
  assign wr_queue = {bank_of(wr_req.line), wr_req.line[2]};
  assign rd_req_ready = rd_push_ready[rd_queue];
  assign wr_req_pop = wr_pop != '0;

  // the write half offers its write until the bank pops it, so it is loaded once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_loaded_q <= 1'b0;
    end else if (wr_load != '0) begin
      wr_loaded_q <= 1'b1;
    end else if (wr_req_pop) begin
      wr_loaded_q <= 1'b0;
    end
  end

  for (genvar queue = 0; queue < Queues; queue++) begin : g_queue
    localparam int unsigned Bank = queue / NumPipes;
    localparam int unsigned Pipe = queue % NumPipes;

    logic         rd_valid;
    io_line_req_t rd_head;
    logic         wr_here;
    logic         load;
    logic         rd_load;
    logic         pop;
    logic         head_valid_q;
    logic         head_write_q;
    io_line_req_t head_q;

    assign pop = bank_io_req_pop_i[Bank][Pipe];
    assign wr_here = wr_req_valid && !wr_loaded_q && (wr_queue == QueueW'(queue));
    assign load = !head_valid_q || pop;
    assign wr_load[queue] = load && wr_here;
    assign rd_load = load && !wr_here && rd_valid;
    assign wr_pop[queue] = pop && head_write_q;

    /* verilator lint_off PINCONNECTEMPTY */
    alq_fifo #(
        .DEPTH(ReadQueueDepth),
        .WIDTH($bits(io_line_req_t))
    ) u_read_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(rd_req_valid && (rd_queue == QueueW'(queue))),
        .push_ready_o(rd_push_ready[queue]),
        .push_data_i (rd_req),
        .pop_valid_o (rd_valid),
        .pop_ready_i (rd_load),
        .pop_data_o  (rd_head),
        .count_o     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
        head_write_q <= 1'b0;
      end else if (load) begin
        head_valid_q <= wr_here || rd_valid;
        head_write_q <= wr_here;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_load[queue] || rd_load) begin
        head_q <= wr_here ? wr_req : rd_head;
      end
    end

    assign io_bank_req_valid_o[Bank][Pipe] = head_valid_q;
    assign io_bank_req_o[Bank][Pipe] = '{
            opcode: head_write_q ? OpIoWrite : OpIoRead,
            src: SrcIo,
            line: head_q.line,
            offset: '0,
            txn: head_q.tag,
            amo_op: AmoSwap,
            amo_size64: 1'b0,
            amo_slot: '0,
            mask_index: PortW'(head_q.io_class),
            io_full: head_write_q && head_q.full,
            age: head_q.age
        };
  end

endmodule
