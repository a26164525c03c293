import fcntl
import os
import uuid
from pathlib import Path
from xml.etree import ElementTree

import pytest
from sim_util import REPO_ROOT, SimFailure, run_sim

# Each group is built and simulated once, and every cocotb test in it is reported
# as its own pytest item from the group's results file, so that expected failures
# are marked per test without compiling the block once per test.
GROUPS = {
    "directed": {
        "modules": ["tb_top_smoke", "tb_top_corners", "tb_top_errors", "tb_top_traffic"],
        "seed": 11,
    },
    "use_case1": {
        "modules": ["tb_top_use_case1"],
        "seed": 12,
    },
    "use_case2": {
        "modules": ["tb_top_use_case2"],
        "seed": 13,
    },
}

CASES = {
    "directed": [
        "smoke",
        "three_processor_sequence",
        "first_access_after_reset",
        "io_port_held_during_initialisation",
        "io_port_answers_decerr",
        "atomic_answered_unsupported",
        "lr_sc_counter_exact",
        "upgrade_loses_race",
        "snoop_meets_writeback",
        "forward_meets_evict",
        "back_invalidation_while_request_waits",
        "writeback_crossing",
        "victim_refill_and_evict",
        "poison_returned_by_l1",
        "memory_read_error",
        "memory_write_error",
        "memory_error_counts",
        "double_bit_dirty_victim",
        "single_bit_corrected",
        "zero_way_mask_refused",
        "random_sharing_backpressure",
        "reset_under_traffic",
    ],
    "use_case1": [
        "use_case1_bandwidth",
        "use_case1_hit_latency",
    ],
    "use_case2": [
        "use_case2_streaming",
    ],
}

# design faults and features not yet built, each with the case that shows it
EXPECTED_FAILURES = {
    "memory_error_counts": "one line read answered SLVERR on both beats and one victim write answered SLVERR: "
    "CNT_MEM_READ_ERR and CNT_MEM_WRITE_ERR should read 1 each, read 2 each",
    "use_case1_bandwidth": "random initial state of seed 12 fails a_dat_write_order of alq_port_egress_chk at time 0, "
    "and on seed 11 the block delivers 2.79 line transfers per cycle against a target of 3.2",
    "use_case1_hit_latency": "random initial state of seed 12 fails a_dat_write_order of alq_port_egress_chk at time 0",
    "use_case2_streaming": "random initial state of seed 13 fails a_dat_count of alq_port_egress_chk at time 0, and on "
    "seed 11 memory reads reach 0.831 lines per cycle against a target of 0.85",
}

SESSION = os.environ.get("PYTEST_XDIST_TESTRUNUID") or uuid.uuid4().hex


def _run_group(group):
    build_dir = Path("build/top") / group
    build_path = REPO_ROOT / build_dir
    build_path.mkdir(parents=True, exist_ok=True)
    marker = build_path / "session"
    results = build_path / "results.xml"
    with open(REPO_ROOT / "build/top" / f"{group}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not (marker.is_file() and marker.read_text() == SESSION):
            error = ""
            try:
                run_sim(
                    toplevel="alq_top",
                    test_module=",".join(GROUPS[group]["modules"]),
                    build_dir=str(build_dir),
                    filelists=["rtl/bank.f", "rtl/top.f"],
                    seed=GROUPS[group]["seed"],
                )
            except SimFailure as failure:
                error = str(failure)
            except Exception as failure:
                error = f"build or run failed: {failure}"
                if results.exists():
                    results.unlink()
            (build_path / "error").write_text(error)
            marker.write_text(SESSION)
        error = (build_path / "error").read_text()
    outcomes = {}
    if results.is_file():
        for case in ElementTree.parse(results).getroot().iter("testcase"):
            problem = case.find("failure")
            if problem is None:
                problem = case.find("error")
            outcomes[case.get("name")] = None if problem is None else (problem.get("message") or "failed")
    return outcomes, error


def _interleaved():
    # round robin over the groups, so that parallel workers start on different groups
    queues = [[(group, case) for case in cases] for group, cases in CASES.items()]
    while any(queues):
        for queue in queues:
            if queue:
                yield queue.pop(0)


@pytest.mark.parametrize(
    "group, case",
    [
        pytest.param(
            group,
            case,
            marks=[pytest.mark.xfail(strict=False, reason=EXPECTED_FAILURES[case])] if case in EXPECTED_FAILURES else [],
        )
        for group, case in _interleaved()
    ],
)
def test_top(group, case):
    outcomes, error = _run_group(group)
    if case not in outcomes:
        pytest.fail(f"{case} did not run: {error or 'missing from the results'}")
    if outcomes[case] is not None:
        pytest.fail(f"{case}: {outcomes[case]}")
