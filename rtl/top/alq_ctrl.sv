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
  localparam int unsigned NumBankCounters = 15;
  localparam int unsigned NumErrCounters = 5;
  localparam int unsigned EccIncW = $clog2(NumPipes * Banks + 1);
  localparam int unsigned ErrIncW = $clog2(Sources + 1);
  localparam int unsigned NumKinds = 7;
  localparam int unsigned BankSelW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned PortSelW = (Ports > 1) ? $clog2(Ports) : 1;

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
  localparam logic [RegAddrW-1:0] AddrErrCount = RegAddrW'('h028);
  localparam logic [RegAddrW-1:0] AddrInject = RegAddrW'('h030);
  localparam logic [RegAddrW-1:0] AddrBankCount = RegAddrW'('h100);
  localparam logic [RegAddrW-1:0] AddrPortCount = RegAddrW'('h140);
  localparam logic [RegAddrW-1:0] AddrBeatCount = RegAddrW'('h150);
  localparam logic [RegAddrW-1:0] AddrMaintCmd = RegAddrW'('h0C0);
  localparam logic [RegAddrW-1:0] AddrMaintAddrLo = RegAddrW'('h0C1);
  localparam logic [RegAddrW-1:0] AddrMaintAddrHi = RegAddrW'('h0C2);
  localparam logic [RegAddrW-1:0] AddrMaintSetWay = RegAddrW'('h0C3);
  localparam logic [RegAddrW-1:0] AddrMaintStatus = RegAddrW'('h0C4);
  localparam int unsigned IrqMaintDone = 8;

  // error counter order
  localparam int unsigned CntEccCorrected = 0;
  localparam int unsigned CntEccUncorrected = 1;
  localparam int unsigned CntMemRead = 2;
  localparam int unsigned CntMemWrite = 3;
  localparam int unsigned CntProtocol = 4;

  localparam logic [NumKinds-1:0] IrqEnableReset = 7'b111_1110;
  localparam way_mask_t ValidWays = way_mask_t'((17'd1 << Ways) - 17'd1);

  typedef struct packed {
    logic valid;
    err_kind_e kind;
    logic [BankW-1:0] bank;
    logic [PaW-1:0] addr;
    logic [2:0] word;
    logic [EccW-1:0] syndrome;
  } err_capture_t;

  // apb handshake, read data and decode registered in the setup phase
  logic ready_q;
  logic apb_setup;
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

  assign apb_setup = s_apb_psel_i && !s_apb_penable_i;
  assign apb_word  = s_apb_paddr_i[ApbAddrW-1:2];
  assign apb_write = s_apb_psel_i && s_apb_penable_i && ready_q && s_apb_pwrite_i && !slverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slverr_q <= 1'b0;
    end else if (apb_setup) begin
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
  logic [NumErrCounters-1:0] err_count_clear;
  logic [Banks-1:0][NumBankCounters-1:0] bank_count_clear;
  logic [Ports-1:0] port_count_clear;
  logic [Masters-1:0][1:0] beat_count_clear;

  for (genvar port = 0; port < Ports; port++) begin : g_port_write
    assign port_mask_write[port]  = apb_write && word_q == AddrPortMask + RegAddrW'(port);
    assign port_count_clear[port] = apb_write && word_q == AddrPortCount + RegAddrW'(port);
  end

  for (genvar class_index = 0; class_index < NumIoClasses; class_index++) begin : g_io_write
    assign io_mask_write[class_index] = apb_write && word_q == AddrIoMask + RegAddrW'(class_index);
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_write
    assign inject_write[bank] = apb_write && word_q == AddrInject + RegAddrW'(bank);
    for (genvar counter = 0; counter < NumBankCounters; counter++) begin : g_counter
      assign bank_count_clear[bank][counter] =
          apb_write && word_q == AddrBankCount + RegAddrW'(16 * bank + counter);
    end
  end

  for (genvar counter = 0; counter < NumErrCounters; counter++) begin : g_err_write
    assign err_count_clear[counter] = apb_write && word_q == AddrErrCount + RegAddrW'(counter);
  end

  for (genvar master = 0; master < Masters; master++) begin : g_beat_write
    for (genvar direction = 0; direction < 2; direction++) begin : g_direction
      assign beat_count_clear[master][direction] =
          apb_write && word_q == AddrBeatCount + RegAddrW'(2 * master + direction);
    end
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
  assign maint_start = maint_cmd_write && !maint_ctrl_busy_i && s_apb_pwdata_i[1:0] != '0;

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

  // error reports, registered at the boundary
  logic [Sources-1:0] report_valid_q;
  err_report_t [Sources-1:0] report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= '0;
    end else begin
      report_valid_q <= {mem_ctrl_err_valid_i, bank_ctrl_err_valid_i};
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_report
    always_ff @(posedge clk_i) begin
      if (bank_ctrl_err_valid_i[bank]) begin
        report_q[bank] <= bank_ctrl_err_i[bank];
      end
    end
  end

  for (genvar master = 0; master < Masters; master++) begin : g_mem_report
    always_ff @(posedge clk_i) begin
      if (mem_ctrl_err_valid_i[master]) begin
        report_q[Banks+master] <= mem_ctrl_err_i[master];
      end
    end
  end

  // interrupt status, one bit per error kind
  logic [NumKinds-1:0] kind_seen;
  logic [NumKinds-1:0] irq_status_q;
  logic [NumKinds-1:0] irq_enable_q;
  logic [Banks-1:0] ecc_corrected_q;
  logic [Banks-1:0] ecc_uncorrected_q;
  logic irq_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_ecc_seen
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ecc_corrected_q[bank]   <= 1'b0;
        ecc_uncorrected_q[bank] <= 1'b0;
      end else begin
        ecc_corrected_q[bank]   <= bank_ctrl_events_i[bank].ecc_corrected != '0;
        ecc_uncorrected_q[bank] <= bank_ctrl_events_i[bank].ecc_uncorrected != '0;
      end
    end
  end

  always_comb begin
    kind_seen = '0;
    for (int source = 0; source < Sources; source++) begin
      if (report_valid_q[source]) begin
        kind_seen[report_q[source].kind] = 1'b1;
      end
    end
    kind_seen[ErrEccCorrected] |= ecc_corrected_q != '0;
    kind_seen[ErrEccUncorrected] |= ecc_uncorrected_q != '0;
    kind_seen[ErrWayMask] |= mask_refused_q;
    kind_seen[ErrMaint] |= maint_refused_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (kind_seen != '0 || irq_status_write) begin
      irq_status_q <= (irq_status_q & ~(irq_status_write ? write_ones[NumKinds-1:0] : '0)) |
          kind_seen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= IrqEnableReset;
    end else if (irq_enable_write) begin
      irq_enable_q <= (irq_enable_q & ~byte_mask[NumKinds-1:0]) | write_ones[NumKinds-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (irq_status_q & irq_enable_q) != '0 || (maint_done_q && maint_done_enable_q);
    end
  end

  assign irq_o = irq_q;

  // first error capture, lowest source first and the way mask last
  err_capture_t capture_q;
  err_capture_t capture_next;
  logic capture_take;
  logic capture_clear;

  always_comb begin
    capture_next = '0;
    capture_next.valid = 1'b1;
    capture_next.kind = ErrWayMask;
    capture_next.addr = mask_refused_addr_q;
    if (maint_refused_q && !mask_refused_q) begin
      capture_next.kind = ErrMaint;
      capture_next.addr = PaW'({AddrMaintCmd, 2'b00});
    end
    for (int source = Sources - 1; source >= 0; source--) begin
      if (report_valid_q[source]) begin
        capture_next.kind = report_q[source].kind;
        capture_next.bank = report_q[source].kind inside {ErrEccCorrected, ErrEccUncorrected} ?
            BankW'(source) : bank_of(report_q[source].line);
        capture_next.addr = {report_q[source].line, LineOffW'(0)};
        capture_next.word = report_q[source].word;
        capture_next.syndrome = report_q[source].syndrome;
      end
    end
  end

  assign capture_clear = err_info_write && write_ones[0];
  assign capture_take = (report_valid_q != '0 || mask_refused_q || maint_refused_q) &&
      (!capture_q.valid || capture_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
    end else if (capture_take || capture_clear) begin
      capture_q <= capture_take ? capture_next : '0;
    end
  end

  // error counts
  logic [NumErrCounters-1:CntMemRead][ErrIncW-1:0] report_inc;
  logic [ApbDataW-1:0] err_count[NumErrCounters];
  logic [EccIncW-1:0] ecc_corrected_inc_q;
  logic [EccIncW-1:0] ecc_uncorrected_inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_inc_q   <= '0;
      ecc_uncorrected_inc_q <= '0;
    end else begin
      ecc_corrected_inc_q   <= ecc_events(bank_ctrl_events_i, 1'b1);
      ecc_uncorrected_inc_q <= ecc_events(bank_ctrl_events_i, 1'b0);
    end
  end

  function automatic logic [EccIncW-1:0] ecc_events(bank_events_t [Banks-1:0] events,
                                                    logic corrected);
    logic [EccIncW-1:0] sum = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        sum += EccIncW'(corrected ? events[bank].ecc_corrected[pipe] :
                                    events[bank].ecc_uncorrected[pipe]);
      end
    end
    return sum;
  endfunction

  function automatic logic [ErrIncW-1:0] reports_of(
      logic [Sources-1:0] valid, err_report_t [Sources-1:0] reports, err_kind_e kind);
    logic [ErrIncW-1:0] sum = '0;
    for (int source = 0; source < Sources; source++) begin
      sum += ErrIncW'(valid[source] && reports[source].kind == kind);
    end
    return sum;
  endfunction

  assign report_inc[CntMemRead]  = reports_of(report_valid_q, report_q, ErrMemRead);
  assign report_inc[CntMemWrite] = reports_of(report_valid_q, report_q, ErrMemWrite);
  assign report_inc[CntProtocol] = reports_of(report_valid_q, report_q, ErrProtocol);

  alq_ctrl_counter #(
      .IncW(EccIncW)
  ) u_ecc_corrected_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(err_count_clear[CntEccCorrected]),
      .inc_i  (ecc_corrected_inc_q),
      .count_o(err_count[CntEccCorrected])
  );

  alq_ctrl_counter #(
      .IncW(EccIncW)
  ) u_ecc_uncorrected_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(err_count_clear[CntEccUncorrected]),
      .inc_i  (ecc_uncorrected_inc_q),
      .count_o(err_count[CntEccUncorrected])
  );

  for (genvar counter = CntMemRead; counter < NumErrCounters; counter++) begin : g_err_count
    alq_ctrl_counter #(
        .IncW(ErrIncW)
    ) u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(err_count_clear[counter]),
        .inc_i  (report_inc[counter]),
        .count_o(err_count[counter])
    );
  end

  // bank event counts
  logic [Banks-1:0][NumBankCounters-1:0][1:0] bank_inc_q;
  logic [ApbDataW-1:0] bank_count[Banks][NumBankCounters];

  logic [Banks-1:0][NumBankCounters-1:0][1:0] bank_inc;

  function automatic logic [1:0] pipe_sum(logic [NumPipes-1:0] pulses);
    return 2'(pulses[0]) + 2'(pulses[1]);
  endfunction

  function automatic logic [1:0] replay_sum(logic [NumPipes-1:0][NumReplayCauses-1:0] replays,
                                            replay_cause_e cause);
    return 2'(replays[0][cause]) + 2'(replays[1][cause]);
  endfunction

  // counter order within a bank: lookups, hits, misses, the first six replay causes, snoops,
  // back-invalidations, writebacks, victim hits, the replays behind a line operation, and the
  // atomics on a forwarded row
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_count
    always_comb begin
      bank_inc[bank][0]  = pipe_sum(bank_ctrl_events_i[bank].lookup);
      bank_inc[bank][1]  = pipe_sum(bank_ctrl_events_i[bank].hit);
      bank_inc[bank][2]  = pipe_sum(bank_ctrl_events_i[bank].miss);
      bank_inc[bank][3]  = replay_sum(bank_ctrl_events_i[bank].replay, ReplaySetAlloc);
      bank_inc[bank][4]  = replay_sum(bank_ctrl_events_i[bank].replay, ReplayNoTracker);
      bank_inc[bank][5]  = replay_sum(bank_ctrl_events_i[bank].replay, ReplayNoVictim);
      bank_inc[bank][6]  = replay_sum(bank_ctrl_events_i[bank].replay, ReplayWaysBusy);
      bank_inc[bank][7]  = replay_sum(bank_ctrl_events_i[bank].replay, ReplaySubbankFull);
      bank_inc[bank][8]  = replay_sum(bank_ctrl_events_i[bank].replay, ReplayVictimDrain);
      bank_inc[bank][9]  = 2'(bank_ctrl_events_i[bank].snoop);
      bank_inc[bank][10] = pipe_sum(bank_ctrl_events_i[bank].back_invalidate);
      bank_inc[bank][11] = pipe_sum(bank_ctrl_events_i[bank].writeback);
      bank_inc[bank][12] = pipe_sum(bank_ctrl_events_i[bank].victim_hit);
      bank_inc[bank][13] = replay_sum(bank_ctrl_events_i[bank].replay, ReplayBehindMaint);
      bank_inc[bank][14] = pipe_sum(bank_ctrl_events_i[bank].atomic_forward);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_inc_q[bank] <= '0;
      end else begin
        bank_inc_q[bank] <= bank_inc[bank];
      end
    end

    for (genvar counter = 0; counter < NumBankCounters; counter++) begin : g_counter
      alq_ctrl_counter #(
          .IncW(2)
      ) u_count (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .clear_i(bank_count_clear[bank][counter]),
          .inc_i  (bank_inc_q[bank][counter]),
          .count_o(bank_count[bank][counter])
      );
    end
  end


  // port request and memory beat counts
  logic [Ports-1:0] port_inc_q;
  logic [Masters-1:0][1:0] beat_inc_q;
  logic [ApbDataW-1:0] port_count[Ports];
  logic [ApbDataW-1:0] beat_count[Masters][2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_inc_q <= '0;
      beat_inc_q <= '0;
    end else begin
      port_inc_q <= ing_ctrl_req_i;
      for (int master = 0; master < Masters; master++) begin
        beat_inc_q[master] <= {mem_ctrl_wbeat_i[master], mem_ctrl_rbeat_i[master]};
      end
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port_count
    alq_ctrl_counter u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(port_count_clear[port]),
        .inc_i  (port_inc_q[port]),
        .count_o(port_count[port])
    );
  end

  for (genvar master = 0; master < Masters; master++) begin : g_beat_count
    for (genvar direction = 0; direction < 2; direction++) begin : g_direction
      alq_ctrl_counter u_count (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .clear_i(beat_count_clear[master][direction]),
          .inc_i  (beat_inc_q[master][direction]),
          .count_o(beat_count[master][direction])
      );
    end
  end

  // prefetcher settings and counts
  localparam logic [RegAddrW-1:0] AddrPfCtrl = RegAddrW'('h080);
  localparam logic [RegAddrW-1:0] AddrPfDistance = RegAddrW'('h081);
  localparam logic [RegAddrW-1:0] AddrPfThreshold = RegAddrW'('h082);
  localparam logic [RegAddrW-1:0] AddrPfCount = RegAddrW'('h084);
  localparam int unsigned NumPfCounters = 3;
  localparam logic [PfDistanceW-1:0] PfDistanceReset = PfDistanceW'(8);
  localparam logic [PfThresholdW-1:0] PfThresholdReset = PfThresholdW'(36);

  logic pf_enable_q;
  logic [PfDistanceW-1:0] pf_distance_q;
  logic [PfThresholdW-1:0] pf_threshold_q;
  logic [NumPfCounters-1:0] pf_inc_q;
  logic [NumPfCounters-1:0] pf_count_clear;
  logic [ApbDataW-1:0] pf_count[NumPfCounters];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_inc_q <= '0;
    end else begin
      pf_inc_q <= {pf_ctrl_used_i, pf_ctrl_dropped_i, pf_ctrl_issued_i};
    end
  end

  for (genvar counter = 0; counter < NumPfCounters; counter++) begin : g_pf_count
    assign pf_count_clear[counter] = apb_write && word_q == AddrPfCount + RegAddrW'(counter);

    alq_ctrl_counter u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(pf_count_clear[counter]),
        .inc_i  (pf_inc_q[counter]),
        .count_o(pf_count[counter])
    );
  end

  always_comb begin
    pf_read_hit  = 1'b1;
    pf_read_data = '0;
    if (apb_word == AddrPfCtrl) begin
      pf_read_data = 32'(pf_enable_q);
    end else if (apb_word == AddrPfDistance) begin
      pf_read_data = 32'(pf_distance_q);
    end else if (apb_word == AddrPfThreshold) begin
      pf_read_data = 32'(pf_threshold_q);
    end else if (apb_word[RegAddrW-1:2] == AddrPfCount[RegAddrW-1:2] &&
                 32'(apb_word[1:0]) < NumPfCounters) begin
      pf_read_data = pf_count[apb_word[1:0]];
    end else begin
      pf_read_hit = 1'b0;
    end
  end

  // read mux
  logic [3:0] word_low;

  assign word_low = apb_word[3:0];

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
      read_data = 32'(irq_status_q);
      read_data[IrqMaintDone] = maint_done_q;
    end else if (apb_word == AddrIrqEnable) begin
      read_data = 32'(irq_enable_q);
      read_data[IrqMaintDone] = maint_done_enable_q;
    end else if (apb_word == AddrErrInfo) begin
      read_data = {
        capture_q.syndrome,
        5'b0,
        capture_q.word,
        6'b0,
        capture_q.bank,
        1'b0,
        capture_q.kind,
        3'b0,
        capture_q.valid
      };
    end else if (apb_word == AddrErrAddrLo) begin
      read_data = capture_q.addr[31:0];
    end else if (apb_word == AddrErrAddrHi) begin
      read_data = 32'(capture_q.addr[PaW-1:32]);
    end else if (apb_word[RegAddrW-1:3] == AddrErrCount[RegAddrW-1:3] &&
                 32'(word_low[2:0]) < NumErrCounters) begin
      read_data = err_count[word_low[2:0]];
    end else if (apb_word[RegAddrW-1:2] == AddrInject[RegAddrW-1:2] && 32'(word_low[1:0]) < Banks) begin
      read_data = {
        25'b0, inject_q[word_low[1:0]].word, 2'b0, inject_q[word_low[1:0]].double_bit, 1'b0
      };
    end else if (apb_word[RegAddrW-1:6] == AddrBankCount[RegAddrW-1:6] &&
                 32'(apb_word[5:4]) < Banks && 32'(word_low) < NumBankCounters) begin
      read_data = bank_count[BankSelW'(apb_word[5:4])][word_low];
    end else if (apb_word[RegAddrW-1:3] == AddrPortCount[RegAddrW-1:3] &&
                 32'(word_low[2:0]) < Ports) begin
      read_data = port_count[PortSelW'(word_low[2:0])];
    end else if (apb_word[RegAddrW-1:2] == AddrBeatCount[RegAddrW-1:2]) begin
      read_data = beat_count[word_low[1]][word_low[0]];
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
    end else begin
      read_hit = 1'b0;
    end
  end

endmodule
