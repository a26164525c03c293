from sim_util import run_sim
from test_bank_parts import PARTS

TRACKERS = 16


def test_tracker_bypass(monkeypatch):
    _, _, sources, _, _ = PARTS["tracker"]
    monkeypatch.setenv("ALQ_PARAM_Trackers", str(TRACKERS))
    run_sim(
        toplevel="alq_tracker",
        test_module="tb_tracker_bypass_unit",
        build_dir="build/bank_parts/tracker_bypass",
        sources=sources,
        parameters={"Trackers": TRACKERS},
        seed=35,
    )
