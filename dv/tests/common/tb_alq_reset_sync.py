import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer


@cocotb.test()
async def assert_async_release_sync(dut):
    """Reset reaches the output at once and leaves it on the second clock edge after release."""
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 2)
    for hold in (1, 3, 7):
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for edge in range(3):
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            assert int(dut.rst_no.value) == (edge >= 1), f"edge {edge}"
        await ClockCycles(dut.clk_i, hold)
        # assertion between edges, with no clock edge needed
        await Timer(500, unit="ps")
        dut.rst_ni.value = 0
        await Timer(1, unit="ps")
        await ReadOnly()
        assert int(dut.rst_no.value) == 0
