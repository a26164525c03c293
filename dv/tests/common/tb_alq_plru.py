import random

import cocotb
from cocotb.triggers import Timer


def reference_victim(ways, state, valid, mask):
    """Returns (way or None): lowest invalid allowed way, else the tree walk kept inside the mask."""
    if mask == 0:
        return None
    free = ~valid & mask & ((1 << ways) - 1)
    if free:
        return (free & -free).bit_length() - 1
    low, high, node = 0, ways, 0
    while high - low > 1:
        middle = (low + high) // 2
        left_allowed = (mask >> low) & ((1 << (middle - low)) - 1) != 0
        right_allowed = (mask >> middle) & ((1 << (high - middle)) - 1) != 0
        go_right = right_allowed if state >> node & 1 else not left_allowed
        if go_right:
            low, node = middle, 2 * node + 2
        else:
            high, node = middle, 2 * node + 1
    return low


def reference_touch(ways, state, way):
    low, high, node = 0, ways, 0
    while high - low > 1:
        middle = (low + high) // 2
        if way < middle:
            state |= 1 << node
            high, node = middle, 2 * node + 1
        else:
            state &= ~(1 << node)
            low, node = middle, 2 * node + 2
    return state


@cocotb.test()
async def victim_and_touch(dut):
    """Random states, valid vectors and masks against the reference walk, and touches against the reference update."""
    ways = int(dut.WAYS.value)
    full = (1 << ways) - 1
    masks = [0, full, 1, 1 << (ways - 1)]
    for case in range(6000):
        state = random.getrandbits(ways - 1)
        valid = full if random.random() < 0.6 else random.getrandbits(ways)
        mask = masks[case] if case < len(masks) else random.getrandbits(ways)
        if random.random() < 0.3:
            mask &= random.getrandbits(ways)
        touch = random.randrange(ways)
        dut.state_i.value = state
        dut.valid_i.value = valid
        dut.mask_i.value = mask
        dut.touch_way_i.value = touch
        await Timer(1, unit="ns")
        expected = reference_victim(ways, state, valid, mask)
        label = f"state {state:#x} valid {valid:#x} mask {mask:#x}"
        assert int(dut.none_o.value) == (expected is None), label
        if expected is None:
            assert int(dut.victim_o.value) == 0, label
        else:
            assert int(dut.victim_o.value) == 1 << expected, label
            assert int(dut.victim_way_o.value) == expected, label
        assert int(dut.state_o.value) == reference_touch(ways, state, touch), f"touch {touch} {label}"


@cocotb.test()
async def touched_way_is_not_next(dut):
    """After touching every allowed way in turn, the walk never picks the way touched last."""
    ways = int(dut.WAYS.value)
    full = (1 << ways) - 1
    state = 0
    for _ in range(500):
        mask = random.getrandbits(ways) | 1 << random.randrange(ways)
        allowed = [w for w in range(ways) if mask >> w & 1]
        for way in random.sample(allowed, len(allowed)):
            dut.touch_way_i.value = way
            dut.state_i.value = state
            await Timer(1, unit="ns")
            state = int(dut.state_o.value)
        dut.state_i.value = state
        dut.valid_i.value = full
        dut.mask_i.value = mask
        await Timer(1, unit="ns")
        if len(allowed) > 1:
            assert int(dut.victim_way_o.value) != way
        assert int(dut.victim_o.value) & mask
