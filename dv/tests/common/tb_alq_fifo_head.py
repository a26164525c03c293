import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import clock_reset

CYCLES = 4000
RESET_AT = (1700, 2900)


class HeadFifoModel:
    """Words in push order. The oldest is shown from the cycle after its push."""

    def __init__(self, depth):
        self.depth = depth
        self.words = deque()

    def room(self):
        return len(self.words) < self.depth


@cocotb.test()
async def refill_order(dut):
    """Random push and pop against a queue model, with the head refill cases counted and two resets."""
    await clock_reset.start(dut, {"push_valid_i": 0, "push_data_i": 0, "pop_ready_i": 0})
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    model = HeadFifoModel(depth)
    seen = dict.fromkeys(
        ["full", "push_while_full", "refill_from_push", "refill_from_tail", "tail_push_with_pop",
         "drained", "push_after_reset"], 0)
    reset_ended = None

    for cycle in range(CYCLES):
        await FallingEdge(dut.clk_i)
        in_reset = any(start <= cycle < start + 3 for start in RESET_AT)
        dut.rst_ni.value = int(not in_reset)

        # phases that fill the fifo, drain it and hover around one word
        phase = (cycle // 250) % 3
        push_rate, pop_rate = [(0.9, 0.3), (0.2, 0.9), (0.6, 0.6)][phase]
        push_valid = random.random() < push_rate
        pop_ready = random.random() < pop_rate
        if reset_ended == cycle:
            push_valid = True
        data = random.getrandbits(width)
        dut.push_valid_i.value = int(push_valid)
        dut.push_data_i.value = data
        dut.pop_ready_i.value = int(pop_ready)
        await ReadOnly()

        if in_reset:
            model.words.clear()
            reset_ended = cycle + 1
            assert int(dut.count_o.value) == 0, f"cycle {cycle}: count {int(dut.count_o.value)} in reset"
            assert not int(dut.pop_valid_o.value), f"cycle {cycle}: head shown in reset"
            continue

        held = len(model.words)
        assert int(dut.count_o.value) == held, f"cycle {cycle}: count {int(dut.count_o.value)}, model {held}"
        assert int(dut.push_ready_o.value) == int(model.room()), (
            f"cycle {cycle}: ready {int(dut.push_ready_o.value)} with {held} of {depth} words")
        assert int(dut.pop_valid_o.value) == int(held > 0), f"cycle {cycle}: head valid with {held} words"

        push = push_valid and model.room()
        pop = held > 0 and pop_ready
        if pop:
            word = model.words.popleft()
            assert int(dut.pop_data_o.value) == word, (
                f"cycle {cycle}: popped {int(dut.pop_data_o.value):#x}, model {word:#x}")
        if push:
            model.words.append(data)

        # the cases of the head refill
        if held == depth:
            seen["full"] += 1
            seen["push_while_full"] += push_valid
        if push and (held == 0 or (pop and held == 1)):
            seen["refill_from_push"] += 1
        if pop and held >= 2:
            seen["refill_from_tail"] += 1
            seen["tail_push_with_pop"] += push
        if pop and held == 1 and not push:
            seen["drained"] += 1
        if reset_ended == cycle and push:
            seen["push_after_reset"] += 1

    dut._log.info("head fifo cases %s", seen)
    least = {"full": 50, "push_while_full": 20, "refill_from_push": 50, "refill_from_tail": 100,
             "tail_push_with_pop": 30, "drained": 20, "push_after_reset": 2}
    # a pop from a full fifo of two takes no push, so the tail is pushed and popped at once only from three on
    if depth < 3:
        del least["tail_push_with_pop"]
    for case, minimum in least.items():
        assert seen[case] >= minimum, f"{case}: {seen[case]} seen, at least {minimum} expected"
