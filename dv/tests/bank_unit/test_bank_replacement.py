import pytest
from sim_util import run_sim

SIZES = {
    "eight_ways": {"Ports": 4, "Sets": 8, "Ways": 8, "Trackers": 16, "Victims": 8},
    "sixteen_ways": {"Ports": 4, "Sets": 8, "Ways": 16, "Trackers": 48, "Victims": 16},
}


@pytest.mark.parametrize("size", sorted(SIZES))
def test_bank_replacement(size):
    run_sim(
        toplevel="alq_bank",
        test_module="tb_bank_replacement",
        build_dir=f"build/bank_fix/replacement_{size}",
        filelists=["rtl/bank.f", "dv/tests/bank/proof_checkers.f"],
        parameters=SIZES[size],
        seed=7,
    )
