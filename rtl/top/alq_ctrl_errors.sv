module alq_ctrl_errors
  import alq_pkg::*;
#(
    parameter int unsigned Banks = NumBanks,
    localparam int unsigned Masters = 2,
    localparam int unsigned Sources = Banks + Masters,
    localparam int unsigned NumKinds = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // reports and events
    input bank_events_t [Banks-1:0] bank_ctrl_events_i,
    input logic [Banks-1:0] bank_ctrl_err_valid_i,
    input err_report_t [Banks-1:0] bank_ctrl_err_i,
    input logic [Masters-1:0] mem_ctrl_err_valid_i,
    input err_report_t [Masters-1:0] mem_ctrl_err_i,
    input logic mask_refused_i,
    input logic [PaW-1:0] mask_refused_addr_i,
    input logic maint_refused_i,
    input logic [PaW-1:0] maint_refused_addr_i,
    input logic maint_irq_i,

    // register writes
    input logic [NumKinds-1:0] write_ones_i,
    input logic [NumKinds-1:0] byte_mask_i,
    input logic irq_status_write_i,
    input logic irq_enable_write_i,
    input logic err_info_write_i,

    // registered reports toward the error counts
    output logic [Sources-1:0] report_valid_o,
    output err_report_t [Sources-1:0] report_o,

    // register contents
    output logic [NumKinds-1:0] irq_status_o,
    output logic [NumKinds-1:0] irq_enable_o,
    output logic [ApbDataW-1:0] err_info_o,
    output logic [PaW-1:0] err_addr_o,
    output logic irq_o
);

  localparam logic [NumKinds-1:0] IrqEnableReset = 7'b111_1110;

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
    kind_seen[ErrWayMask] |= mask_refused_i;
    kind_seen[ErrMaint] |= maint_refused_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (kind_seen != '0 || irq_status_write_i) begin
      irq_status_q <= (irq_status_q & ~(irq_status_write_i ? write_ones_i[NumKinds-1:0] : '0)) |
          kind_seen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= IrqEnableReset;
    end else if (irq_enable_write_i) begin
      irq_enable_q <= (irq_enable_q & ~byte_mask_i[NumKinds-1:0]) | write_ones_i[NumKinds-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (irq_status_q & irq_enable_q) != '0 || maint_irq_i;
    end
  end

  assign irq_o = irq_q;

  // first error capture, lowest source first and the way mask last
  typedef struct packed {
    logic valid;
    err_kind_e kind;
    logic [BankW-1:0] bank;
    logic [PaW-1:0] addr;
    logic [2:0] word;
    logic [EccW-1:0] syndrome;
  } err_capture_t;

  err_capture_t capture_q;
  err_capture_t capture_next;
  logic capture_take;
  logic capture_clear;

  always_comb begin
    capture_next = '0;
    capture_next.valid = 1'b1;
    capture_next.kind = ErrWayMask;
    capture_next.addr = mask_refused_addr_i;
    if (maint_refused_i && !mask_refused_i) begin
      capture_next.kind = ErrMaint;
      capture_next.addr = maint_refused_addr_i;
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

  assign capture_clear = err_info_write_i && write_ones_i[0];
  assign capture_take = (report_valid_q != '0 || mask_refused_i || maint_refused_i) &&
      (!capture_q.valid || capture_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
    end else if (capture_take || capture_clear) begin
      capture_q <= capture_take ? capture_next : '0;
    end
  end

  assign report_valid_o = report_valid_q;
  assign report_o = report_q;
  assign irq_status_o = irq_status_q;
  assign irq_enable_o = irq_enable_q;
  assign err_addr_o = capture_q.addr;
  assign err_info_o = {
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

endmodule
