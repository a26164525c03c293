import random

import cocotb
from cocotbext.axi import AxiResp

from tb.io_master import DATA_BYTES
from tb.l1_model import L1Config
from tb.protocol import LINE_BYTES, NUM_PORTS
from tb_top_dma import clean, core_program, random_dma, read_back, settle, start_dma_env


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
    assert env.dma.revisited_lines > 0, "no WRAP read came back to its first line"


@cocotb.test()
async def dma_random_hot_lines_seed_503(dut):
    await random_hot_lines(dut, 503)


@cocotb.test()
async def dma_random_hot_lines_seed_522(dut):
    await random_hot_lines(dut, 522)


@cocotb.test()
async def dma_random_hot_lines_seed_532(dut):
    await random_hot_lines(dut, 532)
