import os

import cocotb

from tb.l1_model import Fence, Load, Store
from tb.protocol import LINE_BYTES, NUM_PORTS
from tb.traffic import (
    LockLog,
    array_lock,
    fetch_add_counter,
    lr_sc_lock,
    sense_reversing_barrier,
    test_and_set_lock,
    test_and_test_and_set_lock,
    ticket_lock,
)
from top_common import finish, start_env

ACQUISITIONS = 8
LIMIT = 400_000

# lock words, counters and array slots each on their own line, spread over the banks
LOCK = 0x9_0000
NEXT = 0x9_0040
COUNTER = 0x9_0080
SLOTS = 0x9_1000
BARRIER_COUNT = 0x9_2000
BARRIER_SENSE = 0x9_2040
BARRIER_WORK = 0x9_2080

# a port that holds a ticket waits for at most one acquisition by each other port
FAIR_HANDOVERS = NUM_PORTS - 1


async def clear(env, *addrs):
    for addr in addrs:
        await env.execute(0, Store(addr, 0))
    await env.execute(0, Fence())
    await env.wait_idle()


def programs(kind, log):
    made = []
    for port in range(NUM_PORTS):
        if kind == "test_and_set":
            made.append(test_and_set_lock(LOCK, COUNTER, ACQUISITIONS, seed=port, port=port, log=log))
        elif kind == "test_and_test_and_set":
            made.append(test_and_test_and_set_lock(LOCK, COUNTER, ACQUISITIONS, port=port, log=log))
        elif kind == "lr_sc":
            made.append(lr_sc_lock(LOCK, COUNTER, ACQUISITIONS, port=port, log=log))
        elif kind == "ticket":
            made.append(ticket_lock(NEXT, LOCK, COUNTER, ACQUISITIONS, port=port, log=log))
        else:
            made.append(array_lock(NEXT, SLOTS, NUM_PORTS, COUNTER, ACQUISITIONS, port=port, log=log))
    return made


def report(env, line):
    # the run folder keeps the figures, because the simulator's output is seen only when a test fails
    line = f"figure: use case 3, {line} [make test]"
    env.dut._log.info(line)
    with open("use_case3_figures.txt", "a") as figures:
        figures.write(line + "\n")


def report_waits(env, name, log):
    waits = log.longest_wait()
    listed = ", ".join(f"{port}: {waits[port]}" for port in sorted(waits))
    report(env, f"{name}, longest lock wait {max(waits.values())} cycles, most acquisitions by other ports "
                f"while waiting {max(log.overtaken().values())}, after taking a place "
                f"{max(log.handovers().values())} (longest wait per port: {listed})")


async def lock_test(dut, kind, seed):
    env = await start_env(dut, seed=seed)
    await clear(env, LOCK, NEXT, COUNTER)
    if kind == "array":
        await clear(env, *(SLOTS + index * LINE_BYTES for index in range(1, NUM_PORTS)))
        await env.execute(0, Store(SLOTS, 1))
        await env.execute(0, Fence())
    log = LockLog(kind)
    for l1, program in zip(env.l1s, programs(kind, log)):
        l1.run(program)
    await finish(env, limit=LIMIT)

    # exact counter, every port its share, one holder at a time
    seen = await env.execute(0, Load(COUNTER))
    assert seen.result == NUM_PORTS * ACQUISITIONS, f"{kind}: counter {seen.result}"
    shares = log.shares()
    assert shares == {port: ACQUISITIONS for port in range(NUM_PORTS)}, f"{kind}: acquisitions {shares}"
    assert not log.overlaps(), f"{kind}: critical sections overlap: {log.overlaps()[:3]}"

    report_waits(env, kind.replace("_", " "), log)
    if kind in ("ticket", "array"):
        worst = max(log.handovers().values())
        assert worst <= FAIR_HANDOVERS, f"{kind}: a port waited for {worst} acquisitions by other ports"
    await finish(env)


@cocotb.test()
async def use_case3_test_and_set(dut):
    if os.path.exists("use_case3_figures.txt"):
        os.remove("use_case3_figures.txt")
    await lock_test(dut, "test_and_set", 31)


@cocotb.test()
async def use_case3_test_and_test_and_set(dut):
    await lock_test(dut, "test_and_test_and_set", 32)


@cocotb.test()
async def use_case3_lr_sc_lock(dut):
    await lock_test(dut, "lr_sc", 33)


@cocotb.test()
async def use_case3_ticket_lock(dut):
    await lock_test(dut, "ticket", 34)


@cocotb.test()
async def use_case3_array_lock(dut):
    await lock_test(dut, "array", 35)


@cocotb.test()
async def use_case3_fetch_add(dut):
    env = await start_env(dut, seed=36)
    await clear(env, COUNTER)
    for l1 in env.l1s:
        l1.run(fetch_add_counter(COUNTER, 3 * ACQUISITIONS))
    await finish(env, limit=LIMIT)
    seen = await env.execute(0, Load(COUNTER))
    assert seen.result == NUM_PORTS * 3 * ACQUISITIONS, f"fetch-and-add counter {seen.result}"
    assert env.reference.atomics_done >= NUM_PORTS * 3 * ACQUISITIONS
    await finish(env)


@cocotb.test()
async def use_case3_barrier(dut):
    env = await start_env(dut, seed=37)
    rounds = ACQUISITIONS
    await clear(env, BARRIER_COUNT, BARRIER_SENSE, BARRIER_WORK)
    log = []
    for port, l1 in enumerate(env.l1s):
        l1.run(sense_reversing_barrier(BARRIER_COUNT, BARRIER_SENSE, NUM_PORTS, rounds, BARRIER_WORK, port, log=log))
    await finish(env, limit=LIMIT)

    # every port passed every round, and the barrier is left ready for the next one
    passed = {(port, round_index) for port, round_index, _, _ in log}
    assert passed == {(port, index) for port in range(NUM_PORTS) for index in range(rounds)}, "a port missed a round"
    count = await env.execute(0, Load(BARRIER_COUNT))
    sense = await env.execute(0, Load(BARRIER_SENSE))
    left = (count.result, sense.result)
    assert left == (0, rounds % 2), f"barrier left at count {left[0]}, sense {left[1]}"
    waits = {}
    for port, _, arrived, left in log:
        waits[port] = max(waits.get(port, 0), left - arrived)
    report(env, f"sense-reversing barrier, longest wait {max(waits.values())} cycles")
    await finish(env)
