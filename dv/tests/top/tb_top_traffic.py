import random

import cocotb

from tb.axi_memory import MemoryConfig
from tb.l1_model import Fence, L1Config, Load, Store
from tb.protocol import LINE_BYTES, NUM_PORTS
from tb.traffic import ValueSource
from top_common import finish, start_env

SET_STRIDE = 4096 * LINE_BYTES
HOT_BASE = 0x6000_0000


def hot_lines():
    # 24 lines in each of two L2 sets, more than the ways, plus 16 lines spread over the banks
    lines = [HOT_BASE + way * SET_STRIDE + set_index * LINE_BYTES for set_index in (0, 5) for way in range(24)]
    lines += [HOT_BASE + 0x1_0000 + index * LINE_BYTES for index in range(16)]
    return lines


def random_program(port, seed, operations):
    rng = random.Random(seed * 71 + port)
    values = ValueSource(port)
    lines = hot_lines()
    for _ in range(operations):
        choice = rng.random()
        if choice < 0.05:
            yield None
            continue
        line = rng.choice(lines[:6]) if rng.random() < 0.3 else rng.choice(lines)
        addr = line + rng.randrange(8) * 8
        if rng.random() < 0.7:
            yield Load(addr)
        else:
            yield Store(addr, values.next())
    yield Fence()


def stressed_l1s(seed):
    rng = random.Random(seed)
    configs = []
    for _ in range(NUM_PORTS):
        configs.append(
            L1Config(
                sets=2,
                ways=2,
                misses=rng.choice((1, 2, 4, 8)),
                writebacks=rng.choice((1, 2, 4)),
                rsp_credits=rng.randint(1, 15),
                dat_credits=rng.randint(1, 15),
                snp_credits=rng.randint(1, 15),
                credit_delay=rng.choice((0, 3, 12)),
                evict_rate=0.01,
            )
        )
    return configs


def pause_senders(env, seed, rate=0.2):
    rng = random.Random(seed)

    def hook(cycle):
        for port in env.ports:
            for channel in ("req", "srsp"):
                if rng.random() < rate:
                    port.paused.add(channel)
                else:
                    port.paused.discard(channel)

    env.cycle_hooks.append(hook)


THROTTLED_MEMORY = MemoryConfig(read_latency=60, read_jitter=80, write_latency=10, write_jitter=60, ar_ready=0.6, aw_ready=0.6, w_ready=0.6)


@cocotb.test()
async def random_sharing_backpressure(dut):
    env = await start_env(dut, l1_config=stressed_l1s(41), memory_config=THROTTLED_MEMORY, seed=41)
    pause_senders(env, 41)
    for port, l1 in enumerate(env.l1s):
        l1.run(random_program(port, 41, 400))
    await finish(env, limit=60_000)
    stores = sum(l1.stats.counts.get("store", 0) for l1 in env.l1s)
    snoops = sum(l1.stats.counts.get(name, 0) for l1 in env.l1s for name in ("snp_inv", "snp_down", "snp_fwd"))
    dut._log.info(f"{stores} stores, {snoops} snoops, {env.reference.checks} checked reads")
    assert stores > 250 and snoops > 150


@cocotb.test()
async def reset_under_traffic(dut):
    env = await start_env(dut, l1_config=stressed_l1s(42), memory_config=THROTTLED_MEMORY, seed=42)
    pause_senders(env, 42)
    for round_index in range(2):
        for port, l1 in enumerate(env.l1s):
            l1.run(random_program(port, 42 + round_index, 100_000))
        await env.cycles(1_000 + 700 * round_index)
        await env.reset(5 + round_index)
        await env.wait_started()
    for port, l1 in enumerate(env.l1s):
        l1.run(random_program(port, 50, 200))
    await finish(env, limit=60_000)
