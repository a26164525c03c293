import cocotb

from tb.bank_pkg import PKG
from tb_bank_smoke import OP_READ_SHARED, BankBench, line_of

CAUSES = ("set_alloc", "no_tracker", "no_victim", "ways_busy", "subbank_full", "victim_drain", "behind_maint")
NO_TRACKER = CAUSES.index("no_tracker")


def replay_bits(dut, pipe):
    replay = PKG.bank_events_t.unpack(int(dut.bank_ctrl_events_o.value)).replay
    return (replay >> (len(CAUSES) * pipe)) & ((1 << len(CAUSES)) - 1)


@cocotb.test()
async def replays_in_both_pipes(dut):
    """Requests reach P3 of both pipes in one cycle while every tracker is busy, and each replays once."""
    bench = BankBench(dut, seed=31, lines=[], latency=(400, 400))
    await bench.start()
    trackers = int(dut.Trackers.value)
    assert bench.ports >= 4, "needs four ports"

    # lines in distinct sets, pipe from line bit 2
    lines = [line_of(0x100 + index, 0) for index in range(2 * trackers + 8)]
    even = [line for line in lines if not (line >> 2) & 1]
    odd = [line for line in lines if (line >> 2) & 1]

    # hold every tracker on a miss that memory answers late
    for index in range(trackers):
        line = (even if index % 2 else odd).pop()
        assert bench.issue(index % bench.ports, line, OP_READ_SHARED)
    for _ in range(30):
        await bench.step()
    assert len(bench.memory.reads) == trackers, "trackers not all busy"

    # pairs of requests, one per pipe, in the same cycle
    before = {cause: bench.counts[cause] for cause in CAUSES}
    pairs = 3
    expected = [0, 0]
    both = 0
    per_pipe = [0, 0]
    for _ in range(pairs):
        assert bench.issue(2, even.pop(), OP_READ_SHARED)
        assert bench.issue(3, odd.pop(), OP_READ_SHARED)
        expected[0] += 1
        expected[1] += 1
        for _ in range(12):
            await bench.step()
            bits = [replay_bits(dut, pipe) for pipe in range(2)]
            for pipe in range(2):
                per_pipe[pipe] += bin(bits[pipe]).count("1")
            if bits[0] and bits[1]:
                both += 1
    assert bench.cycle < 400, "memory answered before the count was taken"

    # every request issued while the trackers were busy replays exactly once
    dut._log.info("replays per pipe %s, expected %s, cycles with both %d", per_pipe, expected, both)
    assert both >= 1, "no cycle with replays in both pipes"
    assert per_pipe == expected
    counted = {cause: bench.counts[cause] - before[cause] for cause in CAUSES}
    assert counted == {cause: sum(expected) if cause == "no_tracker" else 0 for cause in CAUSES}, counted

    await bench.drain()
    assert not bench.protocol_errors(), bench.protocol_errors()
    assert bench.counts["no_tracker"] >= sum(expected)
