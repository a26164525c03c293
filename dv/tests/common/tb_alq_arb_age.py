import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import clock_reset


IDLE = {"age_set_i": 0, "age_older_i": 0, "age_pending_i": 0, "request_i": 0}


def one_hot(index, width):
    return 0 if index is None else 1 << index


def check_grants(dut, n, grants, expected, cycle):
    value = int(dut.grant_o.value)
    for g in range(grants):
        actual = (value >> (g * n)) & ((1 << n) - 1)
        assert actual == one_hot(expected[g], n), f"cycle {cycle} grant {g} expected {expected}"


@cocotb.test()
async def oldest_first(dut):
    """Requests are granted in the order of their age_set pulses, lower index first on a tie."""
    n = int(dut.N.value)
    grants = int(dut.GRANTS.value)
    await clock_reset.start(dut, IDLE)
    order = list(range(n))
    waiting = set()
    granted = 0
    for cycle in range(4000):
        await FallingEdge(dut.clk_i)
        # a waiting requester leaves once granted; new ones enqueue with an age pulse
        enqueue = [i for i in range(n) if i not in waiting and random.random() < 0.15]
        age_set = sum(1 << i for i in enqueue)
        # a requester may also drop out for a cycle, keeping its age
        request = sum(1 << i for i in waiting if random.random() < 0.85)
        dut.age_set_i.value = age_set
        dut.request_i.value = request
        await ReadOnly()
        requesters = [i for i in order if request >> i & 1]
        expected = [requesters[g] if g < len(requesters) else None for g in range(grants)]
        value = int(dut.grant_o.value)
        for g in range(grants):
            actual = (value >> (g * n)) & ((1 << n) - 1)
            assert actual == one_hot(expected[g], n), f"cycle {cycle} grant {g} order {order}"
        for g in range(grants):
            if expected[g] is not None and random.random() < 0.8:
                waiting.discard(expected[g])
                granted += 1
        order = [i for i in order if i not in enqueue] + sorted(enqueue)
        waiting.update(enqueue)
    assert granted > 1000


@cocotb.test()
async def placed_rows(dut):
    """Rows given at the set pulse: requesters are granted by arrival stamp, lower index on a tie,
    and a requester whose row is still pending comes after every other."""
    n = int(dut.N.value)
    grants = int(dut.GRANTS.value)
    rng = random.Random(n * 7 + grants)
    await clock_reset.start(dut, IDLE)
    stamp = {}
    now = 0
    granted = 0
    pending_grants = 0
    for cycle in range(4000):
        await FallingEdge(dut.clk_i)
        now += rng.choice((0, 1, 1, 2))
        # a new requester may have arrived earlier than some already waiting;
        # quiet phases let a requester win in its first cycle
        rate = 0.2 if (cycle // 100) % 2 else 0.6 / n
        enqueue = [i for i in range(n) if i not in stamp and rng.random() < rate]
        for i in enqueue:
            stamp[i] = now - rng.randrange(6)
        key = {i: (stamp[i], i) for i in stamp}
        older = 0
        for i in range(n):
            for j in range(n):
                if i in enqueue and j != i:
                    bit = j not in key or key[i] < key[j]
                else:
                    # rows of requesters not being set must be ignored
                    bit = rng.random() < 0.5
                older |= int(bit) << (i * n + j)
        request = sum(1 << i for i in stamp if i in enqueue or rng.random() < 0.85)
        dut.age_set_i.value = sum(1 << i for i in enqueue)
        dut.age_older_i.value = older
        dut.age_pending_i.value = sum(1 << i for i in enqueue)
        dut.request_i.value = request
        await ReadOnly()
        requesters = sorted((i for i in range(n) if request >> i & 1),
                            key=lambda i: (i in enqueue, 0 if i in enqueue else key[i], i))
        expected = [requesters[g] if g < len(requesters) else None for g in range(grants)]
        check_grants(dut, n, grants, expected, cycle)
        for g in range(grants):
            if expected[g] is not None and rng.random() < 0.7:
                pending_grants += expected[g] in enqueue
                del stamp[expected[g]]
                granted += 1
    assert granted > 1000
    assert pending_grants > 20, "few grants in a requester's first cycle"
