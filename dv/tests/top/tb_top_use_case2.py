import cocotb

from use_case2_common import stream


@cocotb.test()
async def use_case2_streaming(dut):
    await stream(dut, prefetch=False)
