module alq_io_axi_chk
  import alq_pkg::*;
#(
    parameter int unsigned Depth = 128,
    localparam int unsigned Ids = 2 ** IoIdW,
    localparam int unsigned DepthW = $clog2(Depth),
    localparam int unsigned CountW = DepthW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rst_n,
    input logic init_done_q,

    input logic [    IoIdW-1:0] s_io_axi_awid,
    input logic [      PaW-1:0] s_io_axi_awaddr,
    input logic [          7:0] s_io_axi_awlen,
    input logic [          2:0] s_io_axi_awsize,
    input logic [          1:0] s_io_axi_awburst,
    input logic                 s_io_axi_awlock,
    input logic [          3:0] s_io_axi_awcache,
    input logic [          2:0] s_io_axi_awprot,
    input logic [          3:0] s_io_axi_awqos,
    input logic [  IoUserW-1:0] s_io_axi_awuser,
    input logic                 s_io_axi_awvalid,
    input logic                 s_io_axi_awready,
    input logic [  IoDataW-1:0] s_io_axi_wdata,
    input logic [IoDataW/8-1:0] s_io_axi_wstrb,
    input logic                 s_io_axi_wlast,
    input logic                 s_io_axi_wvalid,
    input logic                 s_io_axi_wready,
    input logic [    IoIdW-1:0] s_io_axi_bid,
    input logic [          1:0] s_io_axi_bresp,
    input logic                 s_io_axi_bvalid,
    input logic                 s_io_axi_bready,
    input logic [    IoIdW-1:0] s_io_axi_arid,
    input logic [      PaW-1:0] s_io_axi_araddr,
    input logic [          7:0] s_io_axi_arlen,
    input logic [          2:0] s_io_axi_arsize,
    input logic [          1:0] s_io_axi_arburst,
    input logic                 s_io_axi_arlock,
    input logic [          3:0] s_io_axi_arcache,
    input logic [          2:0] s_io_axi_arprot,
    input logic [          3:0] s_io_axi_arqos,
    input logic [  IoUserW-1:0] s_io_axi_aruser,
    input logic                 s_io_axi_arvalid,
    input logic                 s_io_axi_arready,
    input logic [    IoIdW-1:0] s_io_axi_rid,
    input logic [  IoDataW-1:0] s_io_axi_rdata,
    input logic [          1:0] s_io_axi_rresp,
    input logic                 s_io_axi_rlast,
    input logic                 s_io_axi_rvalid,
    input logic                 s_io_axi_rready
);

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  // handshakes
  logic aw_accepted;
  logic w_accepted;
  logic b_accepted;
  logic ar_accepted;
  logic r_accepted;

  assign aw_accepted = s_io_axi_awvalid && s_io_axi_awready;
  assign w_accepted  = s_io_axi_wvalid && s_io_axi_wready;
  assign b_accepted  = s_io_axi_bvalid && s_io_axi_bready;
  assign ar_accepted = s_io_axi_arvalid && s_io_axi_arready;
  assign r_accepted  = s_io_axi_rvalid && s_io_axi_rready;

  // write bursts whose data is not complete, in address order
  logic [IoIdW-1:0] address_id_q[Depth];
  logic [7:0] address_length_q[Depth];
  logic [DepthW-1:0] address_head_q;
  logic [DepthW-1:0] address_tail_q;
  logic [CountW-1:0] address_count_q;

  // beat counts of data bursts that ended before their address
  logic [8:0] early_beats_q[Depth];
  logic [DepthW-1:0] early_head_q;
  logic [DepthW-1:0] early_tail_q;
  logic [CountW-1:0] early_count_q;

  logic [8:0] data_beat_q;
  logic [CountW-1:0] response_due_q[Ids];

  // the burst that the current data beat belongs to
  logic length_known;
  logic [7:0] known_length;
  logic [IoIdW-1:0] known_id;
  logic data_closes_known;
  logic address_meets_early;
  logic address_queued;

  always_comb begin
    length_known = 1'b0;
    known_length = '0;
    known_id = '0;
    if (address_count_q != '0) begin
      length_known = 1'b1;
      known_length = address_length_q[address_head_q];
      known_id = address_id_q[address_head_q];
    end else if (aw_accepted && early_count_q == '0) begin
      length_known = 1'b1;
      known_length = s_io_axi_awlen;
      known_id = s_io_axi_awid;
    end
    data_closes_known = w_accepted && s_io_axi_wlast && length_known;
    address_meets_early = aw_accepted && early_count_q != '0;
    address_queued = aw_accepted && !address_meets_early
        && !(address_count_q == '0 && data_closes_known);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_head_q <= '0;
      address_tail_q <= '0;
      address_count_q <= '0;
      early_head_q <= '0;
      early_tail_q <= '0;
      early_count_q <= '0;
      data_beat_q <= '0;
      for (int id = 0; id < Ids; id++) begin
        response_due_q[id] <= '0;
      end
    end else begin
      if (address_queued) begin
        address_id_q[address_tail_q] <= s_io_axi_awid;
        address_length_q[address_tail_q] <= s_io_axi_awlen;
        address_tail_q <= address_tail_q + 1'b1;
      end
      if (data_closes_known && address_count_q != '0) begin
        address_head_q <= address_head_q + 1'b1;
      end
      address_count_q <= address_count_q + CountW'(address_queued)
          - CountW'(data_closes_known && address_count_q != '0);

      if (w_accepted) begin
        data_beat_q <= s_io_axi_wlast ? '0 : data_beat_q + 1'b1;
      end
      if (w_accepted && s_io_axi_wlast && !length_known) begin
        early_beats_q[early_tail_q] <= data_beat_q + 1'b1;
        early_tail_q <= early_tail_q + 1'b1;
      end
      if (address_meets_early) begin
        early_head_q <= early_head_q + 1'b1;
      end
      early_count_q <= early_count_q + CountW'(w_accepted && s_io_axi_wlast && !length_known)
          - CountW'(address_meets_early);

      // one response owed per burst with both address and data
      for (int id = 0; id < Ids; id++) begin
        response_due_q[id] <= response_due_q[id]
            + CountW'(data_closes_known && known_id == IoIdW'(id))
            + CountW'(address_meets_early && s_io_axi_awid == IoIdW'(id))
            - CountW'(b_accepted && s_io_axi_bid == IoIdW'(id));
      end
    end
  end

  // read bursts per id, in address order
  logic [7:0] read_length_q[Ids][Depth];
  logic [DepthW-1:0] read_head_q[Ids];
  logic [DepthW-1:0] read_tail_q[Ids];
  logic [CountW-1:0] read_count_q[Ids];
  logic [7:0] read_beat_q[Ids];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < Ids; id++) begin
        read_head_q[id]  <= '0;
        read_tail_q[id]  <= '0;
        read_count_q[id] <= '0;
        read_beat_q[id]  <= '0;
      end
    end else begin
      for (int id = 0; id < Ids; id++) begin
        if (ar_accepted && s_io_axi_arid == IoIdW'(id)) begin
          read_length_q[id][read_tail_q[id]] <= s_io_axi_arlen;
          read_tail_q[id] <= read_tail_q[id] + 1'b1;
        end
        if (r_accepted && s_io_axi_rid == IoIdW'(id)) begin
          read_beat_q[id] <= s_io_axi_rlast ? '0 : read_beat_q[id] + 1'b1;
          if (s_io_axi_rlast) begin
            read_head_q[id] <= read_head_q[id] + 1'b1;
          end
        end
        read_count_q[id] <= read_count_q[id]
            + CountW'(ar_accepted && s_io_axi_arid == IoIdW'(id))
            - CountW'(r_accepted && s_io_axi_rlast && s_io_axi_rid == IoIdW'(id));
      end
    end
  end

  logic [7:0] read_length;

  assign read_length = read_length_q[s_io_axi_rid][read_head_q[s_io_axi_rid]];

  // valid held until ready, payload stable meanwhile
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!armed)
      s_io_axi_awvalid && !s_io_axi_awready
      |=> s_io_axi_awvalid && $stable(
      {
        s_io_axi_awid,
        s_io_axi_awaddr,
        s_io_axi_awlen,
        s_io_axi_awsize,
        s_io_axi_awburst,
        s_io_axi_awlock,
        s_io_axi_awcache,
        s_io_axi_awprot,
        s_io_axi_awqos,
        s_io_axi_awuser
      }
  ));
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!armed)
      s_io_axi_wvalid && !s_io_axi_wready
      |=> s_io_axi_wvalid && $stable(
      {s_io_axi_wdata, s_io_axi_wstrb, s_io_axi_wlast}
  ));
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!armed)
      s_io_axi_bvalid && !s_io_axi_bready
      |=> s_io_axi_bvalid && $stable(
      {s_io_axi_bid, s_io_axi_bresp}
  ));
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!armed)
      s_io_axi_arvalid && !s_io_axi_arready
      |=> s_io_axi_arvalid && $stable(
      {
        s_io_axi_arid,
        s_io_axi_araddr,
        s_io_axi_arlen,
        s_io_axi_arsize,
        s_io_axi_arburst,
        s_io_axi_arlock,
        s_io_axi_arcache,
        s_io_axi_arprot,
        s_io_axi_arqos,
        s_io_axi_aruser
      }
  ));
  a_r_held :
  assert property (@(posedge clk_i) disable iff (!armed)
      s_io_axi_rvalid && !s_io_axi_rready
      |=> s_io_axi_rvalid && $stable(
      {s_io_axi_rid, s_io_axi_rdata, s_io_axi_rresp, s_io_axi_rlast}
  ));

  // burst shape
  a_wlast_on_last_beat :
  assert property (@(posedge clk_i) disable iff (!armed)
      w_accepted && length_known |-> s_io_axi_wlast == (data_beat_q == {1'b0, known_length}));
  a_early_data_length :
  assert property (@(posedge clk_i) disable iff (!armed)
      address_meets_early |-> early_beats_q[early_head_q] == {1'b0, s_io_axi_awlen} + 9'd1);
  a_rlast_on_last_beat :
  assert property (@(posedge clk_i) disable iff (!armed)
      r_accepted && read_count_q[s_io_axi_rid] != '0
      |-> s_io_axi_rlast == (read_beat_q[s_io_axi_rid] == read_length));

  // responses only for outstanding bursts
  a_b_outstanding :
  assert property (@(posedge clk_i) disable iff (!armed)
      s_io_axi_bvalid |-> response_due_q[s_io_axi_bid] != '0);
  a_r_outstanding :
  assert property (@(posedge clk_i) disable iff (!armed)
      s_io_axi_rvalid |-> read_count_q[s_io_axi_rid] != '0);

  // nothing accepted behind a reset or before initialisation, and no response during reset
  a_closed_in_reset :
  assert property (@(posedge clk_i) disable iff (!armed)
      !rst_ni || !rst_n || !init_done_q |-> !aw_accepted && !w_accepted && !ar_accepted);
  a_quiet_in_reset :
  assert property (@(posedge clk_i) disable iff (!armed)
      !rst_ni || !rst_n |-> !s_io_axi_bvalid && !s_io_axi_rvalid);

  // the checker's own tracking limits
  a_write_tracking_depth :
  assert property (@(posedge clk_i) disable iff (!armed)
      address_queued |-> address_count_q < CountW'(Depth));
  a_early_tracking_depth :
  assert property (@(posedge clk_i) disable iff (!armed)
      w_accepted && s_io_axi_wlast && !length_known |-> early_count_q < CountW'(Depth));
  a_read_tracking_depth :
  assert property (@(posedge clk_i) disable iff (!armed)
      ar_accepted |-> read_count_q[s_io_axi_arid] < CountW'(Depth));

endmodule

bind alq_top alq_io_axi_chk u_alq_io_axi_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rst_n           (rst_n),
    .init_done_q     (init_done_q),
    .s_io_axi_awid   (s_io_axi_awid),
    .s_io_axi_awaddr (s_io_axi_awaddr),
    .s_io_axi_awlen  (s_io_axi_awlen),
    .s_io_axi_awsize (s_io_axi_awsize),
    .s_io_axi_awburst(s_io_axi_awburst),
    .s_io_axi_awlock (s_io_axi_awlock),
    .s_io_axi_awcache(s_io_axi_awcache),
    .s_io_axi_awprot (s_io_axi_awprot),
    .s_io_axi_awqos  (s_io_axi_awqos),
    .s_io_axi_awuser (s_io_axi_awuser),
    .s_io_axi_awvalid(s_io_axi_awvalid),
    .s_io_axi_awready(s_io_axi_awready),
    .s_io_axi_wdata  (s_io_axi_wdata),
    .s_io_axi_wstrb  (s_io_axi_wstrb),
    .s_io_axi_wlast  (s_io_axi_wlast),
    .s_io_axi_wvalid (s_io_axi_wvalid),
    .s_io_axi_wready (s_io_axi_wready),
    .s_io_axi_bid    (s_io_axi_bid),
    .s_io_axi_bresp  (s_io_axi_bresp),
    .s_io_axi_bvalid (s_io_axi_bvalid),
    .s_io_axi_bready (s_io_axi_bready),
    .s_io_axi_arid   (s_io_axi_arid),
    .s_io_axi_araddr (s_io_axi_araddr),
    .s_io_axi_arlen  (s_io_axi_arlen),
    .s_io_axi_arsize (s_io_axi_arsize),
    .s_io_axi_arburst(s_io_axi_arburst),
    .s_io_axi_arlock (s_io_axi_arlock),
    .s_io_axi_arcache(s_io_axi_arcache),
    .s_io_axi_arprot (s_io_axi_arprot),
    .s_io_axi_arqos  (s_io_axi_arqos),
    .s_io_axi_aruser (s_io_axi_aruser),
    .s_io_axi_arvalid(s_io_axi_arvalid),
    .s_io_axi_arready(s_io_axi_arready),
    .s_io_axi_rid    (s_io_axi_rid),
    .s_io_axi_rdata  (s_io_axi_rdata),
    .s_io_axi_rresp  (s_io_axi_rresp),
    .s_io_axi_rlast  (s_io_axi_rlast),
    .s_io_axi_rvalid (s_io_axi_rvalid),
    .s_io_axi_rready (s_io_axi_rready)
);
