module alq_bank_dir_chk
  import alq_pkg::*;
  import alq_bank_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Ways = NumWays,
    localparam int unsigned WayBits = (Ways > 1) ? $clog2(Ways) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // decision at P3 and the state row it read, of which only the checked fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic decide_valid,
    input pipe_op_t op,
    input dir_entry_t [Ways-1:0] way_dirs,
    input logic row_write,
    input logic [WayW-1:0] row_way,
    input dir_entry_t row_dir,
    input logic data_valid,
    input darr_cmd_t data,
    input logic rsp_valid,
    input bank_rsp_t rsp,
    input logic snp_valid,
    input snp_req_t snp
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic idle;

  // the proofs apply reset in their first cycle and keep no history before it
`ifdef FORMAL
  assign idle = !rst_ni;
`else
  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  assign idle = !armed;
`endif

  port_vec_t requester;
  port_vec_t port_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  dir_entry_t old_dir;
  /* verilator lint_on UNUSEDSIGNAL */
  port_vec_t dropped;
  port_vec_t snooped;
  logic written;
  logic data_grant;
  logic exclusive_grant;
  logic shared_grant;
  logic [PortW-1:0] grant_port;
  logic first_pass;

  assign requester = (op.req.src < SrcW'(Ports)) ? port_vec_t'(1) << op.req.src[PortW-1:0] : '0;
  assign port_mask = port_vec_t'((1 << Ports) - 1);
  assign old_dir = way_dirs[row_way[WayBits-1:0]];
  assign written = decide_valid && row_write;
  assign dropped = old_dir.valid ? old_dir.sharers & ~row_dir.sharers & ~requester : '0;
  assign snooped = snp_valid ? snp.targets : '0;
  assign first_pass = op.kind == KindRequest || op.kind == KindWake;

  assign data_grant = decide_valid && data_valid && data.grant_valid && !data.grant.to_io
      && data.grant.status == StatusOk;
  assign exclusive_grant = (data_grant && data.grant.opcode != DatGrantS)
      || (decide_valid && rsp_valid && rsp.msg.opcode == RspGrantMNoData);
  assign shared_grant = data_grant && data.grant.opcode == DatGrantS;
  assign grant_port = (decide_valid && rsp_valid && rsp.msg.opcode == RspGrantMNoData) ?
      rsp.dst : data.grant.dst;

  // property terms
  logic owner_not_sole;
  logic holder_outside_ports;
  logic invalid_with_holders;
  logic exclusive_not_owner;
  logic shared_with_owner;
  logic dropped_unsnooped;
  logic resume_dropped_unsnooped;

  assign owner_not_sole = written && row_dir.owner_valid
      && (!row_dir.valid || row_dir.sharers != port_vec_t'(1) << row_dir.owner);
  assign holder_outside_ports = written && ((row_dir.sharers & ~port_mask) != '0
      || (row_dir.owner_valid && 32'(row_dir.owner) >= Ports));
  assign invalid_with_holders = written && !row_dir.valid
      && (row_dir.sharers != '0 || row_dir.owner_valid);
  assign exclusive_not_owner = exclusive_grant && !(written && row_dir.owner_valid
      && row_dir.owner == grant_port && row_dir.sharers == port_vec_t'(1) << grant_port
      && (!data_grant || row_way == data.way));
  assign shared_with_owner = shared_grant && !(written && !row_dir.owner_valid
      && row_dir.sharers[grant_port] && row_way == data.way);
  assign dropped_unsnooped = written && first_pass && (dropped & ~snooped) != '0;
  assign resume_dropped_unsnooped = written && op.kind == KindResume
      && (dropped & ~op.snoop_targets) != '0;

`ifndef FORMAL
  directory_owner_is_sole_sharer :
  assert property (@(posedge clk_i) disable iff (idle) !owner_not_sole);

  directory_holders_are_ports :
  assert property (@(posedge clk_i) disable iff (idle) !holder_outside_ports);

  directory_invalid_way_has_no_holder :
  assert property (@(posedge clk_i) disable iff (idle) !invalid_with_holders);

  exclusive_grant_to_sole_owner :
  assert property (@(posedge clk_i) disable iff (idle) !exclusive_not_owner);

  shared_grant_without_owner :
  assert property (@(posedge clk_i) disable iff (idle) !shared_with_owner);

  holder_dropped_only_when_snooped :
  assert property (@(posedge clk_i) disable iff (idle) !dropped_unsnooped);

  resume_drops_only_snooped_holders :
  assert property (@(posedge clk_i) disable iff (idle) !resume_dropped_unsnooped);
`else
  always_comb begin
    if (!idle) begin
      directory_owner_is_sole_sharer : assert (!owner_not_sole);
      directory_holders_are_ports : assert (!holder_outside_ports);
      directory_invalid_way_has_no_holder : assert (!invalid_with_holders);
      exclusive_grant_to_sole_owner : assert (!exclusive_not_owner);
      shared_grant_without_owner : assert (!shared_with_owner);
      holder_dropped_only_when_snooped : assert (!dropped_unsnooped);
      resume_drops_only_snooped_holders : assert (!resume_dropped_unsnooped);
    end
  end
`endif

endmodule

bind alq_bank_p3 alq_bank_dir_chk #(
    .Ports(Ports),
    .Ways (Ways)
) u_alq_bank_dir_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .decide_valid(p3_valid_i),
    .op          (p3_op_i),
    .way_dirs    (p3_row.dir),
    .row_write   (decision.row_write),
    .row_way     (decision.row_way),
    .row_dir     (decision.row_dir),
    .data_valid  (decision.data_valid),
    .data        (pipe_data_cmd_o),
    .rsp_valid   (decision.rsp_valid),
    .rsp         (pipe_rsp_o),
    .snp_valid   (decision.snp_valid),
    .snp         (pipe_snp_o)
);
