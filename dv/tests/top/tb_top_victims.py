from collections import Counter

import cocotb

from tb.axi_memory import MemoryConfig
from tb.l1_model import L1Config, Load, Store
from tb.protocol import addr_of
from tb.top_env import TopEnv
from tb.traffic import ValueSource
from top_common import confine, finish
from use_case5_common import BY_ADDRESS, CLEAN_INVALIDATE, Maintenance, line_at, make_dirty

# A write that memory answers 400 cycles after its data keeps the victim's line in flight long
# after its AW, so a load sent shortly after the AW can only be served by the victim entry.
SLOW_WRITES = MemoryConfig(read_latency=150, read_jitter=0, write_latency=400, write_jitter=0)
# cycles from the AW of the victim's write to the submission of the load
OFFSETS = (1, 2, 4, 8, 16, 32)
LOADER = 2


class LineWatch:
    """Cycles of the AR and AW transfers of every line, and of the requests that the ports send."""

    def __init__(self, env):
        self.env = env
        self.reads = Counter()
        self.writes = {}
        self.requests = {}
        env.watch_memory(self._access)
        sent = env.packed.on_req

        def on_req(port, message, cycle):
            sent(port, message, cycle)
            self.requests.setdefault((port, message.line), cycle)

        env.packed.on_req = on_req

    def _access(self, kind, line, cycle):
        if kind == "read":
            self.reads[line] += 1
        else:
            self.writes.setdefault(line, []).append(cycle)

    def write_open(self, line):
        return any(line in model.writes_open for model in self.env.axi)

    async def next_write(self, line, limit=4_000):
        count = len(self.writes.get(line, ()))
        if not await self.env.wait_for(lambda: len(self.writes.get(line, ())) > count, limit):
            return None
        return self.writes[line][count]


async def start_victim_env(dut, seed):
    env = TopEnv(dut, L1Config(), SLOW_WRITES, seed=seed)
    watch = LineWatch(env)
    await env.start()
    await env.wait_started()
    return env, watch


async def load_after_write(env, watch, line, offset, start_eviction):
    """Starts the eviction, sends a load of the line offset cycles after the AW of its write, and
    returns a description of what memory saw, or None when the load refilled from the victim entry."""
    reads = watch.reads[line]
    await start_eviction()
    aw_cycle = await watch.next_write(line)
    if aw_cycle is None:
        return "no memory write of the victim"
    await env.cycles(aw_cycle + offset - env.cycle)
    open_at_load = watch.write_open(line)
    watch.requests.pop((LOADER, line), None)
    load = Load(addr_of(line))
    env.l1s[LOADER].submit(load)
    if not await env.wait_for(lambda: load.done, 4_000):
        return "load not done"
    await env.wait_idle()
    sent = watch.requests.get((LOADER, line))
    if not open_at_load or sent is None:
        return f"the write was answered before the load was sent (request at {sent}, AW at {aw_cycle})"
    if watch.reads[line] != reads:
        return f"{watch.reads[line] - reads} memory reads, request {sent - aw_cycle} cycles after the AW"
    return None


async def sweep(dut, env, watch, name, trial):
    failures = []
    refilled = 0
    for index, offset in enumerate(OFFSETS):
        problem = await trial(index, offset)
        if problem is None:
            refilled += 1
        else:
            failures.append(f"{offset} cycles after the AW: {problem}")
    figure = f"figure: {name}, loads refilled from the victim entry = {refilled} of {len(OFFSETS)} [make test]"
    dut._log.info(figure)
    print(figure, flush=True)
    assert not failures, f"{name}: {'; '.join(failures)}"
    assert refilled == len(OFFSETS)
    await finish(env)


@cocotb.test()
async def victim_hit_after_write_eviction(dut):
    env, watch = await start_victim_env(dut, seed=81)
    values = ValueSource(0)

    # ports 0 and 1 share way 0, so a miss of port 1 evicts the dirty line that port 0 left there
    await confine(env, (0, 1))

    async def trial(index, offset):
        line = line_at(index % 4, 8 + index, 0x201)
        other = line_at(index % 4, 8 + index, 0x202)
        await make_dirty(env, line, values.next())
        await env.wait_idle()

        async def evict():
            env.l1s[1].submit(Load(addr_of(other)))

        return await load_after_write(env, watch, line, offset, evict)

    await sweep(dut, env, watch, "eviction of a dirty line", trial)


@cocotb.test()
async def victim_hit_after_write_back_invalidation(dut):
    env, watch = await start_victim_env(dut, seed=82)
    values = ValueSource(0)
    await confine(env, (0, 1))

    # the victim is modified in the L1 of port 0, so its data comes from the back-invalidation
    async def trial(index, offset):
        line = line_at(index % 4, 24 + index, 0x211)
        other = line_at(index % 4, 24 + index, 0x212)
        await env.execute(0, Store(addr_of(line) + 8, values.next()))
        await env.wait_idle()

        async def evict():
            env.l1s[1].submit(Load(addr_of(other)))

        return await load_after_write(env, watch, line, offset, evict)

    await sweep(dut, env, watch, "back-invalidation of a modified line", trial)


@cocotb.test()
async def victim_hit_after_write_clean_invalidate(dut):
    env, watch = await start_victim_env(dut, seed=83)
    maint = Maintenance(env)
    values = ValueSource(0)

    async def trial(index, offset):
        line = line_at(index % 4, 40 + index, 0x221)
        await make_dirty(env, line, values.next())
        await env.wait_idle()
        await maint.aim(BY_ADDRESS, line)

        async def operate():
            await maint.start(CLEAN_INVALIDATE, BY_ADDRESS, line, aim=False)

        problem = await load_after_write(env, watch, line, offset, operate)
        await maint.wait()
        return problem

    await sweep(dut, env, watch, "clean-and-invalidate by address", trial)
