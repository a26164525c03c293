from dataclasses import dataclass

import cocotb

from tb.axi_memory import MemoryConfig
from tb.l1_model import L1Config, Load
from tb.protocol import addr_of
from top_common import finish, start_env
from use_case2_common import PF_CTRL, AheadOfDemand, prefetch_counts

PF_DISTANCE = 0x0204
PORTS = 4
RAM = MemoryConfig(read_latency=150, read_jitter=0)
REGION_LINES = 4096

# loop times in cycles
MISS_LOOP = 175
HIT_LOOP = 14
TRAINING = 6

# the measured rates must lie in these fractions of the derived ones
RATE_LOW = 0.85
RATE_HIGH = 1.15
GAIN_FRACTION = 0.85
USED_FRACTION = 0.8
HIT_FRACTION = 0.8
HIT_LATENCY = 14


@dataclass
class Case:
    name: str
    stride: int
    misses: int
    distance: int
    base: int

    def expected(self):
        off = PORTS * self.misses / MISS_LOOP
        hit_limit = self.misses / HIT_LOOP
        distance_limit = (self.misses + self.distance) / (MISS_LOOP + TRAINING)
        return off, PORTS * min(hit_limit, distance_limit), hit_limit <= distance_limit


@dataclass
class Phase:
    rate: float
    port_rates: list
    latency: float
    hits: float
    counts: list
    reads_ahead: int
    cycles: int


def window(misses, distance, prefetch):
    # The first confirmation places a burst of prefetches, and the demands keep the bunching it
    # leaves, so the window starts well after it and spans whole groups of the lines in flight.
    if not prefetch:
        return 2 * misses, 8 * misses
    lines = misses + distance
    return 4 * lines, 8 * lines // misses * misses


async def run_phase(env, case, first_line, prefetch):
    start, length = window(case.misses, case.distance, prefetch)
    requests = start + length + 1
    ops = [[] for _ in range(PORTS)]

    def program(port):
        base = first_line + port * REGION_LINES
        for index in range(requests):
            op = Load(addr_of(base + index * case.stride))
            ops[port].append(op)
            yield op

    before = await prefetch_counts(env)
    ahead = AheadOfDemand(env)
    env.latencies.clear()
    begin = env.cycle
    for port in range(PORTS):
        env.l1s[port].run(program(port))
    done = await env.wait_for(lambda: all(len(o) == requests and o[-1].done for o in ops), 40 * requests * MISS_LOOP)
    assert done, f"{case.name}: the streams did not complete {requests} loads each"
    await env.wait_idle()
    env.memory_hooks.remove(ahead.memory)
    after = await prefetch_counts(env)

    rates = []
    spans = []
    for port_ops in ops:
        first, last = port_ops[start].done_cycle, port_ops[start + length].done_cycle
        rates.append(length / (last - first))
        spans.append((first, last))
    assert max(first for first, _ in spans) < min(last for _, last in spans), f"{case.name}: the port windows do not overlap"
    latencies = [latency for _, _, latency in env.latencies]
    return Phase(
        rate=sum(rates),
        port_rates=rates,
        latency=sum(latencies) / len(latencies),
        hits=sum(latency <= HIT_LATENCY for latency in latencies) / len(latencies),
        counts=[now - then for now, then in zip(after, before)],
        reads_ahead=ahead.reads,
        cycles=env.cycle - begin,
    )


async def measure(dut, case):
    config = L1Config(sets=512, ways=2, misses=case.misses)
    env = await start_env(dut, l1_config=config, memory_config=RAM, seed=41)
    off_expected, on_expected, hit_bound = case.expected()
    log = dut._log.info

    off = await run_phase(env, case, case.base, prefetch=False)
    await env.write_register(PF_DISTANCE, case.distance)
    await env.write_register(PF_CTRL, 1)
    on = await run_phase(env, case, case.base + PORTS * REGION_LINES, prefetch=True)
    await env.write_register(PF_CTRL, 0)
    await finish(env)

    issued, dropped, used = on.counts
    gain = on.rate / off.rate
    expected_gain = on_expected / off_expected
    limit = "hit latency" if hit_bound else "distance"
    for name, phase in (("off", off), ("on", on)):
        log(f"{case.name} prefetcher {name}: {phase.rate:.4f} lines a cycle, ports "
            f"{', '.join(f'{rate:.4f}' for rate in phase.port_rates)}, mean first-beat latency {phase.latency:.1f}, "
            f"{phase.hits:.0%} within {HIT_LATENCY} cycles, {phase.cycles} cycles")
    log(f"{case.name}: derived {off_expected:.4f} off and {on_expected:.4f} on ({limit} limit), gain {expected_gain:.2f}, "
        f"measured gain {gain:.2f}; prefetches issued {issued}, dropped {dropped}, used {used}, "
        f"memory reads ahead of demand {on.reads_ahead}")
    env.report(f"{case.name} lines per cycle, prefetcher off", off.rate, round(RATE_LOW * off_expected, 4))
    env.report(f"{case.name} lines per cycle, prefetcher on", on.rate, round(RATE_LOW * on_expected, 4))
    env.report(f"{case.name} gain of the prefetcher", gain, round(GAIN_FRACTION * expected_gain, 2))
    if issued:
        env.report(f"{case.name} fraction of placed prefetches used", used / issued, USED_FRACTION)

    problems = []
    if off.counts != [0, 0, 0] or off.reads_ahead:
        problems.append(f"prefetcher off, yet counts {off.counts} and {off.reads_ahead} reads ahead of demand")
    if not (issued > 0 and used > 0 and on.reads_ahead > 0):
        problems.append(f"no stream trained: issued {issued}, used {used}, reads ahead of demand {on.reads_ahead}")
    for name, phase, expected in (("off", off, off_expected), ("on", on, on_expected)):
        if not RATE_LOW * expected <= phase.rate <= RATE_HIGH * expected:
            problems.append(f"{phase.rate:.4f} lines a cycle with the prefetcher {name}, derived {expected:.4f}")
    if gain < GAIN_FRACTION * expected_gain:
        problems.append(f"gain {gain:.2f}, below {GAIN_FRACTION:.0%} of the derived {expected_gain:.2f}")
    if issued and used < USED_FRACTION * issued:
        problems.append(f"{used} of {issued} placed prefetches used")
    if hit_bound and on.hits < HIT_FRACTION:
        problems.append(f"only {on.hits:.0%} of the demands hit within {HIT_LATENCY} cycles")
    assert not problems, f"{case.name}: " + "; ".join(problems)


@cocotb.test()
async def prefetch_gain_stride_one(dut):
    await measure(dut, Case("stride one", stride=1, misses=2, distance=8, base=0x10_0000))


@cocotb.test()
async def prefetch_gain_stride_four(dut):
    await measure(dut, Case("stride four", stride=4, misses=2, distance=8, base=0x20_0000))


@cocotb.test()
async def prefetch_gain_hits(dut):
    await measure(dut, Case("hits at distance 16", stride=4, misses=1, distance=16, base=0x30_0000))
