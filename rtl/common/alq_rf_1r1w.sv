module alq_rf_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter bit WRITE_MASK = 1'b0,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 read_i,
    input logic [AddrWidth-1:0] raddr_i,

    output logic             rvalid_o,
    output logic [WIDTH-1:0] rdata_o,

    input logic                 write_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic [    WIDTH-1:0] wdata_i,
    input logic [    WIDTH-1:0] wmask_i
);

  // same latency as alq_sram_sp: a read driven in cycle t is on rdata_o from
  // t+3. A read and a write of one row driven in the same cycle return the old
  // row, and a read driven one cycle or more after the write sees the new one.

  logic                 read_q;
  logic [AddrWidth-1:0] raddr_q;
  logic                 write_q;
  logic [AddrWidth-1:0] waddr_q;
  logic [    WIDTH-1:0] wdata_q;
  logic [    WIDTH-1:0] wmask_q;
  logic [    WIDTH-1:0] bit_enable;
  logic                 macro_rvalid_q;
  logic [    WIDTH-1:0] macro_rdata_q;
  logic                 rvalid_q;
  logic [    WIDTH-1:0] rdata_q;
  logic [    WIDTH-1:0] mem_q          [DEPTH];

  // input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      write_q <= 1'b0;
    end else begin
      read_q  <= read_i;
      write_q <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      raddr_q <= raddr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      waddr_q <= waddr_i;
      wdata_q <= wdata_i;
      wmask_q <= wmask_i;
    end
  end

  // macro
  assign bit_enable = WRITE_MASK ? wmask_q : '1;

  always_ff @(posedge clk_i) begin
    if (write_q) begin
      mem_q[waddr_q] <= (mem_q[waddr_q] & ~bit_enable) | (wdata_q & bit_enable);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      macro_rvalid_q <= 1'b0;
    end else begin
      macro_rvalid_q <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      macro_rdata_q <= mem_q[raddr_q];
    end
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
    end else begin
      rvalid_q <= macro_rvalid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (macro_rvalid_q) begin
      rdata_q <= macro_rdata_q;
    end
  end

  assign rvalid_o = rvalid_q;
  assign rdata_o  = rdata_q;

endmodule
