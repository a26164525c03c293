rtl/top/alq_port_ingress.sv
rtl/top/alq_port_egress.sv
rtl/top/alq_io_pkg.sv
rtl/top/alq_io_line_buffer.sv
rtl/top/alq_io_id_chain.sv
rtl/top/alq_io_out_reg.sv
rtl/top/alq_io_write.sv
rtl/top/alq_io_read.sv
rtl/top/alq_io_port.sv
rtl/top/alq_mem_if.sv
rtl/top/alq_ctrl_counter.sv
rtl/top/alq_ctrl_counts.sv
rtl/top/alq_ctrl_errors.sv
rtl/top/alq_ctrl.sv
rtl/top/alq_maint.sv
rtl/top/alq_prefetch.sv
rtl/top/alq_top.sv
rtl/top/check/alq_port_ingress_chk.sv
rtl/top/check/alq_port_egress_chk.sv
rtl/top/check/alq_io_id_chain_chk.sv
rtl/top/check/alq_io_write_chk.sv
rtl/top/check/alq_io_read_chk.sv
rtl/top/check/alq_io_port_chk.sv
rtl/top/check/alq_mem_if_chk.sv
rtl/top/check/alq_ctrl_chk.sv
rtl/top/check/alq_maint_chk.sv
rtl/top/check/alq_prefetch_chk.sv
rtl/top/check/alq_top_chk.sv
rtl/top/check/alq_io_axi_chk.sv
