import cocotb

from tb.plru import TreePlru
from tb_bank_smoke import OP_READ_SHARED, BankBench, line_of


class PlruSet(TreePlru):
    """Tree pseudo-LRU of one set, with invalid ways taken first, lowest index first."""

    def __init__(self, ways):
        super().__init__(ways)
        self.lines = [None] * ways

    def victim(self, allowed):
        free = [way for way in range(self.ways) if self.lines[way] is None and way in allowed]
        return free[0] if free else self.walk(allowed)

    def hit(self, line):
        self.touch(self.lines.index(line))

    def miss(self, line, allowed=None):
        way = self.victim(range(self.ways) if allowed is None else allowed)
        evicted = self.lines[way]
        self.lines[way] = line
        self.touch(way)
        return evicted


def set_line(set_index, tag):
    return line_of((tag << 9) | set_index, 0)


def held_lines(bench, lines):
    return {line for line in lines if any(l1.holds(line) != "I" for l1 in bench.l1s)}


async def read(bench, port, line):
    assert bench.issue(port, line, OP_READ_SHARED)
    await bench.drain()


@cocotb.test()
async def victim_order(dut):
    """Misses and hits on one set, one at a time, against a tree pseudo-LRU model."""
    bench = BankBench(dut, seed=31, lines=[])
    await bench.start()
    ways = int(dut.Ways.value)
    model = PlruSet(ways)
    set_index = 6
    tags = iter(range(1, 10000))
    resident = []

    async def miss(port):
        line = set_line(set_index, next(tags))
        before = held_lines(bench, resident)
        expected = model.miss(line)
        await read(bench, port, line)
        resident.append(line)
        gone = before - held_lines(bench, resident)
        if expected is None:
            assert not gone, f"a fill into an invalid way evicted {sorted(gone)}"
        else:
            assert gone == {expected}, (
                f"miss {line:#x} evicted {[hex(g) for g in gone]}, model chose {expected:#x}")
            resident.remove(expected)

    async def hit(line):
        ports = [l1.port for l1 in bench.l1s if l1.holds(line) == "I"]
        if not ports:
            return
        model.hit(line)
        await read(bench, bench.rng.choice(ports), line)

    for _ in range(ways):
        await miss(0)

    # the case of a line touched just before a long run of misses
    await hit(resident[0])
    for _ in range(4 * ways):
        await miss(bench.rng.randrange(bench.ports))

    for _ in range(120):
        if bench.rng.random() < 0.4:
            await hit(bench.rng.choice(resident))
        else:
            await miss(bench.rng.randrange(bench.ports))
    assert not bench.protocol_errors(), bench.protocol_errors()


@cocotb.test()
async def touched_line_leaves_under_burst(dut):
    """A line touched before a burst of misses to its set, all in flight at once, is evicted."""
    bench = BankBench(dut, seed=32, lines=[])
    await bench.start()
    ways = int(dut.Ways.value)
    set_index = 5
    first = [set_line(set_index, tag) for tag in range(1, ways + 1)]
    for line in first:
        await read(bench, 0, line)
    touched = first[-1]
    await read(bench, 1, touched)

    burst = [set_line(set_index, tag) for tag in range(100, 100 + 4 * ways)]
    for index, line in enumerate(burst):
        assert bench.issue(index % bench.ports, line, OP_READ_SHARED)
    await bench.drain(limit=20000)
    assert touched not in held_lines(bench, first), "the touched line survived the burst"
    assert len(held_lines(bench, first + burst)) == ways
    assert not bench.protocol_errors(), bench.protocol_errors()
