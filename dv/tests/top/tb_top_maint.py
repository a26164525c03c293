import cocotb

from tb.axi_memory import MemoryConfig
from tb.l1_model import Fence, L1Config, Load, Store
from tb.protocol import LINE_BYTES, NUM_PORTS, line_of
from tb.traffic import ValueSource, shared_traffic
from top_common import finish, reads_issued, start_env

MAINT_CMD = 0x0300
MAINT_STATUS = 0x0310
IRQ_STATUS = 0x0080
IRQ_MAINT_DONE = 1 << 8
FLUSH = 0x23
CLEAN_BY_ADDR = 0x01
CAPACITY_LINES = (2 << 20) // LINE_BYTES
FILL_BASE = 0x8000_0000
TRAFFIC_BASE = 0x1000_0000
TRAFFIC_LINES = 512
FILL_L1 = L1Config(sets=64, ways=2, misses=24, writebacks=8, rsp_credits=8, dat_credits=15, snp_credits=8)


async def run_flush(env, limit=400_000):
    """Start a flush and return its length in cycles, from the write to busy falling."""
    await env.write_register(MAINT_CMD, FLUSH)
    start = env.cycle
    while True:
        status = await env.read_register(MAINT_STATUS)
        if not status & 1:
            break
        assert env.cycle - start < limit, f"flush not complete after {limit} cycles"
        await env.cycles(200)
    cycles = env.cycle - start
    irq = await env.read_register(IRQ_STATUS)
    assert irq & IRQ_MAINT_DONE, f"IRQ_STATUS {irq:#x} has no maintenance-done bit"
    await env.write_register(IRQ_STATUS, IRQ_MAINT_DONE)
    return cycles


def check_memory_image(env):
    """Every word written by a port is in memory with its latest value."""
    wrong = [addr for addr, value in env.reference.memory.items() if env.memory.read(addr) != value]
    assert not wrong, f"{len(wrong)} words differ from the model's image, first at {wrong[0]:#x}"


def check_l1s_empty(env, lines):
    held = [(l1.index, line) for l1 in env.l1s for line in lines if l1.lookup(line) is not None]
    assert not held, f"lines still held in an L1 after the flush: {held[:4]}"


async def check_lines_missing(env, lines):
    """Each line read again from one port is fetched from memory, so none was left valid."""
    for line in lines:
        before = reads_issued(env)
        await env.execute(0, Load(line * LINE_BYTES))
        assert reads_issued(env) == before + 1, f"line {line:#x} was still valid in the L2 after the flush"
    await env.wait_idle()


@cocotb.test()
async def flush_after_traffic(dut):
    env = await start_env(dut, seed=41)
    for port, l1 in enumerate(env.l1s):
        l1.run(shared_traffic(port, TRAFFIC_BASE, TRAFFIC_LINES, 400, read_fraction=0.6, seed=41))
    await env.wait_for(lambda: all(l1.program is None for l1 in env.l1s), 200_000)
    await env.wait_idle()
    lines = sorted({line_of(addr) for addr in env.reference.memory})
    assert lines, "the traffic stored nothing"
    cycles = await run_flush(env)
    dut._log.info(f"flush after traffic: {cycles} cycles")
    await env.wait_idle()
    check_memory_image(env)
    check_l1s_empty(env, range(TRAFFIC_BASE // LINE_BYTES, TRAFFIC_BASE // LINE_BYTES + TRAFFIC_LINES))
    await check_lines_missing(env, lines[:64])
    await finish(env)


@cocotb.test()
async def flush_refused_while_busy(dut):
    env = await start_env(dut, seed=43)
    values = ValueSource(0)
    for index in range(64):
        await env.execute(0, Store(TRAFFIC_BASE + index * LINE_BYTES, values.next()))
    await env.write_register(MAINT_CMD, FLUSH)
    await env.write_register(MAINT_CMD, CLEAN_BY_ADDR)
    # the refusal reaches IRQ_STATUS two cycles after the access phase
    await env.cycles(4)
    irq = await env.read_register(IRQ_STATUS)
    assert irq & (1 << 6), f"a command during a flush was not refused (IRQ_STATUS {irq:#x})"
    assert await env.read_register(MAINT_CMD) == FLUSH, "the refused command replaced the flush"
    while (await env.read_register(MAINT_STATUS)) & 1:
        await env.cycles(100)
    await env.wait_idle()
    check_memory_image(env)
    await finish(env)


def fill_program(port, store):
    values = ValueSource(port)
    share = CAPACITY_LINES // NUM_PORTS
    base = FILL_BASE + port * share * LINE_BYTES
    for index in range(share):
        addr = base + index * LINE_BYTES
        yield Store(addr, values.next()) if store else Load(addr)
    yield Fence()


async def fill(env, store):
    # 2 MiB of consecutive lines give each set of each bank exactly sixteen lines
    for port, l1 in enumerate(env.l1s):
        l1.run(fill_program(port, store))
    await env.wait_for(lambda: all(l1.program is None for l1 in env.l1s), 400_000)
    await env.wait_idle()


@cocotb.test()
async def flush_time_full_cache(dut):
    env = await start_env(dut, l1_config=FILL_L1, memory_config=MemoryConfig(read_latency=150, read_jitter=0),
                          seed=45)
    await fill(env, store=True)
    written = sum(model.write_bursts for model in env.axi)
    dirty_cycles = await run_flush(env)
    lines_written = sum(model.write_bursts for model in env.axi) - written
    await env.wait_idle()
    check_memory_image(env)
    assert lines_written >= CAPACITY_LINES * 9 // 10, f"the flush wrote {lines_written} lines of a dirty cache"

    await fill(env, store=False)
    written = sum(model.write_bursts for model in env.axi)
    clean_cycles = await run_flush(env)
    assert sum(model.write_bursts for model in env.axi) == written, "the flush of a clean cache wrote memory"
    await env.wait_idle()
    check_memory_image(env)

    for name, cycles in (("every line dirty", dirty_cycles), ("every line clean", clean_cycles)):
        text = f"figure: flush of a full cache, {name} = {cycles} cycles [make test]"
        dut._log.info(text)
        print(text, flush=True)
    await finish(env, limit=40_000)
