import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import clock_reset


@cocotb.test()
async def sender_counts_credits(dut):
    """The sender's count starts empty, rises with each return and falls with each send."""
    max_credits = int(dut.MAX_CREDITS.value)
    await clock_reset.start(dut, {"credit_return_i": 0, "send_i": 0})
    count = 0
    sends = 0
    for cycle in range(3000):
        await FallingEdge(dut.clk_i)
        send = count > 0 and random.random() < 0.6
        credit_return = (count - send) < max_credits and random.random() < 0.5
        dut.send_i.value = send
        dut.credit_return_i.value = credit_return
        await ReadOnly()
        assert int(dut.count_o.value) == count, f"cycle {cycle}"
        assert int(dut.credit_available_o.value) == (count > 0)
        count += credit_return - send
        sends += send
    assert sends > 500


@cocotb.test()
async def receiver_returns_credits(dut):
    """Initial credits leave one a cycle after start, then one per freed entry, queued when they bunch up."""
    credits = int(dut.CREDITS.value)
    free_ports = int(dut.FREE_PORTS.value)
    await clock_reset.start(dut, {"start_i": 0, "free_i": 0})

    # sender side: credits it holds and buffer entries in use at the receiver
    held = 0
    occupied = 0
    pending = credits
    started = False
    returned = 0
    for cycle in range(4000):
        await FallingEdge(dut.clk_i)
        start = cycle >= 6 and random.random() < 0.3
        freed = 0
        free_bits = 0
        for port in range(free_ports):
            if occupied - freed > 0 and random.random() < 0.5:
                free_bits |= 1 << port
                freed += 1
        dut.start_i.value = start
        dut.free_i.value = free_bits
        await ReadOnly()
        expect_return = started and pending > 0
        assert int(dut.credit_return_o.value) == expect_return, f"cycle {cycle}"
        assert int(dut.pending_o.value) == pending, f"cycle {cycle}"
        started = started or start
        pending += freed - expect_return
        held += expect_return
        occupied -= freed
        returned += expect_return
        if held and random.random() < 0.7:
            held -= 1
            occupied += 1
        assert held + occupied + pending == credits
    assert returned > 1000
