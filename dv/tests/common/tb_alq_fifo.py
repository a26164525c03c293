import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, ReadOnly


async def reset(dut):
    dut.rst_ni.value = 0
    dut.push_valid_i.value = 0
    dut.push_data_i.value = 0
    dut.pop_ready_i.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


@cocotb.test()
async def random_traffic(dut):
    await reset(dut)
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    fall_through = int(dut.FALL_THROUGH.value)
    model = deque()
    popped = 0
    for cycle in range(3000):
        await FallingEdge(dut.clk_i)
        push_rate = 0.8 if (cycle // 300) % 2 else 0.3
        push_valid = random.random() < push_rate
        data = random.getrandbits(width)
        dut.push_valid_i.value = push_valid
        dut.push_data_i.value = data
        dut.pop_ready_i.value = random.random() < 0.5
        await ReadOnly()
        assert int(dut.count_o.value) == len(model)
        assert int(dut.push_ready_o.value) == (len(model) < depth)
        expect_valid = len(model) > 0 or (fall_through and push_valid)
        assert int(dut.pop_valid_o.value) == expect_valid
        push = push_valid and len(model) < depth
        if push:
            model.append(data)
        if expect_valid and int(dut.pop_ready_i.value):
            assert int(dut.pop_data_o.value) == model.popleft()
            popped += 1
    assert popped > 500
