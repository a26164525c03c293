module alq_mem_if_chk
  import alq_pkg::*;
#(
    parameter int unsigned ReadsOutstanding = MemReadsOutstanding,
    parameter int unsigned WriteSlots = MemWritesOutstanding / 2,
    localparam int unsigned Ids = 2 ** MemIdW,
    localparam int unsigned CountW = $clog2(Ids + 1),
    localparam int unsigned Entries = 2 ** EntryW,
    localparam int unsigned SlotW = $clog2(WriteSlots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_q,

    input logic [1:0] bank_mem_rd_valid_i,
    input mem_rd_req_t [1:0] bank_mem_rd_i,
    input logic [1:0] mem_bank_rd_ready_o,
    input logic [1:0] mem_bank_rdat_valid_o,
    input logic [1:0] mem_bank_wr_ready_o,
    input logic [1:0] bank_mem_wdat_valid_i,
    input mem_wr_dat_t [1:0] bank_mem_wdat_i,
    input logic [1:0] mem_bank_wdat_ready_o,

    input logic [MemIdW-1:0] m_axi_awid_o,
    input logic [PaW-1:0] m_axi_awaddr_o,
    input logic [7:0] m_axi_awlen_o,
    input logic [2:0] m_axi_awsize_o,
    input logic [1:0] m_axi_awburst_o,
    input logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    input logic [BeatW-1:0] m_axi_wdata_o,
    input logic m_axi_wlast_o,
    input logic [MemUserW-1:0] m_axi_wuser_o,
    input logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    input logic [MemIdW-1:0] m_axi_bid_i,
    input logic m_axi_bvalid_i,
    input logic m_axi_bready_o,
    input logic [MemIdW-1:0] m_axi_arid_o,
    input logic [PaW-1:0] m_axi_araddr_o,
    input logic [7:0] m_axi_arlen_o,
    input logic [2:0] m_axi_arsize_o,
    input logic [1:0] m_axi_arburst_o,
    input logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    input logic [MemIdW-1:0] m_axi_rid_i,
    input logic m_axi_rlast_i,
    input logic m_axi_rvalid_i,
    input logic m_axi_rready_o,

    input logic [1:0][WriteSlots-1:0] slot_busy_q,
    input logic [1:0][WriteSlots-1:0] slot_hazard_q,
    input logic [1:0][WriteSlots-1:0] slot_report_q,
    input line_addr_t slot_line_q[2][WriteSlots],
    input logic [1:0] rd_issue,
    input logic [1:0] wr_issue,
    input logic [1:0][WriteSlots-1:0] slot_take,
    input logic [1:0][WriteSlots-1:0] slot_retire,
    input logic [MemIdW-2:0] aw_push_slot,
    input line_addr_t aw_push_line,
    input line_addr_t ar_push_line,
    input logic [EntryW-1:0] ar_push_entry,

    input logic mem_ctrl_err_valid_o,
    input err_kind_e mem_ctrl_err_kind
);

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  // ids on the bus
  logic [Ids-1:0] rd_open_q;
  logic [Ids-1:0] wr_open_q;
  logic [CountW-1:0] rd_count_q;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic r_done;

  assign ar_fire = m_axi_arvalid_o && m_axi_arready_i;
  assign r_fire  = m_axi_rvalid_i && m_axi_rready_o;
  assign r_done  = r_fire && m_axi_rlast_i;
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire  = m_axi_wvalid_o && m_axi_wready_i;
  assign b_fire  = m_axi_bvalid_i && m_axi_bready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q  <= '0;
      rd_count_q <= '0;
    end else begin
      rd_open_q <= (rd_open_q | (ar_fire ? Ids'(1) << m_axi_arid_o : '0)) &
          ~(r_done ? Ids'(1) << m_axi_rid_i : '0);
      rd_count_q <= rd_count_q + CountW'(ar_fire) - CountW'(r_done);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_open_q <= '0;
    end else begin
      wr_open_q <= (wr_open_q | (aw_fire ? Ids'(1) << m_axi_awid_o : '0)) &
          ~(b_fire ? Ids'(1) << m_axi_bid_i : '0);
    end
  end

  arid_unique :
  assert property (@(posedge clk_i) disable iff (!armed) ar_fire |-> !rd_open_q[m_axi_arid_o]);

  rid_known :
  assert property (@(posedge clk_i) disable iff (!armed) r_fire |-> rd_open_q[m_axi_rid_i]);

  reads_within_limit :
  assert property (@(posedge clk_i) disable iff (!armed) rd_count_q <= CountW'(ReadsOutstanding));

  awid_unique :
  assert property (@(posedge clk_i) disable iff (!armed) aw_fire |-> !wr_open_q[m_axi_awid_o]);

  bid_known :
  assert property (@(posedge clk_i) disable iff (!armed) b_fire |-> wr_open_q[m_axi_bid_i]);

  awid_in_pool :
  assert property (@(posedge clk_i) disable iff (!armed)
      m_axi_awvalid_o |-> m_axi_awid_o[MemIdW-2:0] < (MemIdW - 1)'(WriteSlots));

  // address channels
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!armed)
      m_axi_arvalid_o && !m_axi_arready_i |=>
      m_axi_arvalid_o && $stable(
      m_axi_arid_o
  ) && $stable(
      m_axi_araddr_o
  ));

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!armed)
      m_axi_awvalid_o && !m_axi_awready_i |=>
      m_axi_awvalid_o && $stable(
      m_axi_awid_o
  ) && $stable(
      m_axi_awaddr_o
  ));

  ar_line_burst :
  assert property (@(posedge clk_i) disable iff (!armed)
      m_axi_arvalid_o |-> m_axi_araddr_o[LineOffW-1:0] == '0 && m_axi_arlen_o == 8'd1 &&
      m_axi_arsize_o == 3'd5 && m_axi_arburst_o == 2'b01);

  aw_line_burst :
  assert property (@(posedge clk_i) disable iff (!armed)
      m_axi_awvalid_o |-> m_axi_awaddr_o[LineOffW-1:0] == '0 && m_axi_awlen_o == 8'd1 &&
      m_axi_awsize_o == 3'd5 && m_axi_awburst_o == 2'b01);

  // write data
  logic w_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= 1'b0;
    end else if (w_fire) begin
      w_beat_q <= !w_beat_q;
    end
  end

  w_stable :
  assert property (@(posedge clk_i) disable iff (!armed)
      m_axi_wvalid_o && !m_axi_wready_i |=>
      m_axi_wvalid_o && $stable(
      m_axi_wdata_o
  ) && $stable(
      m_axi_wlast_o
  ) && $stable(
      m_axi_wuser_o
  ));

  wlast_on_second_beat :
  assert property (@(posedge clk_i) disable iff (!armed)
      m_axi_wvalid_o |-> m_axi_wlast_o == w_beat_q);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic wdat_beat_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wdat_beat_q <= 1'b0;
      end else if (bank_mem_wdat_valid_i[bank] && mem_bank_wdat_ready_o[bank]) begin
        wdat_beat_q <= !wdat_beat_q;
      end
    end

    wdat_beats_in_order :
    assert property (@(posedge clk_i) disable iff (!armed)
        bank_mem_wdat_valid_i[bank] && mem_bank_wdat_ready_o[bank] |->
        bank_mem_wdat_i[bank].beat == wdat_beat_q);

    // hazard table
    slot_states_consistent :
    assert property (@(posedge clk_i) disable iff (!armed)
        ((slot_hazard_q[bank] | slot_report_q[bank]) & ~slot_busy_q[bank]) == '0 &&
        (slot_hazard_q[bank] & slot_report_q[bank]) == '0);

    retire_only_hazard_slot :
    assert property (@(posedge clk_i) disable iff (!armed)
        (slot_retire[bank] & ~slot_hazard_q[bank]) == '0);

    // Each slot records the slots that were open when it was taken, because a write
    // pushed after the issuing one may already hold a slot of the same line.
    logic [WriteSlots-1:0] older_q[WriteSlots];
    logic [WriteSlots-1:0] issue_older;

    for (genvar slot = 0; slot < WriteSlots; slot++) begin : g_older
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          older_q[slot] <= '0;
        end else if (slot_take[bank][slot]) begin
          older_q[slot] <= slot_hazard_q[bank] & ~slot_retire[bank];
        end else begin
          older_q[slot] <= older_q[slot] & ~slot_retire[bank];
        end
      end
    end

    assign issue_older = aw_push_slot < (MemIdW - 1)'(WriteSlots) ?
        older_q[aw_push_slot[SlotW-1:0]] : '0;

    // A read records the writes open when it was accepted, by its tracker entry, and a write
    // taken in the same cycle counts as older.
    logic [WriteSlots-1:0] read_older_q[Entries];
    logic read_take;

    assign read_take = bank_mem_rd_valid_i[bank] && mem_bank_rd_ready_o[bank];

    for (genvar entry = 0; entry < Entries; entry++) begin : g_read_older
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_older_q[entry] <= '0;
        end else if (read_take && bank_mem_rd_i[bank].entry == EntryW'(entry)) begin
          read_older_q[entry] <= (slot_hazard_q[bank] | slot_take[bank]) & ~slot_retire[bank];
        end else begin
          read_older_q[entry] <= read_older_q[entry] & ~slot_retire[bank];
        end
      end
    end

    // reads and writes leave only when no older write of their line is open
    for (genvar slot = 0; slot < WriteSlots; slot++) begin : g_slot
      read_after_write :
      assert property (@(posedge clk_i) disable iff (!armed)
          rd_issue[bank] && read_older_q[ar_push_entry][slot] |->
          !slot_hazard_q[bank][slot] || slot_line_q[bank][slot] != ar_push_line);

      write_after_write :
      assert property (@(posedge clk_i) disable iff (!armed)
          wr_issue[bank] && issue_older[slot] |->
          !slot_hazard_q[bank][slot] || slot_line_q[bank][slot] != aw_push_line);
    end
  end

  // bank side
  no_accept_in_reset :
  assert property (@(posedge clk_i) disable iff (!armed)
      !live_q |-> mem_bank_rd_ready_o == '0 && mem_bank_wr_ready_o == '0 &&
      mem_bank_wdat_ready_o == '0);

  rdat_one_bank :
  assert property (@(posedge clk_i) disable iff (!armed) $onehot0(mem_bank_rdat_valid_o));

  err_kind_memory :
  assert property (@(posedge clk_i) disable iff (!armed)
      mem_ctrl_err_valid_o |-> mem_ctrl_err_kind inside {ErrMemRead, ErrMemWrite});


endmodule

bind alq_mem_if alq_mem_if_chk #(
    .ReadsOutstanding(ReadsOutstanding),
    .WriteSlots(WriteSlots)
) u_alq_mem_if_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .live_q(live_q),
    .bank_mem_rd_valid_i(bank_mem_rd_valid_i),
    .bank_mem_rd_i(bank_mem_rd_i),
    .mem_bank_rd_ready_o(mem_bank_rd_ready_o),
    .mem_bank_rdat_valid_o(mem_bank_rdat_valid_o),
    .mem_bank_wr_ready_o(mem_bank_wr_ready_o),
    .bank_mem_wdat_valid_i(bank_mem_wdat_valid_i),
    .bank_mem_wdat_i(bank_mem_wdat_i),
    .mem_bank_wdat_ready_o(mem_bank_wdat_ready_o),
    .m_axi_awid_o(m_axi_awid_o),
    .m_axi_awaddr_o(m_axi_awaddr_o),
    .m_axi_awlen_o(m_axi_awlen_o),
    .m_axi_awsize_o(m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wdata_o(m_axi_wdata_o),
    .m_axi_wlast_o(m_axi_wlast_o),
    .m_axi_wuser_o(m_axi_wuser_o),
    .m_axi_wvalid_o(m_axi_wvalid_o),
    .m_axi_wready_i(m_axi_wready_i),
    .m_axi_bid_i(m_axi_bid_i),
    .m_axi_bvalid_i(m_axi_bvalid_i),
    .m_axi_bready_o(m_axi_bready_o),
    .m_axi_arid_o(m_axi_arid_o),
    .m_axi_araddr_o(m_axi_araddr_o),
    .m_axi_arlen_o(m_axi_arlen_o),
    .m_axi_arsize_o(m_axi_arsize_o),
    .m_axi_arburst_o(m_axi_arburst_o),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_rid_i(m_axi_rid_i),
    .m_axi_rlast_i(m_axi_rlast_i),
    .m_axi_rvalid_i(m_axi_rvalid_i),
    .m_axi_rready_o(m_axi_rready_o),
    .slot_busy_q(slot_busy_q),
    .slot_hazard_q(slot_hazard_q),
    .slot_report_q(slot_report_q),
    .slot_line_q(slot_line_q),
    .rd_issue(rd_issue),
    .wr_issue(wr_issue),
    .slot_take(slot_take),
    .slot_retire(slot_retire),
    .aw_push_slot(aw_push.id[MemIdW-2:0]),
    .aw_push_line(aw_push.line),
    .ar_push_line(ar_push.line),
    .ar_push_entry(ar_push.id[EntryW-1:0]),
    .mem_ctrl_err_valid_o(mem_ctrl_err_valid_o),
    .mem_ctrl_err_kind(mem_ctrl_err_o.kind)
);
