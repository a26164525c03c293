import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import clock_reset


@cocotb.test()
async def round_robin(dut):
    """The grant moves past the last accepted requester and wraps around."""
    n = int(dut.N.value)
    await clock_reset.start(dut, {"request_i": 0, "accept_i": 0})
    last = n - 1
    waits = [0] * n
    for cycle in range(4000):
        await FallingEdge(dut.clk_i)
        density = 0.9 if (cycle // 500) % 2 else 0.3
        request = sum(1 << i for i in range(n) if random.random() < density)
        accept = random.random() < 0.75
        dut.request_i.value = request
        dut.accept_i.value = accept
        await ReadOnly()
        expected = None
        for step in range(1, n + 1):
            candidate = (last + step) % n
            if request >> candidate & 1:
                expected = candidate
                break
        assert int(dut.grant_o.value) == (0 if expected is None else 1 << expected), f"cycle {cycle}"
        # a requester that keeps asking is passed over at most n - 1 times
        for i in range(n):
            if not request >> i & 1 or i == expected:
                waits[i] = 0
            elif accept:
                waits[i] += 1
                assert waits[i] < n, f"requester {i} passed over {waits[i]} times"
        if expected is not None and accept:
            last = expected
