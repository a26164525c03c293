import pytest
from sim_util import run_sim

SOURCES = ["rtl/top/alq_mem_if.sv", "rtl/top/check/alq_mem_if_chk.sv"]

# the layout build's size; streaming_reads is left out there, because 32 reads in flight
# cannot cover a 150-cycle memory
REDUCED = {"Trackers": 16, "ReadsOutstanding": 32, "WritesOutstanding": 32}


@pytest.mark.parametrize(
    "name, parameters, tests",
    [
        ("full", {}, None),
        ("t16", REDUCED, "random_traffic|write_pool_full|write_behind_held_write"),
    ],
)
def test_alq_mem_if(name, parameters, tests, monkeypatch):
    if tests is not None:
        monkeypatch.setenv("COCOTB_TEST_FILTER", tests)
    run_sim(
        toplevel="alq_mem_if",
        test_module="tb_alq_mem_if",
        build_dir="build/mem_ctrl/mem_if" if name == "full" else f"build/mem_ctrl/mem_if_{name}",
        sources=SOURCES,
        parameters=parameters,
        seed=5,
    )
