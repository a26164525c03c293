import os
import random

import cocotb

from tb.axi_memory import MemoryConfig
from tb.l1_model import L1Config, Load, Store
from tb.latency_probe import LatencyProbe
from tb.protocol import LINE_BYTES, NUM_PORTS, line_of
from tb.traffic import ValueSource, warm
from top_common import finish, start_env

FOOTPRINT_BASE = 0x1000_0000
FOOTPRINT_LINES = (1 << 20) // LINE_BYTES
WINDOW = 20_000
BANDWIDTH_TARGET = 3.2
HIT_LATENCY_TARGET = 14
RAM = MemoryConfig(read_latency=150, read_jitter=0)
SMALL_L1 = L1Config(sets=64, ways=2, misses=20, writebacks=12, rsp_credits=8, dat_credits=15, snp_credits=8)


def sharing_program(port, seed):
    rng = random.Random(seed * 101 + port)
    values = ValueSource(port)
    while True:
        addr = FOOTPRINT_BASE + rng.randrange(FOOTPRINT_LINES) * LINE_BYTES + rng.randrange(8) * 8
        if rng.random() < 0.8:
            yield Load(addr)
        else:
            yield Store(addr, values.next())


async def warm_footprint(env):
    # the warm-up runs against a 20-cycle memory to save simulation time, since only the traffic after it is measured
    for model in env.axi:
        model.config.read_latency = 20
    for port, l1 in enumerate(env.l1s):
        l1.run(warm(FOOTPRINT_BASE, FOOTPRINT_LINES, port, NUM_PORTS))
    await env.wait_idle(limit=200_000)
    for model in env.axi:
        model.config.read_latency = 150


@cocotb.test()
async def use_case1_bandwidth(dut):
    env = await start_env(dut, l1_config=SMALL_L1, memory_config=RAM, seed=21)
    await warm_footprint(env)
    reads_after_warm = sum(model.read_bursts for model in env.axi)
    # the profile build must expose every internal point of the breakdown
    probe = LatencyProbe(env, required=bool(os.environ.get("ALQ_PROFILE")))

    for port, l1 in enumerate(env.l1s):
        l1.run(sharing_program(port, 21))
    await env.cycles(2_000)
    probe.start()
    beats = env.packed.dat_beats
    rsp = env.packed.rsp_messages
    req = env.packed.req_sent
    srsp = env.packed.srsp_sent
    await env.cycles(WINDOW)
    beats = env.packed.dat_beats - beats
    rsp = env.packed.rsp_messages - rsp
    req = env.packed.req_sent - req
    srsp = env.packed.srsp_sent - srsp
    probe.stop()
    for l1 in env.l1s:
        l1.program = None
    await env.wait_idle()
    env.cycle_hooks.clear()
    probe.report(dut._log.info)

    transfers = beats / 2 / WINDOW
    per_port = {"req": req, "rsp": rsp, "dat": beats, "srsp": srsp}
    for channel, count in per_port.items():
        dut._log.info(f"{channel} per port per cycle: {count / NUM_PORTS / WINDOW:.3f}")
    dut._log.info(f"requests open on average: {probe.occupancy['requests open'].mean:.1f}")
    dut._log.info(f"memory reads after warm-up: {sum(model.read_bursts for model in env.axi) - reads_after_warm}")
    met = env.report("use case 1 line transfers per cycle", transfers, BANDWIDTH_TARGET)
    await finish(env)
    assert met, f"{transfers:.3f} line transfers per cycle, target {BANDWIDTH_TARGET}"


@cocotb.test()
async def use_case1_hit_latency(dut):
    env = await start_env(dut, memory_config=RAM, seed=22)
    base = 0x2000_0000
    samples = []
    for index in range(16):
        addr = base + index * 7 * LINE_BYTES
        port = index % NUM_PORTS
        await env.execute(port, Load(addr))
        env.l1s[port].evict(line_of(addr))
        await env.wait_idle()

        # the line now sits in the L2 only
        reader = (port + 3) % NUM_PORTS
        env.latencies.clear()
        before = sum(model.read_bursts for model in env.axi)
        await env.execute(reader, Load(addr))
        assert sum(model.read_bursts for model in env.axi) == before, "expected an L2 hit"
        samples += [latency for _, _, latency in env.latencies]
        await env.wait_idle()
    worst = max(samples)
    dut._log.info(f"hit latency samples: {sorted(samples)}")
    met = env.report("use case 1 uncontended hit first beat cycles", worst, HIT_LATENCY_TARGET, "<=")
    await finish(env)
    assert met, f"first beat after {worst} cycles, target {HIT_LATENCY_TARGET}"
