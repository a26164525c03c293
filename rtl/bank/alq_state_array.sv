module alq_state_array
  import alq_pkg::*;
#(
    parameter int unsigned Sets = NumSets,
    parameter int unsigned Ways = NumWays,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned RowBits = (SetBits > 1) ? SetBits - 1 : 1,
    localparam int unsigned RowW = Ways * DirEntryW + Ways - 1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic state_pipe_init_done_o,

    input logic pipe_state_read_i,
    input logic [RowBits-1:0] pipe_state_read_row_i,
    output logic [RowW-1:0] state_pipe_row_o,

    input logic pipe_state_write_i,
    input logic [RowBits-1:0] pipe_state_write_row_i,
    input logic [RowW-1:0] pipe_state_write_data_i
);

  localparam logic [RowBits-1:0] LastRow = RowBits'(Sets / 2 - 1);

  logic init_busy_q;
  logic [RowBits-1:0] init_row_q;
  logic rvalid;

  // clearing walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
    end else if (init_busy_q && (init_row_q == LastRow)) begin
      init_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_row_q <= '0;
    end else if (init_busy_q) begin
      init_row_q <= init_row_q + 1'b1;
    end
  end

  assign state_pipe_init_done_o = !init_busy_q;

  alq_rf_1r1w #(
      .DEPTH(Sets / 2),
      .WIDTH(RowW)
  ) u_rf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .read_i  (pipe_state_read_i && !init_busy_q),
      .raddr_i (pipe_state_read_row_i),
      .rvalid_o(rvalid),
      .rdata_o (state_pipe_row_o),
      .write_i (init_busy_q || pipe_state_write_i),
      .waddr_i (init_busy_q ? init_row_q : pipe_state_write_row_i),
      .wdata_i (init_busy_q ? '0 : pipe_state_write_data_i),
      .wmask_i ('1)
  );

  logic unused;
  assign unused = rvalid;

endmodule
