module alq_bank_formal_top
  import alq_pkg::*;
#(
    parameter int unsigned Ports = 2,
    parameter int unsigned Sets = 4,
    parameter int unsigned Ways = 2,
    parameter int unsigned Trackers = 4,
    parameter int unsigned Victims = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Ports-1:0][NumPipes-1:0] port_req_valid_i,
    input bank_req_t [Ports-1:0][NumPipes-1:0] port_req_i,
    input logic [Ports-1:0] port_srsp_valid_i,
    input srsp_msg_t [Ports-1:0] port_srsp_i,
    input logic [NumPipes-1:0] egr_rsp_ready_i,
    input logic [NumPipes-1:0] egr_dat_ready_i,
    input logic [Ports-1:0] egr_snp_ready_i,

    input logic mem_rd_ready_i,
    input logic mem_rdat_valid_i,
    input logic [EntryW-1:0] mem_rdat_entry_i,
    input logic mem_rdat_beat_i,
    input logic mem_wr_ready_i,
    input logic mem_wdat_ready_i
);

  localparam logic [BankW-1:0] BankId = '0;

  logic [Ports+1:0][NumPipes-1:0] req_valid;
  bank_req_t [Ports+1:0][NumPipes-1:0] req;
  srsp_msg_t [Ports-1:0] srsp;
  mem_rd_dat_t rdat;
  maint_op_t [NumPipes-1:0] maint_op;

  // Requests name one of sixteen lines of bank 0 by line-address bits 5:2, with bit 2 the
  // pipe, and carry no atomic or i/o fields. Two txns and two ages are enough for one open
  // request per port, and both orders of two requests in one pipe remain. The i/o port and the
  // prefetcher stay idle.
  always_comb begin
    req_valid = '0;
    req = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
        req_valid[port][pipe] = port_req_valid_i[port][pipe];
        req[port][pipe].opcode = port_req_i[port][pipe].opcode;
        req[port][pipe].src = SrcW'(port);
        req[port][pipe].line[5:3] = port_req_i[port][pipe].line[5:3];
        req[port][pipe].line[2] = 1'(pipe);
        req[port][pipe].line[1:0] = req[port][pipe].line[3:2] ^ req[port][pipe].line[5:4];
        req[port][pipe].txn[0] = port_req_i[port][pipe].txn[0];
        req[port][pipe].age[0] = port_req_i[port][pipe].age[0];
      end
    end
  end

  // data payloads are zero, so every array and buffer holds zero data with matching check bits
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      srsp[port] = port_srsp_i[port];
      srsp[port].poison = '0;
      srsp[port].data = '0;
    end
    rdat = '0;
    rdat.entry = mem_rdat_entry_i;
    rdat.beat = mem_rdat_beat_i;
    maint_op = '0;
  end

  alq_bank #(
      .Ports   (Ports),
      .Sets    (Sets),
      .Ways    (Ways),
      .Trackers(Trackers),
      .Victims (Victims),
      .BankId  (BankId)
  ) u_bank (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .bank_init_done_o        (),
      .ing_bank_req_valid_i    (req_valid),
      .ing_bank_req_i          (req),
      .bank_ing_req_pop_o      (),
      .ing_bank_amo_i          ('0),
      .ing_bank_srsp_valid_i   (port_srsp_valid_i),
      .ing_bank_srsp_i         (srsp),
      .bank_ing_srsp_ready_o   (),
      .bank_egr_rsp_valid_o    (),
      .bank_egr_rsp_o          (),
      .egr_bank_rsp_ready_i    (egr_rsp_ready_i),
      .bank_egr_dat_valid_o    (),
      .bank_egr_dat_o          (),
      .egr_bank_dat_ready_i    (egr_dat_ready_i),
      .bank_egr_snp_valid_o    (),
      .bank_egr_snp_o          (),
      .egr_bank_snp_ready_i    (egr_snp_ready_i),
      .bank_io_accept_valid_o  (),
      .bank_io_accept_txn_o    (),
      .bank_io_ready_valid_o   (),
      .bank_io_ready_o         (),
      .io_bank_commit_valid_i  (1'b0),
      .io_bank_commit_i        ('0),
      .bank_io_commit_ready_o  (),
      .bank_mem_rd_valid_o     (),
      .bank_mem_rd_o           (),
      .mem_bank_rd_ready_i     (mem_rd_ready_i),
      .mem_bank_rdat_valid_i   (mem_rdat_valid_i),
      .mem_bank_rdat_i         (rdat),
      .bank_mem_wr_valid_o     (),
      .bank_mem_wr_o           (),
      .mem_bank_wr_ready_i     (mem_wr_ready_i),
      .bank_mem_wdat_valid_o   (),
      .bank_mem_wdat_o         (),
      .mem_bank_wdat_ready_i   (mem_wdat_ready_i),
      .mem_bank_wr_done_valid_i(1'b0),
      .mem_bank_wr_done_i      ('0),
      .ctrl_bank_port_mask_i   ('1),
      .ctrl_bank_io_mask_i     ('1),
      .ctrl_bank_inject_i      ('0),
      .bank_ctrl_events_o      (),
      .bank_ctrl_err_valid_o   (),
      .bank_ctrl_err_o         (),
      .bank_pf_free_o          (),
      .maint_bank_valid_i      ('0),
      .maint_bank_op_i         (maint_op),
      .bank_maint_take_o       (),
      .bank_maint_rsp_valid_o  (),
      .bank_maint_retry_o      (),
      .bank_maint_rsp_op_o     (),
      .maint_bank_drain_i      (1'b0),
      .bank_maint_busy_o       ()
  );

endmodule
