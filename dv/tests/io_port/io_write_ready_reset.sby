[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top alq_io_write alq_pkg.sv alq_fifo.sv alq_rf_1r1w.sv alq_delay_line.sv alq_arb_rr.sv alq_io_pkg.sv alq_io_line_buffer.sv alq_io_id_chain.sv alq_io_out_reg.sv alq_io_write.sv io_write_ready_reset.sv
prep -top alq_io_write

[files]
rtl/alq_pkg.sv
rtl/common/alq_fifo.sv
rtl/common/alq_rf_1r1w.sv
rtl/common/alq_delay_line.sv
rtl/common/alq_arb_rr.sv
rtl/top/alq_io_pkg.sv
rtl/top/alq_io_line_buffer.sv
rtl/top/alq_io_id_chain.sv
rtl/top/alq_io_out_reg.sv
rtl/top/alq_io_write.sv
dv/tests/io_port/io_write_ready_reset.sv
