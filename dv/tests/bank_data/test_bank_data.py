import os

import pytest
from sim_util import run_sim

SOURCES = [
    "rtl/bank/alq_data_pkg.sv",
    "rtl/bank/alq_subbank.sv",
    "rtl/bank/alq_atomic.sv",
    "rtl/bank/alq_atomic_refusal.sv",
    "rtl/bank/alq_data_pipe.sv",
    "rtl/bank/alq_slot_store.sv",
    "rtl/bank/alq_victim_buffer.sv",
    "rtl/bank/alq_bank_data.sv",
    "rtl/bank/check/alq_subbank_chk.sv",
    "rtl/bank/check/alq_data_pipe_chk.sv",
    "rtl/bank/check/alq_slot_store_chk.sv",
    "rtl/bank/check/alq_victim_buffer_chk.sv",
    "rtl/bank/check/alq_data_path_chk.sv",
    "rtl/bank/check/alq_atomic_chk.sv",
    "rtl/bank/check/alq_atomic_path_chk.sv",
]

SMALL = {"Sets": 16, "Ways": 2, "Trackers": 8, "Victims": 4}
TINY = {"Sets": 4, "Ways": 2, "Trackers": 4, "Victims": 4}
FULL = {}


@pytest.mark.parametrize(
    "name, parameters, tests, seed",
    [
        ("small", SMALL, "random_mix|reset_in_traffic|ecc_errors|write_behind_error|write_back_queue"
         "|snoop_before_array|copy_holds_victim", 11),
        ("tiny", TINY, "random_mix|reset_in_traffic", 12),
        ("full", FULL, "random_mix|hit_latency|lane_throughput|victim_drain_rate|ecc_errors", 13),
    ],
)
def test_bank_data(name, parameters, tests, seed, monkeypatch):
    monkeypatch.setenv("COCOTB_TEST_FILTER", os.environ.get("BANK_DATA_TESTS", tests))
    run_sim(
        toplevel="alq_bank_data",
        test_module="tb_bank_data",
        build_dir=f"build/bank_data/{name}",
        sources=SOURCES,
        parameters=parameters,
        seed=seed,
    )
