module alq_ctrl
  import alq_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Banks = NumBanks,
    parameter int unsigned Sets = NumSets,
    parameter int unsigned Ways = NumWays,
    parameter int unsigned Trackers = NumTrackers,
    localparam int unsigned PfDistanceW = 5,
    localparam int unsigned PfThresholdW = $clog2(Trackers + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // apb4 slave
    input logic [ApbAddrW-1:0] s_apb_paddr_i,
    input logic s_apb_psel_i,
    input logic s_apb_penable_i,
    input logic s_apb_pwrite_i,
    input logic [ApbDataW-1:0] s_apb_pwdata_i,
    input logic [ApbDataW/8-1:0] s_apb_pstrb_i,
    input logic [2:0] s_apb_pprot_i,
    output logic [ApbDataW-1:0] s_apb_prdata_o,
    output logic s_apb_pready_o,
    output logic s_apb_pslverr_o,
    output logic irq_o,

    // toward the banks
    output way_mask_t [Ports-1:0] ctrl_bank_port_mask_o,
    output way_mask_t [NumIoClasses-1:0] ctrl_bank_io_mask_o,
    output ecc_inject_t [Banks-1:0] ctrl_bank_inject_o,

    // events and errors
    input bank_events_t [Banks-1:0] bank_ctrl_events_i,
    input logic [Banks-1:0] bank_ctrl_err_valid_i,
    input err_report_t [Banks-1:0] bank_ctrl_err_i,
    input logic [1:0] mem_ctrl_err_valid_i,
    input err_report_t [1:0] mem_ctrl_err_i,
    input logic [1:0] mem_ctrl_rbeat_i,
    input logic [1:0] mem_ctrl_wbeat_i,
    input logic [Ports-1:0] ing_ctrl_req_i,

    // prefetcher
    output logic ctrl_pf_enable_o,
    output logic [PfDistanceW-1:0] ctrl_pf_distance_o,
    output logic [PfThresholdW-1:0] ctrl_pf_threshold_o,
    input logic pf_ctrl_issued_i,
    input logic pf_ctrl_dropped_i,
    input logic pf_ctrl_used_i,

    // maintenance
    output logic ctrl_maint_start_o,
    output maint_cmd_t ctrl_maint_cmd_o,
    input logic maint_ctrl_busy_i,
    input logic maint_ctrl_done_i,
    input logic maint_ctrl_wr_err_i
);

  localparam int unsigned Masters = 2;
  localparam int unsigned Sources = Banks + Masters;
  localparam int unsigned RegAddrW = ApbAddrW - 2;
  localparam int unsigned NumKinds = 7;

  // identification
  localparam logic [31:0] BlockId = 32'h414C_5132;
  localparam logic [31:0] BlockVersion = 32'h0000_0100;

  // word addresses
  localparam logic [RegAddrW-1:0] AddrId = RegAddrW'('h000);
  localparam logic [RegAddrW-1:0] AddrVersion = RegAddrW'('h001);
  localparam logic [RegAddrW-1:0] AddrParam0 = RegAddrW'('h002);
  localparam logic [RegAddrW-1:0] AddrParam1 = RegAddrW'('h003);
  localparam logic [RegAddrW-1:0] AddrStatus = RegAddrW'('h004);
  localparam logic [RegAddrW-1:0] AddrPortMask = RegAddrW'('h010);
  localparam logic [RegAddrW-1:0] AddrIoMask = RegAddrW'('h018);
  localparam logic [RegAddrW-1:0] AddrIrqStatus = RegAddrW'('h020);
  localparam logic [RegAddrW-1:0] AddrIrqEnable = RegAddrW'('h021);
  localparam logic [RegAddrW-1:0] AddrErrInfo = RegAddrW'('h022);
  localparam logic [RegAddrW-1:0] AddrErrAddrLo = RegAddrW'('h023);
  localparam logic [RegAddrW-1:0] AddrErrAddrHi = RegAddrW'('h024);
  localparam logic [RegAddrW-1:0] AddrInject = RegAddrW'('h030);
  localparam logic [RegAddrW-1:0] AddrMaintCmd = RegAddrW'('h0C0);
  localparam logic [RegAddrW-1:0] AddrMaintAddrLo = RegAddrW'('h0C1);
  localparam logic [RegAddrW-1:0] AddrMaintAddrHi = RegAddrW'('h0C2);
  localparam logic [RegAddrW-1:0] AddrMaintSetWay = RegAddrW'('h0C3);
  localparam logic [RegAddrW-1:0] AddrMaintStatus = RegAddrW'('h0C4);
  localparam int unsigned IrqMaintDone = 8;
  localparam way_mask_t ValidWays = way_mask_t'((17'd1 << Ways) - 17'd1);

  // apb handshake, read data and decode
  logic ready_q;
  logic apb_setup;
  logic apb_decode;
  logic apb_write;
  logic [RegAddrW-1:0] apb_word;
  logic [RegAddrW-1:0] word_q;
  logic [ApbDataW-1:0] rdata_q;
  logic slverr_q;
  logic [ApbDataW-1:0] read_data;
  logic read_hit;
  logic [ApbDataW-1:0] byte_mask;
  logic [ApbDataW-1:0] write_ones;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign apb_setup  = s_apb_psel_i && !s_apb_penable_i;
  assign apb_word   = s_apb_paddr_i[ApbAddrW-1:2];
  assign apb_write  = s_apb_psel_i && s_apb_penable_i && ready_q && s_apb_pwrite_i && !slverr_q;

  // Retake the decode in an access phase that waits for pready, because a setup phase in the
  // unit's reset leaves the reset flops below cleared. pready is low in the first cycle after
  // reset, and the bus holds address, data and strobes until the transfer completes.
  assign apb_decode = s_apb_psel_i && !(s_apb_penable_i && ready_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slverr_q <= 1'b0;
    end else if (apb_decode) begin
      slverr_q <= !read_hit || s_apb_paddr_i[1:0] != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (apb_setup) begin
      word_q  <= apb_word;
      rdata_q <= read_data;
    end
  end

  assign s_apb_pready_o  = ready_q;
  assign s_apb_prdata_o  = rdata_q;
  assign s_apb_pslverr_o = slverr_q && s_apb_psel_i && s_apb_penable_i;

  for (genvar byte_index = 0; byte_index < ApbDataW / 8; byte_index++) begin : g_byte_mask
    assign byte_mask[byte_index*8+:8] = {8{s_apb_pstrb_i[byte_index]}};
  end

  assign write_ones = s_apb_pwdata_i & byte_mask;

  // pprot is not checked, every access is allowed
  logic unused_apb;
  assign unused_apb = ^{s_apb_pprot_i, write_ones[ApbDataW-1:NumWays]};

  // write decode
  logic [Ports-1:0] port_mask_write;
  logic [NumIoClasses-1:0] io_mask_write;
  logic irq_status_write;
  logic irq_enable_write;
  logic err_info_write;
  logic [Banks-1:0] inject_write;

  for (genvar port = 0; port < Ports; port++) begin : g_port_write
    assign port_mask_write[port] = apb_write && word_q == AddrPortMask + RegAddrW'(port);
  end

  for (genvar class_index = 0; class_index < NumIoClasses; class_index++) begin : g_io_write
    assign io_mask_write[class_index] = apb_write && word_q == AddrIoMask + RegAddrW'(class_index);
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_write
    assign inject_write[bank] = apb_write && word_q == AddrInject + RegAddrW'(bank);
  end

  assign irq_status_write = apb_write && word_q == AddrIrqStatus;
  assign irq_enable_write = apb_write && word_q == AddrIrqEnable;
  assign err_info_write   = apb_write && word_q == AddrErrInfo;

  // way masks
  way_mask_t [Ports-1:0] port_mask_q;
  way_mask_t [NumIoClasses-1:0] io_mask_q;
  way_mask_t [Ports-1:0] port_mask_next;
  way_mask_t [NumIoClasses-1:0] io_mask_next;
  logic [Ports-1:0] port_mask_refused;
  logic [NumIoClasses-1:0] io_mask_refused;
  logic mask_refused_q;
  logic [PaW-1:0] mask_refused_addr_q;

  for (genvar port = 0; port < Ports; port++) begin : g_port_mask
    assign port_mask_next[port] = (port_mask_q[port] & ~byte_mask[NumWays-1:0]) |
        write_ones[NumWays-1:0];
    assign port_mask_refused[port] = port_mask_write[port] &&
        (port_mask_next[port] & ValidWays) == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_mask_q[port] <= '1;
      end else if (port_mask_write[port] && !port_mask_refused[port]) begin
        port_mask_q[port] <= port_mask_next[port];
      end
    end
  end

  for (genvar class_index = 0; class_index < NumIoClasses; class_index++) begin : g_io_mask
    assign io_mask_next[class_index] = (io_mask_q[class_index] & ~byte_mask[NumWays-1:0]) |
        write_ones[NumWays-1:0];
    assign io_mask_refused[class_index] = io_mask_write[class_index] &&
        (io_mask_next[class_index] & ValidWays) == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        io_mask_q[class_index] <= '1;
      end else if (io_mask_write[class_index] && !io_mask_refused[class_index]) begin
        io_mask_q[class_index] <= io_mask_next[class_index];
      end
    end
  end

  assign ctrl_bank_port_mask_o = port_mask_q;
  assign ctrl_bank_io_mask_o   = io_mask_q;

  // a refused mask is logged with its register offset in the address field
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_refused_q <= 1'b0;
    end else begin
      mask_refused_q <= port_mask_refused != '0 || io_mask_refused != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_mask_refused != '0 || io_mask_refused != '0) begin
      mask_refused_addr_q <= PaW'({word_q, 2'b00});
    end
  end

  // ecc injection, one pulse per trigger write
  ecc_inject_t [Banks-1:0] inject_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_inject
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inject_q[bank].enable <= 1'b0;
      end else if (inject_write[bank] || inject_q[bank].enable) begin
        inject_q[bank].enable <= inject_write[bank] && write_ones[0];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inject_q[bank].double_bit <= 1'b0;
        inject_q[bank].word <= '0;
      end else if (inject_write[bank]) begin
        if (s_apb_pstrb_i[0]) begin
          inject_q[bank].double_bit <= s_apb_pwdata_i[1];
          inject_q[bank].word <= s_apb_pwdata_i[6:4];
        end
      end
    end
  end

  assign ctrl_bank_inject_o = inject_q;

  // maintenance command and target
  logic maint_cmd_write;
  logic maint_addr_lo_write;
  logic maint_addr_hi_write;
  logic maint_set_way_write;
  logic maint_start;
  logic maint_armed_q;
  logic maint_refused_q;
  maint_kind_e maint_kind_q;
  maint_target_e maint_target_q;
  logic [31:LineOffW] maint_addr_lo_q;
  logic [PaW-1:32] maint_addr_hi_q;
  logic [WayW-1:0] maint_way_q;
  logic [SetW-1:0] maint_set_q;
  logic [BankW-1:0] maint_bank_q;
  logic maint_done_q;
  logic maint_done_enable_q;

  assign maint_cmd_write = apb_write && word_q == AddrMaintCmd && s_apb_pstrb_i[0];
  assign maint_addr_lo_write = apb_write && word_q == AddrMaintAddrLo;
  assign maint_addr_hi_write = apb_write && word_q == AddrMaintAddrHi;
  assign maint_set_way_write = apb_write && word_q == AddrMaintSetWay;
  // A starting command write is decoded ahead of the completing access phase, whose address and
  // data are held from the setup phase, so that the start is only qualified by penable.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_armed_q <= 1'b0;
    end else if (apb_decode) begin
      maint_armed_q <= apb_word == AddrMaintCmd && s_apb_paddr_i[1:0] == '0 && s_apb_pwrite_i
          && s_apb_pstrb_i[0] && s_apb_pwdata_i[1:0] != '0;
    end
  end

  assign maint_start = maint_armed_q && s_apb_psel_i && s_apb_penable_i && ready_q
      && !maint_ctrl_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_kind_q   <= MaintNone;
      maint_target_q <= MaintByAddr;
    end else if (maint_cmd_write && !maint_ctrl_busy_i) begin
      maint_kind_q   <= maint_kind_e'(s_apb_pwdata_i[1:0]);
      maint_target_q <= maint_target_e'(s_apb_pwdata_i[5:4]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_addr_lo_q <= '0;
      maint_addr_hi_q <= '0;
      maint_way_q <= '0;
      maint_set_q <= '0;
      maint_bank_q <= '0;
    end else begin
      if (maint_addr_lo_write) begin
        maint_addr_lo_q <= (maint_addr_lo_q & ~byte_mask[31:LineOffW]) | write_ones[31:LineOffW];
      end
      if (maint_addr_hi_write) begin
        maint_addr_hi_q <= (maint_addr_hi_q & ~byte_mask[PaW-33:0]) | write_ones[PaW-33:0];
      end
      if (maint_set_way_write && s_apb_pstrb_i[0]) begin
        maint_way_q <= s_apb_pwdata_i[WayW-1:0];
      end
      if (maint_set_way_write && s_apb_pstrb_i[1]) begin
        maint_set_q[7:0] <= s_apb_pwdata_i[15:8];
      end
      if (maint_set_way_write && s_apb_pstrb_i[2]) begin
        maint_set_q[SetW-1:8] <= s_apb_pwdata_i[8+SetW-1:16];
      end
      if (maint_set_way_write && s_apb_pstrb_i[3]) begin
        maint_bank_q <= s_apb_pwdata_i[24+:BankW];
      end
    end
  end

  // a start while busy is refused and logged with the command register's offset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_refused_q <= 1'b0;
    end else begin
      maint_refused_q <= maint_cmd_write && maint_ctrl_busy_i && s_apb_pwdata_i[1:0] != '0;
    end
  end

  always_comb begin
    ctrl_maint_cmd_o = '0;
    ctrl_maint_cmd_o.kind = maint_kind_e'(s_apb_pwdata_i[1:0]);
    ctrl_maint_cmd_o.target = maint_target_e'(s_apb_pwdata_i[5:4]);
    ctrl_maint_cmd_o.line = {maint_addr_hi_q, maint_addr_lo_q};
    ctrl_maint_cmd_o.bank = maint_bank_q;
    ctrl_maint_cmd_o.set = maint_set_q;
    ctrl_maint_cmd_o.way = maint_way_q;
  end

  assign ctrl_maint_start_o = maint_start;

  // completion interrupt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_done_q <= 1'b0;
    end else if (maint_ctrl_done_i || irq_status_write) begin
      maint_done_q <= maint_ctrl_done_i || (maint_done_q && !(irq_status_write
          && write_ones[IrqMaintDone]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_done_enable_q <= 1'b0;
    end else if (irq_enable_write && s_apb_pstrb_i[IrqMaintDone/8]) begin
      maint_done_enable_q <= s_apb_pwdata_i[IrqMaintDone];
    end
  end

  // error reports, interrupt status and first error capture
  logic [Sources-1:0] report_valid;
  err_report_t [Sources-1:0] report;
  logic [NumKinds-1:0] irq_status;
  logic [NumKinds-1:0] irq_enable;
  logic [ApbDataW-1:0] err_info;
  logic [PaW-1:0] err_addr;

  alq_ctrl_errors #(
      .Banks(Banks)
  ) u_errors (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .bank_ctrl_events_i   (bank_ctrl_events_i),
      .bank_ctrl_err_valid_i(bank_ctrl_err_valid_i),
      .bank_ctrl_err_i      (bank_ctrl_err_i),
      .mem_ctrl_err_valid_i (mem_ctrl_err_valid_i),
      .mem_ctrl_err_i       (mem_ctrl_err_i),
      .mask_refused_i       (mask_refused_q),
      .mask_refused_addr_i  (mask_refused_addr_q),
      .maint_refused_i      (maint_refused_q),
      .maint_refused_addr_i (PaW'({AddrMaintCmd, 2'b00})),
      .maint_irq_i          (maint_done_q && maint_done_enable_q),
      .write_ones_i         (write_ones[NumKinds-1:0]),
      .byte_mask_i          (byte_mask[NumKinds-1:0]),
      .irq_status_write_i   (irq_status_write),
      .irq_enable_write_i   (irq_enable_write),
      .err_info_write_i     (err_info_write),
      .report_valid_o       (report_valid),
      .report_o             (report),
      .irq_status_o         (irq_status),
      .irq_enable_o         (irq_enable),
      .err_info_o           (err_info),
      .err_addr_o           (err_addr),
      .irq_o                (irq_o)
  );

  // event counts
  logic counts_read_hit;
  logic [ApbDataW-1:0] counts_read_data;

  alq_ctrl_counts #(
      .Ports(Ports),
      .Banks(Banks)
  ) u_counts (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_i           (apb_write),
      .write_word_i      (word_q),
      .read_word_i       (apb_word),
      .read_hit_o        (counts_read_hit),
      .read_data_o       (counts_read_data),
      .bank_ctrl_events_i(bank_ctrl_events_i),
      .report_valid_i    (report_valid),
      .report_i          (report),
      .mem_ctrl_rbeat_i  (mem_ctrl_rbeat_i),
      .mem_ctrl_wbeat_i  (mem_ctrl_wbeat_i),
      .ing_ctrl_req_i    (ing_ctrl_req_i),
      .pf_ctrl_issued_i  (pf_ctrl_issued_i),
      .pf_ctrl_dropped_i (pf_ctrl_dropped_i),
      .pf_ctrl_used_i    (pf_ctrl_used_i)
  );

  // prefetcher settings
  localparam logic [RegAddrW-1:0] AddrPfCtrl = RegAddrW'('h080);
  localparam logic [RegAddrW-1:0] AddrPfDistance = RegAddrW'('h081);
  localparam logic [RegAddrW-1:0] AddrPfThreshold = RegAddrW'('h082);
  localparam logic [PfDistanceW-1:0] PfDistanceReset = PfDistanceW'(8);
  localparam logic [PfThresholdW-1:0] PfThresholdReset = PfThresholdW'(36);

  logic pf_enable_q;
  logic [PfDistanceW-1:0] pf_distance_q;
  logic [PfThresholdW-1:0] pf_threshold_q;
  logic pf_read_hit;
  logic [ApbDataW-1:0] pf_read_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_enable_q <= 1'b0;
      pf_distance_q <= PfDistanceReset;
      pf_threshold_q <= PfThresholdReset;
    end else if (apb_write && s_apb_pstrb_i[0]) begin
      if (word_q == AddrPfCtrl) begin
        pf_enable_q <= s_apb_pwdata_i[0];
      end
      if (word_q == AddrPfDistance) begin
        pf_distance_q <= s_apb_pwdata_i[PfDistanceW-1:0];
      end
      if (word_q == AddrPfThreshold) begin
        pf_threshold_q <= s_apb_pwdata_i[PfThresholdW-1:0];
      end
    end
  end

  assign ctrl_pf_enable_o = pf_enable_q;
  assign ctrl_pf_distance_o = pf_distance_q;
  assign ctrl_pf_threshold_o = pf_threshold_q;

  always_comb begin
    pf_read_hit  = 1'b1;
    pf_read_data = '0;
    if (apb_word == AddrPfCtrl) begin
      pf_read_data = 32'(pf_enable_q);
    end else if (apb_word == AddrPfDistance) begin
      pf_read_data = 32'(pf_distance_q);
    end else if (apb_word == AddrPfThreshold) begin
      pf_read_data = 32'(pf_threshold_q);
    end else begin
      pf_read_hit = 1'b0;
    end
  end

  // read mux
  logic [2:0] word_low;

  assign word_low = apb_word[2:0];

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    if (apb_word == AddrId) begin
      read_data = BlockId;
    end else if (apb_word == AddrVersion) begin
      read_data = BlockVersion;
    end else if (apb_word == AddrParam0) begin
      read_data = {8'(Trackers), 8'(Ways), 8'(Banks), 8'(Ports)};
    end else if (apb_word == AddrParam1) begin
      read_data = {8'(Masters), 8'(NumIoClasses), 16'(Sets)};
    end else if (apb_word == AddrStatus) begin
      read_data = 32'(init_done_i);
    end else if (apb_word[RegAddrW-1:3] == AddrPortMask[RegAddrW-1:3] && 32'(word_low[2:0]) < Ports) begin
      read_data = 32'(port_mask_q[word_low[2:0]]);
    end else if (apb_word[RegAddrW-1:2] == AddrIoMask[RegAddrW-1:2] &&
                 32'(word_low[1:0]) < NumIoClasses) begin
      read_data = 32'(io_mask_q[word_low[1:0]]);
    end else if (apb_word == AddrIrqStatus) begin
      read_data = 32'(irq_status);
      read_data[IrqMaintDone] = maint_done_q;
    end else if (apb_word == AddrIrqEnable) begin
      read_data = 32'(irq_enable);
      read_data[IrqMaintDone] = maint_done_enable_q;
    end else if (apb_word == AddrErrInfo) begin
      read_data = err_info;
    end else if (apb_word == AddrErrAddrLo) begin
      read_data = err_addr[31:0];
    end else if (apb_word == AddrErrAddrHi) begin
      read_data = 32'(err_addr[PaW-1:32]);
    end else if (apb_word[RegAddrW-1:2] == AddrInject[RegAddrW-1:2] && 32'(word_low[1:0]) < Banks) begin
      read_data = {
        25'b0, inject_q[word_low[1:0]].word, 2'b0, inject_q[word_low[1:0]].double_bit, 1'b0
      };
    end else if (apb_word == AddrMaintCmd) begin
      read_data = {26'b0, maint_target_q, 2'b0, maint_kind_q};
    end else if (apb_word == AddrMaintAddrLo) begin
      read_data = {maint_addr_lo_q, LineOffW'(0)};
    end else if (apb_word == AddrMaintAddrHi) begin
      read_data = 32'(maint_addr_hi_q);
    end else if (apb_word == AddrMaintSetWay) begin
      read_data = 32'({6'b0, maint_bank_q, 7'b0, maint_set_q, 4'b0, maint_way_q});
    end else if (apb_word == AddrMaintStatus) begin
      read_data = {30'b0, maint_ctrl_wr_err_i, maint_ctrl_busy_i};
    end else if (pf_read_hit) begin
      read_data = pf_read_data;
    end else if (counts_read_hit) begin
      read_data = counts_read_data;
    end else begin
      read_hit = 1'b0;
    end
  end

endmodule
