import cocotb
from cocotb.triggers import Timer

from tb_bank_smoke import OP_READ_SHARED, OP_READ_UNIQUE, OP_WRITE_BACK, BankBench, line_of


def set_line(set_index, tag):
    return line_of((tag << 9) | set_index, 0)


async def make_dirty(bench, port, line):
    """Leave the line modified in the L2 and in no L1."""
    bench.issue(port, line, OP_READ_UNIQUE)
    await bench.drain()
    bench.issue(port, line, "write")
    bench.issue(port, line, OP_WRITE_BACK)
    await bench.drain()


async def evict(bench, port, set_index, first_tag, ways):
    lines = [set_line(set_index, tag) for tag in range(first_tag, first_tag + ways)]
    for line in lines:
        bench.issue(port, line, OP_READ_SHARED)
        await bench.drain()
    return lines


async def hold_writes(bench, hold):
    # leave the read-only phase of the last step without spending a clock
    await Timer(1, unit="ps")
    bench.dut.mem_bank_wr_ready_i.value = int(not hold)


@cocotb.test()
async def refill_while_write_held(dut):
    """A miss on a line still held only in the victim buffer is served from it, not from memory."""
    bench = BankBench(dut, seed=41, lines=[])
    await bench.start()
    ways = int(dut.Ways.value)
    set_index = 3
    line = set_line(set_index, 1)
    await make_dirty(bench, 0, line)

    await hold_writes(bench, True)
    await evict(bench, 1, set_index, 2, ways)
    reads = bench.memory.read_count[line]

    # memory has the old value and its write is held, so only a refill can answer
    bench.issue(2, line, OP_READ_SHARED)
    await bench.drain(limit=600)
    assert bench.l1s[2].holds(line) == "E"
    assert bench.memory.read_count[line] == reads, "the miss read memory"
    assert bench.counts["victim_hit"] == 1, bench.counts

    # evicted dirty again, the line sits in a drain-only entry and a newer one that refills
    bench.issue(2, line, "write")
    bench.issue(2, line, OP_WRITE_BACK)
    await bench.drain(limit=600)
    await evict(bench, 1, set_index, 20, ways)
    bench.issue(3, line, OP_READ_SHARED)
    await bench.drain(limit=600)
    assert bench.l1s[3].holds(line) == "E"
    assert bench.memory.read_count[line] == reads, "the second miss read memory"
    assert bench.counts["victim_hit"] == 2, bench.counts

    # both entries drain in order, and memory ends with the newest data
    bench.issue(3, line, "write")
    bench.issue(3, line, OP_WRITE_BACK)
    await bench.drain(limit=600)
    await hold_writes(bench, False)
    await evict(bench, 1, set_index, 40, ways)
    await bench.drain()
    for _ in range(100):
        await bench.step()
    bench.issue(0, line, OP_READ_SHARED)
    await bench.drain()
    assert bench.l1s[0].holds(line) == "E"
    assert bench.memory.read_count[line] == reads + 1
    assert not bench.protocol_errors(), bench.protocol_errors()


@cocotb.test()
async def miss_behind_drain_only_entry(dut):
    """A miss on a line whose entry has already refilled waits for the entry and then reads memory."""
    bench = BankBench(dut, seed=42, lines=[])
    await bench.start()
    ways = int(dut.Ways.value)
    set_index = 5
    line = set_line(set_index, 1)
    await make_dirty(bench, 0, line)

    await hold_writes(bench, True)
    await evict(bench, 1, set_index, 2, ways)
    bench.issue(2, line, OP_READ_SHARED)
    await bench.drain(limit=600)
    assert bench.counts["victim_hit"] == 1, bench.counts

    # evict the refilled clean copy, then miss on it while the first entry still drains
    await evict(bench, 1, set_index, 30, ways)
    reads = bench.memory.read_count[line]
    bench.issue(3, line, OP_READ_SHARED)
    for _ in range(200):
        await bench.step()
    assert bench.l1s[3].holds(line) == "I", "granted while the older write was still held"
    assert bench.memory.read_count[line] == reads, "memory read ahead of the older write"
    await hold_writes(bench, False)
    await bench.drain()
    assert bench.l1s[3].holds(line) == "E"
    assert bench.counts["victim_hit"] == 1, bench.counts
    assert not bench.protocol_errors(), bench.protocol_errors()
