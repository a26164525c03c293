import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from regs_header import Registers
from tb.bank_pkg import PKG

CMD = PKG.maint_cmd_t


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.regs = Registers()
        bus = ApbBus(
            dut,
            "s_apb",
            signals={"psel": "psel_i", "pwrite": "pwrite_i", "paddr": "paddr_i", "pwdata": "pwdata_i",
                     "pready": "pready_o", "prdata": "prdata_o"},
            optional_signals={"penable": "penable_i", "pstrb": "pstrb_i", "pprot": "pprot_i",
                              "pslverr": "pslverr_o"},
        )
        self.apb = ApbMaster(bus, dut.clk_i)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        self.starts = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.init_done_i.value = 1
        for name in ("bank_ctrl_events_i", "bank_ctrl_err_valid_i", "bank_ctrl_err_i", "mem_ctrl_err_valid_i",
                     "mem_ctrl_err_i", "mem_ctrl_rbeat_i", "mem_ctrl_wbeat_i", "ing_ctrl_req_i",
                     "maint_ctrl_busy_i", "maint_ctrl_done_i", "maint_ctrl_wr_err_i"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.watch())
        await ClockCycles(dut.clk_i, 2)

    async def watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.ctrl_maint_start_o.value):
                self.starts.append(CMD.unpack(int(dut.ctrl_maint_cmd_o.value)))

    async def read(self, offset):
        return int(await self.apb.read(offset))

    async def write(self, offset, value, strb=0xF):
        await self.apb.write(offset, value, strb=strb)

    async def pulse(self, name):
        await FallingEdge(self.dut.clk_i)
        getattr(self.dut, name).value = 1
        await FallingEdge(self.dut.clk_i)
        getattr(self.dut, name).value = 0


@cocotb.test()
async def maint_registers(dut):
    bench = Bench(dut)
    regs = bench.regs
    await bench.start()

    # reset values and read-back
    for name in ("MAINT_CMD", "MAINT_ADDR_LO", "MAINT_ADDR_HI", "MAINT_SET_WAY", "MAINT_STATUS"):
        assert await bench.read(getattr(regs, name)) == 0, f"{name} reset value"
    assert await bench.read(regs.IRQ_ENABLE) == regs.IRQ_ENABLE_RESET
    await bench.write(regs.MAINT_ADDR_LO, 0xDEADBEEF)
    await bench.write(regs.MAINT_ADDR_HI, 0xFFFF1234)
    await bench.write(regs.MAINT_SET_WAY, 0xFFFFFFFF)
    assert await bench.read(regs.MAINT_ADDR_LO) == 0xDEADBEC0
    assert await bench.read(regs.MAINT_ADDR_HI) == 0x1234
    set_way = (regs.MAINT_BANK_MASK << regs.MAINT_BANK_SHIFT) | (regs.MAINT_SET_MASK << regs.MAINT_SET_SHIFT) | (
        regs.MAINT_WAY_MASK << regs.MAINT_WAY_SHIFT)
    assert await bench.read(regs.MAINT_SET_WAY) == set_way
    await bench.write(regs.MAINT_SET_WAY, (2 << 24) | (0x15A << 8) | 9)
    await bench.write(regs.MAINT_SET_WAY, 0x7 << 8, strb=0x2)

    # a zero operation only updates the register
    await bench.write(regs.MAINT_CMD, regs.MAINT_TARGET_SET_WAY_VALUE << regs.MAINT_TARGET_SHIFT)
    assert not bench.starts, "a command with no operation started"
    assert await bench.read(regs.MAINT_CMD) == 0x10

    # a starting write carries the command and the target registers
    await bench.write(regs.MAINT_CMD, regs.MAINT_FLUSH_VALUE)
    assert len(bench.starts) == 1
    cmd = bench.starts[-1]
    assert (cmd.kind, cmd.target) == (3, 2), f"flush sent as {cmd}"
    assert cmd.line == (0x1234 << 26) | (0xDEADBEC0 >> 6), f"line {cmd.line:#x}"
    assert (cmd.bank, cmd.set, cmd.way) == (2, 0x107, 9), f"set and way {cmd}"
    assert await bench.read(regs.MAINT_CMD) == regs.MAINT_FLUSH_VALUE

    # busy: a second start is refused and logged as kind 6 with the command offset
    dut.maint_ctrl_busy_i.value = 1
    assert await bench.read(regs.MAINT_STATUS) & regs.MAINT_STATUS_BUSY_MASK
    await bench.write(regs.MAINT_CMD, regs.MAINT_OP_CLEAN_VALUE)
    assert len(bench.starts) == 1, "a command started while busy"
    assert await bench.read(regs.MAINT_CMD) == regs.MAINT_FLUSH_VALUE, "the busy command was overwritten"
    status = await bench.read(regs.IRQ_STATUS)
    assert status == 1 << regs.ERR_MAINT, f"IRQ_STATUS {status:#x} after a refused command"
    info = await bench.read(regs.ERR_INFO)
    assert info & regs.ERR_INFO_VALID and (info >> regs.ERR_INFO_KIND_SHIFT) & regs.ERR_INFO_KIND_MASK == 6
    assert await bench.read(regs.ERR_ADDR_LO) == regs.MAINT_CMD
    await ClockCycles(dut.clk_i, 2)
    assert int(dut.irq_o.value), "a refused command raised no interrupt"
    await bench.write(regs.ERR_INFO, 1)
    await bench.write(regs.IRQ_STATUS, 0xFFFF)

    # completion sets bit 8, which interrupts only when enabled
    dut.maint_ctrl_wr_err_i.value = 1
    dut.maint_ctrl_busy_i.value = 0
    await bench.pulse("maint_ctrl_done_i")
    assert await bench.read(regs.MAINT_STATUS) == regs.MAINT_STATUS_WRITE_ERROR_MASK
    assert await bench.read(regs.IRQ_STATUS) == regs.IRQ_MAINT_DONE_MASK
    await ClockCycles(dut.clk_i, 2)
    assert not int(dut.irq_o.value), "completion interrupted while disabled"
    await bench.write(regs.IRQ_ENABLE, regs.IRQ_ENABLE_RESET | regs.IRQ_MAINT_DONE_MASK)
    assert await bench.read(regs.IRQ_ENABLE) == regs.IRQ_ENABLE_RESET | regs.IRQ_MAINT_DONE_MASK
    await ClockCycles(dut.clk_i, 2)
    assert int(dut.irq_o.value), "completion did not interrupt when enabled"
    await bench.write(regs.IRQ_STATUS, regs.IRQ_MAINT_DONE_MASK)
    assert await bench.read(regs.IRQ_STATUS) == 0
    await ClockCycles(dut.clk_i, 2)
    assert not int(dut.irq_o.value)

    # a new start once idle
    await bench.write(regs.MAINT_ADDR_LO, 0x40)
    await bench.write(regs.MAINT_ADDR_HI, 0)
    await bench.write(regs.MAINT_CMD, regs.MAINT_OP_INVALIDATE_VALUE)
    assert len(bench.starts) == 2 and bench.starts[-1].kind == 2 and bench.starts[-1].target == 0
    assert bench.starts[-1].line == 1
