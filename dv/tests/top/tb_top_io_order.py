import random

import cocotb
from cocotbext.axi import AxiResp

from tb.axi_memory import MemoryConfig
from tb.io_master import DATA_BYTES, INCR, WRAP, beat_lanes, legal
from tb.l1_model import L1Config, Store
from tb.protocol import LINE_BYTES, NUM_PORTS, line_of
from tb.top_env import TopEnv
from tb.traffic import ValueSource
from tb_top_dma import core_program, full_line, random_strobe, read_back

CYCLE_LIMIT = 200_000
SLOW_ID = 3
FAST_ID = 9
# a fast burst is sent this many cycles after the slow ones, so that it reaches the slave behind them
BEHIND = 8


async def start_io_env(dut, seed, memory_config=None, l1_config=None):
    env = TopEnv(dut, l1_config or L1Config(), memory_config or MemoryConfig(), seed=seed)
    env.enable_dma()
    env.watch_memory()
    await env.start()
    await env.wait_started()
    return env


async def settle(env, limit=CYCLE_LIMIT):
    await env.wait_idle(limit)
    env.check()


async def warm(env, rng, lines, ident=FAST_ID):
    # a full-line I/O write installs each line dirty in the L2 with no holder
    items = []
    for line in lines:
        items += env.dma.write_line_data(line * LINE_BYTES, full_line(rng), ident=ident)
    await env.dma.wait_all(items)
    await settle(env)


def fast_bursts(env, rng, read_line, write_line):
    dma = env.dma
    read = dma.start_read(read_line * LINE_BYTES, 4, FAST_ID)
    write = dma.start_write(write_line * LINE_BYTES + 16, 2, FAST_ID, data=[rng.getrandbits(128) for _ in range(2)],
                            strobes=[0xFFF0, 0x0FFF])
    return read, write


def check_passed(dut, name, fast, slow):
    # every B and the last R beat of the fast ID come before the first response of the slow ID
    shown = ", ".join(f"{'write' if item.write else 'read'} id {item.ident} at {item.done_cycle}" for item in fast + slow)
    dut._log.info(f"{name}: {shown}")
    for item in fast + slow:
        assert item.resp and all(resp == AxiResp.OKAY for resp in item.resp), f"{name}: {item.resp}"
    last_fast = max(item.done_cycle for item in fast)
    first_slow = min(item.done_cycle for item in slow)
    assert last_fast < first_slow, f"{name}: the fast ID was held behind the slow one ({shown})"


@cocotb.test()
async def io_fast_id_passes_miss(dut):
    env = await start_io_env(dut, 91, MemoryConfig(read_latency=400, read_jitter=0))
    rng = random.Random(91)
    base = line_of(0x62_0000)
    hot = [base + index for index in range(4)]
    await warm(env, rng, hot)
    reads = sum(model.read_bursts for model in env.axi)

    # the slow ID reads a line that misses and writes part of another, which needs a memory fill
    missing = [base + 0x40, base + 0x41]
    slow = [env.dma.start_read(missing[0] * LINE_BYTES, 4, SLOW_ID),
            env.dma.start_write(missing[1] * LINE_BYTES + 8, 1, SLOW_ID, data=[rng.getrandbits(128)], strobes=[0xFF00])]
    await env.cycles(BEHIND)
    fast = list(fast_bursts(env, rng, hot[0], hot[1]))
    await env.dma.wait_all(fast + slow, 20_000)
    assert all(env.line_reads[line] == 1 for line in missing), f"the slow lines did not miss: {env.line_reads}"
    assert sum(model.read_bursts for model in env.axi) == reads + 2, "the fast ID's lines did not hit"
    check_passed(dut, "fast ID beside misses", fast, slow)
    await settle(env)


@cocotb.test()
async def io_fast_id_passes_modified_line(dut):
    env = await start_io_env(dut, 92)
    rng = random.Random(92)
    values = ValueSource(0)
    base = line_of(0x64_0000)
    hot = [base + index for index in range(4)]
    await warm(env, rng, hot)

    # port 0 holds two lines modified and answers no snoop until it is let go
    modified = [base + 0x20, base + 0x21]
    owner = env.l1s[0]
    for line in modified:
        await env.execute(0, Store(line * LINE_BYTES + 8, values.next()))
    await settle(env)
    owner.port.paused.add("srsp")
    snooped = len(owner.snoop_log)

    slow = [env.dma.start_read(modified[0] * LINE_BYTES, 4, SLOW_ID),
            env.dma.start_write(modified[1] * LINE_BYTES + 32, 1, SLOW_ID, data=[rng.getrandbits(128)], strobes=[0x00FF])]
    await env.cycles(BEHIND)
    fast = list(fast_bursts(env, rng, hot[2], hot[3]))
    held = await env.wait_for(lambda: all(item.done for item in fast), 2_000)
    seen = len(owner.snoop_log) - snooped
    owner.port.paused.discard("srsp")
    await env.dma.wait_all(fast + slow, 20_000)
    assert seen == 2, f"port 0 received {seen} snoops while its responses were held, expected 2"
    assert held, "the fast ID did not complete while the modified lines' snoops were held"
    check_passed(dut, "fast ID beside modified lines", fast, slow)
    env.l1s[1].run(read_back([line * LINE_BYTES for line in modified + hot]))
    await settle(env)


def random_line_burst(rng, base, span):
    """INCR or WRAP with 16-byte beats, covering whole lines or parts of them."""
    while True:
        kind = rng.choice((INCR, INCR, WRAP))
        if kind == WRAP:
            length = rng.choice((2, 4, 4, 8, 16))
        else:
            length = rng.choice((4, 4, 8, 16, rng.randint(1, 12)))
        addr = base + rng.randrange(span // DATA_BYTES) * DATA_BYTES
        if kind == INCR and rng.random() < 0.5:
            addr &= ~(LINE_BYTES - 1)
        if kind == WRAP:
            wrap = DATA_BYTES * length
            if (addr & ~(wrap - 1)) + wrap > base + span:
                continue
        elif addr + DATA_BYTES * length > base + span:
            continue
        if legal(addr, length, 4, kind):
            return kind, addr, length


def overtaken(items):
    """Bursts answered before an older burst of another ID on the same channel, in order of address transfer."""
    count = 0
    latest = {}
    for item in items:
        if any(done > item.done_cycle for ident, done in latest.items() if ident != item.ident):
            count += 1
        latest[item.ident] = max(latest.get(item.ident, -1), item.done_cycle)
    return count


def interleaved(beats):
    # R beats of one ID that arrive while a burst of another ID is part way through
    count = 0
    open_ids = set()
    for ident, last in beats:
        if open_ids - {ident}:
            count += 1
        if last:
            open_ids.discard(ident)
        else:
            open_ids.add(ident)
    return count


@cocotb.test()
async def io_random_ids_independent(dut):
    seed = 93
    rng = random.Random(seed)
    memory = MemoryConfig(read_latency=150, read_jitter=100, write_latency=20, write_jitter=20)
    env = await start_io_env(dut, seed, memory, L1Config(sets=4, ways=2, credit_delay=4, evict_rate=0.005))
    env.dma.backpressure(0.1)
    env.dma.r_log = []
    base = 0x66_0000
    span = 0x8000
    hot = [line_of(base) + index for index in range(0, 64, 2)]
    await warm(env, rng, hot)

    # cores modify lines among the hot ones while the DMA streams over hot and missing lines
    shared = [line * LINE_BYTES for line in hot[::3]]
    for port in range(NUM_PORTS):
        env.l1s[port].run(core_program(port, shared, 300, seed))
    ids = (0, 1, 2, 5, 12)
    writes = []
    reads = []
    for count in range(360):
        while env.dma.outstanding() >= 20:
            await env.cycles(1)
        kind, addr, length = random_line_burst(rng, base, span)
        ident = rng.choice(ids)
        if rng.random() < 0.5:
            strobes = [random_strobe(rng, low, high) if rng.random() < 0.3 else 0xFFFF
                       for _, low, high in beat_lanes(addr, length, 4, kind)]
            writes.append(env.dma.start_write(addr, length, ident, burst=kind, strobes=strobes))
        else:
            reads.append(env.dma.start_read(addr, length, ident, burst=kind))
    await env.dma.wait_all(writes + reads, CYCLE_LIMIT)
    await settle(env)

    passed_writes = overtaken(writes)
    passed_reads = overtaken(reads)
    mixed = interleaved(env.dma.r_log)
    kinds = {(item.burst, item.write, item.length * DATA_BYTES % LINE_BYTES == 0) for item in writes + reads}
    text = (f"figure: random I/O bursts of {len(ids)} IDs = {len(writes)} writes, {len(reads)} reads, "
            f"{passed_writes} B and {passed_reads} R ahead of an older burst of another ID, "
            f"{mixed} R beats interleaved [make test]")
    dut._log.info(text)
    print(text, flush=True)
    assert len(kinds) == 8, f"only {len(kinds)} of the 8 combinations of burst type, direction and length ran"
    assert passed_writes and passed_reads, "no burst was answered ahead of an older burst of another ID"
    assert env.reference.io_pending() == 0
