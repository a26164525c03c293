from sim_util import run_sim

MEDIUM = {"Ports": 4, "Sets": 8, "Ways": 2, "Trackers": 8, "Victims": 4}


def test_bank_events():
    run_sim(
        toplevel="alq_bank",
        test_module="tb_bank_events",
        build_dir="build/bank_ctrl/events_medium",
        filelists=["rtl/bank.f", "dv/tests/bank/proof_checkers.f"],
        parameters=MEDIUM,
        seed=7,
    )
