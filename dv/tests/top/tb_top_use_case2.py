import cocotb

from tb.axi_memory import MemoryConfig
from tb.l1_model import Fence, L1Config, Store
from tb.protocol import LINE_BYTES, NUM_PORTS
from tb.traffic import ValueSource
from top_common import finish, start_env

STREAM_BASE = 0x4000_0000
CAPACITY_LINES = (2 << 20) // LINE_BYTES
LINES_PER_PORT = CAPACITY_LINES * 3 // 2 // NUM_PORTS
WINDOW = 20_000
READ_TARGET = 0.85
STREAM_L1 = L1Config(sets=64, ways=2, misses=24, writebacks=8, rsp_credits=8, dat_credits=15, snp_credits=8)
RAM = MemoryConfig(read_latency=150, read_jitter=0)

# prefetcher registers
PF_CTRL = 0x0200
PF_ISSUED = 0x0210
PF_DROPPED = 0x0214
PF_USED = 0x0218


def stream_program(port):
    values = ValueSource(port)
    base = STREAM_BASE + port * LINES_PER_PORT * LINE_BYTES
    for index in range(LINES_PER_PORT):
        yield Store(base + index * LINE_BYTES, values.next())
    yield Fence()


async def stream(dut, prefetch):
    env = await start_env(dut, l1_config=STREAM_L1, memory_config=RAM, seed=31)
    if prefetch:
        await env.write_register(PF_CTRL, 1)
    for port, l1 in enumerate(env.l1s):
        l1.run(stream_program(port))

    # measure once the cache is full and every miss evicts a dirty line
    while sum(model.write_bursts for model in env.axi) < 64:
        await env.cycles(500)
        assert env.cycle < 200_000, "no dirty victim reached memory"
    beats = sum(model.read_beats for model in env.axi)
    writes = sum(model.write_bursts for model in env.axi)
    await env.cycles(WINDOW)
    lines = (sum(model.read_beats for model in env.axi) - beats) / 2
    written = sum(model.write_bursts for model in env.axi) - writes
    rate = lines / WINDOW
    dut._log.info(f"memory writes per cycle in the window: {written / WINDOW:.3f}")
    dut._log.info(f"most reads open on one master: {max(model.max_reads_open for model in env.axi)}")
    name = "with prefetch" if prefetch else "without prefetch"
    met = env.report(f"use case 2 memory read lines per cycle {name}", rate, READ_TARGET)
    if prefetch:
        issued = await env.read_register(PF_ISSUED)
        dropped = await env.read_register(PF_DROPPED)
        used = await env.read_register(PF_USED)
        name += f" (prefetches issued {issued}, dropped {dropped}, used {used})"
        dut._log.info(name)
        assert issued > 0 and used > 0, "no prefetch was issued and used"
    for l1 in env.l1s:
        l1.program = None
    await finish(env, limit=40_000)
    assert met, f"{rate:.3f} memory read lines per cycle {name}, target {READ_TARGET}"


@cocotb.test()
async def use_case2_streaming(dut):
    await stream(dut, prefetch=False)


@cocotb.test()
async def use_case2_streaming_prefetch(dut):
    await stream(dut, prefetch=True)
