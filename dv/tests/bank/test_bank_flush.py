import pytest
from sim_util import run_sim

# the whole walk keeps every tracker and victim entry of a full bank, over fewer sets; the wake case
# needs four sets on one sub-bank
SIZES = {
    "flush_dirty_bank": {"Sets": 16, "BankId": "2'd2"},
    "woken_operation_meets_credit": {"Ports": 4, "Sets": 32, "Ways": 2, "Trackers": 8, "Victims": 2,
                                     "BankId": "2'd1"},
}


@pytest.mark.parametrize("case", list(SIZES))
def test_bank_flush(case, monkeypatch):
    monkeypatch.setenv("COCOTB_TEST_FILTER", rf"\.{case}$")
    run_sim(
        toplevel="alq_bank",
        test_module="tb_bank_flush",
        build_dir=f"build/bank/{case}",
        filelists=["rtl/bank.f", "dv/tests/bank/proof_checkers.f"],
        parameters=SIZES[case],
        seed=7,
        extra_build_args=["-CFLAGS", "-O0"],
    )
