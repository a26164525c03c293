import fcntl
import os
import uuid
from pathlib import Path
from xml.etree import ElementTree

import pytest
from sim_util import REPO_ROOT, SimFailure, build_sim, run_sim
from tb.latency_probe import verilator_config

# The block is built once per session and every group runs its own simulation of
# that build, since the seed is a run-time plusarg. Every cocotb test in a group is
# reported as its own pytest item from the group's results file, so that expected
# failures are marked per test without compiling the block once per test.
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
    "use_case2_prefetch": {
        "modules": ["tb_top_use_case2_prefetch"],
        "seed": 13,
    },
    "use_case3": {
        "modules": ["tb_top_use_case3"],
        "seed": 14,
    },
    "maint": {
        "modules": ["tb_top_maint"],
        "seed": 15,
    },
    "bringup": {
        "modules": ["tb_top_bringup"],
        "seed": 61,
        "test_dir": "dv/tests/top_unit",
    },
}

# The profiles of use cases 1 and 2 run their throughput tests on a second build that
# exposes the internal signals read by the latency probe. It takes a build of its own,
# so they run only when ALQ_PROFILE is set (make profile).
PROFILE = bool(os.environ.get("ALQ_PROFILE"))
if PROFILE:
    GROUPS["use_case1_profile"] = {"modules": ["tb_top_use_case1"], "seed": 12, "build": "profile"}
    GROUPS["use_case2_profile"] = {"modules": ["tb_top_use_case2"], "seed": 13, "build": "profile"}

CASES = {
    "directed": [
        "smoke",
        "three_processor_sequence",
        "first_access_after_reset",
        "io_port_held_during_initialisation",
        "atomic_result",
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
    "use_case2_prefetch": [
        "use_case2_streaming_prefetch",
    ],
    "use_case3": [
        "use_case3_test_and_set",
        "use_case3_test_and_test_and_set",
        "use_case3_lr_sc_lock",
        "use_case3_ticket_lock",
        "use_case3_array_lock",
        "use_case3_fetch_add",
        "use_case3_barrier",
    ],
    "maint": [
        "flush_after_traffic",
        "flush_refused_while_busy",
        "maint_done_interrupt",
        "flush_write_error_completes",
        "flush_time_full_cache",
        "fill_evicts_nothing",
    ],
    "bringup": [
        "ports_open_and_hit_latency",
        "undefined_opcode_logged",
        "reset_in_traffic",
    ],
}

# design faults and features not yet built, each with the case that shows it
EXPECTED_FAILURES = {
    "use_case2_streaming_prefetch": "with the prefetcher on at its reset distance and threshold, memory reads "
    "meet 0.85 lines per cycle, but demand misses and WriteBacks keep about 47 of the 48 trackers of each bank "
    "busy, above the threshold of 36, so the throttle drops every prefetch chosen in the window and none is "
    "issued and used there",
    "registers_first_cycle_after_reset": "this case keeps the register chapter's earlier sentence, that an APB "
    "read of ID whose setup phase falls in the first cycle after rst_ni rises completes without wait states. The "
    "chapter's Transfers section now gives the timing at the pins of alq_top, where the reset synchronizer holds "
    "the control unit two cycles longer, so the read takes two wait states after each of three resets of 8, 5 and "
    "12 cycles, and registers_first_cycle_after_block_reset checks the chapter as it stands",
}

# I/O-coherent port and use case 4
GROUPS["dma"] = {
    "modules": ["tb_top_use_case4", "tb_top_dma"],
    "seed": 17,
}
CASES["dma"] = [
    "use_case4_flag_after_buffer",
    "use_case4_read_modified_lines",
    "io_partial_write_to_modified_line",
    "io_partial_write_poison",
    "dma_random_bursts",
    "dma_random_hot_lines",
    "io_write_one_way_read_error",
    "io_write_passes_way_wait",
    "io_write_over_victim",
    "io_write_then_miss",
    "io_read_poison_and_errors",
    "io_throughput",
    "io_reset_under_traffic",
    "io_throughput_read_miss",
]

# I/O slave order between IDs
GROUPS["io_order"] = {
    "modules": ["tb_top_io_order"],
    "seed": 23,
}
CASES["io_order"] = [
    "io_fast_id_passes_miss",
    "io_fast_id_passes_modified_line",
    "io_random_ids_independent",
]

# hits on victims whose memory write has been sent
GROUPS["victims"] = {
    "modules": ["tb_top_victims"],
    "seed": 25,
}
CASES["victims"] = [
    "victim_hit_after_write_eviction",
    "victim_hit_after_write_back_invalidation",
    "victim_hit_after_write_clean_invalidate",
]

# forwarded atomics against the testbench's own count
GROUPS["atomics"] = {
    "modules": ["tb_top_atomics"],
    "seed": 27,
}
CASES["atomics"] = [
    "atomic_forwards_counted",
]

# a backlog of atomics at one pipe against a single port's fetch-and-adds
GROUPS["atomic_fairness"] = {
    "modules": ["tb_top_atomic_fairness"],
    "seed": 29,
}
CASES["atomic_fairness"] = [
    "atomic_backlog_fairness",
]

# atomics refused for an uncorrectable error, and the flush after them
GROUPS["atomic_refused"] = {
    "modules": ["tb_top_atomic_refused"],
    "seed": 31,
}
CASES["atomic_refused"] = [
    "atomic_refused_state_top",
]

# every source of one pipe backed up, line operations racing requests, atomics behind a held snoop
GROUPS["intake"] = {
    "modules": ["tb_top_intake"],
    "seed": 33,
}
CASES["intake"] = [
    "intake_every_source_one_set",
    "clean_races_every_port",
    "invalidate_races_loads",
    "clean_races_open_ways",
    "invalidate_races_open_ways",
    "atomics_meet_held_snoop",
]

# event counters against the testbench's own count
GROUPS["counters"] = {
    "modules": ["tb_top_counters"],
    "seed": 19,
}
CASES["counters"] = [
    "counters_reset_and_clear",
    "counters_sequential_exact",
    "counters_two_pipes",
    "counters_two_per_cycle",
    "counters_replays_and_victims",
    "counters_lookups_of_writebacks_and_evicts",
    "counters_random_traffic",
    "counters_prefetch",
    "counters_io",
    "counters_snoop_targets",
    "counters_maintenance",
    "counters_replay_behind_line_operation",
    "counters_errors",
]
# use case 5: maintenance and repartitioning under traffic, in two groups that run side by side
GROUPS["use_case5"] = {
    "modules": ["tb_top_use_case5"],
    "seed": 15,
}
GROUPS["use_case5_lines"] = {
    "modules": ["tb_top_use_case5_lines"],
    "seed": 16,
}
CASES["use_case5"] = [
    "flush_under_traffic",
    "flush_after_traffic_empties_cache",
    "flush_miss_behind_victim_write",
    "maintenance_status_and_interrupt",
]
CASES["use_case5_lines"] = [
    "line_operations_under_traffic",
    "line_operation_meets_load",
    "line_operation_meets_writeback",
    "clean_operations_random_traffic",
    "partition_four_ways_under_rewrites",
    "io_class_partition_under_rewrites",
    "set_fill_evicts_nothing",
]

# stride streams of a few ports with the prefetcher off and on
GROUPS["prefetch_gain"] = {
    "modules": ["tb_top_prefetch_gain"],
    "seed": 35,
}
CASES["prefetch_gain"] = [
    "prefetch_gain_stride_one",
    "prefetch_gain_stride_four",
    "prefetch_gain_hits",
]

# mixed random traffic from every port, the I/O slave and the control port at once
GROUPS["stress"] = {
    "modules": ["tb_top_stress"],
    "seed": 21,
}
CASES["stress"] = [
    "stress_mixed",
    "stress_streams",
    "stress_hot_lines",
    "stress_slow_writes",
]

# every register and field of the C header through the control port
GROUPS["registers"] = {
    "modules": ["tb_top_registers"],
    "seed": 35,
}
CASES["registers"] = [
    "registers_first_cycle_after_reset",
    "registers_first_cycle_after_block_reset",
    *[
        f"registers_{case}_after_reset/setup={setup}"
        for case in ("flush", "misaligned_write", "unmapped_write", "read")
        for setup in (1, 2, 3)
    ],
    "registers_reset_values",
    "registers_read_only",
    "registers_read_write",
    "registers_write_one_to_clear",
    "registers_write_clears_counters",
    "registers_address_errors",
    "registers_inject_trigger",
]

# random DMA bursts on hot lines at further seeds
GROUPS["dma_seeds"] = {
    "modules": ["tb_top_dma_seeds"],
    "seed": 502,
}
CASES["dma_seeds"] = [
    "dma_random_hot_lines_seed_503",
    "dma_random_hot_lines_seed_522",
    "dma_random_hot_lines_seed_532",
]

# latency of every error source from its transfer at the pins to the error log
GROUPS["error_latency"] = {
    "modules": ["tb_top_error_latency"],
    "seed": 37,
}
CASES["error_latency"] = [
    "error_log_latency",
]

# srsp messages that no transaction waits for
GROUPS["srsp"] = {
    "modules": ["tb_top_srsp"],
    "seed": 37,
}
CASES["srsp"] = [
    "srsp_idle_ids_reported",
    "srsp_ack_from_other_port",
    "srsp_stray_data_under_traffic",
]

# refused Atomics meeting in the two pipes of a bank, each counted and captured
GROUPS["refusals"] = {
    "modules": ["tb_top_refusals"],
    "seed": 39,
}
CASES["refusals"] = [
    "refused_pairs_same_cycle",
    "refused_burst_all_ports",
]
if PROFILE:
    CASES = {"use_case1_profile": ["use_case1_bandwidth"], "use_case2_profile": ["use_case2_streaming"]}

SESSION = os.environ.get("PYTEST_XDIST_TESTRUNUID") or uuid.uuid4().hex
TOP = Path("build/top")
BUILD_DIRS = {"ports": TOP / "alq_top", "profile": TOP / "alq_top_profile"}

# the whole-bank answer checker of the bank tests is bound in all four banks
TOP_LISTS = ["rtl/bank.f", "rtl/top.f", "dv/tests/bank/proof_checkers.f"]

# -O1 compiles the model about three times faster than the default -Os and runs about as fast
OPT_FAST = "-O1"


def _once(lock_name, marker_dir, action):
    # the first worker of the session runs the action under the lock and the others wait for its outcome
    marker_path = REPO_ROOT / marker_dir
    marker_path.mkdir(parents=True, exist_ok=True)
    marker = marker_path / "session"
    with open(REPO_ROOT / TOP / lock_name, "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not (marker.is_file() and marker.read_text() == SESSION):
            (marker_path / "error").write_text(action())
            marker.write_text(SESSION)
        return (marker_path / "error").read_text()


def _build(kind):
    extra = []
    if kind == "profile":
        visible = REPO_ROOT / BUILD_DIRS[kind] / "probe.vlt"
        visible.parent.mkdir(parents=True, exist_ok=True)
        text = verilator_config()
        if not visible.is_file() or visible.read_text() != text:
            visible.write_text(text)
        extra.append(str(visible))
    try:
        build_sim(
            toplevel="alq_top",
            build_dir=str(BUILD_DIRS[kind]),
            filelists=TOP_LISTS,
            extra_build_args=extra,
            ports_only=True,
            opt_fast=OPT_FAST,
        )
    except Exception as failure:
        return f"build failed: {failure}"
    return ""


def _run_group(group):
    run_dir = TOP / group
    results = REPO_ROOT / run_dir / "results.xml"

    kind = GROUPS[group].get("build", "ports")
    build_dir = BUILD_DIRS[kind]

    def simulate():
        error = _once(f"{kind}.lock", build_dir, lambda: _build(kind))
        if error:
            if results.exists():
                results.unlink()
            return error
        try:
            run_sim(
                toplevel="alq_top",
                test_module=",".join(GROUPS[group]["modules"]),
                build_dir=str(build_dir),
                run_dir=str(run_dir),
                seed=GROUPS[group]["seed"],
                test_dir=GROUPS[group].get("test_dir", "dv/tests/top"),
                build=False,
            )
        except SimFailure as failure:
            return str(failure)
        except Exception as failure:
            if results.exists():
                results.unlink()
            return f"run failed: {failure}"
        return ""

    error = _once(f"{group}.lock", run_dir, simulate)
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
