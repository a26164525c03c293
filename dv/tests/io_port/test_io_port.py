from sim_util import run_sim

IO_PORT_SOURCES = [
    "rtl/top/alq_io_pkg.sv",
    "rtl/top/alq_io_line_buffer.sv",
    "rtl/top/alq_io_id_chain.sv",
    "rtl/top/alq_io_out_reg.sv",
    "rtl/top/alq_io_write.sv",
    "rtl/top/alq_io_read.sv",
    "rtl/top/alq_io_port.sv",
    "rtl/top/check/alq_io_id_chain_chk.sv",
    "rtl/top/check/alq_io_write_chk.sv",
    "rtl/top/check/alq_io_read_chk.sv",
    "rtl/top/check/alq_io_port_chk.sv",
]


def test_io_port():
    run_sim(
        toplevel="alq_io_port",
        test_module="tb_io_port",
        build_dir="build/io_port",
        sources=IO_PORT_SOURCES,
        seed=71,
    )
