import random

import cocotb
from cocotbext.axi import AxiResp

from tb.axi_memory import MemoryConfig
from tb.io_master import DATA_BYTES, FIXED, INCR, PAGE_BYTES, WRAP, WRAP_LENGTHS, beat_lanes, lane_mask, legal
from tb.l1_model import Fence, L1Config, Load, Store
from tb.protocol import LINE_BYTES, NUM_PORTS, line_of
from tb.top_env import TopEnv
from tb.traffic import ValueSource
from top_common import PORT_MASK, SET_STRIDE, WAYS, confine, written

IO_MASK = 0x0060
IO_CLASS = 2
CYCLE_LIMIT = 200_000


async def start_dma_env(dut, seed, l1_config=None, memory_config=None, io_class=0):
    env = TopEnv(dut, l1_config or L1Config(), memory_config or MemoryConfig(), seed=seed)
    env.enable_dma(io_class=io_class)
    await env.start()
    await env.wait_started()
    return env


def clean(env, step):
    # fail at the first wrong answer, so that a later hang does not hide it
    if env.reference.errors:
        env.dut._log.error(f"check failures after {step}")
        env.check()


async def settle(env, limit=CYCLE_LIMIT):
    await env.wait_idle(limit)
    env.check()


def full_line(rng):
    return rng.getrandbits(8 * LINE_BYTES).to_bytes(LINE_BYTES, "little")


# random bursts


def random_strobe(rng, low, high):
    lanes = lane_mask(low, high)
    choice = rng.random()
    if choice < 0.5:
        return lanes
    if choice < 0.6:
        return 0
    return rng.getrandbits(DATA_BYTES) & lanes


def random_burst(rng, base, span):
    """A legal burst inside [base, base + span), span a multiple of 4 KiB or smaller than a page."""
    while True:
        kind = rng.choice((INCR, INCR, WRAP, FIXED))
        size = rng.randint(0, 4)
        width = 1 << size
        if kind == WRAP:
            length = rng.choice(WRAP_LENGTHS)
        elif kind == FIXED:
            length = rng.randint(1, 16)
        else:
            length = rng.choice((1, 2, 4, rng.randint(1, 16), rng.randint(1, 64)))
        addr = base + rng.randrange(span)
        if kind == WRAP:
            addr &= ~(width - 1)
        end = (addr & ~(width - 1)) + width * (1 if kind == FIXED else length)
        if kind == WRAP:
            wrap = width * length
            end = (addr & ~(wrap - 1)) + wrap
        if end > base + span or not legal(addr, length, size, kind):
            continue
        return kind, addr, length, size


def core_program(port, lines, operations, seed):
    rng = random.Random(seed * 131 + port)
    values = ValueSource(port)
    for _ in range(operations):
        if rng.random() < 0.1:
            yield None
            continue
        addr = rng.choice(lines) + 8 * rng.randrange(8)
        if rng.random() < 0.6:
            yield Load(addr)
        else:
            yield Store(addr, values.next())
    yield Fence()


def read_back(lines):
    for line in lines:
        for word in range(8):
            yield Load(line + 8 * word)
    yield Fence()


def random_attributes(rng):
    # exclusive accesses, cache, protection and QoS values, which the slave performs as normal accesses
    return rng.randint(0, 1), rng.randrange(16), rng.randrange(8), rng.randrange(16)


async def random_dma(env, rng, base, span, bursts, ids, window, write_fraction=0.5, holds=False):
    dma = env.dma
    open_items = []
    for count in range(bursts):
        while len([item for item in open_items if not item.done]) >= window:
            await env.cycles(1)
        if holds and count % 40 == 39:
            dma.hold(rng.choice(("aw", "w", "b", "ar", "r")), rng.randint(10, 120))
        open_items = [item for item in open_items if not item.done]
        kind, addr, length, size = random_burst(rng, base, span)
        ident = rng.choice(ids)
        attributes = random_attributes(rng) if rng.random() < 0.2 else None
        if rng.random() < write_fraction:
            strobes = [random_strobe(rng, low, high) for _, low, high in beat_lanes(addr, length, size, kind)]
            open_items.append(dma.start_write(addr, length, ident, size=size, burst=kind, strobes=strobes, attributes=attributes))
        else:
            open_items.append(dma.start_read(addr, length, ident, size=size, burst=kind, attributes=attributes))
    await dma.wait_all(open_items, CYCLE_LIMIT)


@cocotb.test()
async def dma_random_bursts(dut):
    seed = 71
    rng = random.Random(seed)
    memory = MemoryConfig(read_latency=60, read_jitter=80, write_latency=10, write_jitter=40, ar_ready=0.7, aw_ready=0.7, w_ready=0.7)
    l1_config = L1Config(sets=4, ways=2, credit_delay=6, evict_rate=0.005)
    env = await start_dma_env(dut, seed, l1_config, memory)
    env.dma.backpressure(0.3)

    # two pages the DMA and the cores share, and lines of one L2 set that the cores also use
    base = 0x20_0000
    span = 2 * PAGE_BYTES
    shared = [base + index * LINE_BYTES for index in range(0, span // LINE_BYTES, 3)]
    conflict = [base + 0x1_0000 + way * SET_STRIDE for way in range(20)]
    for port in range(NUM_PORTS):
        env.l1s[port].run(core_program(port, shared + conflict, 400, seed))
    await random_dma(env, rng, base, span, 400, ids=(0, 1, 2, 5, 63), window=12, holds=True)
    clean(env, "the random bursts")

    # quiet, then every line read back by the DMA and by two cores
    env.dma.backpressure(0)
    await settle(env)
    items = [env.dma.start_read(base + offset, PAGE_BYTES // DATA_BYTES, 7) for offset in range(0, span, PAGE_BYTES)]
    await env.dma.wait_all(items)
    lines = [base + index * LINE_BYTES for index in range(span // LINE_BYTES)]
    env.l1s[0].run(read_back(lines[::2]))
    env.l1s[1].run(read_back(lines[1::2]))
    await settle(env)
    kinds = {(item.burst, item.size, item.write) for item in env.dma.completed}
    assert len(kinds) == 30, f"only {len(kinds)} of the 30 combinations of burst type, size and direction ran"
    assert env.reference.io_pending() == 0
    env.dut._log.info(f"{len(env.dma.completed)} bursts, {env.reference._io.settled} writes placed by data seen before their B")


async def random_hot_lines(dut, seed):
    rng = random.Random(seed)
    env = await start_dma_env(dut, seed, L1Config(sets=2, ways=2, credit_delay=3, evict_rate=0.01))
    env.dma.backpressure(0.25)
    base = 0x28_0000
    span = 8 * LINE_BYTES
    lines = [base + index * LINE_BYTES for index in range(8)]
    for port in range(NUM_PORTS):
        env.l1s[port].run(core_program(port, lines, 300, seed))
    await random_dma(env, rng, base, span, 300, ids=tuple(range(0, 64, 7)), window=16, write_fraction=0.6, holds=True)
    clean(env, "the random bursts")
    await settle(env)
    item = await env.dma.read(base, span // DATA_BYTES, 1)
    assert all(resp == AxiResp.OKAY for resp in item.resp)
    env.l1s[2].run(read_back(lines))
    await settle(env)
    assert env.reference.io_pending() == 0
    assert env.reference._io.settled > 0, "no DMA write was seen before its B response"
    env.dut._log.info(f"{len(env.dma.completed)} bursts, {env.reference._io.settled} writes placed by data seen before their B")
    return env


@cocotb.test()
async def dma_random_hot_lines(dut):
    # narrow bursts of many IDs on eight lines, so that writes of different IDs and core stores meet on one line
    await random_hot_lines(dut, 77)


# the per-ID commit order against way allocation


async def confine_io(env, io_class, mask):
    await env.write_register(IO_MASK + 4 * io_class, mask)
    assert await env.read_register(IO_MASK + 4 * io_class) == mask


@cocotb.test()
async def io_write_one_way_read_error(dut):
    # a core miss whose memory read fails; I/O writes of one ID behind it, the first to its line
    # and the second to a line of the same set, under a class confined to one way
    env = await start_dma_env(dut, 72, memory_config=MemoryConfig(read_latency=400, read_jitter=0), io_class=IO_CLASS)
    await confine_io(env, IO_CLASS, 0x0001)
    # the core miss takes another way, so that the second write can take the class's only way
    await env.write_register(PORT_MASK, 0x0002)
    rng = random.Random(72)
    first = 0x31_0000
    second = first + SET_STRIDE
    third = first + 2 * SET_STRIDE
    for model in env.axi:
        model.inject_read_error(line_of(first))

    miss = Load(first, wait=True)
    env.l1s[0].submit(miss)
    await env.cycles(40)
    partial = [rng.getrandbits(128) for _ in range(2)]
    writes = [env.dma.start_write(first + 16, 2, ident=9, data=partial, strobes=[0x0FF0, 0xFFFF])]
    writes += env.dma.write_line_data(second, full_line(rng), ident=9)
    writes.append(env.dma.start_write(third + 8, 1, ident=9, data=[rng.getrandbits(128)], strobes=[0x00F0]))
    await env.dma.wait_all(writes, 20_000)
    assert await env.wait_for(lambda: miss.done, 20_000), "the core miss did not complete"
    assert miss.status.name == "BUS_ERROR", miss.status
    clean(env, "the writes")

    # the first write reached the port while the miss was open, so it waited behind it
    accepted = env.io_beats["aw"]
    assert accepted and accepted[0] < miss.done_cycle, f"first I/O write accepted at {accepted[:1]}, miss done at {miss.done_cycle}"
    assert all(item.resp == [AxiResp.OKAY] for item in writes), [item.resp for item in writes]

    # woken into a miss with the class's way held by the second write, the first wrote memory without allocating
    await env.wait_idle()
    assert written(env, line_of(first)) >= 1, "the first I/O write allocated instead of writing memory"

    # every line reads back through a core and the DMA
    for addr in (first, second, third):
        await env.execute(1, Load(addr + 16))
        await env.dma.read(addr, 4, ident=9)
    await settle(env)


@cocotb.test()
async def io_write_passes_way_wait(dut):
    # a core request woken behind another core's miss finds its only way held by the second I/O
    # write of an ID whose first write waits behind it on the same line
    env = await start_dma_env(dut, 73, memory_config=MemoryConfig(read_latency=300, read_jitter=0), io_class=IO_CLASS)
    await confine_io(env, IO_CLASS, 0x0001)
    await env.write_register(PORT_MASK, 0x0002)
    await env.write_register(PORT_MASK + 4, 0x0001)
    rng = random.Random(73)
    first = 0x32_0000
    second = first + SET_STRIDE
    for model in env.axi:
        model.inject_read_error(line_of(first))

    owner = Load(first, wait=True)
    env.l1s[0].submit(owner)
    await env.cycles(20)
    waiting = Store(first + 8, 0x1234, wait=True)
    env.l1s[1].submit(waiting)
    await env.cycles(20)
    writes = [env.dma.start_write(first + 32, 1, ident=4, data=[rng.getrandbits(128)], strobes=[0xFF00])]
    writes += env.dma.write_line_data(second, full_line(rng), ident=4)
    await env.dma.wait_all(writes, 20_000)
    for op in (owner, waiting):
        assert await env.wait_for(lambda op=op: op.done, 20_000), f"{op.kind} {op.addr:#x} did not complete"
    assert owner.status.name == "BUS_ERROR", owner.status

    # the store was woken without a way and then waited for the write chained behind it, which wrote memory
    assert writes[0].done_cycle < waiting.done_cycle, (
        f"the I/O write completed at {writes[0].done_cycle}, after the store it waited behind ({waiting.done_cycle})"
    )
    await env.wait_idle()
    assert written(env, line_of(first)) >= 1, "the I/O write that went ahead allocated instead of writing memory"
    await env.execute(2, Load(first + 32))
    await env.dma.read(first, 4, ident=4)
    await settle(env)


@cocotb.test()
async def io_write_over_victim(dut):
    # design review N1: a full write that cannot allocate, to a line whose dirty victim waits in the victim buffer
    env = await start_dma_env(dut, 78, io_class=IO_CLASS)
    await confine(env, range(4))
    await confine_io(env, IO_CLASS, 0x0001)
    rng = random.Random(78)
    addr = 0x34_0000
    line = line_of(addr)

    def hold_writes(held):
        for model in env.axi:
            model.config.w_ready = 0.0 if held else 1.0

    await env.execute(0, Store(addr, 0xB01))
    env.l1s[0].evict(line)
    await env.wait_idle()
    hold_writes(True)
    for index in range(1, 3 * WAYS):
        await env.execute(1, Load(addr + index * SET_STRIDE))
        if any(line in model.writes_open for model in env.axi):
            break
    assert any(line in model.writes_open for model in env.axi), "the dirty line never reached the victim buffer"

    # a miss holds the set's only allowed way while the write arrives
    busy = Load(addr + 3 * WAYS * SET_STRIDE, wait=True)
    env.l1s[1].submit(busy)
    await env.cycles(4)
    payload = full_line(rng)
    write = env.dma.write_line_data(addr, payload, ident=6)[0]
    await env.cycles(300)
    reader = Load(addr + 8, wait=True)
    env.l1s[2].submit(reader)
    await env.cycles(200)
    assert not busy.done or busy.done_cycle > env.io_beats["aw"][-1], "the way was free when the write arrived"
    hold_writes(False)
    await env.dma.wait(write)
    assert await env.wait_for(lambda: reader.done, 20_000), "the read behind the write did not complete"
    assert reader.result == int.from_bytes(payload[8:16], "little"), f"the read got {reader.result:#x}, older data"
    await settle(env)
    assert written(env, line) >= 2, "the write neither reached memory nor followed the victim's write"
    assert [env.memory.read(addr + 8 * word) for word in range(8)] == [
        int.from_bytes(payload[8 * word : 8 * word + 8], "little") for word in range(8)
    ], "memory does not end with the I/O write's data"


@cocotb.test()
async def io_write_then_miss(dut):
    # design review C2: a core miss right behind a write that went to memory without allocating
    env = await start_dma_env(dut, 79, memory_config=MemoryConfig(write_latency=400, write_jitter=0), io_class=IO_CLASS)
    await confine_io(env, IO_CLASS, 0x0001)
    await env.write_register(PORT_MASK, 0x0001)
    rng = random.Random(79)
    addr = 0x35_0000
    line = line_of(addr)

    busy = Load(addr + SET_STRIDE, wait=True)
    env.l1s[0].submit(busy)
    await env.cycles(20)
    payload = full_line(rng)
    write = env.dma.write_line_data(addr, payload, ident=8)[0]
    assert await env.wait_for(lambda: written(env, line) >= 1, 2_000), "the write allocated instead of going to memory"
    sent = env.cycle
    assert not busy.done or busy.done_cycle > env.io_beats["aw"][-1], "the way was free when the write arrived"

    # the miss must wait for the write's B, 400 cycles after its data
    seen = await env.execute(1, Load(addr + 40))
    assert seen.result == int.from_bytes(payload[40:48], "little"), f"the miss got {seen.result:#x}, older data"
    assert seen.done_cycle >= sent + 400, f"the miss completed {seen.done_cycle - sent} cycles after the write's data"
    await env.dma.wait(write)
    assert write.resp == [AxiResp.OKAY]
    await settle(env)


# errors and poison


@cocotb.test()
async def io_read_poison_and_errors(dut):
    env = await start_dma_env(dut, 74)
    rng = random.Random(74)
    base = 0x33_0000

    # an exclusive access is performed as a normal one and answered OKAY
    exclusive = (1, 0b0011, 0, 0)
    item = await env.dma.write(base + 0x600, 4, ident=1, attributes=exclusive)
    assert item.resp == [AxiResp.OKAY], item.resp
    item = await env.dma.read(base + 0x600, 4, ident=1, attributes=exclusive)
    assert all(resp == AxiResp.OKAY for resp in item.resp), item.resp

    # a poisoned word gives SLVERR on the beats whose bytes fall in it
    poisoned = base + 3 * 8
    env.poison_word(poisoned)
    item = await env.dma.read(base, 4, ident=1)
    assert [resp.name for resp in item.resp] == ["OKAY", "SLVERR", "OKAY", "OKAY"], item.resp
    narrow = await env.dma.read(base + 16, 4, ident=1, size=2)
    assert [resp.name for resp in narrow.resp] == ["OKAY", "OKAY", "SLVERR", "SLVERR"], narrow.resp

    # a partial write over all eight bytes of the word clears its poison, and one over four keeps it
    await env.dma.write(base + 16, 1, ident=1, data=[rng.getrandbits(128)], strobes=[0xFF00])
    item = await env.dma.read(base, 4, ident=1)
    assert all(resp == AxiResp.OKAY for resp in item.resp), item.resp
    env.poison_word(base + 64 + 8)
    await env.dma.write(base + 64, 1, ident=1, data=[rng.getrandbits(128)], strobes=[0x0FF0])
    item = await env.dma.read(base + 64, 4, ident=1)
    assert [resp.name for resp in item.resp] == ["SLVERR", "OKAY", "OKAY", "OKAY"], item.resp
    seen = await env.execute(0, Load(base + 64 + 8))
    assert seen.poisoned, "a partial I/O write dropped the poison of a word it did not cover"

    # a memory read error gives SLVERR on every beat of that line, and the line is not allocated
    failing = base + 0x400
    for model in env.axi:
        model.inject_read_error(line_of(failing))
    item = await env.dma.read(failing - 32, 8, ident=2, expected_error={line_of(failing)})
    assert [resp.name for resp in item.resp] == ["OKAY"] * 2 + ["SLVERR"] * 4 + ["OKAY"] * 2, item.resp
    reads = sum(model.read_bursts for model in env.axi)
    await env.dma.read(failing, 4, ident=2)
    assert sum(model.read_bursts for model in env.axi) == reads + 1, "the failed line was allocated"

    # a partial write whose fill fails leaves its line unchanged and answers SLVERR
    target = base + 0x800
    for model in env.axi:
        model.inject_read_error(line_of(target))
    item = await env.dma.write(target + 48, 3, ident=3, expected_error={line_of(target)})
    assert item.resp == [AxiResp.SLVERR], item.resp
    await env.dma.read(target, 8, ident=3)
    await env.execute(1, Load(target + 56))
    await settle(env)


# throughput


async def stream(env, ids, lines_each_way, burst_beats=16):
    dma = env.dma
    write_base = 0x40_0000
    read_base = 0x48_0000
    payload = bytes(random.Random(75).getrandbits(8) for _ in range(lines_each_way * LINE_BYTES))

    # the read lines are first written, so that the reads hit in the L2
    await dma.wait_all(dma.write_line_data(read_base, payload, ident=ids[0]))
    await settle(env)
    env.io_beats["w"].clear()
    env.io_beats["r"].clear()
    items = []
    step = burst_beats * DATA_BYTES
    for index, offset in enumerate(range(0, lines_each_way * LINE_BYTES, step)):
        ident = ids[index % len(ids)]
        data = [int.from_bytes(payload[offset + beat * DATA_BYTES : offset + (beat + 1) * DATA_BYTES], "little") for beat in range(burst_beats)]
        items.append(dma.start_write(write_base + offset, burst_beats, ident, data=data))
        items.append(dma.start_read(read_base + offset, burst_beats, ident))
    await dma.wait_all(items)
    return rate(env.io_beats["w"]), rate(env.io_beats["r"])


def rate(cycles):
    # the middle 80% of the beats, leaving out the start and the drain
    if len(cycles) < 20:
        return 0.0
    low = len(cycles) // 10
    high = len(cycles) - low - 1
    return (high - low) / (cycles[high] - cycles[low])


@cocotb.test()
async def io_throughput(dut):
    env = await start_dma_env(dut, 75)
    figures = {}
    for name, ids in (("one ID", (0,)), ("eight IDs", tuple(range(8)))):
        writes, reads = await stream(env, ids, 256)
        figures[name] = (writes, reads)
        await settle(env)
    met = True
    for name, (writes, reads) in figures.items():
        met &= env.report(f"I/O write beats per cycle, {name}, reads at once", writes, 1.0)
        met &= env.report(f"I/O read beats per cycle, {name}, writes at once", reads, 1.0)
    assert met, f"the I/O slave moves fewer than one beat a cycle each way: {figures}"


# reset


@cocotb.test()
async def io_reset_under_traffic(dut):
    env = await start_dma_env(dut, 76)
    rng = random.Random(76)
    base = 0x50_0000
    lines = [base + index * LINE_BYTES for index in range(32)]
    for port in range(4):
        env.l1s[port].run(core_program(port, lines, 300, 76))
    work = cocotb.start_soon(random_dma(env, rng, base, 2 * LINE_BYTES * 16, 200, ids=(0, 3), window=8))
    await env.cycles(700)
    open_bursts = env.dma.outstanding()
    assert open_bursts, "no I/O burst was open at the reset"
    work.cancel()
    for l1 in env.l1s:
        l1.program = None
    await env.reset(12)

    # the first cycle after reset carries a write and a read; neither is taken before initialisation ends
    released = env.cycle
    payload = full_line(rng)
    write = env.dma.write_line_data(base, payload, ident=0)[0]
    read = env.dma.start_read(base + LINE_BYTES, 4, ident=0)
    await env.dma.wait_all([write, read], 20_000)
    first = min(cycle for cycle in env.io_beats["aw"] + env.io_beats["ar"] if cycle >= released)
    assert first - released >= 256, f"an I/O address was accepted {first - released} cycles after reset"
    assert write.resp == [AxiResp.OKAY]
    after = await env.dma.read(base, 4, ident=1)
    assert bytes(b for beat in after.rdata for b in beat.to_bytes(DATA_BYTES, "little")) == payload
    await env.execute(0, Load(base + 8))
    await settle(env)
    dut._log.info(f"{open_bursts} I/O bursts open at the reset")


# last, because a failed RTL assertion ends the simulation and with it every later case
@cocotb.test()
async def io_throughput_read_miss(dut):
    # full-line reads of lines that no core or earlier burst has touched, so every line misses in the L2
    env = await start_dma_env(dut, 80)
    dma = env.dma
    lines_each = 256
    burst_beats = 16
    figures = {}
    for name, ids, base in (("one ID", (0,), 0x58_0000), ("eight IDs", tuple(range(8)), 0x5C_0000)):
        reads = sum(model.read_bursts for model in env.axi)
        env.io_beats["r"].clear()
        items = []
        for index, offset in enumerate(range(0, lines_each * LINE_BYTES, burst_beats * DATA_BYTES)):
            items.append(dma.start_read(base + offset, burst_beats, ids[index % len(ids)]))
        await dma.wait_all(items)
        missed = sum(model.read_bursts for model in env.axi) - reads
        assert missed == lines_each, f"{name}: {missed} memory reads for {lines_each} lines that were never cached"
        figures[name] = rate(env.io_beats["r"])
        await settle(env)
    met = True
    for name, reads in figures.items():
        met &= env.report(f"I/O read beats per cycle, full lines missing in the L2, {name}", reads, 1.0)
    assert met, f"I/O read misses move fewer than one beat a cycle: {figures}"
