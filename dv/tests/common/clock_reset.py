import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

CLOCK_PERIOD_NS = 2


async def start(dut, idle=None, cycles=3):
    """Start the clock, hold reset for a few cycles with the inputs in idle, then release it."""
    for name, value in (idle or {}).items():
        getattr(dut, name).value = value
    dut.rst_ni.value = 0
    # reset is applied before the first edge, so no checker samples the random state
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_PERIOD_NS, unit="ns").start())
    await ClockCycles(dut.clk_i, cycles)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
