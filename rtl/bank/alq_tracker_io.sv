module alq_tracker_io
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Trackers = NumTrackers
) (
    input logic clk_i,
    input logic rst_ni,

    // tracker state
    input trk_cmd_t [NumPipes-1:0] pipe_trk_cmd_i,
    input trk_phase_e [Trackers-1:0] phase_i,
    input logic [Trackers-1:0] reenter_i,
    input txn_t [Trackers-1:0] txn_i,
    input logic [Trackers-1:0] fill_error_i,
    input line_addr_t [Trackers-1:0] line_i,

    // commits and accepted memory writes, per entry
    input logic data_trk_commit_valid_i,
    input logic [EntryW-1:0] data_trk_commit_entry_i,
    input logic data_trk_io_accept_valid_i,
    input logic [EntryW-1:0] data_trk_io_accept_entry_i,
    output logic [Trackers-1:0] committed_o,
    output logic [Trackers-1:0] accepted_o,

    // write ready toward the i/o port
    output logic bank_io_ready_valid_o,
    output io_ready_t bank_io_ready_o,

    // memory writes of writes without a way
    output logic trk_data_io_wr_valid_o,
    output mem_wr_req_t trk_data_io_wr_o,
    input logic data_trk_io_wr_ready_i
);

  logic [Trackers-1:0] io_ready_q;
  logic [Trackers-1:0] io_mem_q;
  logic [Trackers-1:0] io_ready_pick;
  logic [Trackers-1:0] io_mem_pick;
  logic io_ready_valid_q;
  io_ready_t io_ready_out_q;
  logic io_offer_valid_q;
  logic [EntryW-1:0] io_offer_entry_q;
  line_addr_t io_offer_line_q;
  logic io_offer_load;

  // ready and memory-write flags per entry
  for (genvar entry = 0; entry < Trackers; entry++) begin : g_io
    localparam logic [EntryW-1:0] Self = EntryW'(entry);

    logic [NumPipes-1:0] cmd_hit;

    always_comb begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        cmd_hit[pipe] = pipe_trk_cmd_i[pipe].valid && pipe_trk_cmd_i[pipe].entry == Self;
      end
    end

    assign committed_o[entry] = data_trk_commit_valid_i && data_trk_commit_entry_i == Self
        && phase_i[entry] == PhaseWbData && !reenter_i[entry];
    assign accepted_o[entry] = data_trk_io_accept_valid_i && data_trk_io_accept_entry_i == Self;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        io_ready_q[entry] <= 1'b0;
        io_mem_q[entry]   <= 1'b0;
      end else begin
        if ((cmd_hit[0] && pipe_trk_cmd_i[0].io_ready)
            || (cmd_hit[1] && pipe_trk_cmd_i[1].io_ready)) begin
          io_ready_q[entry] <= 1'b1;
        end else if (io_ready_pick[entry]) begin
          io_ready_q[entry] <= 1'b0;
        end
        if ((cmd_hit[0] && pipe_trk_cmd_i[0].io_mem_write)
            || (cmd_hit[1] && pipe_trk_cmd_i[1].io_mem_write)) begin
          io_mem_q[entry] <= 1'b1;
        end else if (io_offer_load && io_mem_pick[entry]) begin
          io_mem_q[entry] <= 1'b0;
        end
      end
    end
  end

  // one write ready a cycle, lowest entry first
  always_comb begin
    io_ready_pick = '0;
    for (int entry = Trackers - 1; entry >= 0; entry--) begin
      if (io_ready_q[entry]) begin
        io_ready_pick = '0;
        io_ready_pick[entry] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_ready_valid_q <= 1'b0;
    end else begin
      io_ready_valid_q <= io_ready_pick != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < Trackers; entry++) begin
      if (io_ready_pick[entry]) begin
        io_ready_out_q.txn <= txn_i[entry];
        io_ready_out_q.entry <= EntryW'(entry);
        io_ready_out_q.status <= fill_error_i[entry] ? StatusBusError : StatusOk;
      end
    end
  end

  assign bank_io_ready_valid_o = io_ready_valid_q;
  assign bank_io_ready_o = io_ready_out_q;

  // memory writes of i/o writes without a way, offered one at a time from a register
  always_comb begin
    io_mem_pick = '0;
    for (int entry = Trackers - 1; entry >= 0; entry--) begin
      if (io_mem_q[entry]) begin
        io_mem_pick = '0;
        io_mem_pick[entry] = 1'b1;
      end
    end
  end

  assign io_offer_load = !io_offer_valid_q || data_trk_io_wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_offer_valid_q <= 1'b0;
    end else if (io_offer_load) begin
      io_offer_valid_q <= io_mem_pick != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (io_offer_load) begin
      for (int unsigned entry = 0; entry < Trackers; entry++) begin
        if (io_mem_pick[entry]) begin
          io_offer_entry_q <= EntryW'(entry);
          io_offer_line_q  <= line_i[entry];
        end
      end
    end
  end

  assign trk_data_io_wr_valid_o = io_offer_valid_q;
  assign trk_data_io_wr_o.line  = io_offer_line_q;
  assign trk_data_io_wr_o.tag   = io_offer_entry_q;


  logic unused;
  assign unused = ^{pipe_trk_cmd_i};

endmodule
