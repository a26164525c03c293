from sim_util import run_sim


def test_bank_atomic():
    run_sim(
        toplevel="alq_bank",
        test_module="tb_bank_atomic",
        build_dir="build/bank_unit/atomic",
        filelists=["rtl/bank.f", "dv/tests/bank/proof_checkers.f"],
        parameters={"BankId": "2'd0"},
        seed=31,
    )
