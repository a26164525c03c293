module alq_mem_if
  import alq_pkg::*;
#(
    parameter int unsigned Trackers = NumTrackers,
    parameter int unsigned ReadsOutstanding = MemReadsOutstanding,
    parameter int unsigned WritesOutstanding = MemWritesOutstanding
) (
    input logic clk_i,
    input logic rst_ni,

    // bank side, index = bank low bit
    input logic [1:0] bank_mem_rd_valid_i,
    input mem_rd_req_t [1:0] bank_mem_rd_i,
    output logic [1:0] mem_bank_rd_ready_o,
    output logic [1:0] mem_bank_rdat_valid_o,
    output mem_rd_dat_t [1:0] mem_bank_rdat_o,
    input logic [1:0] bank_mem_wr_valid_i,
    input mem_wr_req_t [1:0] bank_mem_wr_i,
    output logic [1:0] mem_bank_wr_ready_o,
    input logic [1:0] bank_mem_wdat_valid_i,
    input mem_wr_dat_t [1:0] bank_mem_wdat_i,
    output logic [1:0] mem_bank_wdat_ready_o,
    output logic [1:0] mem_bank_wr_done_valid_o,
    output mem_wr_done_t [1:0] mem_bank_wr_done_o,

    // axi4 write address
    output logic [MemIdW-1:0] m_axi_awid_o,
    output logic [PaW-1:0] m_axi_awaddr_o,
    output logic [7:0] m_axi_awlen_o,
    output logic [2:0] m_axi_awsize_o,
    output logic [1:0] m_axi_awburst_o,
    output logic m_axi_awlock_o,
    output logic [3:0] m_axi_awcache_o,
    output logic [2:0] m_axi_awprot_o,
    output logic [3:0] m_axi_awqos_o,
    output logic m_axi_awvalid_o,
    input logic m_axi_awready_i,

    // axi4 write data
    output logic [BeatW-1:0] m_axi_wdata_o,
    output logic [BeatW/8-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    output logic [MemUserW-1:0] m_axi_wuser_o,
    output logic m_axi_wvalid_o,
    input logic m_axi_wready_i,

    // axi4 write response
    input logic [MemIdW-1:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,
    input logic m_axi_bvalid_i,
    output logic m_axi_bready_o,

    // axi4 read address
    output logic [MemIdW-1:0] m_axi_arid_o,
    output logic [PaW-1:0] m_axi_araddr_o,
    output logic [7:0] m_axi_arlen_o,
    output logic [2:0] m_axi_arsize_o,
    output logic [1:0] m_axi_arburst_o,
    output logic m_axi_arlock_o,
    output logic [3:0] m_axi_arcache_o,
    output logic [2:0] m_axi_arprot_o,
    output logic [3:0] m_axi_arqos_o,
    output logic m_axi_arvalid_o,
    input logic m_axi_arready_i,

    // axi4 read data
    input logic [MemIdW-1:0] m_axi_rid_i,
    input logic [BeatW-1:0] m_axi_rdata_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,
    input logic [MemUserW-1:0] m_axi_ruser_i,
    input logic m_axi_rvalid_i,
    output logic m_axi_rready_o,

    // errors and counters
    output logic mem_ctrl_err_valid_o,
    output err_report_t mem_ctrl_err_o,
    output logic mem_ctrl_rbeat_o,
    output logic mem_ctrl_wbeat_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned WriteSlots = WritesOutstanding / Banks;
  localparam int unsigned SlotW = $clog2(WriteSlots);
  localparam int unsigned ReadIds = 2 ** MemIdW;
  localparam int unsigned ReadHolds = 2;
  localparam int unsigned StrbW = BeatW / 8;
  localparam logic [7:0] BurstLen = 8'(BeatsPerLine - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(StrbW));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheNormal = 4'b0011;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  typedef struct packed {
    logic [MemIdW-1:0] id;
    line_addr_t line;
  } axi_addr_t;

  typedef struct packed {
    logic [BeatW-1:0] data;
    beat_poison_t poison;
    logic last;
  } axi_wdat_t;

  if (Banks * Trackers > ReadsOutstanding || Trackers > 2 ** EntryW) begin : g_read_ids
    $error("read ids cannot name every tracker entry");
  end

  if (SlotW > EntryW || Banks * WriteSlots != WritesOutstanding) begin : g_write_ids
    $error("write pool does not split into two banks of ids");
  end

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Each bank owns half of the write ids, {bank bit, slot}, because a line only ever meets
  // writes of its own bank. Every compare then covers 48 slots instead of 96.
  logic [Banks-1:0][WriteSlots-1:0] slot_busy_q;
  logic [Banks-1:0][WriteSlots-1:0] slot_hazard_q;
  logic [Banks-1:0][WriteSlots-1:0] slot_report_q;
  line_addr_t slot_line_q[Banks][WriteSlots];
  logic [EntryW-1:0] slot_tag_q[Banks][WriteSlots];

  logic [Banks-1:0][WriteSlots-1:0] slot_free;
  logic [Banks-1:0][WriteSlots-1:0] slot_alloc_onehot;
  logic [Banks-1:0][SlotW-1:0] slot_alloc;
  logic [Banks-1:0][WriteSlots-1:0] slot_take;
  logic [Banks-1:0][WriteSlots-1:0] slot_retire;
  logic [Banks-1:0][WriteSlots-1:0] slot_failed;
  logic [Banks-1:0][WriteSlots-1:0] slot_reported;
  logic [Banks-1:0][WriteSlots-1:0] slot_release;

  // read stream, compare and hold stages
  logic [Banks-1:0] rd_accept;
  logic [Banks-1:0] rd_cmp_valid_q;
  mem_rd_req_t [Banks-1:0] rd_cmp_q;
  logic [Banks-1:0][WriteSlots-1:0] rd_cmp_wait;
  logic [Banks-1:0] rd_cmp_advance;
  logic [Banks-1:0][ReadHolds-1:0] rd_hold_valid_q;
  mem_rd_req_t [Banks-1:0][ReadHolds-1:0] rd_hold_q;
  logic [Banks-1:0][ReadHolds-1:0][WriteSlots-1:0] rd_hold_wait_q;
  logic [Banks-1:0] rd_hold_older_q;
  logic [Banks-1:0][ReadHolds-1:0] rd_hold_ready;
  logic [Banks-1:0][ReadHolds-1:0] rd_hold_stay;
  logic [Banks-1:0][ReadHolds-1:0] rd_hold_fill;
  logic [Banks-1:0][ReadHolds-1:0] rd_hold_issue;
  logic [Banks-1:0] rd_hold_pick;
  logic [Banks-1:0] rd_bank_ready;
  logic [Banks-1:0] rd_issue;

  // write stream, compare and hold stages
  logic [Banks-1:0] wr_accept;
  logic [Banks-1:0] wr_cmp_valid_q;
  mem_wr_req_t [Banks-1:0] wr_cmp_q;
  logic [Banks-1:0][SlotW-1:0] wr_cmp_slot_q;
  logic [Banks-1:0][WriteSlots-1:0] wr_cmp_wait;
  logic [Banks-1:0] wr_cmp_advance;
  logic [Banks-1:0] wr_hold_valid_q;
  mem_wr_req_t [Banks-1:0] wr_hold_q;
  logic [Banks-1:0][SlotW-1:0] wr_hold_slot_q;
  logic [Banks-1:0][WriteSlots-1:0] wr_hold_wait_q;
  logic [Banks-1:0] wr_hold_ready;
  logic [Banks-1:0] wr_issue;

  // b response stage
  logic b_valid_q;
  logic [MemIdW-1:0] b_id_q;
  logic [1:0] b_resp_q;
  logic b_bank;
  logic [SlotW-1:0] b_slot;
  logic b_error;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank

    // slot allocation, lowest free slot first
    assign slot_free[bank] = ~slot_busy_q[bank];
    assign slot_alloc_onehot[bank] = slot_free[bank] & (~slot_free[bank] + 1'b1);

    always_comb begin
      slot_alloc[bank] = '0;
      for (int slot = 0; slot < WriteSlots; slot++) begin
        if (slot_alloc_onehot[bank][slot]) begin
          slot_alloc[bank] |= SlotW'(slot);
        end
      end
    end

    // slot state
    assign slot_take[bank] = wr_accept[bank] ? slot_alloc_onehot[bank] : '0;
    assign slot_retire[bank] = (b_valid_q && b_bank == bank) ? WriteSlots'(1) << b_slot : '0;
    assign slot_failed[bank] = b_error ? slot_retire[bank] : '0;
    assign slot_release[bank] = (slot_retire[bank] & ~slot_failed[bank]) | slot_reported[bank];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_busy_q[bank] <= '0;
      end else if (slot_take[bank] != '0 || slot_release[bank] != '0) begin
        slot_busy_q[bank] <= (slot_busy_q[bank] | slot_take[bank]) & ~slot_release[bank];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_hazard_q[bank] <= '0;
      end else if (slot_take[bank] != '0 || slot_retire[bank] != '0) begin
        slot_hazard_q[bank] <= (slot_hazard_q[bank] | slot_take[bank]) & ~slot_retire[bank];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_report_q[bank] <= '0;
      end else if (slot_failed[bank] != '0 || slot_reported[bank] != '0) begin
        slot_report_q[bank] <= (slot_report_q[bank] | slot_failed[bank]) & ~slot_reported[bank];
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_accept[bank]) begin
        slot_line_q[bank][slot_alloc[bank]] <= bank_mem_wr_i[bank].line;
        slot_tag_q[bank][slot_alloc[bank]]  <= bank_mem_wr_i[bank].tag;
      end
    end

    // read compare stage
    assign mem_bank_rd_ready_o[bank] = live_q && (!rd_cmp_valid_q[bank] || rd_cmp_advance[bank]);
    assign rd_accept[bank] = bank_mem_rd_valid_i[bank] && mem_bank_rd_ready_o[bank];
    assign rd_cmp_advance[bank] = rd_cmp_valid_q[bank] && rd_hold_stay[bank] != '1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_cmp_valid_q[bank] <= 1'b0;
      end else if (rd_accept[bank] || rd_cmp_advance[bank]) begin
        rd_cmp_valid_q[bank] <= rd_accept[bank];
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_accept[bank]) begin
        rd_cmp_q[bank] <= bank_mem_rd_i[bank];
      end
    end

    // a slot retiring this cycle is left out, or its wait bit would never clear
    for (genvar slot = 0; slot < WriteSlots; slot++) begin : g_rd_match
      assign rd_cmp_wait[bank][slot] = slot_hazard_q[bank][slot] && !slot_retire[bank][slot] &&
          slot_line_q[bank][slot] == rd_cmp_q[bank].line;
    end

    // read hold stage, two entries so that a held read does not stop the reads behind it
    assign rd_hold_stay[bank] = rd_hold_valid_q[bank] & ~rd_hold_issue[bank];
    assign rd_hold_fill[bank][0] = rd_cmp_advance[bank] && !rd_hold_stay[bank][0];
    assign rd_hold_fill[bank][1] = rd_cmp_advance[bank] && rd_hold_stay[bank][0];

    for (genvar hold = 0; hold < ReadHolds; hold++) begin : g_rd_hold
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_hold_valid_q[bank][hold] <= 1'b0;
        end else if (rd_hold_fill[bank][hold] || rd_hold_issue[bank][hold]) begin
          rd_hold_valid_q[bank][hold] <= rd_hold_fill[bank][hold];
        end
      end

      always_ff @(posedge clk_i) begin
        if (rd_hold_fill[bank][hold]) begin
          rd_hold_q[bank][hold] <= rd_cmp_q[bank];
        end
      end

      always_ff @(posedge clk_i) begin
        if (rd_hold_fill[bank][hold]) begin
          rd_hold_wait_q[bank][hold] <= rd_cmp_wait[bank];
        end else if (slot_retire[bank] != '0) begin
          rd_hold_wait_q[bank][hold] <= rd_hold_wait_q[bank][hold] & ~slot_retire[bank];
        end
      end

      assign rd_hold_ready[bank][hold] = rd_hold_valid_q[bank][hold] &&
          rd_hold_wait_q[bank][hold] == '0;
      assign rd_hold_issue[bank][hold] = rd_issue[bank] && rd_hold_pick[bank] == hold;
    end

    // the older entry goes first when both are ready
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_hold_older_q[bank] <= 1'b0;
      end else if (rd_hold_fill[bank] != '0 || rd_hold_issue[bank] != '0) begin
        if (rd_hold_stay[bank] != '1) begin
          rd_hold_older_q[bank] <= rd_hold_stay[bank][0] ? 1'b0 :
              rd_hold_stay[bank][1] || rd_hold_fill[bank][1];
        end
      end
    end

    assign rd_hold_pick[bank] = rd_hold_ready[bank][rd_hold_older_q[bank]] ?
        rd_hold_older_q[bank] : !rd_hold_older_q[bank];
    assign rd_bank_ready[bank] = rd_hold_ready[bank] != '0;

    // write compare stage
    assign mem_bank_wr_ready_o[bank] = live_q && slot_free[bank] != '0 &&
        (!wr_cmp_valid_q[bank] || wr_cmp_advance[bank]);
    assign wr_accept[bank] = bank_mem_wr_valid_i[bank] && mem_bank_wr_ready_o[bank];
    assign wr_cmp_advance[bank] = wr_cmp_valid_q[bank] && (!wr_hold_valid_q[bank] || wr_issue[bank]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_cmp_valid_q[bank] <= 1'b0;
      end else if (wr_accept[bank] || wr_cmp_advance[bank]) begin
        wr_cmp_valid_q[bank] <= wr_accept[bank];
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_accept[bank]) begin
        wr_cmp_q[bank] <= bank_mem_wr_i[bank];
        wr_cmp_slot_q[bank] <= slot_alloc[bank];
      end
    end

    // the write's own slot is already in the table and must not hold it
    for (genvar slot = 0; slot < WriteSlots; slot++) begin : g_wr_match
      assign wr_cmp_wait[bank][slot] = slot_hazard_q[bank][slot] && !slot_retire[bank][slot] &&
          wr_cmp_slot_q[bank] != SlotW'(slot) && slot_line_q[bank][slot] == wr_cmp_q[bank].line;
    end

    // write hold stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_hold_valid_q[bank] <= 1'b0;
      end else if (wr_cmp_advance[bank] || wr_issue[bank]) begin
        wr_hold_valid_q[bank] <= wr_cmp_advance[bank];
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_cmp_advance[bank]) begin
        wr_hold_q[bank] <= wr_cmp_q[bank];
        wr_hold_slot_q[bank] <= wr_cmp_slot_q[bank];
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_cmp_advance[bank]) begin
        wr_hold_wait_q[bank] <= wr_cmp_wait[bank];
      end else if (slot_retire[bank] != '0) begin
        wr_hold_wait_q[bank] <= wr_hold_wait_q[bank] & ~slot_retire[bank];
      end
    end

    assign wr_hold_ready[bank] = wr_hold_valid_q[bank] && wr_hold_wait_q[bank] == '0;

  end

  // no fill level is needed from the output fifos below
  /* verilator lint_off PINCONNECTEMPTY */

  // read address
  logic [Banks-1:0] ar_grant;
  logic ar_push_ready;
  axi_addr_t ar_push;
  axi_addr_t ar_head;

  alq_arb_rr #(
      .N(Banks)
  ) u_ar_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(rd_bank_ready),
      .grant_o(ar_grant),
      .accept_i(ar_push_ready)
  );

  assign rd_issue = ar_push_ready ? ar_grant : '0;
  assign ar_push.id = {ar_grant[1], rd_hold_q[ar_grant[1]][rd_hold_pick[ar_grant[1]]].entry};
  assign ar_push.line = rd_hold_q[ar_grant[1]][rd_hold_pick[ar_grant[1]]].line;

  alq_fifo #(
      .DEPTH(2),
      .WIDTH($bits(axi_addr_t))
  ) u_ar_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ar_grant != '0),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_push),
      .pop_valid_o (m_axi_arvalid_o),
      .pop_ready_i (m_axi_arready_i),
      .pop_data_o  (ar_head),
      .count_o     ()
  );

  assign m_axi_arid_o = ar_head.id;
  assign m_axi_araddr_o = {ar_head.line, LineOffW'(0)};
  assign m_axi_arlen_o = BurstLen;
  assign m_axi_arsize_o = BurstSize;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arlock_o = 1'b0;
  assign m_axi_arcache_o = CacheNormal;
  assign m_axi_arprot_o = '0;
  assign m_axi_arqos_o = '0;

  // write address and write order
  logic [Banks-1:0] aw_grant;
  logic aw_push_ready;
  logic worder_push_ready;
  logic aw_space;
  axi_addr_t aw_push;
  axi_addr_t aw_head;
  logic worder_valid;
  logic worder_bank;
  logic worder_pop;

  assign aw_space = aw_push_ready && worder_push_ready;

  alq_arb_rr #(
      .N(Banks)
  ) u_aw_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(wr_hold_ready),
      .grant_o(aw_grant),
      .accept_i(aw_space)
  );

  assign wr_issue = aw_space ? aw_grant : '0;
  // The bank bit is placed at the top of the id, as on AR, because B takes the bank from
  // there. A smaller write pool leaves zero bits between bank and slot.
  assign aw_push.id = {aw_grant[1], (MemIdW - 1)'(wr_hold_slot_q[aw_grant[1]])};
  assign aw_push.line = wr_hold_q[aw_grant[1]].line;

  alq_fifo #(
      .DEPTH(2),
      .WIDTH($bits(axi_addr_t))
  ) u_aw_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wr_issue != '0),
      .push_ready_o(aw_push_ready),
      .push_data_i (aw_push),
      .pop_valid_o (m_axi_awvalid_o),
      .pop_ready_i (m_axi_awready_i),
      .pop_data_o  (aw_head),
      .count_o     ()
  );

  assign m_axi_awid_o = aw_head.id;
  assign m_axi_awaddr_o = {aw_head.line, LineOffW'(0)};
  assign m_axi_awlen_o = BurstLen;
  assign m_axi_awsize_o = BurstSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = CacheNormal;
  assign m_axi_awprot_o = '0;
  assign m_axi_awqos_o = '0;

  // W beats leave in AW order because AXI4 has no write interleaving
  alq_fifo #(
      .DEPTH(4),
      .WIDTH(1)
  ) u_worder_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wr_issue != '0),
      .push_ready_o(worder_push_ready),
      .push_data_i (aw_grant[1]),
      .pop_valid_o (worder_valid),
      .pop_ready_i (worder_pop),
      .pop_data_o  (worder_bank),
      .count_o     ()
  );

  // write data
  logic w_push_ready;
  logic w_push;
  axi_wdat_t w_push_data;
  axi_wdat_t w_head;
  logic wbeat_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_wdat_ready
    assign mem_bank_wdat_ready_o[bank] = worder_valid && worder_bank == bank && w_push_ready;
  end

  assign w_push = worder_valid && w_push_ready && bank_mem_wdat_valid_i[worder_bank];
  assign worder_pop = w_push && bank_mem_wdat_i[worder_bank].beat;
  assign w_push_data.data = bank_mem_wdat_i[worder_bank].data;
  assign w_push_data.poison = bank_mem_wdat_i[worder_bank].poison;
  assign w_push_data.last = bank_mem_wdat_i[worder_bank].beat;

  alq_fifo #(
      .DEPTH(2),
      .WIDTH($bits(axi_wdat_t))
  ) u_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(w_push),
      .push_ready_o(w_push_ready),
      .push_data_i (w_push_data),
      .pop_valid_o (m_axi_wvalid_o),
      .pop_ready_i (m_axi_wready_i),
      .pop_data_o  (w_head),
      .count_o     ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign m_axi_wdata_o = w_head.data;
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = w_head.last;
  assign m_axi_wuser_o = w_head.poison;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbeat_q <= 1'b0;
    end else begin
      wbeat_q <= m_axi_wvalid_o && m_axi_wready_i;
    end
  end

  assign mem_ctrl_wbeat_o = wbeat_q;

  // write responses
  assign m_axi_bready_o   = live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid_i && m_axi_bready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_bvalid_i) begin
      b_id_q   <= m_axi_bid_i;
      b_resp_q <= m_axi_bresp_i;
    end
  end

  assign b_bank  = b_id_q[MemIdW-1];
  assign b_slot  = b_id_q[SlotW-1:0];
  assign b_error = b_resp_q != RespOkay;

  logic [Banks-1:0] done_valid_q;
  mem_wr_done_t [Banks-1:0] done_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_done
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_valid_q[bank] <= 1'b0;
      end else begin
        done_valid_q[bank] <= b_valid_q && b_bank == bank;
      end
    end

    always_ff @(posedge clk_i) begin
      if (b_valid_q && b_bank == bank) begin
        done_q[bank].tag   <= slot_tag_q[bank][b_slot];
        done_q[bank].error <= b_error;
      end
    end
  end

  assign mem_bank_wr_done_valid_o = done_valid_q;
  assign mem_bank_wr_done_o = done_q;

  // read data, one register and then straight to the bank
  logic r_valid_q;
  logic [MemIdW-1:0] r_id_q;
  logic [BeatW-1:0] r_data_q;
  logic r_error_q;
  logic r_last_q;
  beat_poison_t r_user_q;

  assign m_axi_rready_o = live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i && m_axi_rready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i) begin
      r_id_q <= m_axi_rid_i;
      r_data_q <= m_axi_rdata_i;
      r_error_q <= m_axi_rresp_i == RespSlvErr || m_axi_rresp_i == RespDecErr;
      r_last_q <= m_axi_rlast_i;
      r_user_q <= m_axi_ruser_i;
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_rdat
    assign mem_bank_rdat_valid_o[bank]  = r_valid_q && r_id_q[MemIdW-1] == bank;
    assign mem_bank_rdat_o[bank].entry  = r_id_q[EntryW-1:0];
    assign mem_bank_rdat_o[bank].beat   = r_last_q;
    assign mem_bank_rdat_o[bank].error  = r_error_q;
    assign mem_bank_rdat_o[bank].poison = r_user_q;
    assign mem_bank_rdat_o[bank].data   = r_data_q;
  end

  assign mem_ctrl_rbeat_o = r_valid_q;

  // read errors, one report per failed burst at its last beat
  logic [ReadIds-1:0] rd_err_seen_q;
  logic rd_fail;
  logic rd_line_valid;
  line_addr_t rd_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_err_seen_q <= '0;
    end else if (r_valid_q) begin
      rd_err_seen_q[r_id_q] <= !r_last_q && (r_error_q || rd_err_seen_q[r_id_q]);
    end
  end

  assign rd_fail = r_valid_q && r_last_q && (r_error_q || rd_err_seen_q[r_id_q]);

  // line of every outstanding read, written at AR issue and read back only on failure
  alq_rf_1r1w #(
      .DEPTH(ReadIds),
      .WIDTH(LineW)
  ) u_rd_line (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_i(rd_fail),
      .raddr_i(r_id_q),
      .rvalid_o(rd_line_valid),
      .rdata_o(rd_line),
      .write_i(rd_issue != '0),
      .waddr_i(ar_push.id),
      .wdata_i(ar_push.line),
      .wmask_i('1)
  );

  // write errors wait in the slot table until the report goes out
  logic wrep_valid_q;
  logic wrep_bank_q;
  logic [SlotW-1:0] wrep_slot_q;
  logic wrep_bank;
  logic [WriteSlots-1:0] wrep_pending;
  logic [WriteSlots-1:0] wrep_onehot;
  logic [SlotW-1:0] wrep_slot;
  logic wrep_send;

  assign wrep_bank = slot_report_q[0] == '0;
  assign wrep_pending = slot_report_q[wrep_bank];
  assign wrep_onehot = wrep_pending & (~wrep_pending + 1'b1);

  always_comb begin
    wrep_slot = '0;
    for (int slot = 0; slot < WriteSlots; slot++) begin
      if (wrep_onehot[slot]) begin
        wrep_slot |= SlotW'(slot);
      end
    end
  end

  // read reports cannot wait, so they go first
  assign wrep_send = wrep_valid_q && !rd_line_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrep_valid_q <= 1'b0;
    end else if (wrep_send || (!wrep_valid_q && wrep_pending != '0)) begin
      wrep_valid_q <= !wrep_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!wrep_valid_q && wrep_pending != '0) begin
      wrep_bank_q <= wrep_bank;
      wrep_slot_q <= wrep_slot;
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_reported
    assign slot_reported[bank] =
        (wrep_send && wrep_bank_q == bank) ? WriteSlots'(1) << wrep_slot_q : '0;
  end

  // error report
  logic err_valid_q;
  err_report_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= rd_line_valid || wrep_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_line_valid || wrep_send) begin
      err_q.kind <= rd_line_valid ? ErrMemRead : ErrMemWrite;
      err_q.line <= rd_line_valid ? rd_line : slot_line_q[wrep_bank_q][wrep_slot_q];
      err_q.word <= '0;
      err_q.syndrome <= '0;
    end
  end

  assign mem_ctrl_err_valid_o = err_valid_q;
  assign mem_ctrl_err_o = err_q;

endmodule
