module alq_top
  import alq_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Sets = NumSets,
    parameter int unsigned Ways = NumWays,
    parameter int unsigned Trackers = NumTrackers,
    parameter int unsigned Victims = NumVictims
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic irq_o,

    // coherent ports, req
    input  logic    [Ports-1:0]            l1_l2_req_valid_i,
    input  req_op_e [Ports-1:0]            l1_l2_req_opcode_i,
    input  logic    [Ports-1:0][  PaW-1:0] l1_l2_req_addr_i,
    input  txn_t    [Ports-1:0]            l1_l2_req_txn_i,
    input  amo_op_e [Ports-1:0]            l1_l2_req_amo_op_i,
    input  logic    [Ports-1:0]            l1_l2_req_amo_size64_i,
    input  logic    [Ports-1:0][WordW-1:0] l1_l2_req_operand_i,
    input  logic    [Ports-1:0][WordW-1:0] l1_l2_req_compare_i,
    output logic    [Ports-1:0]            l2_l1_req_credit_o,

    // rsp
    output logic    [Ports-1:0]            l2_l1_rsp_valid_o,
    output rsp_op_e [Ports-1:0]            l2_l1_rsp_opcode_o,
    output txn_t    [Ports-1:0]            l2_l1_rsp_txn_o,
    output msg_id_t [Ports-1:0]            l2_l1_rsp_id_o,
    output status_e [Ports-1:0]            l2_l1_rsp_status_o,
    output logic    [Ports-1:0][WordW-1:0] l2_l1_rsp_data_o,
    input  logic    [Ports-1:0]            l1_l2_rsp_credit_i,

    // dat
    output logic         [Ports-1:0]            l2_l1_dat_valid_o,
    output dat_op_e      [Ports-1:0]            l2_l1_dat_opcode_o,
    output txn_t         [Ports-1:0]            l2_l1_dat_txn_o,
    output msg_id_t      [Ports-1:0]            l2_l1_dat_id_o,
    output logic         [Ports-1:0]            l2_l1_dat_beat_o,
    output status_e      [Ports-1:0]            l2_l1_dat_status_o,
    output beat_poison_t [Ports-1:0]            l2_l1_dat_poison_o,
    output logic         [Ports-1:0][BeatW-1:0] l2_l1_dat_data_o,
    input  logic         [Ports-1:0]            l1_l2_dat_credit_i,

    // snp
    output logic    [Ports-1:0]          l2_l1_snp_valid_o,
    output snp_op_e [Ports-1:0]          l2_l1_snp_opcode_o,
    output logic    [Ports-1:0][PaW-1:0] l2_l1_snp_addr_o,
    output msg_id_t [Ports-1:0]          l2_l1_snp_id_o,
    input  logic    [Ports-1:0]          l1_l2_snp_credit_i,

    // srsp
    input  logic         [Ports-1:0]            l1_l2_srsp_valid_i,
    input  srsp_op_e     [Ports-1:0]            l1_l2_srsp_opcode_i,
    input  msg_id_t      [Ports-1:0]            l1_l2_srsp_id_i,
    input  logic         [Ports-1:0]            l1_l2_srsp_beat_i,
    input  logic         [Ports-1:0]            l1_l2_srsp_dirty_i,
    input  logic         [Ports-1:0]            l1_l2_srsp_keep_shared_i,
    input  beat_poison_t [Ports-1:0]            l1_l2_srsp_poison_i,
    input  logic         [Ports-1:0][BeatW-1:0] l1_l2_srsp_data_i,
    output logic         [Ports-1:0]            l2_l1_srsp_credit_o,

    // memory master 0, banks 0 and 1
    output logic [  MemIdW-1:0] m0_axi_awid,
    output logic [     PaW-1:0] m0_axi_awaddr,
    output logic [         7:0] m0_axi_awlen,
    output logic [         2:0] m0_axi_awsize,
    output logic [         1:0] m0_axi_awburst,
    output logic                m0_axi_awlock,
    output logic [         3:0] m0_axi_awcache,
    output logic [         2:0] m0_axi_awprot,
    output logic [         3:0] m0_axi_awqos,
    output logic                m0_axi_awvalid,
    input  logic                m0_axi_awready,
    output logic [   BeatW-1:0] m0_axi_wdata,
    output logic [ BeatW/8-1:0] m0_axi_wstrb,
    output logic                m0_axi_wlast,
    output logic [MemUserW-1:0] m0_axi_wuser,
    output logic                m0_axi_wvalid,
    input  logic                m0_axi_wready,
    input  logic [  MemIdW-1:0] m0_axi_bid,
    input  logic [         1:0] m0_axi_bresp,
    input  logic                m0_axi_bvalid,
    output logic                m0_axi_bready,
    output logic [  MemIdW-1:0] m0_axi_arid,
    output logic [     PaW-1:0] m0_axi_araddr,
    output logic [         7:0] m0_axi_arlen,
    output logic [         2:0] m0_axi_arsize,
    output logic [         1:0] m0_axi_arburst,
    output logic                m0_axi_arlock,
    output logic [         3:0] m0_axi_arcache,
    output logic [         2:0] m0_axi_arprot,
    output logic [         3:0] m0_axi_arqos,
    output logic                m0_axi_arvalid,
    input  logic                m0_axi_arready,
    input  logic [  MemIdW-1:0] m0_axi_rid,
    input  logic [   BeatW-1:0] m0_axi_rdata,
    input  logic [         1:0] m0_axi_rresp,
    input  logic                m0_axi_rlast,
    input  logic [MemUserW-1:0] m0_axi_ruser,
    input  logic                m0_axi_rvalid,
    output logic                m0_axi_rready,

    // memory master 1, banks 2 and 3
    output logic [  MemIdW-1:0] m1_axi_awid,
    output logic [     PaW-1:0] m1_axi_awaddr,
    output logic [         7:0] m1_axi_awlen,
    output logic [         2:0] m1_axi_awsize,
    output logic [         1:0] m1_axi_awburst,
    output logic                m1_axi_awlock,
    output logic [         3:0] m1_axi_awcache,
    output logic [         2:0] m1_axi_awprot,
    output logic [         3:0] m1_axi_awqos,
    output logic                m1_axi_awvalid,
    input  logic                m1_axi_awready,
    output logic [   BeatW-1:0] m1_axi_wdata,
    output logic [ BeatW/8-1:0] m1_axi_wstrb,
    output logic                m1_axi_wlast,
    output logic [MemUserW-1:0] m1_axi_wuser,
    output logic                m1_axi_wvalid,
    input  logic                m1_axi_wready,
    input  logic [  MemIdW-1:0] m1_axi_bid,
    input  logic [         1:0] m1_axi_bresp,
    input  logic                m1_axi_bvalid,
    output logic                m1_axi_bready,
    output logic [  MemIdW-1:0] m1_axi_arid,
    output logic [     PaW-1:0] m1_axi_araddr,
    output logic [         7:0] m1_axi_arlen,
    output logic [         2:0] m1_axi_arsize,
    output logic [         1:0] m1_axi_arburst,
    output logic                m1_axi_arlock,
    output logic [         3:0] m1_axi_arcache,
    output logic [         2:0] m1_axi_arprot,
    output logic [         3:0] m1_axi_arqos,
    output logic                m1_axi_arvalid,
    input  logic                m1_axi_arready,
    input  logic [  MemIdW-1:0] m1_axi_rid,
    input  logic [   BeatW-1:0] m1_axi_rdata,
    input  logic [         1:0] m1_axi_rresp,
    input  logic                m1_axi_rlast,
    input  logic [MemUserW-1:0] m1_axi_ruser,
    input  logic                m1_axi_rvalid,
    output logic                m1_axi_rready,

    // i/o slave
    input  logic [    IoIdW-1:0] s_io_axi_awid,
    input  logic [      PaW-1:0] s_io_axi_awaddr,
    input  logic [          7:0] s_io_axi_awlen,
    input  logic [          2:0] s_io_axi_awsize,
    input  logic [          1:0] s_io_axi_awburst,
    input  logic                 s_io_axi_awlock,
    input  logic [          3:0] s_io_axi_awcache,
    input  logic [          2:0] s_io_axi_awprot,
    input  logic [          3:0] s_io_axi_awqos,
    input  logic [  IoUserW-1:0] s_io_axi_awuser,
    input  logic                 s_io_axi_awvalid,
    output logic                 s_io_axi_awready,
    input  logic [  IoDataW-1:0] s_io_axi_wdata,
    input  logic [IoDataW/8-1:0] s_io_axi_wstrb,
    input  logic                 s_io_axi_wlast,
    input  logic                 s_io_axi_wvalid,
    output logic                 s_io_axi_wready,
    output logic [    IoIdW-1:0] s_io_axi_bid,
    output logic [          1:0] s_io_axi_bresp,
    output logic                 s_io_axi_bvalid,
    input  logic                 s_io_axi_bready,
    input  logic [    IoIdW-1:0] s_io_axi_arid,
    input  logic [      PaW-1:0] s_io_axi_araddr,
    input  logic [          7:0] s_io_axi_arlen,
    input  logic [          2:0] s_io_axi_arsize,
    input  logic [          1:0] s_io_axi_arburst,
    input  logic                 s_io_axi_arlock,
    input  logic [          3:0] s_io_axi_arcache,
    input  logic [          2:0] s_io_axi_arprot,
    input  logic [          3:0] s_io_axi_arqos,
    input  logic [  IoUserW-1:0] s_io_axi_aruser,
    input  logic                 s_io_axi_arvalid,
    output logic                 s_io_axi_arready,
    output logic [    IoIdW-1:0] s_io_axi_rid,
    output logic [  IoDataW-1:0] s_io_axi_rdata,
    output logic [          1:0] s_io_axi_rresp,
    output logic                 s_io_axi_rlast,
    output logic                 s_io_axi_rvalid,
    input  logic                 s_io_axi_rready,

    // control
    input  logic [  ApbAddrW-1:0] s_apb_paddr,
    input  logic                  s_apb_psel,
    input  logic                  s_apb_penable,
    input  logic                  s_apb_pwrite,
    input  logic [  ApbDataW-1:0] s_apb_pwdata,
    input  logic [ApbDataW/8-1:0] s_apb_pstrb,
    input  logic [           2:0] s_apb_pprot,
    output logic [  ApbDataW-1:0] s_apb_prdata,
    output logic                  s_apb_pready,
    output logic                  s_apb_pslverr
);

  localparam int unsigned Lanes = NumBanks * NumPipes;
  localparam int unsigned Sources = Ports + 2;
  localparam int unsigned MemPorts = 2;
  localparam int unsigned BanksPerMem = NumBanks / MemPorts;

  // reset, initialisation and request age
  logic                rst_n;
  logic [NumBanks-1:0] bank_init_done;
  logic                init_done_q;
  age_t                age_q;

  alq_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &bank_init_done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      age_q <= age_q + 1'b1;
    end
  end

  // port ingress
  logic        [Ports-1:0][NumBanks-1:0][NumPipes-1:0] ing_bank_req_valid;
  bank_req_t   [Ports-1:0][NumBanks-1:0][NumPipes-1:0] ing_bank_req;
  logic        [Ports-1:0][NumBanks-1:0][NumPipes-1:0] bank_ing_req_pop;
  amo_value_t  [Ports-1:0]                             ing_bank_amo;
  logic        [Ports-1:0][NumBanks-1:0]               ing_bank_srsp_valid;
  srsp_msg_t   [Ports-1:0]                             ing_bank_srsp;
  logic        [Ports-1:0][NumBanks-1:0]               bank_ing_srsp_ready;
  logic        [Ports-1:0]                             ing_ctrl_req;
  logic        [Ports-1:0]                             ing_ctrl_err_valid;
  err_report_t [Ports-1:0]                             ing_ctrl_err;
  logic        [Ports-1:0]                             ctrl_ing_err_ready;

  for (genvar port = 0; port < Ports; port++) begin : g_ingress
    req_msg_t  l1_req;
    srsp_msg_t l1_srsp;

    assign l1_req.opcode = l1_l2_req_opcode_i[port];
    assign l1_req.addr = l1_l2_req_addr_i[port];
    assign l1_req.txn = l1_l2_req_txn_i[port];
    assign l1_req.amo_op = l1_l2_req_amo_op_i[port];
    assign l1_req.amo_size64 = l1_l2_req_amo_size64_i[port];
    assign l1_req.operand = l1_l2_req_operand_i[port];
    assign l1_req.compare = l1_l2_req_compare_i[port];

    assign l1_srsp.opcode = l1_l2_srsp_opcode_i[port];
    assign l1_srsp.id = l1_l2_srsp_id_i[port];
    assign l1_srsp.beat = l1_l2_srsp_beat_i[port];
    assign l1_srsp.dirty = l1_l2_srsp_dirty_i[port];
    assign l1_srsp.keep_shared = l1_l2_srsp_keep_shared_i[port];
    assign l1_srsp.poison = l1_l2_srsp_poison_i[port];
    assign l1_srsp.data = l1_l2_srsp_data_i[port];

    alq_port_ingress #(
        .PortId(port)
    ) u_ingress (
        .clk_i                (clk_i),
        .rst_ni               (rst_n),
        .init_done_i          (init_done_q),
        .age_i                (age_q),
        .l1_ing_req_valid_i   (l1_l2_req_valid_i[port]),
        .l1_ing_req_i         (l1_req),
        .ing_l1_req_credit_o  (l2_l1_req_credit_o[port]),
        .l1_ing_srsp_valid_i  (l1_l2_srsp_valid_i[port]),
        .l1_ing_srsp_i        (l1_srsp),
        .ing_l1_srsp_credit_o (l2_l1_srsp_credit_o[port]),
        .ing_bank_req_valid_o (ing_bank_req_valid[port]),
        .ing_bank_req_o       (ing_bank_req[port]),
        .bank_ing_req_pop_i   (bank_ing_req_pop[port]),
        .ing_bank_amo_o       (ing_bank_amo[port]),
        .ing_bank_srsp_valid_o(ing_bank_srsp_valid[port]),
        .ing_bank_srsp_o      (ing_bank_srsp[port]),
        .bank_ing_srsp_ready_i(bank_ing_srsp_ready[port]),
        .ing_ctrl_req_o       (ing_ctrl_req[port]),
        .ing_ctrl_err_valid_o (ing_ctrl_err_valid[port]),
        .ing_ctrl_err_o       (ing_ctrl_err[port]),
        .ctrl_ing_err_ready_i (ctrl_ing_err_ready[port])
    );
  end

  // prefetcher, trained on the reads and read-uniques that the ingresses accept
  localparam int unsigned FreeCountW = $clog2(Trackers + 1);
  localparam int unsigned PfDistanceW = 5;

  logic                                         ctrl_pf_enable;
  logic       [PfDistanceW-1:0]                 ctrl_pf_distance;
  logic       [ FreeCountW-1:0]                 ctrl_pf_threshold;
  logic       [      Ports-1:0]                 ing_pf_valid;
  line_addr_t [      Ports-1:0]                 ing_pf_line;
  logic       [   NumBanks-1:0][FreeCountW-1:0] bank_pf_free;
  logic       [   NumBanks-1:0][  NumPipes-1:0] pf_bank_req_valid;
  bank_req_t  [   NumBanks-1:0][  NumPipes-1:0] pf_bank_req;
  logic       [   NumBanks-1:0][  NumPipes-1:0] bank_pf_req_pop;
  logic                                         pf_ctrl_issued;
  logic                                         pf_ctrl_dropped;
  logic                                         pf_ctrl_used;

  for (genvar port = 0; port < Ports; port++) begin : g_pf_tap
    assign ing_pf_valid[port] = l1_l2_req_valid_i[port] && init_done_q &&
        l1_l2_req_opcode_i[port] inside {ReqReadShared, ReqReadUnique};
    assign ing_pf_line[port] = l1_l2_req_addr_i[port][PaW-1:LineOffW];
  end

  alq_prefetch #(
      .Ports   (Ports),
      .Trackers(Trackers)
  ) u_prefetch (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .age_i              (age_q),
      .ctrl_pf_enable_i   (ctrl_pf_enable),
      .ctrl_pf_distance_i (ctrl_pf_distance),
      .ctrl_pf_threshold_i(ctrl_pf_threshold),
      .ing_pf_valid_i     (ing_pf_valid),
      .ing_pf_line_i      (ing_pf_line),
      .bank_pf_free_i     (bank_pf_free),
      .pf_bank_req_valid_o(pf_bank_req_valid),
      .pf_bank_req_o      (pf_bank_req),
      .bank_pf_req_pop_i  (bank_pf_req_pop),
      .pf_ctrl_issued_o   (pf_ctrl_issued),
      .pf_ctrl_dropped_o  (pf_ctrl_dropped),
      .pf_ctrl_used_o     (pf_ctrl_used)
  );

  // banks
  logic         [    NumBanks-1:0][NumPipes-1:0] bank_egr_rsp_valid;
  bank_rsp_t    [    NumBanks-1:0][NumPipes-1:0] bank_egr_rsp;
  logic         [    NumBanks-1:0][NumPipes-1:0] egr_bank_rsp_ready;
  logic         [    NumBanks-1:0][NumPipes-1:0] bank_egr_dat_valid;
  bank_dat_t    [    NumBanks-1:0][NumPipes-1:0] bank_egr_dat;
  logic         [    NumBanks-1:0][NumPipes-1:0] egr_bank_dat_ready;
  logic         [    NumBanks-1:0][   Ports-1:0] bank_egr_snp_valid;
  snp_msg_t     [    NumBanks-1:0]               bank_egr_snp;
  logic         [    NumBanks-1:0][   Ports-1:0] egr_bank_snp_ready;
  logic         [    NumBanks-1:0]               bank_mem_rd_valid;
  mem_rd_req_t  [    NumBanks-1:0]               bank_mem_rd;
  logic         [    NumBanks-1:0]               mem_bank_rd_ready;
  logic         [    NumBanks-1:0]               mem_bank_rdat_valid;
  mem_rd_dat_t  [    NumBanks-1:0]               mem_bank_rdat;
  logic         [    NumBanks-1:0]               bank_mem_wr_valid;
  mem_wr_req_t  [    NumBanks-1:0]               bank_mem_wr;
  logic         [    NumBanks-1:0]               mem_bank_wr_ready;
  logic         [    NumBanks-1:0]               bank_mem_wdat_valid;
  mem_wr_dat_t  [    NumBanks-1:0]               bank_mem_wdat;
  logic         [    NumBanks-1:0]               mem_bank_wdat_ready;
  logic         [    NumBanks-1:0]               mem_bank_wr_done_valid;
  mem_wr_done_t [    NumBanks-1:0]               mem_bank_wr_done;
  way_mask_t    [       Ports-1:0]               ctrl_bank_port_mask;
  way_mask_t    [NumIoClasses-1:0]               ctrl_bank_io_mask;
  ecc_inject_t  [    NumBanks-1:0]               ctrl_bank_inject;
  bank_events_t [    NumBanks-1:0]               bank_ctrl_events;
  logic         [    NumBanks-1:0]               bank_ctrl_err_valid;
  err_report_t  [    NumBanks-1:0]               bank_ctrl_err;

  // i/o port requests, write ready and commit
  logic         [    NumBanks-1:0][NumPipes-1:0] io_bank_req_valid;
  bank_req_t    [    NumBanks-1:0][NumPipes-1:0] io_bank_req;
  logic         [    NumBanks-1:0][NumPipes-1:0] bank_io_req_pop;
  logic         [    NumBanks-1:0]               bank_io_accept_valid;
  txn_t         [    NumBanks-1:0]               bank_io_accept_txn;
  logic         [    NumBanks-1:0]               bank_io_ready_valid;
  io_ready_t    [    NumBanks-1:0]               bank_io_ready;
  logic         [    NumBanks-1:0]               io_bank_commit_valid;
  io_commit_t                                    io_bank_commit;
  logic         [    NumBanks-1:0]               bank_io_commit_ready;

  // maintenance
  logic                                          ctrl_maint_start;
  maint_cmd_t                                    ctrl_maint_cmd;
  logic                                          maint_ctrl_busy;
  logic                                          maint_ctrl_done;
  logic                                          maint_ctrl_wr_err;
  logic         [    NumBanks-1:0][NumPipes-1:0] maint_bank_valid;
  maint_op_t    [    NumBanks-1:0][NumPipes-1:0] maint_bank_op;
  logic         [    NumBanks-1:0][NumPipes-1:0] bank_maint_take;
  logic         [    NumBanks-1:0][NumPipes-1:0] bank_maint_rsp_valid;
  logic         [    NumBanks-1:0][NumPipes-1:0] bank_maint_retry;
  maint_op_t    [    NumBanks-1:0][NumPipes-1:0] bank_maint_rsp_op;
  logic         [    NumBanks-1:0]               bank_maint_busy;
  logic         [    NumBanks-1:0]               maint_bank_drain;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic      [Sources-1:0][NumPipes-1:0] src_req_valid;
    bank_req_t [Sources-1:0][NumPipes-1:0] src_req;
    logic      [  Ports-1:0]               port_srsp_valid;
    logic      [  Ports-1:0]               port_srsp_ready;
    logic      [Sources-1:0][NumPipes-1:0] src_req_pop;

    for (genvar src = 0; src < Sources; src++) begin : g_src
      if (src < Ports) begin : g_port
        assign src_req_valid[src] = ing_bank_req_valid[src][bank];
        assign src_req[src] = ing_bank_req[src][bank];
        assign bank_ing_req_pop[src][bank] = src_req_pop[src];
      end else if (src == Ports) begin : g_io
        assign src_req_valid[src] = io_bank_req_valid[bank];
        assign src_req[src] = io_bank_req[bank];
        assign bank_io_req_pop[bank] = src_req_pop[src];
      end else begin : g_prefetch
        assign src_req_valid[src] = pf_bank_req_valid[bank];
        assign src_req[src] = pf_bank_req[bank];
        assign bank_pf_req_pop[bank] = src_req_pop[src];
      end
    end

    for (genvar port = 0; port < Ports; port++) begin : g_port
      assign port_srsp_valid[port] = ing_bank_srsp_valid[port][bank];
      assign bank_ing_srsp_ready[port][bank] = port_srsp_ready[port];
    end

    alq_bank #(
        .Ports   (Ports),
        .Sets    (Sets),
        .Ways    (Ways),
        .Trackers(Trackers),
        .Victims (Victims),
        .BankId  (BankW'(bank))
    ) u_bank (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_n),
        .bank_init_done_o        (bank_init_done[bank]),
        .ing_bank_req_valid_i    (src_req_valid),
        .ing_bank_req_i          (src_req),
        .bank_ing_req_pop_o      (src_req_pop),
        .ing_bank_amo_i          (ing_bank_amo),
        .ing_bank_srsp_valid_i   (port_srsp_valid),
        .ing_bank_srsp_i         (ing_bank_srsp),
        .bank_ing_srsp_ready_o   (port_srsp_ready),
        .bank_egr_rsp_valid_o    (bank_egr_rsp_valid[bank]),
        .bank_egr_rsp_o          (bank_egr_rsp[bank]),
        .egr_bank_rsp_ready_i    (egr_bank_rsp_ready[bank]),
        .bank_egr_dat_valid_o    (bank_egr_dat_valid[bank]),
        .bank_egr_dat_o          (bank_egr_dat[bank]),
        .egr_bank_dat_ready_i    (egr_bank_dat_ready[bank]),
        .bank_egr_snp_valid_o    (bank_egr_snp_valid[bank]),
        .bank_egr_snp_o          (bank_egr_snp[bank]),
        .egr_bank_snp_ready_i    (egr_bank_snp_ready[bank]),
        .bank_io_accept_valid_o  (bank_io_accept_valid[bank]),
        .bank_io_accept_txn_o    (bank_io_accept_txn[bank]),
        .bank_io_ready_valid_o   (bank_io_ready_valid[bank]),
        .bank_io_ready_o         (bank_io_ready[bank]),
        .io_bank_commit_valid_i  (io_bank_commit_valid[bank]),
        .io_bank_commit_i        (io_bank_commit),
        .bank_io_commit_ready_o  (bank_io_commit_ready[bank]),
        .bank_mem_rd_valid_o     (bank_mem_rd_valid[bank]),
        .bank_mem_rd_o           (bank_mem_rd[bank]),
        .mem_bank_rd_ready_i     (mem_bank_rd_ready[bank]),
        .mem_bank_rdat_valid_i   (mem_bank_rdat_valid[bank]),
        .mem_bank_rdat_i         (mem_bank_rdat[bank]),
        .bank_mem_wr_valid_o     (bank_mem_wr_valid[bank]),
        .bank_mem_wr_o           (bank_mem_wr[bank]),
        .mem_bank_wr_ready_i     (mem_bank_wr_ready[bank]),
        .bank_mem_wdat_valid_o   (bank_mem_wdat_valid[bank]),
        .bank_mem_wdat_o         (bank_mem_wdat[bank]),
        .mem_bank_wdat_ready_i   (mem_bank_wdat_ready[bank]),
        .mem_bank_wr_done_valid_i(mem_bank_wr_done_valid[bank]),
        .mem_bank_wr_done_i      (mem_bank_wr_done[bank]),
        .ctrl_bank_port_mask_i   (ctrl_bank_port_mask),
        .ctrl_bank_io_mask_i     (ctrl_bank_io_mask),
        .ctrl_bank_inject_i      (ctrl_bank_inject[bank]),
        .bank_ctrl_events_o      (bank_ctrl_events[bank]),
        .bank_ctrl_err_valid_o   (bank_ctrl_err_valid[bank]),
        .bank_ctrl_err_o         (bank_ctrl_err[bank]),
        .bank_pf_free_o          (bank_pf_free[bank]),
        .maint_bank_valid_i      (maint_bank_valid[bank]),
        .maint_bank_op_i         (maint_bank_op[bank]),
        .bank_maint_take_o       (bank_maint_take[bank]),
        .bank_maint_rsp_valid_o  (bank_maint_rsp_valid[bank]),
        .bank_maint_retry_o      (bank_maint_retry[bank]),
        .bank_maint_rsp_op_o     (bank_maint_rsp_op[bank]),
        .maint_bank_drain_i      (maint_bank_drain[bank]),
        .bank_maint_busy_o       (bank_maint_busy[bank])
    );
  end

  // port egress
  logic     [Ports-1:0][   Lanes-1:0] egr_lane_ready;
  logic     [Ports-1:0][   Lanes-1:0] egr_rsp_ready;
  logic     [Ports-1:0][NumBanks-1:0] egr_snp_ready;
  dat_msg_t [Lanes-1:0]               lane_dat;
  logic     [Lanes-1:0]               lane_to_io;
  rsp_msg_t [Lanes-1:0]               lane_rsp_msg;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign lane_dat[lane]     = bank_egr_dat[lane/NumPipes][lane%NumPipes].msg;
    assign lane_to_io[lane]   = bank_egr_dat[lane/NumPipes][lane%NumPipes].to_io;
    assign lane_rsp_msg[lane] = bank_egr_rsp[lane/NumPipes][lane%NumPipes].msg;
  end

  for (genvar port = 0; port < Ports; port++) begin : g_egress
    logic     [   Lanes-1:0] lane_valid;
    logic     [   Lanes-1:0] rsp_valid;
    logic     [NumBanks-1:0] snp_valid;
    dat_msg_t                l1_dat;
    rsp_msg_t                l1_rsp;
    snp_msg_t                l1_snp;

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      localparam int unsigned Bank = lane / NumPipes;
      localparam int unsigned Pipe = lane % NumPipes;
      assign lane_valid[lane] = bank_egr_dat_valid[Bank][Pipe] && !lane_to_io[lane]
          && (bank_egr_dat[Bank][Pipe].dst == PortW'(port));
      assign rsp_valid[lane] = bank_egr_rsp_valid[Bank][Pipe]
          && (bank_egr_rsp[Bank][Pipe].dst == PortW'(port));
    end

    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      assign snp_valid[bank] = bank_egr_snp_valid[bank][port];
      assign egr_bank_snp_ready[bank][port] = egr_snp_ready[port][bank];
    end

    alq_port_egress u_egress (
        .clk_i               (clk_i),
        .rst_ni              (rst_n),
        .bank_egr_dat_valid_i(lane_valid),
        .bank_egr_dat_i      (lane_dat),
        .egr_bank_dat_ready_o(egr_lane_ready[port]),
        .bank_egr_rsp_valid_i(rsp_valid),
        .bank_egr_rsp_i      (lane_rsp_msg),
        .egr_bank_rsp_ready_o(egr_rsp_ready[port]),
        .bank_egr_snp_valid_i(snp_valid),
        .bank_egr_snp_i      (bank_egr_snp),
        .egr_bank_snp_ready_o(egr_snp_ready[port]),
        .egr_l1_dat_valid_o  (l2_l1_dat_valid_o[port]),
        .egr_l1_dat_o        (l1_dat),
        .l1_egr_dat_credit_i (l1_l2_dat_credit_i[port]),
        .egr_l1_rsp_valid_o  (l2_l1_rsp_valid_o[port]),
        .egr_l1_rsp_o        (l1_rsp),
        .l1_egr_rsp_credit_i (l1_l2_rsp_credit_i[port]),
        .egr_l1_snp_valid_o  (l2_l1_snp_valid_o[port]),
        .egr_l1_snp_o        (l1_snp),
        .l1_egr_snp_credit_i (l1_l2_snp_credit_i[port])
    );

    assign l2_l1_dat_opcode_o[port] = l1_dat.opcode;
    assign l2_l1_dat_txn_o[port] = l1_dat.txn;
    assign l2_l1_dat_id_o[port] = l1_dat.id;
    assign l2_l1_dat_beat_o[port] = l1_dat.beat;
    assign l2_l1_dat_status_o[port] = l1_dat.status;
    assign l2_l1_dat_poison_o[port] = l1_dat.poison;
    assign l2_l1_dat_data_o[port] = l1_dat.data;

    assign l2_l1_rsp_opcode_o[port] = l1_rsp.opcode;
    assign l2_l1_rsp_txn_o[port] = l1_rsp.txn;
    assign l2_l1_rsp_id_o[port] = l1_rsp.id;
    assign l2_l1_rsp_status_o[port] = l1_rsp.status;
    assign l2_l1_rsp_data_o[port] = l1_rsp.data;

    assign l2_l1_snp_opcode_o[port] = l1_snp.opcode;
    assign l2_l1_snp_addr_o[port] = {l1_snp.line, LineOffW'(0)};
    assign l2_l1_snp_id_o[port] = l1_snp.id;
  end

  // i/o egress, whose rsp and snp channels carry nothing
  logic     [   Lanes-1:0] io_lane_valid;
  logic     [   Lanes-1:0] io_lane_ready;
  logic                    io_dat_valid;
  dat_msg_t                io_dat;
  logic                    io_dat_credit;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [   Lanes-1:0] io_rsp_ready;
  logic     [NumBanks-1:0] io_snp_ready;
  logic                    io_rsp_valid;
  rsp_msg_t                io_rsp;
  logic                    io_snp_valid;
  snp_msg_t                io_snp;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_io_lane
    assign io_lane_valid[lane] = bank_egr_dat_valid[lane/NumPipes][lane%NumPipes]
        && lane_to_io[lane];
  end

  alq_port_egress u_io_egress (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .bank_egr_dat_valid_i(io_lane_valid),
      .bank_egr_dat_i      (lane_dat),
      .egr_bank_dat_ready_o(io_lane_ready),
      .bank_egr_rsp_valid_i('0),
      .bank_egr_rsp_i      (lane_rsp_msg),
      .egr_bank_rsp_ready_o(io_rsp_ready),
      .bank_egr_snp_valid_i('0),
      .bank_egr_snp_i      (bank_egr_snp),
      .egr_bank_snp_ready_o(io_snp_ready),
      .egr_l1_dat_valid_o  (io_dat_valid),
      .egr_l1_dat_o        (io_dat),
      .l1_egr_dat_credit_i (io_dat_credit),
      .egr_l1_rsp_valid_o  (io_rsp_valid),
      .egr_l1_rsp_o        (io_rsp),
      .l1_egr_rsp_credit_i (1'b0),
      .egr_l1_snp_valid_o  (io_snp_valid),
      .egr_l1_snp_o        (io_snp),
      .l1_egr_snp_credit_i (1'b0)
  );

  // ready back to the banks, an egress raises ready only for its own valid lanes
  always_comb begin
    egr_bank_dat_ready = io_lane_ready;
    egr_bank_rsp_ready = '0;
    for (int port = 0; port < Ports; port++) begin
      egr_bank_dat_ready = egr_bank_dat_ready | egr_lane_ready[port];
      egr_bank_rsp_ready = egr_bank_rsp_ready | egr_rsp_ready[port];
    end
  end

  // memory interfaces
  logic [MemPorts-1:0] mem_ctrl_err_valid;
  err_report_t [MemPorts-1:0] mem_ctrl_err;
  logic [MemPorts-1:0] mem_ctrl_rbeat;
  logic [MemPorts-1:0] mem_ctrl_wbeat;

  alq_mem_if #(
      .Trackers(Trackers)
  ) u_mem_if0 (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .bank_mem_rd_valid_i     (bank_mem_rd_valid[0+:BanksPerMem]),
      .bank_mem_rd_i           (bank_mem_rd[0+:BanksPerMem]),
      .mem_bank_rd_ready_o     (mem_bank_rd_ready[0+:BanksPerMem]),
      .mem_bank_rdat_valid_o   (mem_bank_rdat_valid[0+:BanksPerMem]),
      .mem_bank_rdat_o         (mem_bank_rdat[0+:BanksPerMem]),
      .bank_mem_wr_valid_i     (bank_mem_wr_valid[0+:BanksPerMem]),
      .bank_mem_wr_i           (bank_mem_wr[0+:BanksPerMem]),
      .mem_bank_wr_ready_o     (mem_bank_wr_ready[0+:BanksPerMem]),
      .bank_mem_wdat_valid_i   (bank_mem_wdat_valid[0+:BanksPerMem]),
      .bank_mem_wdat_i         (bank_mem_wdat[0+:BanksPerMem]),
      .mem_bank_wdat_ready_o   (mem_bank_wdat_ready[0+:BanksPerMem]),
      .mem_bank_wr_done_valid_o(mem_bank_wr_done_valid[0+:BanksPerMem]),
      .mem_bank_wr_done_o      (mem_bank_wr_done[0+:BanksPerMem]),
      .m_axi_awid_o            (m0_axi_awid),
      .m_axi_awaddr_o          (m0_axi_awaddr),
      .m_axi_awlen_o           (m0_axi_awlen),
      .m_axi_awsize_o          (m0_axi_awsize),
      .m_axi_awburst_o         (m0_axi_awburst),
      .m_axi_awlock_o          (m0_axi_awlock),
      .m_axi_awcache_o         (m0_axi_awcache),
      .m_axi_awprot_o          (m0_axi_awprot),
      .m_axi_awqos_o           (m0_axi_awqos),
      .m_axi_awvalid_o         (m0_axi_awvalid),
      .m_axi_awready_i         (m0_axi_awready),
      .m_axi_wdata_o           (m0_axi_wdata),
      .m_axi_wstrb_o           (m0_axi_wstrb),
      .m_axi_wlast_o           (m0_axi_wlast),
      .m_axi_wuser_o           (m0_axi_wuser),
      .m_axi_wvalid_o          (m0_axi_wvalid),
      .m_axi_wready_i          (m0_axi_wready),
      .m_axi_bid_i             (m0_axi_bid),
      .m_axi_bresp_i           (m0_axi_bresp),
      .m_axi_bvalid_i          (m0_axi_bvalid),
      .m_axi_bready_o          (m0_axi_bready),
      .m_axi_arid_o            (m0_axi_arid),
      .m_axi_araddr_o          (m0_axi_araddr),
      .m_axi_arlen_o           (m0_axi_arlen),
      .m_axi_arsize_o          (m0_axi_arsize),
      .m_axi_arburst_o         (m0_axi_arburst),
      .m_axi_arlock_o          (m0_axi_arlock),
      .m_axi_arcache_o         (m0_axi_arcache),
      .m_axi_arprot_o          (m0_axi_arprot),
      .m_axi_arqos_o           (m0_axi_arqos),
      .m_axi_arvalid_o         (m0_axi_arvalid),
      .m_axi_arready_i         (m0_axi_arready),
      .m_axi_rid_i             (m0_axi_rid),
      .m_axi_rdata_i           (m0_axi_rdata),
      .m_axi_rresp_i           (m0_axi_rresp),
      .m_axi_rlast_i           (m0_axi_rlast),
      .m_axi_ruser_i           (m0_axi_ruser),
      .m_axi_rvalid_i          (m0_axi_rvalid),
      .m_axi_rready_o          (m0_axi_rready),
      .mem_ctrl_err_valid_o    (mem_ctrl_err_valid[0]),
      .mem_ctrl_err_o          (mem_ctrl_err[0]),
      .mem_ctrl_rbeat_o        (mem_ctrl_rbeat[0]),
      .mem_ctrl_wbeat_o        (mem_ctrl_wbeat[0])
  );

  alq_mem_if #(
      .Trackers(Trackers)
  ) u_mem_if1 (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .bank_mem_rd_valid_i     (bank_mem_rd_valid[BanksPerMem+:BanksPerMem]),
      .bank_mem_rd_i           (bank_mem_rd[BanksPerMem+:BanksPerMem]),
      .mem_bank_rd_ready_o     (mem_bank_rd_ready[BanksPerMem+:BanksPerMem]),
      .mem_bank_rdat_valid_o   (mem_bank_rdat_valid[BanksPerMem+:BanksPerMem]),
      .mem_bank_rdat_o         (mem_bank_rdat[BanksPerMem+:BanksPerMem]),
      .bank_mem_wr_valid_i     (bank_mem_wr_valid[BanksPerMem+:BanksPerMem]),
      .bank_mem_wr_i           (bank_mem_wr[BanksPerMem+:BanksPerMem]),
      .mem_bank_wr_ready_o     (mem_bank_wr_ready[BanksPerMem+:BanksPerMem]),
      .bank_mem_wdat_valid_i   (bank_mem_wdat_valid[BanksPerMem+:BanksPerMem]),
      .bank_mem_wdat_i         (bank_mem_wdat[BanksPerMem+:BanksPerMem]),
      .mem_bank_wdat_ready_o   (mem_bank_wdat_ready[BanksPerMem+:BanksPerMem]),
      .mem_bank_wr_done_valid_o(mem_bank_wr_done_valid[BanksPerMem+:BanksPerMem]),
      .mem_bank_wr_done_o      (mem_bank_wr_done[BanksPerMem+:BanksPerMem]),
      .m_axi_awid_o            (m1_axi_awid),
      .m_axi_awaddr_o          (m1_axi_awaddr),
      .m_axi_awlen_o           (m1_axi_awlen),
      .m_axi_awsize_o          (m1_axi_awsize),
      .m_axi_awburst_o         (m1_axi_awburst),
      .m_axi_awlock_o          (m1_axi_awlock),
      .m_axi_awcache_o         (m1_axi_awcache),
      .m_axi_awprot_o          (m1_axi_awprot),
      .m_axi_awqos_o           (m1_axi_awqos),
      .m_axi_awvalid_o         (m1_axi_awvalid),
      .m_axi_awready_i         (m1_axi_awready),
      .m_axi_wdata_o           (m1_axi_wdata),
      .m_axi_wstrb_o           (m1_axi_wstrb),
      .m_axi_wlast_o           (m1_axi_wlast),
      .m_axi_wuser_o           (m1_axi_wuser),
      .m_axi_wvalid_o          (m1_axi_wvalid),
      .m_axi_wready_i          (m1_axi_wready),
      .m_axi_bid_i             (m1_axi_bid),
      .m_axi_bresp_i           (m1_axi_bresp),
      .m_axi_bvalid_i          (m1_axi_bvalid),
      .m_axi_bready_o          (m1_axi_bready),
      .m_axi_arid_o            (m1_axi_arid),
      .m_axi_araddr_o          (m1_axi_araddr),
      .m_axi_arlen_o           (m1_axi_arlen),
      .m_axi_arsize_o          (m1_axi_arsize),
      .m_axi_arburst_o         (m1_axi_arburst),
      .m_axi_arlock_o          (m1_axi_arlock),
      .m_axi_arcache_o         (m1_axi_arcache),
      .m_axi_arprot_o          (m1_axi_arprot),
      .m_axi_arqos_o           (m1_axi_arqos),
      .m_axi_arvalid_o         (m1_axi_arvalid),
      .m_axi_arready_i         (m1_axi_arready),
      .m_axi_rid_i             (m1_axi_rid),
      .m_axi_rdata_i           (m1_axi_rdata),
      .m_axi_rresp_i           (m1_axi_rresp),
      .m_axi_rlast_i           (m1_axi_rlast),
      .m_axi_ruser_i           (m1_axi_ruser),
      .m_axi_rvalid_i          (m1_axi_rvalid),
      .m_axi_rready_o          (m1_axi_rready),
      .mem_ctrl_err_valid_o    (mem_ctrl_err_valid[1]),
      .mem_ctrl_err_o          (mem_ctrl_err[1]),
      .mem_ctrl_rbeat_o        (mem_ctrl_rbeat[1]),
      .mem_ctrl_wbeat_o        (mem_ctrl_wbeat[1])
  );

  // error reports
  // the control unit takes one report per bank a cycle, and a port's protocol
  // error goes into the first bank stream that is idle in that cycle
  logic        [   Ports-1:0] err_port_grant;
  logic        [NumBanks-1:0] err_slot_free;
  logic        [NumBanks-1:0] err_slot;
  logic                       err_insert;
  err_report_t                err_port_report;
  logic        [NumBanks-1:0] ctrl_err_valid;
  err_report_t [NumBanks-1:0] ctrl_err;

  alq_arb_rr #(
      .N(Ports)
  ) u_err_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .request_i(ing_ctrl_err_valid),
      .grant_o  (err_port_grant),
      .accept_i (err_insert)
  );

  assign err_slot_free = ~bank_ctrl_err_valid;
  assign err_slot = err_slot_free & (~err_slot_free + 1'b1);
  assign err_insert = (ing_ctrl_err_valid != '0) && (err_slot_free != '0);
  assign ctrl_ing_err_ready = err_insert ? err_port_grant : '0;

  always_comb begin
    err_port_report = '0;
    for (int port = 0; port < Ports; port++) begin
      if (err_port_grant[port]) begin
        err_port_report = err_port_report | ing_ctrl_err[port];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      ctrl_err_valid[bank] = bank_ctrl_err_valid[bank] || (err_insert && err_slot[bank]);
      ctrl_err[bank] = bank_ctrl_err_valid[bank] ? bank_ctrl_err[bank] : err_port_report;
    end
  end

  // control
  alq_ctrl #(
      .Ports   (Ports),
      .Banks   (NumBanks),
      .Sets    (Sets),
      .Ways    (Ways),
      .Trackers(Trackers)
  ) u_ctrl (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .init_done_i          (init_done_q),
      .s_apb_paddr_i        (s_apb_paddr),
      .s_apb_psel_i         (s_apb_psel),
      .s_apb_penable_i      (s_apb_penable),
      .s_apb_pwrite_i       (s_apb_pwrite),
      .s_apb_pwdata_i       (s_apb_pwdata),
      .s_apb_pstrb_i        (s_apb_pstrb),
      .s_apb_pprot_i        (s_apb_pprot),
      .s_apb_prdata_o       (s_apb_prdata),
      .s_apb_pready_o       (s_apb_pready),
      .s_apb_pslverr_o      (s_apb_pslverr),
      .irq_o                (irq_o),
      .ctrl_bank_port_mask_o(ctrl_bank_port_mask),
      .ctrl_bank_io_mask_o  (ctrl_bank_io_mask),
      .ctrl_bank_inject_o   (ctrl_bank_inject),
      .bank_ctrl_events_i   (bank_ctrl_events),
      .bank_ctrl_err_valid_i(ctrl_err_valid),
      .bank_ctrl_err_i      (ctrl_err),
      .mem_ctrl_err_valid_i (mem_ctrl_err_valid),
      .mem_ctrl_err_i       (mem_ctrl_err),
      .mem_ctrl_rbeat_i     (mem_ctrl_rbeat),
      .mem_ctrl_wbeat_i     (mem_ctrl_wbeat),
      .ing_ctrl_req_i       (ing_ctrl_req),
      .ctrl_pf_enable_o     (ctrl_pf_enable),
      .ctrl_pf_distance_o   (ctrl_pf_distance),
      .ctrl_pf_threshold_o  (ctrl_pf_threshold),
      .pf_ctrl_issued_i     (pf_ctrl_issued),
      .pf_ctrl_dropped_i    (pf_ctrl_dropped),
      .pf_ctrl_used_i       (pf_ctrl_used),
      .ctrl_maint_start_o   (ctrl_maint_start),
      .ctrl_maint_cmd_o     (ctrl_maint_cmd),
      .maint_ctrl_busy_i    (maint_ctrl_busy),
      .maint_ctrl_done_i    (maint_ctrl_done),
      .maint_ctrl_wr_err_i  (maint_ctrl_wr_err)
  );

  // maintenance engine
  alq_maint #(
      .Banks(NumBanks),
      .Sets (Sets),
      .Ways (Ways)
  ) u_maint (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .init_done_i              (init_done_q),
      .ctrl_maint_start_i       (ctrl_maint_start),
      .ctrl_maint_cmd_i         (ctrl_maint_cmd),
      .maint_ctrl_busy_o        (maint_ctrl_busy),
      .maint_ctrl_done_o        (maint_ctrl_done),
      .maint_ctrl_wr_err_o      (maint_ctrl_wr_err),
      .maint_bank_valid_o       (maint_bank_valid),
      .maint_bank_op_o          (maint_bank_op),
      .bank_maint_take_i        (bank_maint_take),
      .bank_maint_rsp_valid_i   (bank_maint_rsp_valid),
      .bank_maint_retry_i       (bank_maint_retry),
      .bank_maint_rsp_op_i      (bank_maint_rsp_op),
      .bank_maint_busy_i        (bank_maint_busy),
      .maint_bank_drain_o       (maint_bank_drain),
      .mem_maint_wr_done_valid_i(mem_bank_wr_done_valid),
      .mem_maint_wr_done_i      (mem_bank_wr_done)
  );

  // i/o slave
  alq_io_port u_io_port (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .init_done_i           (init_done_q),
      .age_i                 (age_q),
      .s_axi_awid_i          (s_io_axi_awid),
      .s_axi_awaddr_i        (s_io_axi_awaddr),
      .s_axi_awlen_i         (s_io_axi_awlen),
      .s_axi_awsize_i        (s_io_axi_awsize),
      .s_axi_awburst_i       (s_io_axi_awburst),
      .s_axi_awlock_i        (s_io_axi_awlock),
      .s_axi_awcache_i       (s_io_axi_awcache),
      .s_axi_awprot_i        (s_io_axi_awprot),
      .s_axi_awqos_i         (s_io_axi_awqos),
      .s_axi_awuser_i        (s_io_axi_awuser),
      .s_axi_awvalid_i       (s_io_axi_awvalid),
      .s_axi_awready_o       (s_io_axi_awready),
      .s_axi_wdata_i         (s_io_axi_wdata),
      .s_axi_wstrb_i         (s_io_axi_wstrb),
      .s_axi_wlast_i         (s_io_axi_wlast),
      .s_axi_wvalid_i        (s_io_axi_wvalid),
      .s_axi_wready_o        (s_io_axi_wready),
      .s_axi_bid_o           (s_io_axi_bid),
      .s_axi_bresp_o         (s_io_axi_bresp),
      .s_axi_bvalid_o        (s_io_axi_bvalid),
      .s_axi_bready_i        (s_io_axi_bready),
      .s_axi_arid_i          (s_io_axi_arid),
      .s_axi_araddr_i        (s_io_axi_araddr),
      .s_axi_arlen_i         (s_io_axi_arlen),
      .s_axi_arsize_i        (s_io_axi_arsize),
      .s_axi_arburst_i       (s_io_axi_arburst),
      .s_axi_arlock_i        (s_io_axi_arlock),
      .s_axi_arcache_i       (s_io_axi_arcache),
      .s_axi_arprot_i        (s_io_axi_arprot),
      .s_axi_arqos_i         (s_io_axi_arqos),
      .s_axi_aruser_i        (s_io_axi_aruser),
      .s_axi_arvalid_i       (s_io_axi_arvalid),
      .s_axi_arready_o       (s_io_axi_arready),
      .s_axi_rid_o           (s_io_axi_rid),
      .s_axi_rdata_o         (s_io_axi_rdata),
      .s_axi_rresp_o         (s_io_axi_rresp),
      .s_axi_rlast_o         (s_io_axi_rlast),
      .s_axi_rvalid_o        (s_io_axi_rvalid),
      .s_axi_rready_i        (s_io_axi_rready),
      .io_bank_req_valid_o   (io_bank_req_valid),
      .io_bank_req_o         (io_bank_req),
      .bank_io_req_pop_i     (bank_io_req_pop),
      .bank_io_accept_valid_i(bank_io_accept_valid),
      .bank_io_accept_txn_i  (bank_io_accept_txn),
      .bank_io_ready_valid_i (bank_io_ready_valid),
      .bank_io_ready_i       (bank_io_ready),
      .io_bank_commit_valid_o(io_bank_commit_valid),
      .io_bank_commit_o      (io_bank_commit),
      .bank_io_commit_ready_i(bank_io_commit_ready),
      .egr_io_dat_valid_i    (io_dat_valid),
      .egr_io_dat_i          (io_dat),
      .io_egr_dat_credit_o   (io_dat_credit)
  );

endmodule
