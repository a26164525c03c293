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

  // ASAP7 SRAM shapes
  localparam int unsigned NumShapes = 9;
  localparam int unsigned ShapeDepth[NumShapes] = '{256, 2048, 64, 128, 256, 256, 64, 64, 64};
  localparam int unsigned ShapeWidth[NumShapes] = '{256, 39, 256, 64, 32, 34, 21, 25, 28};

  // every macro is charged 16 kbit of area on top of its bits, so that a
  // tiling of few large macros wins over many small ones of the same size.
  localparam int unsigned MacroCost = 16384;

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

  logic                                       req_q;
  logic                                       write_q;
  logic [     AddrWidth-1:0]                  addr_q;
  logic [         WIDTH-1:0]                  wdata_q;
  logic [MacroAddrWidth-1:0]                  macro_addr;
  logic [      RowWidth-1:0]                  row;
  logic [   PaddedWidth-1:0]                  macro_wdata;
  logic [          Rows-1:0][PaddedWidth-1:0] macro_rdata;
  logic                                       macro_rvalid_q;
  logic [      RowWidth-1:0]                  macro_row_q;
  logic                                       rvalid_q;
  logic [         WIDTH-1:0]                  rdata_q;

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

  // address split
  if (Rows > 1) begin : g_rows
    assign macro_addr = addr_q[MacroAddrWidth-1:0];
    assign row = addr_q[AddrWidth-1:MacroAddrWidth];
  end else begin : g_one_row
    assign macro_addr = MacroAddrWidth'(addr_q);
    assign row = '0;
  end

  assign macro_wdata = PaddedWidth'(wdata_q);

  // macro tiles
  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Cols; c++) begin : g_col
      alq_sram_macro #(
          .DEPTH(MacroDepth),
          .WIDTH(MacroWidth)
      ) u_macro (
          .clk_i(clk_i),
          .ce_i(req_q && (row == RowWidth'(r))),
          .we_i(write_q),
          .addr_i(macro_addr),
          .wdata_i(macro_wdata[c*MacroWidth+:MacroWidth]),
          .rdata_o(macro_rdata[r][c*MacroWidth+:MacroWidth])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      macro_rvalid_q <= 1'b0;
    end else begin
      macro_rvalid_q <= req_q && !write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_q && !write_q) begin
      macro_row_q <= row;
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
