module alq_ctrl_chk
  import alq_pkg::*;
#(
    parameter int unsigned Ports = NumPorts,
    parameter int unsigned Banks = NumBanks,
    parameter int unsigned Ways = NumWays,
    localparam int unsigned NumKinds = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [1:0] apb_byte_offset,
    input logic s_apb_psel_i,
    input logic s_apb_penable_i,
    input logic s_apb_pready_o,
    input logic s_apb_pslverr_o,
    input logic irq_o,

    input way_mask_t [Ports-1:0] ctrl_bank_port_mask_o,
    input way_mask_t [NumIoClasses-1:0] ctrl_bank_io_mask_o,
    input ecc_inject_t [Banks-1:0] ctrl_bank_inject_o,

    input logic [NumKinds-1:0] irq_status_q,
    input logic [NumKinds-1:0] irq_enable_q,
    input logic [NumKinds-1:0] kind_seen,
    input logic irq_status_write,
    input logic [NumKinds-1:0] irq_status_ones,
    input logic capture_valid,
    input logic capture_clear,

    // maintenance
    input logic maint_irq,
    input logic maint_cmd_write,
    input logic [1:0] maint_kind,
    input logic ctrl_maint_start_o,
    input logic maint_ctrl_busy_i
);

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  localparam way_mask_t ValidWays = way_mask_t'((17'd1 << Ways) - 17'd1);

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // apb
  pready_after_reset :
  assert property (@(posedge clk_i) disable iff (!armed) live_q |-> s_apb_pready_o);

  no_ready_in_first_cycle :
  assert property (@(posedge clk_i) disable iff (!armed) !live_q |-> !s_apb_pready_o);

  pslverr_in_access_only :
  assert property (@(posedge clk_i) disable iff (!armed)
      s_apb_pslverr_o |-> s_apb_psel_i && s_apb_penable_i);

  misaligned_gets_pslverr :
  assert property (@(posedge clk_i) disable iff (!armed)
      s_apb_psel_i && s_apb_penable_i && s_apb_pready_o && apb_byte_offset != '0
      |-> s_apb_pslverr_o);

  // masks keep at least one way
  for (genvar port = 0; port < Ports; port++) begin : g_port
    port_mask_not_empty :
    assert property (@(posedge clk_i) disable iff (!armed)
        (ctrl_bank_port_mask_o[port] & ValidWays) != '0);
  end

  for (genvar class_index = 0; class_index < NumIoClasses; class_index++) begin : g_io
    io_mask_not_empty :
    assert property (@(posedge clk_i) disable iff (!armed)
        (ctrl_bank_io_mask_o[class_index] & ValidWays) != '0);
  end

  // injection is a single pulse
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    inject_single_pulse :
    assert property (@(posedge clk_i) disable iff (!armed)
        ctrl_bank_inject_o[bank].enable |=> !ctrl_bank_inject_o[bank].enable);
  end

  // interrupt
  irq_follows_status :
  assert property (@(posedge clk_i) disable iff (!armed) ##1 irq_o == ($past(
      irq_status_q & irq_enable_q
  ) != '0 || $past(
      maint_irq
  )));

  maint_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!armed) ctrl_maint_start_o |-> !maint_ctrl_busy_i);

  maint_start_on_command :
  assert property (@(posedge clk_i) disable iff (!armed)
      maint_cmd_write && maint_kind != '0 && !maint_ctrl_busy_i |-> ctrl_maint_start_o);

  for (genvar kind = 0; kind < NumKinds; kind++) begin : g_kind
    status_sticky :
    assert property (@(posedge clk_i) disable iff (!armed)
        irq_status_q[kind] && !(irq_status_write && irq_status_ones[kind]) |=>
        irq_status_q[kind]);

    status_set :
    assert property (@(posedge clk_i) disable iff (!armed) kind_seen[kind] |=> irq_status_q[kind]);
  end

  capture_held :
  assert property (@(posedge clk_i) disable iff (!armed)
      capture_valid && !capture_clear |=> capture_valid);

endmodule

bind alq_ctrl alq_ctrl_chk #(
    .Ports(Ports),
    .Banks(Banks),
    .Ways (Ways)
) u_alq_ctrl_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .apb_byte_offset(s_apb_paddr_i[1:0]),
    .s_apb_psel_i(s_apb_psel_i),
    .s_apb_penable_i(s_apb_penable_i),
    .s_apb_pready_o(s_apb_pready_o),
    .s_apb_pslverr_o(s_apb_pslverr_o),
    .irq_o(irq_o),
    .ctrl_bank_port_mask_o(ctrl_bank_port_mask_o),
    .ctrl_bank_io_mask_o(ctrl_bank_io_mask_o),
    .ctrl_bank_inject_o(ctrl_bank_inject_o),
    .irq_status_q(u_errors.irq_status_q),
    .irq_enable_q(u_errors.irq_enable_q),
    .kind_seen(u_errors.kind_seen),
    .irq_status_write(irq_status_write),
    .irq_status_ones(write_ones[NumKinds-1:0]),
    .capture_valid(u_errors.capture_q.valid),
    .capture_clear(u_errors.capture_clear),
    .maint_irq(maint_done_q && maint_done_enable_q),
    .maint_cmd_write(maint_cmd_write),
    .maint_kind(s_apb_pwdata_i[1:0]),
    .ctrl_maint_start_o(ctrl_maint_start_o),
    .maint_ctrl_busy_i(maint_ctrl_busy_i)
);
