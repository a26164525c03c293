module alq_tag_array
  import alq_pkg::*;
#(
    parameter int unsigned Sets = NumSets,
    parameter int unsigned Ways = NumWays,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned RowBits = (SetBits > 1) ? SetBits - 1 : 1,
    localparam int unsigned WayBits = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned TagW = LineW - 2 - SetBits
) (
    input logic clk_i,
    input logic rst_ni,

    input logic pipe_tag_read_i,
    input logic [RowBits-1:0] pipe_tag_read_row_i,

    input logic pipe_tag_write_i,
    input logic [RowBits-1:0] pipe_tag_write_row_i,
    input logic [WayBits-1:0] pipe_tag_write_way_i,
    input logic [TagW-1:0] pipe_tag_write_tag_i,
    input logic [Ways-1:0][TagW-1:0] pipe_tag_write_old_i,

    output logic [Ways-1:0][TagW-1:0] tag_pipe_row_o
);

  logic [Ways-1:0][TagW-1:0] write_row;
  logic rvalid;

  // the macro has no write mask, so the whole row is written back
  always_comb begin
    write_row = pipe_tag_write_old_i;
    write_row[pipe_tag_write_way_i] = pipe_tag_write_tag_i;
  end

  alq_sram_sp #(
      .DEPTH(Sets / 2),
      .WIDTH(Ways * TagW)
  ) u_sram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (pipe_tag_read_i || pipe_tag_write_i),
      .write_i (pipe_tag_write_i),
      .addr_i  (pipe_tag_write_i ? pipe_tag_write_row_i : pipe_tag_read_row_i),
      .wdata_i (write_row),
      .rvalid_o(rvalid),
      .rdata_o (tag_pipe_row_o)
  );

  logic unused;
  assign unused = rvalid;

endmodule
