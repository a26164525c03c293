import pytest
from sim_util import run_sim

TOP_SOURCES = [
    "rtl/top/alq_port_ingress.sv",
    "rtl/top/alq_port_egress.sv",
    "rtl/top/check/alq_port_ingress_chk.sv",
    "rtl/top/check/alq_port_egress_chk.sv",
]


@pytest.mark.parametrize("port", [0, 5])
def test_port_ingress(port):
    run_sim(
        toplevel="alq_port_ingress",
        test_module="tb_port_ingress",
        build_dir=f"build/top_unit/ingress_{port}",
        sources=TOP_SOURCES,
        parameters={"PortId": port},
        seed=31 + port,
    )


def test_port_ingress_error_log(monkeypatch):
    monkeypatch.setenv("COCOTB_TEST_FILTER", r"\.protocol_log_overflow$")
    run_sim(
        toplevel="alq_port_ingress",
        test_module="tb_port_ingress",
        build_dir="build/top_unit/ingress_5",
        sources=TOP_SOURCES,
        parameters={"PortId": 5},
        seed=36,
        run_dir="build/top_unit/ingress_error_log",
    )


@pytest.mark.parametrize("depth", [12, 8, 2])
def test_port_egress(depth):
    run_sim(
        toplevel="alq_port_egress",
        test_module="tb_port_egress",
        build_dir=f"build/top_unit/egress_{depth}",
        sources=TOP_SOURCES,
        parameters={"DatDepth": depth},
        seed=41 + depth,
    )

