import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from regs_header import Registers
from tb.bank_pkg import PKG

PORTS = 8
BANKS = 4
MASTERS = 2
IO_CLASSES = 4
LINE_BITS = 42

# written for the default parameters, so a netlist built at others is refused
if any(name.startswith("ALQ_PARAM_") for name in os.environ):
    raise RuntimeError("tb_alq_ctrl runs only at the default parameters of alq_ctrl")

# bank_events_t, first field most significant
EVENT_FIELDS = [
    ("atomic_forward", 2),
    ("lookup", 2),
    ("hit", 2),
    ("miss", 2),
    ("replay", 14),
    ("snoop", 1),
    ("back_invalidate", 2),
    ("writeback", 2),
    ("victim_hit", 2),
    ("ecc_corrected", 2),
    ("ecc_uncorrected", 2),
]
EVENT_BITS = sum(bits for _, bits in EVENT_FIELDS)
ERR_FIELDS = [("kind", 3), ("line", LINE_BITS), ("word", 3), ("syndrome", 8)]
ERR_BITS = sum(bits for _, bits in ERR_FIELDS)
INJECT_BITS = 5

REPLAY_NAMES = [
    "REPLAY_SET_ALLOC",
    "REPLAY_NO_TRACKER",
    "REPLAY_NO_VICTIM",
    "REPLAY_WAYS_BUSY",
    "REPLAY_SUBBANK_FULL",
    "REPLAY_VICTIM_DRAIN",
    "REPLAY_BEHIND_MAINT",
]
SINGLE_EVENTS = [("snoop", "SNOOPS")]
PIPE_EVENTS = [
    ("lookup", "LOOKUPS"),
    ("hit", "HITS"),
    ("miss", "MISSES"),
    ("back_invalidate", "BACK_INVALIDATES"),
    ("writeback", "WRITEBACKS"),
    ("victim_hit", "VICTIM_HITS"),
    ("atomic_forward", "ATOMIC_FORWARDS"),
]


def pack(fields, values):
    word = 0
    for name, bits in fields:
        word = (word << bits) | (values.get(name, 0) & ((1 << bits) - 1))
    return word


def popcount(value):
    return bin(value).count("1")


class CtrlModel:
    """Register behaviour as the register chapter states it."""

    def __init__(self, regs):
        self.regs = regs
        self.reset()

    def reset(self):
        regs = self.regs
        self.counts = {}
        for bank in range(BANKS):
            for _, name in PIPE_EVENTS + SINGLE_EVENTS:
                self.counts[regs.at(f"BANK_{name}", bank)] = 0
            for name in REPLAY_NAMES:
                self.counts[regs.at(f"BANK_{name}", bank)] = 0
        for port in range(PORTS):
            self.counts[regs.at("PORT_REQUESTS", port)] = 0
        for master in range(MASTERS):
            self.counts[regs.at("MEM_READ_BEATS", master)] = 0
            self.counts[regs.at("MEM_WRITE_BEATS", master)] = 0
        for name in ("ECC_CORRECTED", "ECC_UNCORRECTED", "MEM_READ_ERR", "MEM_WRITE_ERR", "PROTOCOL_ERR"):
            self.counts[getattr(regs, f"CNT_{name}")] = 0
        self.port_mask = [0xFFFF] * PORTS
        self.io_mask = [0xFFFF] * IO_CLASSES
        self.irq_status = 0
        self.irq_enable = regs.IRQ_ENABLE_RESET
        self.capture = None
        self.inject = [(0, 0)] * BANKS

    def add(self, offset, amount):
        self.counts[offset] = (self.counts[offset] + amount) & 0xFFFFFFFF

    def bank_events(self, bank, events):
        regs = self.regs
        for field, name in PIPE_EVENTS:
            self.add(regs.at(f"BANK_{name}", bank), popcount(events[field]))
        for cause, name in enumerate(REPLAY_NAMES):
            per_pipe = [(events["replay"] >> (len(REPLAY_NAMES) * pipe + cause)) & 1 for pipe in range(2)]
            self.add(regs.at(f"BANK_{name}", bank), sum(per_pipe))
        for field, name in SINGLE_EVENTS:
            self.add(regs.at(f"BANK_{name}", bank), events[field])
        self.add(regs.CNT_ECC_CORRECTED, popcount(events["ecc_corrected"]))
        self.add(regs.CNT_ECC_UNCORRECTED, popcount(events["ecc_uncorrected"]))
        if events["ecc_corrected"]:
            self.irq_status |= 1 << regs.ERR_ECC_CORRECTED
        if events["ecc_uncorrected"]:
            self.irq_status |= 1 << regs.ERR_ECC_UNCORRECTED

    def reports(self, reports):
        """Reports of one cycle as (source, report), banks first and then the masters."""
        regs = self.regs
        for source, report in sorted(reports):
            kind = report["kind"]
            self.irq_status |= 1 << kind
            counter = {
                regs.ERR_MEM_READ: regs.CNT_MEM_READ_ERR,
                regs.ERR_MEM_WRITE: regs.CNT_MEM_WRITE_ERR,
                regs.ERR_PROTOCOL: regs.CNT_PROTOCOL_ERR,
            }.get(kind)
            if counter is not None:
                self.add(counter, 1)
        if reports and self.capture is None:
            source, report = sorted(reports)[0]
            ecc = report["kind"] in (regs.ERR_ECC_CORRECTED, regs.ERR_ECC_UNCORRECTED)
            bank = source if ecc else bank_of(report["line"])
            self.capture = dict(
                kind=report["kind"], bank=bank, addr=report["line"] << 6, word=report["word"],
                syndrome=report["syndrome"],
            )

    def mask_write(self, offset, data, strb):
        regs = self.regs
        lanes = sum(0xFF << (8 * lane) for lane in range(4) if (strb >> lane) & 1) & 0xFFFF
        for group, name in ((self.port_mask, "PORT_MASK"), (self.io_mask, "IO_MASK")):
            for index in range(len(group)):
                if regs.at(name, index) == offset:
                    value = (group[index] & ~lanes) | (data & lanes)
                    if value == 0:
                        self.irq_status |= 1 << regs.ERR_WAY_MASK
                        if self.capture is None:
                            self.capture = dict(kind=regs.ERR_WAY_MASK, bank=0, addr=offset, word=0, syndrome=0)
                        return False
                    group[index] = value
                    return True
        raise KeyError(offset)

    def irq(self):
        return (self.irq_status & self.irq_enable) != 0


def bank_of(line):
    fold = 0
    for shift in range(0, 12, 2):
        fold ^= (line >> shift) & 3
    return fold


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.regs = Registers()
        self.model = CtrlModel(self.regs)
        self.rng = random.Random(7)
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
        self.traffic = False
        self.error_rate = 0.0
        self.error_sources = range(BANKS + MASTERS)
        self.inject_seen = []
        self.driving = False

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.init_done_i.value = 0
        self.quiet_inputs()
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.drive_events())
        cocotb.start_soon(self.watch_outputs())
        await ClockCycles(dut.clk_i, 2)

    def quiet_inputs(self):
        dut = self.dut
        dut.bank_ctrl_events_i.value = 0
        dut.bank_ctrl_err_valid_i.value = 0
        dut.bank_ctrl_err_i.value = 0
        dut.mem_ctrl_err_valid_i.value = 0
        dut.mem_ctrl_err_i.value = 0
        dut.mem_ctrl_rbeat_i.value = 0
        dut.mem_ctrl_wbeat_i.value = 0
        dut.ing_ctrl_req_i.value = 0
        dut.maint_ctrl_busy_i.value = 0
        dut.maint_ctrl_done_i.value = 0
        dut.maint_ctrl_wr_err_i.value = 0

    async def drive_events(self):
        dut = self.dut
        rng = self.rng
        regs = self.regs
        while True:
            await FallingEdge(dut.clk_i)
            if not self.traffic:
                if self.driving:
                    self.quiet_inputs()
                    self.driving = False
                continue
            self.driving = True
            events_word = 0
            for bank in range(BANKS):
                events = {name: rng.getrandbits(bits) if rng.random() < 0.5 else 0 for name, bits in EVENT_FIELDS}
                if rng.random() < 0.9:
                    events["ecc_corrected"] = 0
                    events["ecc_uncorrected"] = 0
                self.model.bank_events(bank, events)
                events_word |= pack(EVENT_FIELDS, events) << (bank * EVENT_BITS)
            dut.bank_ctrl_events_i.value = events_word

            requests = rng.getrandbits(PORTS)
            rbeats = rng.getrandbits(MASTERS)
            wbeats = rng.getrandbits(MASTERS)
            for port in range(PORTS):
                self.model.add(regs.at("PORT_REQUESTS", port), (requests >> port) & 1)
            for master in range(MASTERS):
                self.model.add(regs.at("MEM_READ_BEATS", master), (rbeats >> master) & 1)
                self.model.add(regs.at("MEM_WRITE_BEATS", master), (wbeats >> master) & 1)
            dut.ing_ctrl_req_i.value = requests
            dut.mem_ctrl_rbeat_i.value = rbeats
            dut.mem_ctrl_wbeat_i.value = wbeats

            reports = []
            bank_valid = bank_word = mem_valid = mem_word = 0
            for source in range(BANKS + MASTERS):
                if source not in self.error_sources or rng.random() >= self.error_rate:
                    continue
                if source < BANKS:
                    kind = rng.choice([regs.ERR_ECC_CORRECTED, regs.ERR_ECC_UNCORRECTED, regs.ERR_PROTOCOL,
                                       regs.ERR_MEM_READ])
                else:
                    kind = rng.choice([regs.ERR_MEM_READ, regs.ERR_MEM_WRITE])
                report = dict(kind=kind, line=rng.getrandbits(LINE_BITS), word=rng.getrandbits(3),
                              syndrome=rng.getrandbits(8))
                reports.append((source, report))
                if source < BANKS:
                    bank_valid |= 1 << source
                    bank_word |= pack(ERR_FIELDS, report) << (source * ERR_BITS)
                else:
                    mem_valid |= 1 << (source - BANKS)
                    mem_word |= pack(ERR_FIELDS, report) << ((source - BANKS) * ERR_BITS)
            dut.bank_ctrl_err_valid_i.value = bank_valid
            dut.bank_ctrl_err_i.value = bank_word
            dut.mem_ctrl_err_valid_i.value = mem_valid
            dut.mem_ctrl_err_i.value = mem_word
            self.model.reports(reports)

    async def watch_outputs(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            inject = int(dut.ctrl_bank_inject_o.value)
            for bank in range(BANKS):
                fields = (inject >> (bank * INJECT_BITS)) & 0x1F
                if fields >> 4:
                    self.inject_seen.append((bank, (fields >> 3) & 1, fields & 7))

    async def transfer_after_reset(self, setup_cycle, offset, write, data=0):
        """Drive one transfer by hand with its setup phase in the given cycle after a reset of the unit."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 3)

        # the reset ends with cycle 2, as the block's synchronized reset does
        seen = dict(setup_in_reset=None, done=None, slverr=None, rdata=None, starts=[])
        cycle = 0
        while seen["done"] is None:
            await FallingEdge(dut.clk_i)
            cycle += 1
            if cycle == 3:
                dut.rst_ni.value = 1
            if cycle == setup_cycle:
                dut.s_apb_psel_i.value = 1
                dut.s_apb_penable_i.value = 0
                dut.s_apb_pwrite_i.value = int(write)
                dut.s_apb_paddr_i.value = offset
                dut.s_apb_pwdata_i.value = data
                dut.s_apb_pstrb_i.value = 0xF if write else 0
            elif cycle > setup_cycle:
                dut.s_apb_penable_i.value = 1
            await ReadOnly()
            if cycle == setup_cycle:
                seen["setup_in_reset"] = not int(dut.rst_ni.value)
            if int(dut.ctrl_maint_start_o.value):
                seen["starts"].append(PKG.maint_cmd_t.unpack(int(dut.ctrl_maint_cmd_o.value)))
            if cycle > setup_cycle and int(dut.s_apb_pready_o.value):
                seen["done"] = cycle
                seen["slverr"] = int(dut.s_apb_pslverr_o.value)
                seen["rdata"] = int(dut.s_apb_prdata_o.value)
            assert cycle < 12, f"transfer set up in cycle {setup_cycle} did not complete"

        await FallingEdge(dut.clk_i)
        dut.s_apb_psel_i.value = 0
        dut.s_apb_penable_i.value = 0
        dut.s_apb_pwrite_i.value = 0
        return seen

    async def quiesce(self):
        self.traffic = False
        await ClockCycles(self.dut.clk_i, 6)

    async def read(self, offset, error=False):
        return await self.apb.read(offset, error_expected=error)

    async def write(self, offset, data, strb=0xF, error=False):
        await self.apb.write(offset, data, strb=strb, error_expected=error)

    async def check_counts(self):
        for offset, expected in self.model.counts.items():
            value = await self.read(offset)
            assert value == expected, f"counter at {offset:#06x} reads {value}, expected {expected}"

    async def check_error_log(self):
        regs = self.regs
        assert await self.read(regs.IRQ_STATUS) == self.model.irq_status
        info = await self.read(regs.ERR_INFO)
        capture = self.model.capture
        assert (info & regs.ERR_INFO_VALID) == (capture is not None)
        if capture is not None:
            assert (info >> regs.ERR_INFO_KIND_SHIFT) & regs.ERR_INFO_KIND_MASK == capture["kind"]
            assert (info >> regs.ERR_INFO_BANK_SHIFT) & regs.ERR_INFO_BANK_MASK == capture["bank"]
            assert (info >> regs.ERR_INFO_WORD_SHIFT) & regs.ERR_INFO_WORD_MASK == capture["word"]
            assert (info >> regs.ERR_INFO_SYNDROME_SHIFT) & regs.ERR_INFO_SYNDROME_MASK == capture["syndrome"]
            address = await self.read(regs.ERR_ADDR_LO) | (await self.read(regs.ERR_ADDR_HI) << 32)
            assert address == capture["addr"], f"captured address {address:#x}, expected {capture['addr']:#x}"
        await ClockCycles(self.dut.clk_i, 2)
        assert int(self.dut.irq_o.value) == self.model.irq()


@cocotb.test()
async def identification(dut):
    bench = Bench(dut)
    await bench.start()
    regs = bench.regs
    assert await bench.read(regs.ID) == regs.ID_VALUE
    assert await bench.read(regs.VERSION) == regs.VERSION_VALUE
    param0 = await bench.read(regs.PARAM0)
    fields = {
        name: (param0 >> getattr(regs, f"PARAM0_{name}_SHIFT")) & regs.PARAM0_FIELD_MASK
        for name in ("PORTS", "BANKS", "WAYS", "TRACKERS")
    }
    assert fields == dict(PORTS=8, BANKS=4, WAYS=16, TRACKERS=48), fields
    param1 = await bench.read(regs.PARAM1)
    assert (param1 >> regs.PARAM1_SETS_SHIFT) & regs.PARAM1_SETS_MASK == 512
    assert (param1 >> regs.PARAM1_IO_CLASSES_SHIFT) & regs.PARAM1_FIELD_MASK == IO_CLASSES
    assert (param1 >> regs.PARAM1_MASTERS_SHIFT) & regs.PARAM1_FIELD_MASK == MASTERS
    assert await bench.read(regs.STATUS) == 0
    dut.init_done_i.value = 1
    assert await bench.read(regs.STATUS) == regs.STATUS_INIT_DONE
    # read-only registers ignore writes
    await bench.write(regs.ID, 0)
    assert await bench.read(regs.ID) == regs.ID_VALUE


@cocotb.test()
async def unmapped_addresses(dut):
    bench = Bench(dut)
    await bench.start()
    regs = bench.regs
    unmapped = [0x0014, 0x0098, 0x0100, 0x0180, 0x01FC, 0x043C, 0x047C, 0x0520, 0x0550, 0x0600, 0xFFFC,
                0x0070, 0x00B4, regs.ID + 1, regs.at("PORT_MASK", 0) + 2]
    for offset in unmapped:
        await bench.read(offset, error=True)
        await bench.write(offset, 0xFFFFFFFF, error=True)
    mapped = [regs.ID, regs.STATUS, regs.at("IO_MASK", 3), regs.at("INJECT", 3), regs.at("BANK_VICTIM_HITS", 3),
              regs.at("BANK_REPLAY_BEHIND_MAINT", 3), regs.at("BANK_ATOMIC_FORWARDS", 3),
              regs.at("PORT_REQUESTS", 7), regs.at("MEM_WRITE_BEATS", 1), regs.CNT_PROTOCOL_ERR, regs.ERR_ADDR_HI]
    for offset in mapped:
        await bench.read(offset)
    # an error leaves the masks untouched
    assert await bench.read(regs.at("PORT_MASK", 0)) == 0xFFFF


@cocotb.test()
async def way_masks(dut):
    bench = Bench(dut)
    await bench.start()
    regs = bench.regs
    model = bench.model
    rng = bench.rng
    for index in range(PORTS):
        assert await bench.read(regs.at("PORT_MASK", index)) == regs.WAY_MASK_ALL
    for index in range(IO_CLASSES):
        assert await bench.read(regs.at("IO_MASK", index)) == regs.WAY_MASK_ALL
    for _ in range(60):
        name, count = rng.choice([("PORT_MASK", PORTS), ("IO_MASK", IO_CLASSES)])
        index = rng.randrange(count)
        offset = regs.at(name, index)
        data = 0 if rng.random() < 0.25 else rng.getrandbits(16) | (rng.getrandbits(16) << 16)
        strb = rng.choice([0xF, 0x1, 0x2, 0x3, 0xC])
        model.mask_write(offset, data, strb)
        await bench.write(offset, data, strb=strb)
        assert await bench.read(offset) == (model.port_mask + model.io_mask)[
            index if name == "PORT_MASK" else PORTS + index
        ]
    outputs = int(dut.ctrl_bank_port_mask_o.value)
    assert [(outputs >> (16 * port)) & 0xFFFF for port in range(PORTS)] == model.port_mask
    outputs = int(dut.ctrl_bank_io_mask_o.value)
    assert [(outputs >> (16 * index)) & 0xFFFF for index in range(IO_CLASSES)] == model.io_mask
    assert model.irq_status & (1 << regs.ERR_WAY_MASK)
    await bench.check_error_log()
    assert int(dut.irq_o.value) == 1

    # clearing the flag and the capture drops the interrupt
    await bench.write(regs.IRQ_STATUS, 1 << regs.ERR_WAY_MASK)
    await bench.write(regs.ERR_INFO, regs.ERR_INFO_VALID)
    model.irq_status = 0
    model.capture = None
    await bench.check_error_log()


@cocotb.test()
async def event_counters(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    for _ in range(3):
        bench.traffic = True
        await ClockCycles(dut.clk_i, bench.rng.randint(200, 600))
        await bench.quiesce()
        await bench.check_counts()
        # a write clears a counter whatever the data
        for offset in bench.rng.sample(sorted(model.counts), 12):
            await bench.write(offset, bench.rng.getrandbits(32))
            model.counts[offset] = 0
        await bench.check_counts()


@cocotb.test()
async def counter_wrap(dut):
    bench = Bench(dut)
    await bench.start()
    regs = bench.regs
    offset = regs.at("PORT_REQUESTS", 5)
    # preload through the hierarchy to reach the top of the range quickly
    counter = dut.u_counts.g_port_count[5].u_count.count_q
    await FallingEdge(dut.clk_i)
    counter.value = 0xFFFFFFFE
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        dut.ing_ctrl_req_i.value = 1 << 5
    await FallingEdge(dut.clk_i)
    dut.ing_ctrl_req_i.value = 0
    await ClockCycles(dut.clk_i, 4)
    assert await bench.read(offset) == 1


@cocotb.test()
async def error_log(dut):
    bench = Bench(dut)
    await bench.start()
    regs = bench.regs
    model = bench.model
    await bench.check_error_log()
    for round_index in range(6):
        bench.error_rate = 0.02 if round_index % 2 else 0.3
        bench.traffic = True
        await ClockCycles(dut.clk_i, bench.rng.randint(20, 300))
        await bench.quiesce()
        await bench.check_error_log()
        await bench.check_counts()
        enable = bench.rng.getrandbits(6)
        await bench.write(regs.IRQ_ENABLE, enable)
        model.irq_enable = enable
        clear = bench.rng.getrandbits(6)
        await bench.write(regs.IRQ_STATUS, clear)
        model.irq_status &= ~clear
        if bench.rng.random() < 0.7:
            await bench.write(regs.ERR_INFO, regs.ERR_INFO_VALID)
            model.capture = None
        await bench.check_error_log()
    # a clear with the strobe off leaves the status alone
    before = await bench.read(regs.IRQ_STATUS)
    await bench.write(regs.IRQ_STATUS, 0x3F, strb=0x2)
    assert await bench.read(regs.IRQ_STATUS) == before


@cocotb.test()
async def memory_error_capture(dut):
    # the bank of a memory error comes from its line address
    bench = Bench(dut)
    await bench.start()
    regs = bench.regs
    model = bench.model
    bench.error_sources = range(BANKS, BANKS + MASTERS)
    bench.error_rate = 0.05
    for _ in range(12):
        bench.traffic = True
        await ClockCycles(dut.clk_i, bench.rng.randint(20, 80))
        await bench.quiesce()
        await bench.check_error_log()
        await bench.write(regs.ERR_INFO, regs.ERR_INFO_VALID)
        model.capture = None
    await bench.check_counts()


@cocotb.test()
async def ecc_injection(dut):
    bench = Bench(dut)
    await bench.start()
    regs = bench.regs
    for bank in range(BANKS):
        for double, word in ((0, bank), (1, 7 - bank)):
            bench.inject_seen.clear()
            data = regs.INJECT_TRIGGER | (regs.INJECT_DOUBLE if double else 0) | (word << regs.INJECT_WORD_SHIFT)
            await bench.write(regs.at("INJECT", bank), data)
            await ClockCycles(dut.clk_i, 4)
            assert bench.inject_seen == [(bank, double, word)], bench.inject_seen
            readback = await bench.read(regs.at("INJECT", bank))
            assert readback == data & ~regs.INJECT_TRIGGER
    # writing the fields alone sends no pulse
    bench.inject_seen.clear()
    await bench.write(regs.at("INJECT", 2), regs.INJECT_DOUBLE)
    await ClockCycles(dut.clk_i, 4)
    assert bench.inject_seen == []


@cocotb.test()
async def reset_under_traffic(dut):
    bench = Bench(dut)
    await bench.start()
    regs = bench.regs
    model = bench.model
    bench.error_rate = 0.05
    for _ in range(3):
        await bench.write(regs.at("PORT_MASK", 2), 0x00F0)
        bench.traffic = True
        await ClockCycles(dut.clk_i, bench.rng.randint(50, 200))
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        bench.traffic = False
        await ClockCycles(dut.clk_i, bench.rng.randint(1, 4))
        model.reset()
        bench.quiet_inputs()
        await FallingEdge(dut.clk_i)
        # the setup phase lands in the first cycle after reset
        dut.rst_ni.value = 1
        assert await bench.read(regs.ID) == regs.ID_VALUE
        assert await bench.read(regs.at("PORT_MASK", 2)) == 0xFFFF
        await bench.check_counts()
        await bench.check_error_log()


@cocotb.test()
async def inject_quiet_through_reset(dut):
    """No injection pulse leaves the unit during or after a reset without a trigger write."""
    bench = Bench(dut)
    regs = bench.regs
    pulses = []
    in_reset = []

    # sample mid-cycle, the value a bank takes at the next edge
    async def sample():
        while True:
            await FallingEdge(dut.clk_i)
            inject = int(dut.ctrl_bank_inject_o.value)
            for bank in range(BANKS):
                fields = (inject >> (bank * INJECT_BITS)) & 0x1F
                if fields >> 4:
                    pulses.append((bank, (fields >> 3) & 1, fields & 7, int(dut.rst_ni.value)))

    dut.rst_ni.value = 0
    dut.init_done_i.value = 0
    bench.quiet_inputs()
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 2)
    cocotb.start_soon(sample())
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 16)
    assert pulses == [], pulses

    # one trigger, then a reset in the middle of event traffic
    cocotb.start_soon(bench.drive_events())
    await bench.write(regs.at("INJECT", 1), regs.INJECT_TRIGGER | (5 << regs.INJECT_WORD_SHIFT))
    await ClockCycles(dut.clk_i, 4)
    assert pulses == [(1, 0, 5, 1)], pulses
    pulses.clear()
    for hold in (1, 3):
        bench.traffic = True
        await ClockCycles(dut.clk_i, 40)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        bench.traffic = False
        await ClockCycles(dut.clk_i, hold)
        bench.quiet_inputs()
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 16)
        in_reset.append(list(pulses))
    assert in_reset == [[], []], in_reset

    # a trigger in the first cycle after reset is sent once
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 2)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await bench.write(regs.at("INJECT", 3), regs.INJECT_TRIGGER | regs.INJECT_DOUBLE | (2 << regs.INJECT_WORD_SHIFT))
    await ClockCycles(dut.clk_i, 4)
    assert pulses == [(3, 1, 2, 1)], pulses


@cocotb.test()
async def transfers_set_up_in_reset(dut):
    """A transfer set up in the last two cycles of reset completes as it would after reset."""
    bench = Bench(dut)
    regs = bench.regs
    dut.rst_ni.value = 0
    dut.init_done_i.value = 0
    bench.quiet_inputs()
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 2)

    flush = regs.MAINT_FLUSH_VALUE
    misaligned = regs.at("PORT_MASK", 1) + 1
    unmapped = 0x0FF0
    for setup_cycle in (1, 2, 3):
        wait_states = {1: 2, 2: 1, 3: 0}[setup_cycle]

        async def transfer(offset, write, data=0):
            seen = await bench.transfer_after_reset(setup_cycle, offset, write, data)
            where = f"{'write' if write else 'read'} of {offset:#06x} set up in cycle {setup_cycle}"
            assert seen["setup_in_reset"] == (setup_cycle < 3), where
            assert seen["done"] == setup_cycle + 1 + wait_states, f"{where} completed in cycle {seen['done']}"
            return seen, where

        # flush
        seen, where = await transfer(regs.MAINT_CMD, True, flush)
        assert not seen["slverr"], where
        assert [(cmd.kind, cmd.target) for cmd in seen["starts"]] == [(3, 2)], f"{where} started {seen['starts']}"
        assert await bench.read(regs.MAINT_CMD) == flush, where

        # misaligned and unmapped writes
        seen, where = await transfer(misaligned, True, 0x5)
        assert seen["slverr"], f"{where} completed without pslverr"
        assert await bench.read(regs.at("PORT_MASK", 1)) == regs.WAY_MASK_ALL, where
        seen, where = await transfer(unmapped, True, 0xFFFFFFFF)
        assert seen["slverr"], f"{where} completed without pslverr"
        for port in range(PORTS):
            assert await bench.read(regs.at("PORT_MASK", port)) == regs.WAY_MASK_ALL, where
        assert await bench.read(regs.IRQ_STATUS) == 0, where
        assert not seen["starts"], where

        # a legal write, a read and a misaligned read
        seen, where = await transfer(regs.at("PORT_MASK", 2), True, 0x00F0)
        assert not seen["slverr"], where
        assert await bench.read(regs.at("PORT_MASK", 2)) == 0x00F0, where
        seen, where = await transfer(regs.ID, False)
        assert not seen["slverr"] and seen["rdata"] == regs.ID_VALUE, f"{where} returned {seen['rdata']:#x}"
        seen, where = await transfer(regs.at("PORT_MASK", 0) + 2, False)
        assert seen["slverr"], f"{where} completed without pslverr"
