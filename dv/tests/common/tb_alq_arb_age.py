import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import clock_reset


def one_hot(index, width):
    return 0 if index is None else 1 << index


@cocotb.test()
async def oldest_first(dut):
    """Requests are granted in the order of their age_set pulses, lower index first on a tie."""
    n = int(dut.N.value)
    grants = int(dut.GRANTS.value)
    await clock_reset.start(dut, {"age_set_i": 0, "request_i": 0})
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
