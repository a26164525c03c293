module alq_fifo_head #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1),
    localparam int unsigned TailCountWidth = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             push_valid_i,
    output logic             push_ready_o,
    input  logic [WIDTH-1:0] push_data_i,

    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output logic [WIDTH-1:0] pop_data_o,

    output logic [CountWidth-1:0] count_o
);

  // The oldest word sits in a register of its own, so that the pop side leaves flops and the
  // read pointer's select stays inside the cycle. Words behind it wait in a fifo one shorter.
  logic head_valid_q;
  logic [WIDTH-1:0] head_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;
  logic head_load;
  logic tail_push;
  logic tail_valid;
  logic tail_pop;
  logic [WIDTH-1:0] tail_data;
  logic tail_push_ready;
  logic [TailCountWidth-1:0] tail_count;
  logic unused;

  assign push_ready_o = (count_q != CountWidth'(DEPTH));
  assign pop_valid_o = head_valid_q;
  assign pop_data_o = head_q;
  assign count_o = count_q;

  assign push = push_valid_i && push_ready_o;
  assign pop = head_valid_q && pop_ready_i;

  // head refill, from the tail first
  assign head_load = !head_valid_q || pop;
  assign tail_pop = head_load && tail_valid;
  assign tail_push = push && !(head_load && !tail_valid);

  alq_fifo #(
      .DEPTH(DEPTH - 1),
      .WIDTH(WIDTH)
  ) u_tail (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(tail_push),
      .push_ready_o(tail_push_ready),
      .push_data_i(push_data_i),
      .pop_valid_o(tail_valid),
      .pop_ready_i(tail_pop),
      .pop_data_o(tail_data),
      .count_o(tail_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= tail_valid || push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load && (tail_valid || push)) begin
      head_q <= tail_valid ? tail_data : push_data_i;
    end
  end

  // The count could be summed from the head and the tail, but it is kept in its own flops
  // because the users add it into room and issue checks that are already near the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign unused = ^{tail_push_ready, tail_count};

endmodule
