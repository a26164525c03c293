module alq_atomic_refusal
  import alq_pkg::*;
  import alq_data_pkg::*;
#(
    // cycles from the issue of the cleaning pass to its P3
    parameter int unsigned PipeDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // commands from the lookup pipe's P3, and the operand slot an atomic takes
    input logic cmd_valid_i,
    input darr_cmd_t cmd_i,
    input logic cmd_clean_i,
    input logic [OperandSlotW-1:0] cmd_slot_i,

    // the watched atomic in the atomic unit
    input logic in_valid_i,
    input logic [OperandSlotW-1:0] in_slot_i,
    output logic in_watch_o,
    input logic done_valid_i,
    input logic done_write_i,
    input logic done_watch_i,

    // cleaning pass through the lookup pipe
    output logic refused_valid_o,
    output line_addr_t refused_line_o,
    output logic [WayW-1:0] refused_way_o,
    input logic refused_take_i,
    output logic refused_clean_o
);

  localparam int unsigned WaitW = $clog2(PipeDepth + 1);

  logic watch_q;
  logic entered_q;
  logic unwritten_q;
  logic offer_q;
  logic [WaitW-1:0] wait_q;
  logic [OperandSlotW-1:0] slot_q;
  logic [SetW-1:0] set_q;
  logic [WayW-1:0] way_q;
  line_addr_t line_q;

  logic arm;
  logic row_command;
  logic outcome;
  logic passed;

  // one atomic that found its line clean is watched at a time
  assign arm = cmd_valid_i && cmd_i.opcode == DaAtomic && cmd_clean_i && !watch_q;
  assign row_command = watch_q && cmd_valid_i && cmd_i.set == set_q && cmd_i.way == way_q;
  assign in_watch_o = watch_q && !entered_q && in_valid_i && in_slot_i == slot_q;
  assign outcome = done_valid_i && done_watch_i;
  assign passed = wait_q == WaitW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= 1'b0;
      entered_q <= 1'b0;
      offer_q <= 1'b0;
      wait_q <= '0;
    end else begin
      if (arm) begin
        watch_q   <= 1'b1;
        entered_q <= 1'b0;
      end else if ((outcome && (done_write_i || !unwritten_q)) || passed) begin
        watch_q <= 1'b0;
      end
      if (in_watch_o) begin
        entered_q <= 1'b1;
      end
      if (outcome && !done_write_i && unwritten_q) begin
        offer_q <= 1'b1;
      end else if (refused_take_i) begin
        offer_q <= 1'b0;
      end
      if (offer_q && refused_take_i) begin
        wait_q <= WaitW'(PipeDepth);
      end else if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
    end
  end

  // any later command on the row may have made the line dirty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unwritten_q <= 1'b0;
    end else if (arm) begin
      unwritten_q <= 1'b1;
    end else if (row_command) begin
      unwritten_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arm) begin
      slot_q <= cmd_slot_i;
      set_q  <= cmd_i.set;
      way_q  <= cmd_i.way;
      line_q <= cmd_i.line;
    end
  end

  assign refused_valid_o = offer_q;
  assign refused_line_o  = line_q;
  assign refused_way_o   = way_q;
  assign refused_clean_o = watch_q && unwritten_q;

  logic unused;
  assign unused = ^{cmd_i.entry, cmd_i.grant_valid, cmd_i.grant, cmd_i.amo};

endmodule
