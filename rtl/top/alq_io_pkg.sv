package alq_io_pkg;

  import alq_pkg::*;

  // builds of the bank read every file list, and use none of this package
  /* verilator lint_off UNUSEDPARAM */

  // line tags, one space for writes and one for reads
  localparam int unsigned IoTags = 1 << TxnW;

  // read lines: twice the txn space, since a txn need only be unique in its bank
  localparam int unsigned IoReadTags = 2 * IoTags;
  localparam int unsigned IoReadTagW = TxnW + 1;

  // dat beats the i/o egress may send ahead of the port's credits
  localparam int unsigned IoDatCredits = 8;

  // bursts never cross a 4 KB page, so beat addresses are stepped in the page only
  localparam int unsigned PageW = 12;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiSizeW = 3;
  localparam int unsigned QuarterW = 2;
  localparam int unsigned IoBytes = IoDataW / 8;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef struct packed {
    logic [IoIdW-1:0]    id;
    logic [PaW-1:0]      addr;
    logic [AxiLenW-1:0]  len;
    logic [AxiSizeW-1:0] size;
    logic [1:0]          burst;
    logic [IoClassW-1:0] io_class;
  } io_burst_t;

  // one line request toward a bank
  typedef struct packed {
    line_addr_t          line;
    txn_t                tag;
    logic [IoClassW-1:0] io_class;
    logic                full;
    age_t                age;
  } io_line_req_t;

  // address of the next beat of a burst, within the page
  function automatic logic [PageW-1:0] next_beat_addr(logic [PageW-1:0] addr,
                                                      logic [AxiSizeW-1:0] size,
                                                      logic [AxiLenW-1:0] len, logic [1:0] burst);
    logic [PageW-1:0] bytes;
    logic [PageW-1:0] aligned;
    logic [PageW-1:0] step;
    logic [PageW-1:0] wrap_mask;
    bytes = PageW'(1) << size;
    aligned = addr & ~(bytes - PageW'(1));
    step = aligned + bytes;
    wrap_mask = ((PageW'(len) + PageW'(1)) << size) - PageW'(1);
    unique case (burst)
      BurstFixed: return addr;
      BurstIncr: return step;
      BurstWrap: return (addr & ~wrap_mask) | (step & wrap_mask);
      default: return step;
    endcase
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
