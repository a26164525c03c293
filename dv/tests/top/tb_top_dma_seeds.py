import cocotb

from tb_top_dma import random_hot_lines


async def hot_lines_revisited(dut, seed):
    env = await random_hot_lines(dut, seed)
    assert env.dma.revisited_lines > 0, "no WRAP read came back to its first line"


@cocotb.test()
async def dma_random_hot_lines_seed_503(dut):
    await hot_lines_revisited(dut, 503)


@cocotb.test()
async def dma_random_hot_lines_seed_522(dut):
    await hot_lines_revisited(dut, 522)


@cocotb.test()
async def dma_random_hot_lines_seed_532(dut):
    await hot_lines_revisited(dut, 532)
