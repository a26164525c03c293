import cocotb

from use_case2_common import stream


@cocotb.test()
async def use_case2_streaming_prefetch(dut):
    await stream(dut, prefetch=True)
