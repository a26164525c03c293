import pytest
from sim_util import run_sim

SIZES = {
    "medium": {"Ports": 4, "Sets": 8, "Ways": 2, "Trackers": 8, "Victims": 4},
    "wide": {"Ports": 4, "Sets": 8, "Ways": 8, "Trackers": 16, "Victims": 8},
}


@pytest.mark.parametrize("size", sorted(SIZES))
def test_bank_victim_hit(size):
    run_sim(
        toplevel="alq_bank",
        test_module="tb_bank_victim_hit",
        build_dir=f"build/bank_fix/victim_hit_{size}",
        filelists=["rtl/bank.f", "dv/tests/bank/proof_checkers.f"],
        parameters=SIZES[size],
        seed=7,
    )
