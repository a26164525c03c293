module alq_sram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 req_i,
    input logic                 write_i,
    input logic [AddrWidth-1:0] addr_i,
    input logic [    WIDTH-1:0] wdata_i,

    output logic             rvalid_o,
    output logic [WIDTH-1:0] rdata_o
);

  // a read driven in cycle t is in the input register in t+1, leaves the
  // macro in t+2 and is held on rdata_o from t+3 until the next read returns.

  logic                 req_q;
  logic                 write_q;
  logic [AddrWidth-1:0] addr_q;
  logic [    WIDTH-1:0] wdata_q;
  logic                 macro_rvalid_q;
  logic [    WIDTH-1:0] macro_rdata_q;
  logic                 rvalid_q;
  logic [    WIDTH-1:0] rdata_q;
  logic [    WIDTH-1:0] mem_q          [DEPTH];

  // input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
    end else begin
      req_q <= req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      write_q <= write_i;
      addr_q  <= addr_i;
      wdata_q <= wdata_i;
    end
  end

  // macro
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      macro_rvalid_q <= 1'b0;
    end else begin
      macro_rvalid_q <= req_q && !write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_q && write_q) begin
      mem_q[addr_q] <= wdata_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_q && !write_q) begin
      macro_rdata_q <= mem_q[addr_q];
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
