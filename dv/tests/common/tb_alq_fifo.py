import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import clock_reset

RESET_CYCLE = 1500


@cocotb.test()
async def random_traffic(dut):
    """Random push and pop with backpressure against a queue model, and a reset in mid-traffic."""
    await clock_reset.start(dut, {"push_valid_i": 0, "push_data_i": 0, "pop_ready_i": 0})
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    fall_through = int(dut.FALL_THROUGH.value)
    model = deque()
    popped = 0
    for cycle in range(3000):
        await FallingEdge(dut.clk_i)
        # reset for two cycles while the inputs keep moving
        in_reset = RESET_CYCLE <= cycle < RESET_CYCLE + 2
        dut.rst_ni.value = not in_reset
        push_rate = 0.8 if (cycle // 300) % 2 else 0.3
        push_valid = random.random() < push_rate
        data = random.getrandbits(width)
        dut.push_valid_i.value = push_valid
        dut.push_data_i.value = data
        dut.pop_ready_i.value = random.random() < 0.5
        await ReadOnly()
        if in_reset:
            model.clear()
            assert int(dut.count_o.value) == 0
            assert int(dut.pop_valid_o.value) == (fall_through and push_valid)
            continue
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
