module alq_rf_macro #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic [    WIDTH-1:0] wmask_i
);

  if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk(clk_i),
        .wclk(clk_i),
        .ren_in(read_i),
        .raddr_in(raddr_i),
        .rdata_out(rdata_o),
        .wen_in(write_i),
        .waddr_in(waddr_i),
        .wdata_in(wdata_i),
        .wmask_in(wmask_i)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk(clk_i),
        .wclk(clk_i),
        .ren_in(read_i),
        .raddr_in(raddr_i),
        .rdata_out(rdata_o),
        .wen_in(write_i),
        .waddr_in(waddr_i),
        .wdata_in(wdata_i),
        .wmask_in(wmask_i)
    );
  end else if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk(clk_i),
        .wclk(clk_i),
        .ren_in(read_i),
        .raddr_in(raddr_i),
        .rdata_out(rdata_o),
        .wen_in(write_i),
        .waddr_in(waddr_i),
        .wdata_in(wdata_i),
        .wmask_in(wmask_i)
    );
  end else begin : g_no_macro
    $error("alq_rf_macro: no ASAP7 register file macro of %0d x %0d", DEPTH, WIDTH);
  end

endmodule
