import os

from tb.axi_memory import MemoryConfig
from tb.l1_model import Fence, L1Config, Store
from tb.latency_probe import TrackerProbe
from tb.protocol import LINE_BYTES, NUM_PORTS, line_of
from tb.traffic import ValueSource
from top_common import finish, start_env

STREAM_BASE = 0x4000_0000
CAPACITY_LINES = (2 << 20) // LINE_BYTES
# Twice the capacity, so that the streams outlast the window. The programs are cut after it.
LINES_PER_PORT = CAPACITY_LINES * 2 // NUM_PORTS
# The first capacity share of each port's aligned stream puts two lines in every set, so once
# every port is past it the cache is full and each miss evicts a line that was stored to. The
# margin covers the misses an L1 keeps open ahead of its program.
WARM_LINES = CAPACITY_LINES // NUM_PORTS + 512
WINDOW = 20_000
READ_TARGET = 0.85
# In the steady state each line read evicts one dirty line, so the counts in a window differ
# only by the change in lines in flight between its ends. That is at most 192 misses and 64
# victim entries, 1.5% of the 17,000 lines of a window at the target.
WRITE_TOLERANCE = 0.02
STREAM_L1 = L1Config(sets=64, ways=2, misses=24, writebacks=8, rsp_credits=8, dat_credits=15, snp_credits=8)
RAM = MemoryConfig(read_latency=150, read_jitter=0)

# prefetcher registers
PF_CTRL = 0x0200
PF_ISSUED = 0x0210
PF_DROPPED = 0x0214
PF_USED = 0x0218


def stream_program(port, progress):
    values = ValueSource(port)
    base = STREAM_BASE + port * LINES_PER_PORT * LINE_BYTES
    for index in range(LINES_PER_PORT):
        progress[port] = index
        yield Store(base + index * LINE_BYTES, values.next())
    progress[port] = LINES_PER_PORT
    yield Fence()


class AheadOfDemand:
    """Memory reads of lines that no port has asked for yet, which only a prefetch makes."""

    def __init__(self, env):
        self.requested = set()
        self.reads = 0
        sent = env.packed.on_req

        def on_req(port, message, cycle):
            sent(port, message, cycle)
            self.requested.add(line_of(message.addr))

        env.packed.on_req = on_req
        env.memory_hooks.append(self.memory)

    def memory(self, cycle, sampled):
        for values in sampled:
            if "ar" in values and line_of(values["ar"]["addr"]) not in self.requested:
                self.reads += 1


async def prefetch_counts(env):
    return [await env.read_register(offset) for offset in (PF_ISSUED, PF_DROPPED, PF_USED)]


async def stream(dut, prefetch):
    env = await start_env(dut, l1_config=STREAM_L1, memory_config=RAM, seed=31)
    ahead = AheadOfDemand(env)
    # the profile build splits every tracker entry's life in the window
    probe = TrackerProbe(env) if os.environ.get("ALQ_PROFILE") else None
    if prefetch:
        await env.write_register(PF_CTRL, 1)
    progress = [0] * NUM_PORTS
    for port, l1 in enumerate(env.l1s):
        l1.run(stream_program(port, progress))

    # measure once the cache is full of dirty lines
    while min(progress) < WARM_LINES:
        await env.cycles(500)
        assert env.cycle < 200_000, f"the streams did not fill the cache, progress {progress}"
    before = await prefetch_counts(env)
    reads_ahead = ahead.reads
    beats = sum(model.read_beats for model in env.axi)
    writes = sum(model.write_bursts for model in env.axi)
    start = env.cycle
    start_progress = list(progress)
    if probe is not None:
        probe.start()
    await env.cycles(WINDOW)
    if probe is not None:
        probe.stop()
    end_progress = list(progress)
    lines = (sum(model.read_beats for model in env.axi) - beats) / 2
    written = sum(model.write_bursts for model in env.axi) - writes
    after = await prefetch_counts(env)
    reads_ahead = ahead.reads - reads_ahead
    rate = lines / WINDOW
    dut._log.info(f"window from cycle {start}, stream lines at its start {start_progress} and end {end_progress}")
    dut._log.info(f"memory in the window: {lines:.0f} lines read, {written} lines written, "
                  f"{written / WINDOW:.3f} writes per cycle")
    dut._log.info(f"most reads open on one master: {max(model.max_reads_open for model in env.axi)}")
    name = "with prefetch" if prefetch else "without prefetch"
    met = env.report(f"use case 2 memory read lines per cycle {name}", rate, READ_TARGET)
    issued, dropped, used = (now - then for now, then in zip(after, before))
    if prefetch:
        dut._log.info(f"prefetches before the window: issued, dropped, used {before}")
        name += (f" (prefetches in the window: issued {issued}, dropped {dropped}, used {used}, "
                 f"memory reads ahead of demand {reads_ahead})")
        dut._log.info(name)
    for l1 in env.l1s:
        l1.program = None
    if probe is not None:
        while probe.pending():
            await env.cycles(100)
        probe.detach()
        probe.report(dut._log.info)
    await finish(env, limit=40_000)

    problems = []
    if max(end_progress) >= LINES_PER_PORT:
        problems.append(f"a stream ended inside the window, stream lines at its end {end_progress}")
    if abs(written - lines) > WRITE_TOLERANCE * lines:
        problems.append(f"memory writes in the window ({written}) differ from memory reads ({lines:.0f}) "
                        f"by more than {WRITE_TOLERANCE:.0%}, so the window is not in the steady state")
    if not met:
        problems.append(f"{rate:.3f} memory read lines per cycle {name}, target {READ_TARGET}")
    if prefetch and not (issued > 0 and used > 0 and reads_ahead > 0):
        problems.append("no prefetch was issued, used and read from memory ahead of its demand in the window")
    if not prefetch and ahead.reads:
        problems.append(f"{ahead.reads} memory reads ahead of demand with the prefetcher off")
    assert not problems, "; ".join(problems)
