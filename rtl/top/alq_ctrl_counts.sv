module alq_ctrl_counts
  import alq_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Banks = NumBanks,
    localparam int unsigned Masters = 2,
    localparam int unsigned Sources = Banks + Masters,
    localparam int unsigned RegAddrW = ApbAddrW - 2
) (
    input logic clk_i,
    input logic rst_ni,

    // register access, a write clears the counter it names
    input logic write_i,
    input logic [RegAddrW-1:0] write_word_i,
    input logic [RegAddrW-1:0] read_word_i,
    output logic read_hit_o,
    output logic [ApbDataW-1:0] read_data_o,

    // events
    input bank_events_t [Banks-1:0] bank_ctrl_events_i,
    input logic [Sources-1:0] report_valid_i,
    input err_report_t [Sources-1:0] report_i,
    input logic [Masters-1:0] mem_ctrl_rbeat_i,
    input logic [Masters-1:0] mem_ctrl_wbeat_i,
    input logic [Ports-1:0] ing_ctrl_req_i,
    input logic pf_ctrl_issued_i,
    input logic pf_ctrl_dropped_i,
    input logic pf_ctrl_used_i
);

  localparam int unsigned NumBankCounters = 15;
  localparam int unsigned NumErrCounters = 5;
  localparam int unsigned NumPfCounters = 3;
  localparam int unsigned EccIncW = $clog2(NumPipes * Banks + 1);
  localparam int unsigned ErrIncW = $clog2(Sources + 1);
  localparam int unsigned BankSelW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned PortSelW = (Ports > 1) ? $clog2(Ports) : 1;

  // word addresses
  localparam logic [RegAddrW-1:0] AddrErrCount = RegAddrW'('h028);
  localparam logic [RegAddrW-1:0] AddrPfCount = RegAddrW'('h084);
  localparam logic [RegAddrW-1:0] AddrBankCount = RegAddrW'('h100);
  localparam logic [RegAddrW-1:0] AddrPortCount = RegAddrW'('h140);
  localparam logic [RegAddrW-1:0] AddrBeatCount = RegAddrW'('h150);

  // error counter order
  localparam int unsigned CntEccCorrected = 0;
  localparam int unsigned CntEccUncorrected = 1;
  localparam int unsigned CntMemRead = 2;
  localparam int unsigned CntMemWrite = 3;
  localparam int unsigned CntProtocol = 4;

  // clears
  logic [NumErrCounters-1:0] err_count_clear;
  logic [Banks-1:0][NumBankCounters-1:0] bank_count_clear;
  logic [Ports-1:0] port_count_clear;
  logic [Masters-1:0][1:0] beat_count_clear;
  logic [NumPfCounters-1:0] pf_count_clear;

  for (genvar counter = 0; counter < NumErrCounters; counter++) begin : g_err_write
    assign err_count_clear[counter] = write_i && write_word_i == AddrErrCount + RegAddrW'(counter);
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_write
    for (genvar counter = 0; counter < NumBankCounters; counter++) begin : g_counter
      assign bank_count_clear[bank][counter] =
          write_i && write_word_i == AddrBankCount + RegAddrW'(16 * bank + counter);
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port_write
    assign port_count_clear[port] = write_i && write_word_i == AddrPortCount + RegAddrW'(port);
  end

  for (genvar master = 0; master < Masters; master++) begin : g_beat_write
    for (genvar direction = 0; direction < 2; direction++) begin : g_direction
      assign beat_count_clear[master][direction] =
          write_i && write_word_i == AddrBeatCount + RegAddrW'(2 * master + direction);
    end
  end

  for (genvar counter = 0; counter < NumPfCounters; counter++) begin : g_pf_write
    assign pf_count_clear[counter] = write_i && write_word_i == AddrPfCount + RegAddrW'(counter);
  end

  // error counts
  logic [NumErrCounters-1:CntMemRead][ErrIncW-1:0] report_inc;
  logic [ApbDataW-1:0] err_count[NumErrCounters];
  logic [EccIncW-1:0] ecc_corrected_inc_q;
  logic [EccIncW-1:0] ecc_uncorrected_inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_inc_q   <= '0;
      ecc_uncorrected_inc_q <= '0;
    end else begin
      ecc_corrected_inc_q   <= ecc_events(bank_ctrl_events_i, 1'b1);
      ecc_uncorrected_inc_q <= ecc_events(bank_ctrl_events_i, 1'b0);
    end
  end

  function automatic logic [EccIncW-1:0] ecc_events(bank_events_t [Banks-1:0] events,
                                                    logic corrected);
    logic [EccIncW-1:0] sum = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        sum += EccIncW'(corrected ? events[bank].ecc_corrected[pipe] :
                                    events[bank].ecc_uncorrected[pipe]);
      end
    end
    return sum;
  endfunction

  function automatic logic [ErrIncW-1:0] reports_of(
      logic [Sources-1:0] valid, err_report_t [Sources-1:0] reports, err_kind_e kind);
    logic [ErrIncW-1:0] sum = '0;
    for (int source = 0; source < Sources; source++) begin
      sum += ErrIncW'(valid[source] && reports[source].kind == kind);
    end
    return sum;
  endfunction

  assign report_inc[CntMemRead]  = reports_of(report_valid_i, report_i, ErrMemRead);
  assign report_inc[CntMemWrite] = reports_of(report_valid_i, report_i, ErrMemWrite);
  assign report_inc[CntProtocol] = reports_of(report_valid_i, report_i, ErrProtocol);

  alq_ctrl_counter #(
      .IncW(EccIncW)
  ) u_ecc_corrected_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(err_count_clear[CntEccCorrected]),
      .inc_i  (ecc_corrected_inc_q),
      .count_o(err_count[CntEccCorrected])
  );

  alq_ctrl_counter #(
      .IncW(EccIncW)
  ) u_ecc_uncorrected_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(err_count_clear[CntEccUncorrected]),
      .inc_i  (ecc_uncorrected_inc_q),
      .count_o(err_count[CntEccUncorrected])
  );

  for (genvar counter = CntMemRead; counter < NumErrCounters; counter++) begin : g_err_count
    alq_ctrl_counter #(
        .IncW(ErrIncW)
    ) u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(err_count_clear[counter]),
        .inc_i  (report_inc[counter]),
        .count_o(err_count[counter])
    );
  end

  // bank event counts
  logic [Banks-1:0][NumBankCounters-1:0][1:0] bank_inc_q;
  logic [ApbDataW-1:0] bank_count[Banks][NumBankCounters];

  logic [Banks-1:0][NumBankCounters-1:0][1:0] bank_inc;

  function automatic logic [1:0] pipe_sum(logic [NumPipes-1:0] pulses);
    return 2'(pulses[0]) + 2'(pulses[1]);
  endfunction

  function automatic logic [1:0] replay_sum(logic [NumPipes-1:0][NumReplayCauses-1:0] replays,
                                            replay_cause_e cause);
    return 2'(replays[0][cause]) + 2'(replays[1][cause]);
  endfunction

  // counter order within a bank: lookups, hits, misses, the first six replay causes, snoops,
  // back-invalidations, writebacks, victim hits, the replays behind a line operation, and the
  // atomics on a forwarded row
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_count
    always_comb begin
      bank_inc[bank][0]  = pipe_sum(bank_ctrl_events_i[bank].lookup);
      bank_inc[bank][1]  = pipe_sum(bank_ctrl_events_i[bank].hit);
      bank_inc[bank][2]  = pipe_sum(bank_ctrl_events_i[bank].miss);
      bank_inc[bank][3]  = replay_sum(bank_ctrl_events_i[bank].replay, ReplaySetAlloc);
      bank_inc[bank][4]  = replay_sum(bank_ctrl_events_i[bank].replay, ReplayNoTracker);
      bank_inc[bank][5]  = replay_sum(bank_ctrl_events_i[bank].replay, ReplayNoVictim);
      bank_inc[bank][6]  = replay_sum(bank_ctrl_events_i[bank].replay, ReplayWaysBusy);
      bank_inc[bank][7]  = replay_sum(bank_ctrl_events_i[bank].replay, ReplaySubbankFull);
      bank_inc[bank][8]  = replay_sum(bank_ctrl_events_i[bank].replay, ReplayVictimDrain);
      bank_inc[bank][9]  = 2'(bank_ctrl_events_i[bank].snoop);
      bank_inc[bank][10] = pipe_sum(bank_ctrl_events_i[bank].back_invalidate);
      bank_inc[bank][11] = pipe_sum(bank_ctrl_events_i[bank].writeback);
      bank_inc[bank][12] = pipe_sum(bank_ctrl_events_i[bank].victim_hit);
      bank_inc[bank][13] = replay_sum(bank_ctrl_events_i[bank].replay, ReplayBehindMaint);
      bank_inc[bank][14] = pipe_sum(bank_ctrl_events_i[bank].atomic_forward);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_inc_q[bank] <= '0;
      end else begin
        bank_inc_q[bank] <= bank_inc[bank];
      end
    end

    for (genvar counter = 0; counter < NumBankCounters; counter++) begin : g_counter
      alq_ctrl_counter #(
          .IncW(2)
      ) u_count (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .clear_i(bank_count_clear[bank][counter]),
          .inc_i  (bank_inc_q[bank][counter]),
          .count_o(bank_count[bank][counter])
      );
    end
  end

  // port request and memory beat counts
  logic [Ports-1:0] port_inc_q;
  logic [Masters-1:0][1:0] beat_inc_q;
  logic [ApbDataW-1:0] port_count[Ports];
  logic [ApbDataW-1:0] beat_count[Masters][2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_inc_q <= '0;
      beat_inc_q <= '0;
    end else begin
      port_inc_q <= ing_ctrl_req_i;
      for (int master = 0; master < Masters; master++) begin
        beat_inc_q[master] <= {mem_ctrl_wbeat_i[master], mem_ctrl_rbeat_i[master]};
      end
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port_count
    alq_ctrl_counter u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(port_count_clear[port]),
        .inc_i  (port_inc_q[port]),
        .count_o(port_count[port])
    );
  end

  for (genvar master = 0; master < Masters; master++) begin : g_beat_count
    for (genvar direction = 0; direction < 2; direction++) begin : g_direction
      alq_ctrl_counter u_count (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .clear_i(beat_count_clear[master][direction]),
          .inc_i  (beat_inc_q[master][direction]),
          .count_o(beat_count[master][direction])
      );
    end
  end

  // prefetcher counts
  logic [NumPfCounters-1:0] pf_inc_q;
  logic [ApbDataW-1:0] pf_count[NumPfCounters];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_inc_q <= '0;
    end else begin
      pf_inc_q <= {pf_ctrl_used_i, pf_ctrl_dropped_i, pf_ctrl_issued_i};
    end
  end

  for (genvar counter = 0; counter < NumPfCounters; counter++) begin : g_pf_count
    alq_ctrl_counter u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(pf_count_clear[counter]),
        .inc_i  (pf_inc_q[counter]),
        .count_o(pf_count[counter])
    );
  end

  // read mux
  logic [3:0] word_low;

  assign word_low = read_word_i[3:0];

  always_comb begin
    read_hit_o  = 1'b1;
    read_data_o = '0;
    if (read_word_i[RegAddrW-1:3] == AddrErrCount[RegAddrW-1:3] &&
        32'(word_low[2:0]) < NumErrCounters) begin
      read_data_o = err_count[word_low[2:0]];
    end else if (read_word_i[RegAddrW-1:6] == AddrBankCount[RegAddrW-1:6] &&
                 32'(read_word_i[5:4]) < Banks && 32'(word_low) < NumBankCounters) begin
      read_data_o = bank_count[BankSelW'(read_word_i[5:4])][word_low];
    end else if (read_word_i[RegAddrW-1:3] == AddrPortCount[RegAddrW-1:3] &&
                 32'(word_low[2:0]) < Ports) begin
      read_data_o = port_count[PortSelW'(word_low[2:0])];
    end else if (read_word_i[RegAddrW-1:2] == AddrBeatCount[RegAddrW-1:2]) begin
      read_data_o = beat_count[word_low[1]][word_low[0]];
    end else if (read_word_i[RegAddrW-1:2] == AddrPfCount[RegAddrW-1:2] &&
                 32'(read_word_i[1:0]) < NumPfCounters) begin
      read_data_o = pf_count[read_word_i[1:0]];
    end else begin
      read_hit_o = 1'b0;
    end
  end

endmodule
