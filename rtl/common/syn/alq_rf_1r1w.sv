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

  // ASAP7 register file shapes
  localparam int unsigned NumShapes = 3;
  localparam int unsigned ShapeDepth[NumShapes] = '{128, 64, 32};
  localparam int unsigned ShapeWidth[NumShapes] = '{64, 64, 46};
  localparam int unsigned MacroCost = 4096;

  function automatic int unsigned pick_shape();
    int unsigned best_cost = '1;
    int unsigned best = 0;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      int unsigned rows = (DEPTH + ShapeDepth[shape] - 1) / ShapeDepth[shape];
      int unsigned cols = (WIDTH + ShapeWidth[shape] - 1) / ShapeWidth[shape];
      int unsigned cost = rows * cols * (ShapeDepth[shape] * ShapeWidth[shape] + MacroCost);
      if (cost < best_cost) begin
        best_cost = cost;
        best = shape;
      end
    end
    return best;
  endfunction

  localparam int unsigned Shape = pick_shape();
  localparam int unsigned MacroDepth = ShapeDepth[Shape];
  localparam int unsigned MacroWidth = ShapeWidth[Shape];
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Cols * MacroWidth;

  logic                                       read_q;
  logic [     AddrWidth-1:0]                  raddr_q;
  logic                                       write_q;
  logic [     AddrWidth-1:0]                  waddr_q;
  logic [         WIDTH-1:0]                  wdata_q;
  logic [         WIDTH-1:0]                  wmask_q;
  logic [MacroAddrWidth-1:0]                  macro_raddr;
  logic [MacroAddrWidth-1:0]                  macro_waddr;
  logic [      RowWidth-1:0]                  read_row;
  logic [      RowWidth-1:0]                  write_row;
  logic [   PaddedWidth-1:0]                  macro_wdata;
  logic [   PaddedWidth-1:0]                  macro_wmask;
  logic [          Rows-1:0][PaddedWidth-1:0] macro_rdata;
  logic                                       macro_rvalid_q;
  logic [      RowWidth-1:0]                  macro_row_q;
  logic                                       rvalid_q;
  logic [         WIDTH-1:0]                  rdata_q;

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

  // address split
  if (Rows > 1) begin : g_rows
    assign macro_raddr = raddr_q[MacroAddrWidth-1:0];
    assign macro_waddr = waddr_q[MacroAddrWidth-1:0];
    assign read_row = raddr_q[AddrWidth-1:MacroAddrWidth];
    assign write_row = waddr_q[AddrWidth-1:MacroAddrWidth];
  end else begin : g_one_row
    assign macro_raddr = MacroAddrWidth'(raddr_q);
    assign macro_waddr = MacroAddrWidth'(waddr_q);
    assign read_row = '0;
    assign write_row = '0;
  end

  assign macro_wdata = PaddedWidth'(wdata_q);
  assign macro_wmask = WRITE_MASK ? PaddedWidth'(wmask_q) : '1;

  // macro tiles, trusted to return the old row to a read that meets a write
  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Cols; c++) begin : g_col
      alq_rf_macro #(
          .DEPTH(MacroDepth),
          .WIDTH(MacroWidth)
      ) u_macro (
          .clk_i  (clk_i),
          .read_i (read_q && (read_row == RowWidth'(r))),
          .raddr_i(macro_raddr),
          .rdata_o(macro_rdata[r][c*MacroWidth+:MacroWidth]),
          .write_i(write_q && (write_row == RowWidth'(r))),
          .waddr_i(macro_waddr),
          .wdata_i(macro_wdata[c*MacroWidth+:MacroWidth]),
          .wmask_i(macro_wmask[c*MacroWidth+:MacroWidth])
      );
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
      macro_row_q <= read_row;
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
      rdata_q <= macro_rdata[macro_row_q][WIDTH-1:0];
    end
  end

  assign rvalid_o = rvalid_q;
  assign rdata_o  = rdata_q;

endmodule
