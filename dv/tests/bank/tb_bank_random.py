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


@cocotb.test()
async def random_traffic(dut):
    seed = cocotb.RANDOM_SEED
    rng = random.Random(seed)
    adapter = BankAdapter(dut, seed=seed, ready_rate=rng.choice([0.5, 0.8]), snoop_ready_rate=0.6,
                          srsp_rate=0.7, request_rate=0.8, egress_delay=(0, 6), read_latency=(8, 80),
                          write_latency=(4, 40))
    reference = ReferenceModel()
    reference.log = dut._log.error
    coverage = BankCoverage(adapter, lambda line: reference.lines[line].holders if line in reference.lines else {})

    # small L1s so that traffic reaches the bank
    l1s = []
    for port in range(adapter.ports):
        config = L1Config(sets=2, ways=2, misses=4, writebacks=rng.choice([1, 2]),
                          rsp_credits=rng.randint(1, 15), dat_credits=rng.randint(2, 15),
                          snp_credits=rng.randint(1, 15), credit_delay=4, evict_rate=0.02)
        l1s.append(L1Model(port, adapter.links[port], config, reference, seed))

    def step(cycle):
        for l1 in l1s:
            l1.step(cycle)
        reference.watchdog(cycle)

    adapter.hooks.append(step)
    await adapter.start()
    cocotb.start_soon(stall_windows(adapter, random.Random(seed + 1)))

    # more lines per set than the bank has ways, so victims and back-invalidations occur
    full = adapter.sets > 16
    lines = pick_lines(adapter, rng, 3 if full else 2, adapter.ways + 3)
    hot = lines[:3]
    operations = 220 if full else 700
    programs = [traffic(port, lines, hot, operations, random.Random(seed * 31 + port)) for port in range(adapter.ports)]
    await run_programs(adapter, l1s, programs, 60000, "random traffic")
    await run_programs(adapter, l1s, [read_back(lines) for _ in l1s], 20000, "read-back")

    export(f"random_{adapter.ports}_{seed}")
    adapter.check()
    reference.assert_clean()
    errors = [error for l1 in l1s for error in l1.errors]
    assert not errors, "\n".join(errors[:20])
    assert reference.checks > operations, f"only {reference.checks} values checked"
    dut._log.info(f"{reference.completed} requests completed, {reference.checks} values checked, "
                  f"{len(adapter.memory.read_log)} memory reads, {len(adapter.memory.write_log)} memory writes")
