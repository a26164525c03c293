import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from messages import AXI_DECERR

INPUTS = (
    "init_done_i",
    "s_axi_awid_i",
    "s_axi_awvalid_i",
    "s_axi_wlast_i",
    "s_axi_wvalid_i",
    "s_axi_bready_i",
    "s_axi_arid_i",
    "s_axi_arlen_i",
    "s_axi_arvalid_i",
    "s_axi_rready_i",
)


async def start(dut):
    dut.rst_ni.value = Immediate(0)
    for name in INPUTS:
        getattr(dut, name).value = Immediate(0)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def handshake(dut, valid, ready):
    """Hold valid until the cycle in which ready is seen, then return at the falling edge."""
    valid.value = 1
    while True:
        await ReadOnly()
        taken = int(ready.value)
        await FallingEdge(dut.clk_i)
        if taken:
            valid.value = 0
            return


async def writer(dut, rng, bursts, results):
    for _ in range(bursts):
        for _ in range(rng.randrange(3)):
            await FallingEdge(dut.clk_i)
        burst_id = rng.getrandbits(6)
        length = rng.randrange(16)
        dut.s_axi_awid_i.value = burst_id
        await handshake(dut, dut.s_axi_awvalid_i, dut.s_axi_awready_o)
        for beat in range(length + 1):
            while rng.random() < 0.3:
                await FallingEdge(dut.clk_i)
            dut.s_axi_wlast_i.value = int(beat == length)
            await handshake(dut, dut.s_axi_wvalid_i, dut.s_axi_wready_o)
        while True:
            dut.s_axi_bready_i.value = int(rng.random() < 0.6)
            await ReadOnly()
            if int(dut.s_axi_bvalid_o.value) and int(dut.s_axi_bready_i.value):
                assert int(dut.s_axi_bid_o.value) == burst_id, "bid"
                assert int(dut.s_axi_bresp_o.value) == AXI_DECERR, "bresp"
                await FallingEdge(dut.clk_i)
                dut.s_axi_bready_i.value = 0
                break
            await FallingEdge(dut.clk_i)
        results["writes"] += 1


async def reader(dut, rng, bursts, results):
    for index in range(bursts):
        for _ in range(rng.randrange(3)):
            await FallingEdge(dut.clk_i)
        burst_id = rng.getrandbits(6)
        length = 255 if index == 3 else rng.randrange(20)
        dut.s_axi_arid_i.value = burst_id
        dut.s_axi_arlen_i.value = length
        await handshake(dut, dut.s_axi_arvalid_i, dut.s_axi_arready_o)
        beats = 0
        while True:
            dut.s_axi_rready_i.value = int(rng.random() < 0.7)
            await ReadOnly()
            if int(dut.s_axi_rvalid_o.value) and int(dut.s_axi_rready_i.value):
                assert int(dut.s_axi_rid_o.value) == burst_id, "rid"
                assert int(dut.s_axi_rresp_o.value) == AXI_DECERR, "rresp"
                last = int(dut.s_axi_rlast_o.value)
                assert last == (beats == length), f"rlast on beat {beats} of {length + 1}"
                beats += 1
                if last:
                    await FallingEdge(dut.clk_i)
                    dut.s_axi_rready_i.value = 0
                    break
            await FallingEdge(dut.clk_i)
        results["reads"] += 1


# cycle watchdog: a slave that stops answering fails here instead of hanging
@cocotb.test(timeout_time=100, timeout_unit="us")
async def decerr_bursts(dut):
    rng = random.Random(17)
    await start(dut)

    # closed until initialisation is done, whatever the master asks
    dut.s_axi_awvalid_i.value = 1
    dut.s_axi_arvalid_i.value = 1
    dut.s_axi_wvalid_i.value = 1
    for _ in range(20):
        await ReadOnly()
        assert not int(dut.s_axi_awready_o.value), "awready during initialisation"
        assert not int(dut.s_axi_arready_o.value), "arready during initialisation"
        assert not int(dut.s_axi_wready_o.value), "wready during initialisation"
        await FallingEdge(dut.clk_i)
    dut.s_axi_awvalid_i.value = 0
    dut.s_axi_arvalid_i.value = 0
    dut.s_axi_wvalid_i.value = 0
    dut.init_done_i.value = 1

    results = {"writes": 0, "reads": 0}
    write = cocotb.start_soon(writer(dut, rng, 60, results))
    read = cocotb.start_soon(reader(dut, random.Random(18), 60, results))
    await write
    await read
    assert results == {"writes": 60, "reads": 60}
