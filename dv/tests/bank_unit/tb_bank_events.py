import cocotb

from tb_bank_smoke import OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE, BankBench, line_of


class LookupModel:
    """Each demand request is looked up once, and hits when the bank already holds its line."""

    def __init__(self):
        self.held = set()
        self.counts = dict(lookup=0, hit=0, miss=0)

    def demand(self, line):
        self.counts["lookup"] += 1
        self.counts["hit" if line in self.held else "miss"] += 1
        self.held.add(line)


@cocotb.test()
async def lookup_counts(dut):
    """Lookup, hit and miss events over hits with and without snoops, with dirty owners."""
    bench = BankBench(dut, seed=21, lines=[])
    await bench.start()
    assert bench.ports >= 4, "needs four ports"
    model = LookupModel()
    first = line_of(0x5A3, 0)
    second = line_of(0x6B1, 0)

    # port, line, request, then the states expected at every port for that line
    steps = [
        (0, first, OP_READ_SHARED, "EIII"),
        (1, first, OP_READ_SHARED, "SSII"),
        (2, first, OP_READ_SHARED, "SSSI"),
        (0, first, OP_UPGRADE, "MIII"),
        (3, first, OP_READ_UNIQUE, "IIIM"),
        (1, first, OP_READ_SHARED, "ISIS"),
        (2, first, OP_READ_UNIQUE, "IIMI"),
        (3, second, OP_READ_UNIQUE, "IIIM"),
        (0, second, OP_READ_SHARED, "SIIS"),
    ]
    for port, line, kind, states in steps:
        # dirty the owner copy so that its snoop returns new data
        for l1 in bench.l1s:
            if l1.holds(line) in ("E", "M"):
                bench.issue(l1.port, line, "write")
        bench.issue(port, line, kind)
        model.demand(line)
        await bench.drain()
        for _ in range(8):
            await bench.step()
        seen = "".join(l1.holds(line) for l1 in bench.l1s[:4])
        assert seen == states, f"port {port} request {kind}: states {seen}, expected {states}"

    assert not bench.protocol_errors(), bench.protocol_errors()
    seen = {name: bench.counts[name] for name in model.counts}
    dut._log.info("events %s, expected %s", seen, model.counts)
    assert seen == model.counts
