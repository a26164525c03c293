import pytest
from sim_util import run_sim

SIZES = {
    "medium": {"Ports": 4, "Sets": 8, "Ways": 2, "Trackers": 8, "Victims": 4},
    "small": {"Ports": 2, "Sets": 4, "Ways": 2, "Trackers": 4, "Victims": 2},
}


@pytest.mark.parametrize("size", sorted(SIZES))
def test_bank_smoke(size):
    run_sim(
        toplevel="alq_bank",
        test_module="tb_bank_smoke",
        build_dir=f"build/bank_ctrl/smoke_{size}",
        filelists=["rtl/bank.f", "dv/tests/bank/proof_checkers.f"],
        parameters=SIZES[size],
        seed=7,
    )
