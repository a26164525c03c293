module alq_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter bit FALL_THROUGH = 1'b0,
    localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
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

  localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(DEPTH - 1);

  logic [WIDTH-1:0] slot_q[DEPTH];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic empty;
  logic full;
  logic bypass;
  logic push;
  logic pop;

  assign empty = (count_q == '0);
  assign full = (count_q == CountWidth'(DEPTH));

  // fall-through hands the pushed word straight out of an empty fifo
  assign bypass = FALL_THROUGH && empty && push_valid_i;

  // Without fall-through the head is read from the slots alone, so that no timing path runs
  // from the push side to the pop side.
  assign push_ready_o = !full;
  assign pop_valid_o = !empty || bypass;
  assign pop_data_o = (FALL_THROUGH && empty) ? push_data_i : slot_q[read_ptr_q];

  assign push = push_valid_i && push_ready_o && !(bypass && pop_ready_i);
  assign pop = pop_valid_o && pop_ready_i && !bypass;

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (push) begin
      write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
    end else if (pop) begin
      read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      slot_q[write_ptr_q] <= push_data_i;
    end
  end

  assign count_o = count_q;

endmodule
