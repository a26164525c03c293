import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import clock_reset

READ_LATENCY = 3


@cocotb.test()
async def sram_random_access(dut):
    """Single-port wrapper against a dictionary, with read data checked three cycles after the request."""
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    await clock_reset.start(dut, {"req_i": 0, "write_i": 0, "addr_i": 0, "wdata_i": 0})
    # a small address window makes read-after-write hits frequent
    window = random.sample(range(depth), min(depth, 24)) + [0, depth - 1]
    memory = {}
    pending = deque([None] * READ_LATENCY)
    reads = 0
    for cycle in range(4000):
        await FallingEdge(dut.clk_i)
        request = random.random() < 0.7
        write = random.random() < 0.5 or cycle < 40
        addr = random.choice(window)
        data = random.getrandbits(width)
        dut.req_i.value = request
        dut.write_i.value = write
        dut.addr_i.value = addr
        dut.wdata_i.value = data
        await ReadOnly()
        expected = pending.popleft()
        assert int(dut.rvalid_o.value) == (expected is not None), f"cycle {cycle}"
        if expected is not None and expected[1] is not None:
            assert int(dut.rdata_o.value) == expected[1], f"cycle {cycle} address {expected[0]}"
            reads += 1
        if request and write:
            memory[addr] = data
            pending.append(None)
        elif request:
            pending.append((addr, memory.get(addr)))
        else:
            pending.append(None)
    assert reads > 1000
