import random

import cocotb
from cocotb.triggers import ClockCycles

from tb.bank_adapter import BankAdapter
from tb.bank_coverage import BankCoverage, export
from tb.l1_model import Fence, L1Config, L1Model, Load, Store
from tb.protocol import LINE_BYTES
from tb.reference import ReferenceModel
from tb.traffic import ValueSource


def pick_lines(adapter, rng, sets_used, per_set):
    sets = rng.sample(range(adapter.sets), sets_used)
    tags = rng.sample(range(1, 4096), sets_used * per_set)
    return [adapter.line_at(set_index, tags.pop()) for set_index in sets for _ in range(per_set)]


def traffic(port, lines, hot, operations, rng, read_fraction=0.8, idle=0.2):
    values = ValueSource(port)
    for _ in range(operations):
        if rng.random() < idle:
            yield None
            continue
        line = rng.choice(hot if rng.random() < 0.5 else lines)
        addr = line * LINE_BYTES + rng.randrange(8) * 8
        if rng.random() < read_fraction:
            yield Load(addr)
        else:
            yield Store(addr, values.next())
    yield Fence()


def read_back(lines):
    for line in lines:
        yield Load(line * LINE_BYTES, wait=True)
    yield Fence()


async def stall_windows(adapter, rng, period=150, longest=120):
    """Hold one interface at a time for a while, so that messages cross inside the bank."""
    gates = ([adapter.rsp_ready, adapter.mem_rd_ready, adapter.mem_wr_ready, adapter.mem_wdat_ready]
             + adapter.dat_ready + adapter.snp_ready + adapter.srsp_valid + adapter.request_gate)
    while True:
        await ClockCycles(adapter.dut.clk_i, rng.randint(period // 2, period))
        gate = rng.choice(gates)
        gate.hold = True
        await ClockCycles(adapter.dut.clk_i, rng.randint(10, longest))
        gate.hold = False


async def run_programs(adapter, l1s, programs, limit, what):
    for l1, program in zip(l1s, programs):
        l1.run(program)
    for _ in range(limit // 100):
        await ClockCycles(adapter.dut.clk_i, 100)
        if all(l1.program is None and not l1.incoming_ops and l1.idle() for l1 in l1s) and adapter.quiet():
            return
    busy = [l1.name for l1 in l1s if l1.program is not None or not l1.idle()]
    raise AssertionError(f"{what} did not finish within {limit} cycles, busy: {busy}")


def small_l1(rng):
    return L1Config(sets=2, ways=2, misses=4, writebacks=rng.choice([1, 2]), rsp_credits=rng.randint(1, 15),
                    dat_credits=rng.randint(2, 15), snp_credits=rng.randint(1, 15), credit_delay=4, evict_rate=0.02)


class RandomBench:
    """The bank adapter with stalls, small L1 models on every port and the reference model."""

    def __init__(self, dut, rng, seed, ready_rate=0.8, coverage=False):
        self.seed = seed
        self.adapter = BankAdapter(dut, seed=seed, ready_rate=ready_rate, snoop_ready_rate=0.6, srsp_rate=0.7,
                                   request_rate=0.8, egress_delay=(0, 6), read_latency=(8, 80),
                                   write_latency=(4, 40))
        self.reference = ReferenceModel()
        self.reference.log = dut._log.error
        if coverage:
            BankCoverage(self.adapter, self.holders)

        # small L1s so that traffic reaches the bank
        self.l1s = [L1Model(port, self.adapter.links[port], small_l1(rng), self.reference, seed)
                    for port in range(self.adapter.ports)]
        self.adapter.hooks.append(self._step)

    def holders(self, line):
        record = self.reference.lines.get(line)
        return record.holders if record is not None else {}

    def _step(self, cycle):
        for l1 in self.l1s:
            l1.step(cycle)
        self.reference.watchdog(cycle)

    async def start(self):
        await self.adapter.start()
        cocotb.start_soon(stall_windows(self.adapter, random.Random(self.seed + 1)))

    async def run(self, programs, limit, what):
        await run_programs(self.adapter, self.l1s, programs, limit, what)

    def check(self, errors=()):
        self.adapter.check()
        self.reference.assert_clean()
        errors = list(errors) + [error for l1 in self.l1s for error in l1.errors]
        assert not errors, "\n".join(errors[:20])


@cocotb.test()
async def random_traffic(dut):
    seed = cocotb.RANDOM_SEED
    rng = random.Random(seed)
    bench = RandomBench(dut, rng, seed, ready_rate=rng.choice([0.5, 0.8]), coverage=True)
    adapter, reference = bench.adapter, bench.reference
    await bench.start()

    # more lines per set than the bank has ways, so victims and back-invalidations occur
    full = adapter.sets > 16
    lines = pick_lines(adapter, rng, 3 if full else 2, adapter.ways + 3)
    hot = lines[:3]
    operations = 220 if full else 700
    programs = [traffic(port, lines, hot, operations, random.Random(seed * 31 + port)) for port in range(adapter.ports)]
    await bench.run(programs, 60000, "random traffic")
    await bench.run([read_back(lines) for _ in bench.l1s], 20000, "read-back")

    export(f"random_{adapter.ports}_{seed}")
    bench.check()
    assert reference.checks > operations, f"only {reference.checks} values checked"
    dut._log.info(f"{reference.completed} requests completed, {reference.checks} values checked, "
                  f"{len(adapter.memory.read_log)} memory reads, {len(adapter.memory.write_log)} memory writes")
