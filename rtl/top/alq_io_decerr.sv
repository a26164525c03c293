module alq_io_decerr
  import alq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input  logic [IoIdW-1:0] s_axi_awid_i,
    input  logic             s_axi_awvalid_i,
    output logic             s_axi_awready_o,

    input  logic s_axi_wlast_i,
    input  logic s_axi_wvalid_i,
    output logic s_axi_wready_o,

    output logic [IoIdW-1:0] s_axi_bid_o,
    output logic [      1:0] s_axi_bresp_o,
    output logic             s_axi_bvalid_o,
    input  logic             s_axi_bready_i,

    input  logic [IoIdW-1:0] s_axi_arid_i,
    input  logic [      7:0] s_axi_arlen_i,
    input  logic             s_axi_arvalid_i,
    output logic             s_axi_arready_o,

    output logic [  IoIdW-1:0] s_axi_rid_o,
    output logic [IoDataW-1:0] s_axi_rdata_o,
    output logic [        1:0] s_axi_rresp_o,
    output logic               s_axi_rlast_o,
    output logic               s_axi_rvalid_o,
    input  logic               s_axi_rready_i
);

  localparam logic [1:0] RespDecErr = 2'b11;

  typedef enum logic [1:0] {
    WrIdle,
    WrData,
    WrResp
  } wr_state_e;

  typedef enum logic {
    RdIdle,
    RdData
  } rd_state_e;

  // write burst: address, data to wlast, one response
  wr_state_e             wr_state_q;
  wr_state_e             wr_state_d;
  logic      [IoIdW-1:0] wr_id_q;

  assign s_axi_awready_o = (wr_state_q == WrIdle) && init_done_i;
  assign s_axi_wready_o = (wr_state_q == WrData);
  assign s_axi_bvalid_o = (wr_state_q == WrResp);
  assign s_axi_bid_o = wr_id_q;
  assign s_axi_bresp_o = RespDecErr;

  always_comb begin
    wr_state_d = wr_state_q;
    unique case (wr_state_q)
      WrIdle:  if (s_axi_awvalid_i && s_axi_awready_o) wr_state_d = WrData;
      WrData:  if (s_axi_wvalid_i && s_axi_wlast_i) wr_state_d = WrResp;
      WrResp:  if (s_axi_bready_i) wr_state_d = WrIdle;
      default: wr_state_d = WrIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= WrIdle;
    end else begin
      wr_state_q <= wr_state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_id_q <= '0;
    end else if (s_axi_awvalid_i && s_axi_awready_o) begin
      wr_id_q <= s_axi_awid_i;
    end
  end

  // read burst: address, then len + 1 error beats
  rd_state_e             rd_state_q;
  logic      [IoIdW-1:0] rd_id_q;
  logic      [      7:0] rd_beats_left_q;
  logic                  rd_accept;
  logic                  rd_beat;

  assign s_axi_arready_o = (rd_state_q == RdIdle) && init_done_i;
  assign rd_accept = s_axi_arvalid_i && s_axi_arready_o;
  assign rd_beat = s_axi_rvalid_o && s_axi_rready_i;

  assign s_axi_rvalid_o = (rd_state_q == RdData);
  assign s_axi_rid_o = rd_id_q;
  assign s_axi_rdata_o = '0;
  assign s_axi_rresp_o = RespDecErr;
  assign s_axi_rlast_o = (rd_beats_left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RdIdle;
    end else if (rd_accept) begin
      rd_state_q <= RdData;
    end else if (rd_beat && s_axi_rlast_o) begin
      rd_state_q <= RdIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_id_q <= '0;
    end else if (rd_accept) begin
      rd_id_q <= s_axi_arid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beats_left_q <= '0;
    end else if (rd_accept) begin
      rd_beats_left_q <= s_axi_arlen_i;
    end else if (rd_beat) begin
      rd_beats_left_q <= rd_beats_left_q - 1'b1;
    end
  end

endmodule
