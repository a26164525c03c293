import sys
from collections import Counter, deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb

from tb.axi_memory import RESP_DECERR, RESP_SLVERR
from tb.l1_model import Atomic, Load, Store
from tb.protocol import AmoOp, ReqMsg, ReqOp, SrspMsg, SrspOp, Status, addr_of, bank_of, line_in_bank, line_of
from tb.top_env import PackedPorts
from top_common import confine, evict_from_l2, finish, start_env
from use_case5_common import FAST_MEMORY

sys.path.append(str(Path(__file__).resolve().parents[1] / "ctrl"))
from regs_header import Registers

# cycles from the edge that completes an erroneous transfer at the pins to the first edge after
# which a read returns the error in IRQ_STATUS, in the capture or in the count
BOUND = 9

REGS = Registers()
ERROR_KINDS = (1 << 7) - 1
CLEAR_ALL = ERROR_KINDS | REGS.IRQ_MAINT_DONE_MASK
MAX_LAG = 48
SWEEP_SHOTS = 60
# further shots of every source that only add to the spread of its IRQ_STATUS latency
SPREAD_SHOTS = 16
SHOT_LIMIT = 3_000
UNDEFINED_OPCODE = 6

# ports of the sources, the decoy and the confined pair that makes victims
DECOY_PORT = 6
UNDEFINED_PORT = 3
ATOMIC_PORT = 4
SRSP_PORT = 5
REFUSED_MASK_PORT = 7
STORE_PORT = 0
EVICT_PORT = 1

# The decoy error is captured and freed before every shot, so that the address registers cannot
# hold the coming error's address before it arrives, whether or not a freed capture keeps its address.
DECOY_ADDR = 0xFEDC_A987_6540


def spot(upper, bank):
    return addr_of(line_in_bank(upper, bank))


def master_of(addr):
    return bank_of(line_of(addr)) >> 1


@dataclass
class Access:
    offset: int
    write: bool = False
    data: int = 0
    # edge that begins the setup phase, None for the first free cycle
    start: int = None
    on_end: object = None
    setup: int = -1
    end: int = -1
    value: int = 0
    error: int = 0
    done: bool = False


class ControlPins:
    """APB master stepped from the cycle loop, so that every transfer begins at a known edge."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.queue = deque()
        self.active = None
        self.in_setup = False

    def step(self, cycle):
        dut = self.dut
        access = self.active
        if access is not None:
            if self.in_setup:
                dut.s_apb_penable.value = 1
                self.in_setup = False
                return
            if not int(dut.s_apb_pready.value):
                return
            access.end = cycle
            access.value = int(dut.s_apb_prdata.value)
            access.error = int(dut.s_apb_pslverr.value)
            access.done = True
            self.active = None
            if access.on_end is not None:
                access.on_end(cycle)
        if self.queue and (self.queue[0].start is None or self.queue[0].start <= cycle):
            self._begin(self.queue.popleft(), cycle)
        elif access is not None:
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0

    def _begin(self, access, cycle):
        dut = self.dut
        access.setup = cycle
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_paddr.value = access.offset
        dut.s_apb_pwrite.value = int(access.write)
        dut.s_apb_pwdata.value = access.data
        dut.s_apb_pstrb.value = 0xF if access.write else 0
        dut.s_apb_pprot.value = 0
        self.active = access
        self.in_setup = True

    async def transfer(self, offset, write=False, data=0, on_end=None):
        access = Access(offset, write, data, on_end=on_end)
        self.queue.append(access)
        assert await self.env.wait_for(lambda: access.done, 64), f"APB transfer at {offset:#06x} not complete"
        assert not access.error, f"pslverr at {offset:#06x}"
        return access

    async def read(self, offset):
        return (await self.transfer(offset)).value

    async def write(self, offset, data):
        await self.transfer(offset, write=True, data=data)


@dataclass
class Shot:
    offset: int
    delay: int
    address: int = None
    # returns true in the cycle whose closing edge completes the source transfer at the pins
    detect: object = None
    reference: int = -1
    irq: int = -1
    beat: int = -1
    read: Access = None


@dataclass
class Source:
    name: str
    kind: int
    fire: object
    counter: int = None
    # captured address, None where the chapter gives none
    address: int = None
    # cycles from IRQ_STATUS to each register, from the timed reads
    lag: dict = field(default_factory=dict)
    # IRQ_STATUS latency of every shot, from irq_o
    irq: list = field(default_factory=list)
    # registers that read the same before and after the error, so that no read can time them
    held: list = field(default_factory=list)

    def latencies(self, name):
        return min(self.irq) + self.lag[name], max(self.irq) + self.lag[name]


class LatencyBench:
    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.control = ControlPins(env)
        self.shot = None
        self.shots = 0
        self.victims = 0
        env.cycle_hooks.append(self._cycle)

    def _cycle(self, cycle):
        shot = self.shot
        if shot is not None:
            if shot.reference < 0 and shot.detect is not None and shot.detect():
                self.referenced(cycle)
            if shot.reference >= 0 and shot.irq < 0 and int(self.dut.irq_o.value):
                shot.irq = cycle
        self.control.step(cycle)

    def referenced(self, cycle):
        # the read's setup phase begins at the edge delay cycles after the one that completes the transfer
        shot = self.shot
        shot.reference = cycle
        shot.read = Access(shot.offset, start=cycle + shot.delay)
        self.control.queue.append(shot.read)

    # transfers at the pins

    def sent(self, channel, port, opcode):
        valid = getattr(self.dut, f"l1_l2_{channel}_valid_i")
        opcodes = getattr(self.dut, f"l1_l2_{channel}_opcode_i")
        width = dict(getattr(PackedPorts, channel.upper()))["opcode"]

        def seen():
            return int(valid.value) >> port & 1 and int(opcodes.value) >> (width * port) & ((1 << width) - 1) == opcode

        return seen

    def read_error(self, master):
        pins = [getattr(self.dut, f"m{master}_axi_{name}") for name in ("rvalid", "rready", "rresp", "rlast")]

        def seen():
            valid, ready, resp, last = (int(pin.value) for pin in pins)
            if valid and ready and resp:
                self.shot.beat = last
                return True
            return False

        return seen

    def write_error(self, master):
        pins = [getattr(self.dut, f"m{master}_axi_{name}") for name in ("bvalid", "bready", "bresp")]

        def seen():
            valid, ready, resp = (int(pin.value) for pin in pins)
            return valid and ready and resp

        return seen

    # capture set up before each shot

    async def clear(self):
        await self.control.write(REGS.ERR_INFO, REGS.ERR_INFO_VALID)
        await self.control.write(REGS.IRQ_STATUS, CLEAR_ALL)

    async def prime(self):
        await self.clear()
        self.env.ports[DECOY_PORT].req.append(ReqMsg(UNDEFINED_OPCODE, DECOY_ADDR, 0))
        for _ in range(40):
            info = await self.control.read(REGS.ERR_INFO)
            if info & REGS.ERR_INFO_VALID:
                break
        assert info & REGS.ERR_INFO_VALID and kind_of(info) == REGS.ERR_PROTOCOL, f"decoy error not captured, ERR_INFO {info:#x}"
        captured = await self.captured()
        assert captured == DECOY_ADDR, f"decoy captured at {captured:#x}"
        await self.clear()

    async def captured(self):
        low = await self.control.read(REGS.ERR_ADDR_LO)
        return await self.control.read(REGS.ERR_ADDR_HI) << 32 | low

    # one injection with one timed read

    async def fire(self, source, offset, delay):
        env = self.env
        await self.prime()
        before = await self.control.read(offset)
        counted = None if source.counter is None else await self.control.read(source.counter)
        # a gap that changes from shot to shot, so that the transfers meet the design in different phases
        await env.cycles(2 + self.shots % 4)
        self.shots += 1
        assert not int(self.dut.irq_o.value), "irq_o high before the error"

        shot = Shot(offset, delay, source.address)
        self.shot = shot
        await source.fire(self, shot)
        finished = await env.wait_for(lambda: shot.read is not None and shot.read.done and shot.irq >= 0, SHOT_LIMIT)
        self.shot = None
        assert shot.reference >= 0, f"{source.name}: the transfer was not seen at the pins"
        assert finished, f"{source.name}: no irq_o or no read {SHOT_LIMIT} cycles after the transfer"
        assert shot.read.setup == shot.read.start, f"{source.name}: read began at {shot.read.setup}, not {shot.read.start}"
        await env.wait_idle()
        await self.check_logged(source, shot.address, counted)

        # irq_o follows IRQ_STATUS by one cycle, and the cycle loop sees it one edge after it rises
        irq = shot.irq - 2 - shot.reference
        assert irq >= 0, f"{source.name}: irq_o rose {shot.irq - shot.reference} cycles after the transfer"
        source.irq.append(irq)
        return self.appeared(source, shot, before), irq

    def appeared(self, source, shot, before):
        offset = shot.offset
        value = shot.read.value
        if offset == REGS.IRQ_STATUS:
            return bool(value >> source.kind & 1)
        if offset == REGS.ERR_INFO:
            if not value & REGS.ERR_INFO_VALID:
                return False
            assert kind_of(value) == source.kind, f"{source.name}: ERR_INFO {value:#x} holds another kind"
            return True
        if offset == source.counter:
            new = (before + 1) & 0xFFFF_FFFF
        else:
            new = shot.address & 0xFFFF_FFFF if offset == REGS.ERR_ADDR_LO else shot.address >> 32
        if before == new:
            assert value == new, f"{source.name}: {offset:#06x} read {value:#x}, {new:#x} before and after the error"
            return None
        assert value in (before, new), f"{source.name}: {offset:#06x} read {value:#x}, neither {before:#x} nor {new:#x}"
        return value == new

    async def check_logged(self, source, address, counted):
        status = await self.control.read(REGS.IRQ_STATUS)
        assert status >> source.kind & 1, f"{source.name}: IRQ_STATUS {status:#x} lacks kind {source.kind}"
        info = await self.control.read(REGS.ERR_INFO)
        assert info & REGS.ERR_INFO_VALID and kind_of(info) == source.kind, f"{source.name}: ERR_INFO {info:#x}"
        if address is not None:
            captured = await self.captured()
            assert captured == address, f"{source.name}: captured {captured:#x}, not {address:#x}"
        if source.counter is not None:
            count = await self.control.read(source.counter)
            assert count == (counted + 1) & 0xFFFF_FFFF, f"{source.name}: count went from {counted} to {count}"

    async def sweep(self, source, name, offset):
        """Finds the lag of a register behind IRQ_STATUS, which irq_o times in every shot.

        A read that finds the new value bounds the lag from above and one that finds the old value
        from below, and the delay walks down and up across the change until the bounds meet.
        """
        lower, upper = -MAX_LAG, MAX_LAG
        delay = min(source.irq, default=0)
        for _ in range(SWEEP_SHOTS):
            new, irq = await self.fire(source, offset, delay)
            if new is None:
                source.held.append(name)
                self.dut._log.info(f"{source.name}: {name} reads its new value already before the error")
                return
            # no register changes before the edge that completes the transfer
            lower = max(lower, -irq)
            if new:
                upper = min(upper, delay - irq)
                delay = max(delay - 1, 0)
            else:
                lower = max(lower, delay - irq + 1)
                delay += 1
            assert lower <= upper, f"{source.name}: {name} does not keep one lag behind IRQ_STATUS"
            if lower == upper:
                source.lag[name] = lower
                low, high = source.latencies(name)
                self.dut._log.info(f"{source.name}: {name} {low} to {high} cycles after the transfer")
                return
        raise AssertionError(f"{source.name}: {name} lag between {lower} and {upper} after {SWEEP_SHOTS} shots")

    async def measure(self, source):
        await self.sweep(source, "IRQ_STATUS", REGS.IRQ_STATUS)
        await self.sweep(source, "ERR_INFO", REGS.ERR_INFO)
        if source.address is not None:
            await self.sweep(source, "ERR_ADDR_LO", REGS.ERR_ADDR_LO)
            await self.sweep(source, "ERR_ADDR_HI", REGS.ERR_ADDR_HI)
        if source.counter is not None:
            await self.sweep(source, "count", source.counter)
        lag = source.lag["IRQ_STATUS"]
        for index in range(SPREAD_SHOTS):
            delay = max(source.irq) + lag - 1 + index % 3
            new, irq = await self.fire(source, REGS.IRQ_STATUS, delay)
            assert new == (irq + lag <= delay), f"{source.name}: IRQ_STATUS read {delay} cycles after an error raised in {irq}"


def kind_of(info):
    return info >> REGS.ERR_INFO_KIND_SHIFT & REGS.ERR_INFO_KIND_MASK


# sources


UNDEFINED_ADDR = spot(0x1234_5670, 1) + 0x28
ATOMIC_UPPER = 0x2345_6780
IDLE_ENTRY = 9
BANKS = 4


async def undefined_request(bench, shot):
    shot.detect = bench.sent("req", UNDEFINED_PORT, UNDEFINED_OPCODE)
    bench.env.ports[UNDEFINED_PORT].req.append(ReqMsg(UNDEFINED_OPCODE, UNDEFINED_ADDR, 0))


# An atomic refused by a pipe that has taken no request since reset is logged a cycle later than
# the ones after it, so the atomics go to both pipes of every bank, and the acknowledgments to every bank.


async def misaligned_atomic(bench, shot):
    shot.detect = bench.sent("req", ATOMIC_PORT, ReqOp.ATOMIC)
    shot.address = spot(ATOMIC_UPPER + bench.shots // BANKS, bench.shots % BANKS)
    refused = await bench.env.execute(ATOMIC_PORT, Atomic(shot.address + 4, AmoOp.ADD, 1))
    assert refused.status == Status.UNSUPPORTED, refused.status


async def idle_acknowledgment(bench, shot):
    shot.detect = bench.sent("srsp", SRSP_PORT, SrspOp.COMP_ACK)
    bank = bench.shots % BANKS
    bench.env.ports[SRSP_PORT].srsp.append(SrspMsg(SrspOp.COMP_ACK, bank << 6 | IDLE_ENTRY))


def failed_read(addr, resp, beats, port):
    first = 0 if beats & 1 else 1

    async def fire(bench, shot):
        master = master_of(addr)
        bench.env.axi[master].inject_read_error(line_of(addr), resp, beats=beats)
        shot.detect = bench.read_error(master)
        failed = await bench.env.execute(port, Load(addr))
        assert failed.status == Status.BUS_ERROR, failed.status
        assert shot.beat == first, f"first failing R beat was beat {shot.beat}, not {first}"

    return fire


def failed_write(upper, bank, resp):
    # every shot writes back a line of its own set, which the confined ports then evict
    async def fire(bench, shot):
        env = bench.env
        addr = spot(upper + bench.victims, bank)
        bench.victims += 1
        shot.address = addr
        line = line_of(addr)
        await env.execute(STORE_PORT, Store(addr, bench.victims))
        assert env.l1s[STORE_PORT].evict(line)
        await env.wait_idle()
        master = master_of(addr)
        env.axi[master].inject_write_error(line, resp)
        shot.detect = bench.write_error(master)
        await evict_from_l2(env, EVICT_PORT, addr)

    return fire


async def refused_mask(bench, shot):
    offset = REGS.at("PORT_MASK", REFUSED_MASK_PORT)
    await bench.control.transfer(offset, write=True, data=0, on_end=bench.referenced)
    mask = await bench.control.read(offset)
    assert mask == REGS.WAY_MASK_ALL, f"PORT_MASK({REFUSED_MASK_PORT}) took the zero write, reads {mask:#x}"


CLEAN_BY_ADDRESS = REGS.MAINT_OP_CLEAN_VALUE << REGS.MAINT_OP_SHIFT


async def refused_command(bench, shot):
    control = bench.control
    if not await control.read(REGS.MAINT_STATUS) & REGS.MAINT_STATUS_BUSY_MASK:
        await control.write(REGS.MAINT_CMD, REGS.MAINT_FLUSH_VALUE)
    assert await control.read(REGS.MAINT_STATUS) & REGS.MAINT_STATUS_BUSY_MASK, "the flush is not busy"
    await control.transfer(REGS.MAINT_CMD, write=True, data=CLEAN_BY_ADDRESS, on_end=bench.referenced)
    command = await control.read(REGS.MAINT_CMD)
    assert command == REGS.MAINT_FLUSH_VALUE, f"MAINT_CMD reads {command:#x} after the refused command"


def sources():
    protocol = dict(kind=REGS.ERR_PROTOCOL, counter=REGS.CNT_PROTOCOL_ERR)
    read = dict(kind=REGS.ERR_MEM_READ, counter=REGS.CNT_MEM_READ_ERR)
    write = dict(kind=REGS.ERR_MEM_WRITE, counter=REGS.CNT_MEM_WRITE_ERR)
    reads = (
        ("SLVERR on both beats", spot(0x3456_7800, 0), RESP_SLVERR, 0b11, 0),
        ("DECERR on both beats", spot(0x3456_7801, 3), RESP_DECERR, 0b11, 1),
        ("SLVERR on the first beat", spot(0x3456_7802, 1), RESP_SLVERR, 0b01, 0),
        ("DECERR on the last beat", spot(0x3456_7803, 2), RESP_DECERR, 0b10, 1),
    )
    writes = (
        ("BRESP SLVERR", 0x4567_8000, 0, RESP_SLVERR),
        ("BRESP DECERR", 0x4568_8000, 2, RESP_DECERR),
    )
    return [
        Source("req undefined opcode", fire=undefined_request, address=UNDEFINED_ADDR & ~63, **protocol),
        Source("req misaligned Atomic", fire=misaligned_atomic, address=spot(ATOMIC_UPPER, 0), **protocol),
        Source("srsp CompAck to an idle entry", fire=idle_acknowledgment, **protocol),
        *(
            Source(f"R {name}", fire=failed_read(addr, resp, beats, port), address=addr, **read)
            for name, addr, resp, beats, port in reads
        ),
        *(
            Source(f"B {name}", fire=failed_write(upper, bank, resp), address=spot(upper, bank), **write)
            for name, upper, bank, resp in writes
        ),
        Source("APB zero way mask", REGS.ERR_WAY_MASK, refused_mask, address=REGS.at("PORT_MASK", REFUSED_MASK_PORT)),
        Source("APB command while busy", REGS.ERR_MAINT, refused_command, address=REGS.MAINT_CMD),
    ]


def span(low, high):
    return f"{low}" if low == high else f"{low}-{high}"


def cell(source, name):
    if name in source.held:
        return "held"
    return span(*source.latencies(name)) if name in source.lag else "-"


def report(dut, measured):
    columns = ("IRQ_STATUS", "ERR_INFO", "ERR_ADDR_LO", "ERR_ADDR_HI", "count")
    width = max(len(source.name) for source in measured)
    dut._log.info(f"{'source':<{width}}  shots  " + "  ".join(f"{name:>11}" for name in columns))
    for source in measured:
        cells = "  ".join(f"{cell(source, name):>11}" for name in columns)
        dut._log.info(f"{source.name:<{width}}  {len(source.irq):>5}  {cells}")
    for source in measured:
        spread = Counter(source.irq)
        if len(spread) > 1:
            shots = ", ".join(f"{latency} in {count}" for latency, count in sorted(spread.items()))
            dut._log.info(f"{source.name}: IRQ_STATUS latency over its shots {shots}")
    longest = max(source.latencies(name)[1] for source in measured for name in source.lag)
    line = f"figure: error log latency, longest = {longest} cycles (bound {BOUND}) [make test]"
    dut._log.info(line)
    print(line, flush=True)


@cocotb.test()
async def error_log_latency(dut):
    env = await start_env(dut, memory_config=FAST_MEMORY)
    await confine(env, (STORE_PORT, EVICT_PORT))
    bench = LatencyBench(env)
    await bench.control.write(REGS.IRQ_ENABLE, ERROR_KINDS)

    measured = sources()
    for source in measured:
        await bench.measure(source)
    while await bench.control.read(REGS.MAINT_STATUS) & REGS.MAINT_STATUS_BUSY_MASK:
        await env.cycles(100)

    report(dut, measured)
    for source in measured:
        assert source.lag["IRQ_STATUS"] == 0, f"{source.name}: reads find IRQ_STATUS {source.lag['IRQ_STATUS']} cycles after irq_o does"
    slow = [
        f"{source.name} {name} {source.latencies(name)[1]}"
        for source in measured
        for name in source.lag
        if source.latencies(name)[1] > BOUND
    ]
    assert not slow, f"latency above the bound of {BOUND} cycles: {', '.join(slow)}"
    await finish(env)
