import random
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from tb.axi_memory import RESP_SLVERR
from tb.l1_model import Load
from tb.protocol import Status, addr_of, bank_of, line_in_bank, line_of
from tb.top_env import TopEnv
from tb.traffic import shared_traffic
from top_common import finish

# register header and chapter readers of the control unit tests
sys.path.append(str(Path(__file__).resolve().parents[1] / "ctrl"))
from regs_header import Registers
from test_alq_regs_doc import NAME, register_map

ALL = 0xFFFF_FFFF
# index ranges of the register map: ports, I/O classes, banks and memory masters
INDEX_COUNTS = {"p": 8, "c": 4, "b": 4, "m": 2}
# sizes of the default build
BUILD = dict(ports=8, banks=4, ways=16, trackers=48, sets=512, io_classes=4, masters=2)
PATTERNS = (ALL, 0, 0xAAAA_AAAA, 0x5555_5555, 0x0F0F_F0F0, 0xF0F0_0F0F)
ERROR_KINDS = ("ECC_CORRECTED", "ECC_UNCORRECTED", "MEM_READ", "MEM_WRITE", "PROTOCOL", "WAY_MASK", "MAINT")
FLUSH_LIMIT = 20_000
# a whole-cache operation visits every way of every bank, at most eight line operations a cycle
FLUSH_MINIMUM = BUILD["banks"] * BUILD["sets"] * BUILD["ways"] // 8
# block reset ends with cycle 2 after rst_ni rises
BLOCK_RESET_CYCLES = 2
FIRST_FREE_CYCLE = BLOCK_RESET_CYCLES + 1
SETUP_CYCLES = (1, 2, FIRST_FREE_CYCLE)


def span(high, low):
    return ((1 << (high - low + 1)) - 1) << low


@dataclass
class Field:
    name: str
    kind: str
    mask: int


@dataclass
class Register:
    name: str
    offset: int
    access: str
    reset: int
    fields: list

    def mask(self, *kinds):
        return sum(field.mask for field in self.fields if field.kind in kinds)


def layouts(regs):
    """Fields of every register that is not a plain counter, from the header's masks and the chapter's bit ranges."""
    irq = [Field(kind.lower().replace("_", " "), "", 1 << getattr(regs, f"ERR_{kind}")) for kind in ERROR_KINDS]
    irq.append(Field("maintenance done", "", regs.IRQ_MAINT_DONE_MASK))
    param0 = [
        Field(name.lower(), "ro", regs.PARAM0_FIELD_MASK << getattr(regs, f"PARAM0_{name}_SHIFT"))
        for name in ("PORTS", "BANKS", "WAYS", "TRACKERS")
    ]
    return {
        "ID": [Field("identifier", "ro", ALL)],
        "VERSION": [Field("minor", "ro", span(7, 0)), Field("major", "ro", span(15, 8))],
        "PARAM0": param0,
        "PARAM1": [
            Field("sets", "ro", regs.PARAM1_SETS_MASK << regs.PARAM1_SETS_SHIFT),
            Field("io_classes", "ro", regs.PARAM1_FIELD_MASK << regs.PARAM1_IO_CLASSES_SHIFT),
            Field("masters", "ro", regs.PARAM1_FIELD_MASK << regs.PARAM1_MASTERS_SHIFT),
        ],
        "STATUS": [Field("init done", "ro", regs.STATUS_INIT_DONE)],
        "PORT_MASK": [Field("ways", "rw", regs.WAY_MASK_ALL)],
        "IO_MASK": [Field("ways", "rw", regs.WAY_MASK_ALL)],
        "IRQ_STATUS": [Field(field.name, "w1c", field.mask) for field in irq],
        "IRQ_ENABLE": [Field(field.name, "rw", field.mask) for field in irq],
        "ERR_INFO": [
            Field("valid", "w1c", regs.ERR_INFO_VALID),
            Field("kind", "ro", regs.ERR_INFO_KIND_MASK << regs.ERR_INFO_KIND_SHIFT),
            Field("bank", "ro", regs.ERR_INFO_BANK_MASK << regs.ERR_INFO_BANK_SHIFT),
            Field("word", "ro", regs.ERR_INFO_WORD_MASK << regs.ERR_INFO_WORD_SHIFT),
            Field("syndrome", "ro", regs.ERR_INFO_SYNDROME_MASK << regs.ERR_INFO_SYNDROME_SHIFT),
        ],
        "ERR_ADDR_LO": [Field("address", "ro", ALL)],
        "ERR_ADDR_HI": [Field("address", "ro", span(15, 0))],
        "INJECT": [
            Field("trigger", "wo", regs.INJECT_TRIGGER),
            Field("double", "rw", regs.INJECT_DOUBLE),
            Field("word", "rw", regs.INJECT_WORD_MASK << regs.INJECT_WORD_SHIFT),
        ],
        "PF_CTRL": [Field("enable", "rw", regs.PF_CTRL_ENABLE_MASK)],
        "PF_DISTANCE": [Field("distance", "rw", regs.PF_DISTANCE_MASK)],
        "PF_THRESHOLD": [Field("threshold", "rw", regs.PF_THRESHOLD_MASK)],
        "MAINT_CMD": [
            Field("operation", "rw", regs.MAINT_OP_MASK << regs.MAINT_OP_SHIFT),
            Field("target", "rw", regs.MAINT_TARGET_MASK << regs.MAINT_TARGET_SHIFT),
        ],
        "MAINT_ADDR_LO": [Field("address", "rw", span(31, 6))],
        "MAINT_ADDR_HI": [Field("address", "rw", span(15, 0))],
        "MAINT_SET_WAY": [
            Field("way", "rw", regs.MAINT_WAY_MASK << regs.MAINT_WAY_SHIFT),
            Field("set", "rw", regs.MAINT_SET_MASK << regs.MAINT_SET_SHIFT),
            Field("bank", "rw", regs.MAINT_BANK_MASK << regs.MAINT_BANK_SHIFT),
        ],
        "MAINT_STATUS": [
            Field("busy", "ro", regs.MAINT_STATUS_BUSY_MASK),
            Field("write error", "ro", regs.MAINT_STATUS_WRITE_ERROR_MASK),
        ],
    }


def access_text(fields):
    """The chapter's access column for a field list, bit 0 named when it differs from the rest."""
    kinds = {field.kind for field in fields}
    if len(kinds) == 1:
        return kinds.pop().upper()
    rest = {field.kind for field in fields if field.mask != 1}
    first = [field.kind for field in fields if field.mask == 1]
    if len(rest) == 1 and first:
        return f"{rest.pop().upper()}, bit 0 {first[0].upper()}"
    return "mixed"


class Findings:
    def __init__(self, dut):
        self.log = dut._log
        self.items = []

    def expect(self, register, field, expected, seen):
        if expected != seen:
            text = f"{register} {field}: expected {expected:#x}, seen {seen:#x}"
            self.log.error(text)
            self.items.append(text)

    def note(self, text):
        self.log.error(text)
        self.items.append(text)

    def verdict(self):
        assert not self.items, f"{len(self.items)} disagreements: " + "; ".join(self.items[:12])


class RegisterBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.env = TopEnv(dut, seed=seed)
        self.regs = Registers()
        self.findings = Findings(dut)
        self.rng = random.Random(seed)
        self.registers = self._registers()
        self.by_name = {register.name: register for register in self.registers}

    def _registers(self):
        regs = self.regs
        fields = layouts(regs)
        registers = []
        for _, name_text, access, reset, _ in register_map():
            name, letter = NAME.match(name_text).groups()
            layout = fields.get(name, [Field("count", "wc", ALL)])
            if letter is None:
                registers.append(Register(name, regs.constants[name], access, int(reset, 16), layout))
                continue
            for index in range(INDEX_COUNTS[letter]):
                registers.append(Register(f"{name}({index})", regs.at(name, index), access, int(reset, 16), layout))
        return registers

    # Transfers are driven here rather than by the APB master of cocotbext-apb, which raises
    # an unexpected pslverr inside its own coroutine and does not report wait states.
    async def exchange(self, offset, write=False, data=0, strb=0xF, prot=0):
        dut = self.dut
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_paddr.value = offset
        dut.s_apb_pwrite.value = int(write)
        dut.s_apb_pwdata.value = data & ALL
        dut.s_apb_pstrb.value = strb if write else 0
        dut.s_apb_pprot.value = prot
        await RisingEdge(dut.clk_i)
        dut.s_apb_penable.value = 1
        waits = 0
        while True:
            await FallingEdge(dut.clk_i)
            if int(dut.s_apb_pready.value):
                break
            waits += 1
            assert waits < 32, f"no pready within 32 cycles at {offset:#06x}"
            await RisingEdge(dut.clk_i)
        value = int(dut.s_apb_prdata.value)
        error = int(dut.s_apb_pslverr.value)
        await RisingEdge(dut.clk_i)
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        return value, error, waits

    async def transfer(self, offset, write=False, data=0, strb=0xF, prot=0):
        value, error, waits = await self.exchange(offset, write, data, strb, prot)
        if waits:
            self.findings.note(f"transfer at {offset:#06x} took {waits} wait states")
        return value, error

    async def read(self, register):
        value, error = await self.transfer(register.offset)
        self.findings.expect(register.name, "pslverr on read", 0, error)
        return value

    async def write(self, register, data, strb=0xF):
        _, error = await self.transfer(register.offset, write=True, data=data, strb=strb)
        self.findings.expect(register.name, "pslverr on write", 0, error)

    def compare(self, register, expected, seen, when):
        """Field by field, then the reserved bits, which read zero."""
        for field in register.fields:
            self.findings.expect(register.name, f"{field.name} {when}", expected & field.mask, seen & field.mask)
        reserved = ALL & ~register.mask("ro", "rw", "w1c", "wo", "wc")
        self.findings.expect(register.name, f"reserved bits {when}", 0, seen & reserved)

    async def check(self, register, expected, when):
        self.compare(register, expected, await self.read(register), when)

    def __getitem__(self, name):
        return self.by_name[name]

    async def irq(self):
        await ClockCycles(self.dut.clk_i, 3)
        return int(self.dut.irq_o.value)


def expected_waits(setup_cycle):
    return max(0, FIRST_FREE_CYCLE - setup_cycle)


class ResetPins:
    """Setup phases, wait states and pready at the pins, numbered by cycle after rst_ni rises."""

    # pready is recorded up to this cycle after every release
    WINDOW = 8

    def __init__(self, dut):
        self.dut = dut
        self.cycle = None
        self.releases = 0
        self.levels = []
        self.transfers = []
        self.open = None
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)

            # in reset, leaving out the first edge of the run, before which the flops may not have seen the reset
            if not int(dut.rst_ni.value):
                if self.cycle is not None:
                    self.levels.append((self.releases, 0, int(dut.s_apb_pready.value)))
                self.cycle = 0
                self.open = None
                continue
            if self.cycle is None:
                continue
            ready = int(dut.s_apb_pready.value)
            if self.cycle == 0:
                self.releases += 1
            self.cycle += 1
            if self.cycle <= self.WINDOW:
                self.levels.append((self.releases, self.cycle, ready))

            # setup and access phases
            if not int(dut.s_apb_psel.value):
                self.open = None
            elif not int(dut.s_apb_penable.value):
                self.open = dict(release=self.releases, setup=self.cycle, offset=int(dut.s_apb_paddr.value), waits=0)
            elif self.open is not None and not ready:
                self.open["waits"] += 1
            elif self.open is not None:
                self.open.update(data=int(dut.s_apb_prdata.value), error=int(dut.s_apb_pslverr.value))
                self.transfers.append(self.open)
                self.open = None

    def first(self, release):
        return next((entry for entry in self.transfers if entry["release"] == release), None)


async def to_setup_cycle(dut, setup):
    """From the low phase in which rst_ni rose to the low phase of the given cycle after it."""
    if setup > 1:
        await ClockCycles(dut.clk_i, setup - 1)
        await FallingEdge(dut.clk_i)


async def early_transfer(bench, setup, offset, write=False, data=0):
    """Starts the block, releasing rst_ni in a low phase, and sets up one transfer in the given cycle after it."""
    pins = ResetPins(bench.dut)
    await bench.env.start(reset_cycles=5)
    await to_setup_cycle(bench.dut, setup)
    value, error, waits = await bench.exchange(offset, write=write, data=data)

    entry = pins.first(1)
    assert entry is not None, f"no transfer at {offset:#06x} seen at the pins"
    assert (entry["offset"], entry["setup"]) == (offset, setup), (
        f"transfer at {entry['offset']:#06x} set up in cycle {entry['setup']}, planned at {offset:#06x} in cycle {setup}")
    bench.findings.expect(f"offset {offset:#06x}", f"wait states, set up in cycle {setup}", expected_waits(setup), waits)
    bench.findings.expect(f"offset {offset:#06x}", f"wait states at the pins, set up in cycle {setup}",
                          expected_waits(setup), entry["waits"])
    return value, error


async def check_reset_values(bench, when):
    """Every register but STATUS, whose bit 0 follows the initialisation, against its reset value."""
    for register in bench.registers:
        if register.name != "STATUS":
            await bench.check(register, register.reset, when)


async def open_bench(dut, seed):
    bench = RegisterBench(dut, seed)
    await bench.env.start()
    await bench.env.wait_started()
    return bench


def lanes(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strb >> lane) & 1)


@cocotb.test()
async def registers_first_cycle_after_reset(dut):
    """A transfer whose setup phase falls in the first cycle after reset completes without wait states."""
    bench = RegisterBench(dut, seed=34)
    identifier = bench["ID"]
    await bench.env.start()
    for hold in (None, 5, 12):
        if hold is not None:
            await bench.env.wait_started()
            await bench.env.reset(hold)
        await bench.check(identifier, identifier.reset, "in the first cycle after reset")
    bench.findings.verdict()


async def control_traffic(bench, written):
    """Back-to-back reads of the identification registers and writes of PF_DISTANCE, each checked."""
    fixed = [bench[name] for name in ("ID", "VERSION", "PARAM0", "PARAM1")]
    distance = bench["PF_DISTANCE"]
    while True:
        register = bench.rng.choice(fixed)
        await bench.check(register, register.reset, "under traffic")
        value = bench.rng.choice([candidate for candidate in range(1, 32) if candidate != distance.reset])
        await bench.write(distance, value)
        written.append(value)
        await bench.check(distance, value, "under traffic")


@cocotb.test()
async def registers_first_cycle_after_block_reset(dut):
    """Reads of ID and VERSION timed from rst_ni, with no wait state from the first cycle after the block's reset."""
    bench = RegisterBench(dut, seed=43)
    env = bench.env
    findings = bench.findings
    pins = ResetPins(dut)
    identifier = bench["ID"]
    version = bench["VERSION"]
    distance = bench["PF_DISTANCE"]

    # hold cycles, traffic at the reset, register read, cycle of its setup phase
    plan = [
        (8, False, identifier, FIRST_FREE_CYCLE),
        (8, False, version, FIRST_FREE_CYCLE),
        (1, False, identifier, FIRST_FREE_CYCLE),
        (1, False, version, FIRST_FREE_CYCLE),
        (3, False, version, FIRST_FREE_CYCLE),
        (12, True, identifier, FIRST_FREE_CYCLE),
        (5, True, version, FIRST_FREE_CYCLE),
        (4, False, identifier, 1),
        (6, True, version, 1),
        (2, False, identifier, 2),
        (3, False, version, 2),
    ]
    reads = []
    traffic_resets = 0
    for step, (hold, traffic, register, setup) in enumerate(plan):
        if step == 0:
            await env.start(reset_cycles=hold)
        elif not traffic:
            await FallingEdge(dut.clk_i)
            await env.reset(hold)
        else:
            # coherent and control traffic, with the reset asserted between two clock edges
            await env.wait_started()
            for port, l1 in enumerate(env.l1s):
                l1.run(shared_traffic(port, 0x40_0000, 48, 100_000, seed=step, idle=0.1))
            written = []
            control = cocotb.start_soon(control_traffic(bench, written))
            await env.cycles(300 + 40 * step)
            await FallingEdge(dut.clk_i)
            await Timer(500, unit="ps")
            selected = int(dut.s_apb_psel.value)
            in_flight = len(env.reference.outstanding)
            control.cancel()
            for l1 in env.l1s:
                l1.program = None
            for name in ("psel", "penable", "pwrite"):
                getattr(dut, f"s_apb_{name}").value = 0
            await env.reset(hold)
            assert selected, f"no APB transfer open at the reset of step {step}"
            assert in_flight, f"no port request outstanding at the reset of step {step}"
            assert written, f"no PF_DISTANCE write before the reset of step {step}"
            traffic_resets += 1

        # rst_ni has just risen, so cycle 1 is under way
        release = pins.releases + 1
        await to_setup_cycle(dut, setup)
        value, error, waits = await bench.exchange(register.offset)
        reads.append((step, release, register, setup, value, error, waits))
        if traffic:
            await bench.check(distance, distance.reset, f"after the reset of step {step}")
        await ClockCycles(dut.clk_i, 4)

    # the pins against the plan
    assert pins.releases == len(plan), f"{pins.releases} releases of rst_ni seen, {len(plan)} planned"
    for step, release, register, setup, value, error, waits in reads:
        when = f"set up in cycle {setup} after release {release}"
        entry = pins.first(release)
        if entry is None:
            findings.note(f"{register.name} {when}: no transfer seen at the pins")
            continue
        findings.expect(register.name, f"offset at the pins, {when}", register.offset, entry["offset"])
        findings.expect(register.name, f"setup cycle, {when}", setup, entry["setup"])
        findings.expect(register.name, f"wait states at the pins, {when}", expected_waits(setup), entry["waits"])
        findings.expect(register.name, f"wait states at the master, {when}", expected_waits(setup), waits)
        findings.expect(register.name, f"prdata, {when}", register.reset, value)
        findings.expect(register.name, f"prdata at the pins, {when}", register.reset, entry["data"])
        findings.expect(register.name, f"pslverr, {when}", 0, error)
    for release, cycle, ready in pins.levels:
        expected = int(cycle > FIRST_FREE_CYCLE)
        if ready != expected:
            findings.note(f"pready {ready} in cycle {cycle} after release {release}")

    # every case of the plan occurred
    covered = {(register.name, setup) for _, _, register, setup, _, _, _ in reads}
    for name in ("ID", "VERSION"):
        for setup in (1, 2, FIRST_FREE_CYCLE):
            assert (name, setup) in covered, f"no read of {name} set up in cycle {setup}"
    assert traffic_resets == 3, f"{traffic_resets} resets under traffic"
    checked = {cycle for _, cycle, _ in pins.levels}
    assert set(range(ResetPins.WINDOW + 1)) <= checked, f"pready seen only in cycles {sorted(checked)}"

    # the ports recover after the last reset
    await env.wait_started()
    for port, l1 in enumerate(env.l1s):
        l1.run(shared_traffic(port, 0x40_0000, 48, 60, seed=99))
    await finish(env)
    dut._log.info("%d reads timed from rst_ni over %d resets, %d under traffic", len(reads), len(plan), traffic_resets)
    findings.verdict()


@cocotb.test()
@cocotb.parametrize(setup=SETUP_CYCLES)
async def registers_flush_after_reset(dut, setup):
    """A flush written in the first cycles after reset is held until the banks are ready and then completes."""
    bench = RegisterBench(dut, seed=44)
    regs = bench.regs
    findings = bench.findings
    command = bench["MAINT_CMD"]
    maint_status = bench["MAINT_STATUS"]
    irq_status = bench["IRQ_STATUS"]
    busy = regs.MAINT_STATUS_BUSY_MASK
    done = regs.IRQ_MAINT_DONE_MASK
    _, error = await early_transfer(bench, setup, command.offset, write=True, data=regs.MAINT_FLUSH_VALUE)
    findings.expect(command.name, f"pslverr, set up in cycle {setup}", 0, error)

    # busy must read set on every poll until the done bit, which is set in the cycle busy clears
    start = bench.env.cycle
    busy_reads = 0
    finished = None
    idle_seen = False
    while bench.env.cycle - start < FLUSH_LIMIT:
        status = await bench.read(maint_status)
        if await bench.read(irq_status) & done:
            finished = bench.env.cycle - start
            break
        if status & busy:
            busy_reads += 1
        elif not idle_seen:
            idle_seen = True
            findings.note(f"MAINT_STATUS read {status:#x} before the done bit, {bench.env.cycle - start} cycles "
                          f"after the command")
        await ClockCycles(dut.clk_i, 32)

    if finished is None:
        findings.note(f"IRQ_STATUS bit 8 not set within {FLUSH_LIMIT} cycles of the command")
    elif finished < FLUSH_MINIMUM:
        findings.note(f"done bit read {finished} cycles after the command, sooner than the {FLUSH_MINIMUM} cycles "
                      f"needed to visit every way")
    when = f"after a flush set up in cycle {setup}"
    await bench.check(maint_status, 0, when)
    await bench.check(irq_status, done, when)
    await bench.check(command, regs.MAINT_FLUSH_VALUE, when)
    dut._log.info("flush set up in cycle %d: busy on %d reads, done bit read %s cycles after the command",
                  setup, busy_reads, finished)
    findings.verdict()
    assert busy_reads and finished is not None, f"flush seen busy on {busy_reads} reads and done after {finished} cycles"


async def refused_write_after_reset(bench, setup, offset, what):
    """A write of a value every mask would take, which must get pslverr and leave every register at reset."""
    _, error = await early_transfer(bench, setup, offset, write=True, data=0x5)
    bench.findings.expect(f"offset {offset:#06x}", f"pslverr on {what}, set up in cycle {setup}", 1, error)
    await check_reset_values(bench, f"after {what} set up in cycle {setup}")
    bench.findings.verdict()


@cocotb.test()
@cocotb.parametrize(setup=SETUP_CYCLES)
async def registers_misaligned_write_after_reset(dut, setup):
    """A write to PORT_MASK(1) plus one in the first cycles after reset completes with pslverr and has no effect."""
    bench = RegisterBench(dut, seed=45)
    await refused_write_after_reset(bench, setup, bench["PORT_MASK(1)"].offset + 1, "a misaligned write")


@cocotb.test()
@cocotb.parametrize(setup=SETUP_CYCLES)
async def registers_unmapped_write_after_reset(dut, setup):
    """A write to an unmapped offset in the first cycles after reset completes with pslverr and has no effect."""
    bench = RegisterBench(dut, seed=46)
    offset = 0x0FF0
    assert offset not in {register.offset for register in bench.registers}, f"{offset:#06x} is mapped"
    await refused_write_after_reset(bench, setup, offset, "an unmapped write")


@cocotb.test()
@cocotb.parametrize(setup=SETUP_CYCLES)
async def registers_read_after_reset(dut, setup):
    """A read of IRQ_ENABLE in the first cycles after reset returns its reset value."""
    bench = RegisterBench(dut, seed=47)
    enable = bench["IRQ_ENABLE"]
    value, error = await early_transfer(bench, setup, enable.offset)
    bench.findings.expect(enable.name, f"prdata, set up in cycle {setup}", enable.reset, value)
    bench.findings.expect(enable.name, f"pslverr, set up in cycle {setup}", 0, error)
    bench.findings.verdict()


@cocotb.test()
async def registers_reset_values(dut):
    """Every register reads its reset value during initialisation, and STATUS shows its end."""
    bench = RegisterBench(dut, seed=35)
    regs = bench.regs
    findings = bench.findings
    await bench.env.start()
    released = bench.env.cycle

    # pready is not checked in the first cycles here, which registers_first_cycle_after_block_reset covers
    await ClockCycles(dut.clk_i, 4)
    status = bench["STATUS"]
    await bench.check(status, status.reset, "during initialisation")
    await check_reset_values(bench, "after reset")
    walked = bench.env.cycle

    while not await bench.read(status) & regs.STATUS_INIT_DONE:
        assert bench.env.cycle - released < 2_000, "STATUS bit 0 not set within 2,000 cycles of reset"
    ready = bench.env.cycle - released
    await bench.check(status, regs.STATUS_INIT_DONE, "after initialisation")
    await bench.env.wait_started()

    # the chapter's reset values against the header's constants and the block's sizes
    findings.expect("ID", "header value", bench["ID"].reset, regs.ID_VALUE)
    findings.expect("VERSION", "header value", bench["VERSION"].reset, regs.VERSION_VALUE)
    findings.expect("IRQ_ENABLE", "header reset", bench["IRQ_ENABLE"].reset, regs.IRQ_ENABLE_RESET)
    findings.expect("PF_DISTANCE", "header reset", bench["PF_DISTANCE"].reset, regs.PF_DISTANCE_RESET)
    findings.expect("PF_THRESHOLD", "header reset", bench["PF_THRESHOLD"].reset, regs.PF_THRESHOLD_RESET)
    findings.expect("PORT_MASK(0)", "header reset", bench["PORT_MASK(0)"].reset, regs.WAY_MASK_ALL)
    for register in bench.registers:
        findings.expect(register.name, "chapter reset in reserved bits", 0,
                        register.reset & ~register.mask("ro", "rw", "w1c", "wo", "wc") & ALL)
        if access_text(register.fields) != register.access:
            findings.note(f"{register.name} access: chapter {register.access}, header fields {access_text(register.fields)}")
    param0 = bench["PARAM0"].reset
    param1 = bench["PARAM1"].reset
    decoded = {
        "ports": param0 >> regs.PARAM0_PORTS_SHIFT & regs.PARAM0_FIELD_MASK,
        "banks": param0 >> regs.PARAM0_BANKS_SHIFT & regs.PARAM0_FIELD_MASK,
        "ways": param0 >> regs.PARAM0_WAYS_SHIFT & regs.PARAM0_FIELD_MASK,
        "trackers": param0 >> regs.PARAM0_TRACKERS_SHIFT & regs.PARAM0_FIELD_MASK,
        "sets": param1 >> regs.PARAM1_SETS_SHIFT & regs.PARAM1_SETS_MASK,
        "io_classes": param1 >> regs.PARAM1_IO_CLASSES_SHIFT & regs.PARAM1_FIELD_MASK,
        "masters": param1 >> regs.PARAM1_MASTERS_SHIFT & regs.PARAM1_FIELD_MASK,
    }
    for name, value in BUILD.items():
        findings.expect("PARAM0" if name in ("ports", "banks", "ways", "trackers") else "PARAM1", name, value,
                        decoded[name])
    dut._log.info("read %d registers by cycle %d after reset, STATUS bit 0 read as set at cycle %d",
                  len(bench.registers), walked - released, ready)
    findings.verdict()


@cocotb.test()
async def registers_read_only(dut):
    """Writes to read-only registers and fields complete without an error and change nothing."""
    bench = await open_bench(dut, seed=36)
    checked = 0
    for register in bench.registers:
        if register.access not in ("RO", "RO, bit 0 W1C"):
            continue
        before = await bench.read(register)
        for pattern in PATTERNS:
            data = pattern & ~register.mask("w1c")
            await bench.write(register, data)
            await bench.check(register, before, f"after writing {data:#x}")
            checked += 1
    assert checked >= 8 * len(PATTERNS), f"only {checked} writes to read-only registers"
    bench.findings.verdict()


@cocotb.test()
async def registers_read_write(dut):
    """Writable fields hold what was written, byte lane by byte lane, and reserved bits read zero."""
    bench = await open_bench(dut, seed=37)
    regs = bench.regs
    refused = 0
    checked = 0
    for register in bench.registers:
        if not register.access.startswith("RW"):
            continue
        writable = register.mask("rw")
        # a non-zero operation starts a maintenance command, and the trigger sends an injection
        keep_clear = register.mask("wo")
        if register.name == "MAINT_CMD":
            keep_clear |= regs.MAINT_OP_MASK << regs.MAINT_OP_SHIFT
        way_mask = register.name.startswith(("PORT_MASK", "IO_MASK"))
        value = register.reset
        patterns = list(PATTERNS) + [bench.rng.getrandbits(32) for _ in range(2)]
        for pattern in patterns:
            data = pattern & ~keep_clear
            if way_mask and not data & writable:
                refused += 1
            else:
                value = data & writable
            await bench.write(register, data)
            await bench.check(register, value, f"after writing {data:#x}")
            checked += 1

        # one byte lane at a time, the others keep their bytes
        for strb in (0x1, 0x2, 0x4, 0x8, 0x6):
            data = ~value & ALL & ~keep_clear
            merged = (value & ~lanes(strb)) | (data & lanes(strb) & writable)
            if way_mask and not merged & writable:
                refused += 1
            else:
                value = merged
            await bench.write(register, data, strb=strb)
            await bench.check(register, value, f"after writing {data:#x} with strobes {strb:#x}")
            checked += 1
    assert refused >= 12, f"only {refused} all-zero way-mask writes"
    assert checked >= 250, f"only {checked} writes to read-write registers"
    bench.findings.verdict()


@cocotb.test()
async def registers_write_one_to_clear(dut):
    """IRQ_STATUS and the capture bit of ERR_INFO clear on a one, with the errors and the flush that set them."""
    bench = await open_bench(dut, seed=38)
    regs = bench.regs
    findings = bench.findings
    status = bench["IRQ_STATUS"]
    info = bench["ERR_INFO"]
    way_mask = 1 << regs.ERR_WAY_MASK
    maint = 1 << regs.ERR_MAINT
    done = regs.IRQ_MAINT_DONE_MASK
    info_fields = (regs.ERR_INFO_VALID | regs.ERR_WAY_MASK << regs.ERR_INFO_KIND_SHIFT)
    kind_and_valid = regs.ERR_INFO_VALID | regs.ERR_INFO_KIND_MASK << regs.ERR_INFO_KIND_SHIFT

    async def capture(expected_offset, when):
        seen = await bench.read(info)
        findings.expect("ERR_INFO", f"valid and kind {when}", info_fields, seen & kind_and_valid)
        bench.compare(info, seen, seen, when)
        findings.expect("ERR_ADDR_LO", f"address {when}", expected_offset, await bench.read(bench["ERR_ADDR_LO"]))
        findings.expect("ERR_ADDR_HI", f"address {when}", 0, await bench.read(bench["ERR_ADDR_HI"]))
        return seen

    # a refused way mask sets its bit and fills the capture
    port_mask = bench["PORT_MASK(1)"]
    await bench.write(port_mask, 0)
    await bench.check(port_mask, regs.WAY_MASK_ALL, "after an all-zero write")
    await bench.check(status, way_mask, "after a refused way mask")
    first = await capture(port_mask.offset, "after a refused way mask")
    findings.expect("irq_o", "with the way-mask kind enabled at reset", 1, await bench.irq())

    # writes of zero, with no strobes or to the other lane leave the bits set
    for data, strb in ((0, 0xF), (ALL, 0), (way_mask, 0x2), (ALL & ~way_mask, 0xF)):
        await bench.write(status, data, strb=strb)
        await bench.check(status, way_mask, f"after writing {data:#x} with strobes {strb:#x}")
    for data in (0, ALL & ~regs.ERR_INFO_VALID):
        await bench.write(info, data)
        await bench.check(info, first, f"after writing {data:#x}")

    # a flush, and a command refused while it is busy
    command = bench["MAINT_CMD"]
    maint_status = bench["MAINT_STATUS"]
    await bench.write(command, regs.MAINT_FLUSH_VALUE)
    await bench.check(maint_status, regs.MAINT_STATUS_BUSY_MASK, "after the starting write")
    refused_command = regs.MAINT_OP_INVALIDATE_VALUE | regs.MAINT_TARGET_SET_WAY_VALUE << regs.MAINT_TARGET_SHIFT
    await bench.write(command, refused_command)
    await bench.check(command, regs.MAINT_FLUSH_VALUE, "after a command refused while busy")
    await bench.check(status, way_mask | maint, "after a command refused while busy")
    await bench.check(info, first, "after a second error")
    start = bench.env.cycle
    while await bench.read(maint_status) & regs.MAINT_STATUS_BUSY_MASK:
        assert bench.env.cycle - start < FLUSH_LIMIT, f"flush still busy after {FLUSH_LIMIT} cycles"
    await bench.check(maint_status, 0, "after the flush")
    await bench.check(status, way_mask | maint | done, "after the flush")
    await bench.check(command, regs.MAINT_FLUSH_VALUE, "after the flush")
    dut._log.info("flush took %d cycles", bench.env.cycle - start)

    # one bit at a time, and bit 8 only with the strobe of its lane
    await bench.write(status, done, strb=0x1)
    await bench.check(status, way_mask | maint | done, "after clearing bit 8 with lane 0 only")
    await bench.write(status, done, strb=0x2)
    await bench.check(status, way_mask | maint, "after clearing bit 8")
    await bench.write(status, way_mask)
    await bench.check(status, maint, "after clearing the way-mask bit")
    findings.expect("irq_o", "with the maintenance kind set and enabled", 1, await bench.irq())
    await bench.write(status, ALL)
    await bench.check(status, 0, "after writing all ones")
    findings.expect("irq_o", "with IRQ_STATUS clear", 0, await bench.irq())

    # freeing the capture lets the next error in
    await bench.write(info, regs.ERR_INFO_VALID)
    freed = await bench.read(info)
    findings.expect("ERR_INFO", "valid after freeing the capture", 0, freed & regs.ERR_INFO_VALID)
    bench.compare(info, freed, freed, "after freeing the capture")
    io_mask = bench["IO_MASK(2)"]
    await bench.write(io_mask, 0xFFFF_0000)
    await bench.check(io_mask, regs.WAY_MASK_ALL, "after a write with no way in its mask bits")
    await capture(io_mask.offset, "after the capture was freed")

    # the enable gates the interrupt
    enable = bench["IRQ_ENABLE"]
    await bench.write(enable, 0)
    findings.expect("irq_o", "with every enable clear", 0, await bench.irq())
    await bench.write(enable, way_mask)
    findings.expect("irq_o", "with only the way-mask enable set", 1, await bench.irq())

    # a failed memory read above 4 GiB fills every bit of the captured address
    await bench.write(info, regs.ERR_INFO_VALID)
    await bench.write(status, ALL)
    addr = 0xFFFF_8765_4340
    line = line_of(addr)
    for model in bench.env.axi:
        model.inject_read_error(line, RESP_SLVERR)
    failed = await bench.env.execute(0, Load(addr))
    assert failed.status == Status.BUS_ERROR, f"load of {addr:#x} ended with {failed.status}"
    await bench.env.wait_idle()
    seen = await bench.read(info)
    expected = (regs.ERR_INFO_VALID | regs.ERR_MEM_READ << regs.ERR_INFO_KIND_SHIFT
                | bank_of(line) << regs.ERR_INFO_BANK_SHIFT)
    findings.expect("ERR_INFO", "valid, kind and bank after a memory read error", expected,
                    seen & (kind_and_valid | regs.ERR_INFO_BANK_MASK << regs.ERR_INFO_BANK_SHIFT))
    bench.compare(info, seen, seen, "after a memory read error")
    await bench.check(bench["ERR_ADDR_LO"], addr & ALL, "after a memory read error")
    await bench.check(bench["ERR_ADDR_HI"], addr >> 32, "after a memory read error")
    await bench.check(status, 1 << regs.ERR_MEM_READ, "after a memory read error")
    await bench.check(bench["CNT_MEM_READ_ERR"], 1, "after a memory read error")
    findings.verdict()


@cocotb.test()
async def registers_write_clears_counters(dut):
    """Every counter reads zero after any write, whatever its data and strobes."""
    bench = await open_bench(dut, seed=39)
    env = bench.env

    # a miss in every bank from every port, reaching both memory masters
    for port in range(INDEX_COUNTS["p"]):
        for bank in range(INDEX_COUNTS["b"]):
            await env.execute(port, Load(addr_of(line_in_bank(0x2_0000 + 16 * port + bank, bank))))
    await env.wait_idle()

    counters = [register for register in bench.registers if register.access == "WC"]
    counted = []
    for register in counters:
        if await bench.read(register):
            counted.append(register.name)
    expected = [f"PORT_REQUESTS({port})" for port in range(8)] + [f"BANK_MISSES({bank})" for bank in range(4)]
    expected += [f"MEM_READ_BEATS({master})" for master in range(2)]
    missing = [name for name in expected if name not in counted]
    assert not missing, f"no count in {missing} before the clearing writes"

    for register in counters:
        data = bench.rng.getrandbits(32)
        strb = bench.rng.choice((0x0, 0x1, 0x2, 0x4, 0x8, 0xF))
        await bench.write(register, data, strb=strb)
        await bench.check(register, 0, f"after writing {data:#x} with strobes {strb:#x}")
    env.check()
    dut._log.info("%d of %d counters held a count before the clearing writes", len(counted), len(counters))
    bench.findings.verdict()


@cocotb.test()
async def registers_address_errors(dut):
    """Unmapped and misaligned offsets complete with pslverr and have no effect, and pprot is ignored."""
    bench = await open_bench(dut, seed=40)
    findings = bench.findings
    mapped = {register.offset for register in bench.registers}
    unmapped = [offset for offset in range(0, 0x800, 4) if offset not in mapped]
    unmapped += [0x0800, 0x1000, 0x2000, 0x4000, 0x8000, 0xFFFC]
    for offset in unmapped:
        _, error = await bench.transfer(offset)
        findings.expect(f"offset {offset:#06x}", "pslverr on read", 1, error)
        _, error = await bench.transfer(offset, write=True, data=0)
        findings.expect(f"offset {offset:#06x}", "pslverr on write", 1, error)

    # misaligned writes of a value the register would take
    for register in bench.registers:
        before = await bench.read(register)
        for low in (1, 2, 3):
            _, error = await bench.transfer(register.offset + low)
            findings.expect(register.name, f"pslverr on a read at +{low}", 1, error)
            if register.access.startswith("RW") and register.name != "MAINT_CMD":
                data = ~before & register.mask("rw")
                _, error = await bench.transfer(register.offset + low, write=True, data=data)
                findings.expect(register.name, f"pslverr on a write at +{low}", 1, error)
        if register.access.startswith("RW"):
            await bench.check(register, before, "after misaligned writes")

    # pprot is not checked
    for prot in range(8):
        value, error = await bench.transfer(bench["ID"].offset, prot=prot)
        findings.expect("ID", f"read with pprot {prot}", bench["ID"].reset, value)
        findings.expect("ID", f"pslverr with pprot {prot}", 0, error)
    dut._log.info("%d unmapped offsets checked", len(unmapped))
    findings.verdict()


@cocotb.test()
async def registers_inject_trigger(dut):
    """The trigger bit of INJECT reads zero, and the fields written with it read back."""
    bench = await open_bench(dut, seed=41)
    regs = bench.regs

    # single-bit requests only, left pending in the banks, since no test follows in this run
    for bank in range(INDEX_COUNTS["b"]):
        register = bench[f"INJECT({bank})"]
        word = (bank + 5) & regs.INJECT_WORD_MASK
        data = regs.INJECT_TRIGGER | word << regs.INJECT_WORD_SHIFT | ALL & ~register.mask("rw", "wo")
        await bench.write(register, data)
        await bench.check(register, word << regs.INJECT_WORD_SHIFT, f"after a trigger write {data:#x}")
    bench.findings.verdict()
