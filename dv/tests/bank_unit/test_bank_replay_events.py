from sim_util import run_sim


def test_bank_replay_events():
    run_sim(
        toplevel="alq_bank",
        test_module="tb_bank_replay_events",
        build_dir="build/bank_ctrl/replay_events",
        filelists=["rtl/bank.f", "dv/tests/bank/proof_checkers.f"],
        parameters={"Ports": 4, "Sets": 32, "Ways": 2, "Trackers": 4, "Victims": 4},
        seed=7,
    )
