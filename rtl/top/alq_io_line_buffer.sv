module alq_io_line_buffer #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned META_WIDTH = 8,
    parameter bit WRITE_MASK = 1'b0,
    parameter int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned AddrWidth = $clog2(DEPTH),
    localparam int unsigned QueueCountWidth = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // read, with the metadata that travels beside it
    input  logic                  read_i,
    input  logic [ AddrWidth-1:0] raddr_i,
    input  logic [META_WIDTH-1:0] rmeta_i,
    output logic                  rvalid_o,
    output logic [     WIDTH-1:0] rdata_o,
    output logic [META_WIDTH-1:0] rmeta_o,

    // room in the queue that takes the read rows, counting the reads in flight
    input  logic [QueueCountWidth-1:0] queue_count_i,
    output logic                       room_o,

    // write
    input logic                 write_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic [    WIDTH-1:0] wdata_i,
    input logic [    WIDTH-1:0] wmask_i
);

  // read latency of the register file wrapper
  localparam int unsigned Latency = 3;
  localparam int unsigned InflightWidth = $clog2(Latency + 1);
  localparam int unsigned SumWidth = $clog2(QUEUE_DEPTH + Latency + 1);

  logic [InflightWidth-1:0] inflight;

  alq_rf_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .WRITE_MASK(WRITE_MASK)
  ) u_rf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .read_i  (read_i),
      .raddr_i (raddr_i),
      .rvalid_o(rvalid_o),
      .rdata_o (rdata_o),
      .write_i (write_i),
      .waddr_i (waddr_i),
      .wdata_i (wdata_i),
      .wmask_i (wmask_i)
  );

  alq_delay_line #(
      .STAGES(Latency),
      .WIDTH (META_WIDTH)
  ) u_meta_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(read_i),
      .data_i (rmeta_i),
      .data_o (rmeta_o),
      .count_o(inflight)
  );

  assign room_o = (SumWidth'(queue_count_i) + SumWidth'(inflight)) < SumWidth'(QUEUE_DEPTH);

endmodule
