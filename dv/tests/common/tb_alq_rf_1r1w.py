import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import clock_reset

READ_LATENCY = 3


def row_mask(width):
    return (1 << width) - 1


@cocotb.test()
async def rf_random_access(dut):
    """One-read one-write wrapper with a bit mask: a read meeting a write of its row gets the old row."""
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    masked = int(dut.WRITE_MASK.value)
    idle = {"read_i": 0, "raddr_i": 0, "write_i": 0, "waddr_i": 0, "wdata_i": 0, "wmask_i": 0}
    await clock_reset.start(dut, idle)
    window = random.sample(range(depth), min(depth, 12)) + [0, depth - 1]
    memory = {}
    pending = deque([None] * READ_LATENCY)
    reads = 0
    collisions = 0
    for cycle in range(4000):
        await FallingEdge(dut.clk_i)
        read = random.random() < 0.6
        write = random.random() < 0.6
        raddr = random.choice(window)
        waddr = raddr if random.random() < 0.3 else random.choice(window)
        wdata = random.getrandbits(width)
        wmask = random.getrandbits(width) if masked else 0
        # unknown rows are written whole so that the model stays exact
        if masked and waddr not in memory:
            wmask = row_mask(width)
        dut.read_i.value = read
        dut.raddr_i.value = raddr
        dut.write_i.value = write
        dut.waddr_i.value = waddr
        dut.wdata_i.value = wdata
        dut.wmask_i.value = wmask
        await ReadOnly()
        expected = pending.popleft()
        assert int(dut.rvalid_o.value) == (expected is not None), f"cycle {cycle}"
        if expected is not None and expected[1] is not None:
            assert int(dut.rdata_o.value) == expected[1], f"cycle {cycle} row {expected[0]}"
            reads += 1
        # the read sees the array as it was before this cycle's write
        pending.append((raddr, memory.get(raddr)) if read else None)
        if read and write and raddr == waddr and raddr in memory:
            collisions += 1
        if write:
            enable = wmask if masked else row_mask(width)
            old = memory.get(waddr, 0)
            memory[waddr] = (old & ~enable) | (wdata & enable)
    assert reads > 1000
    assert collisions > 50
