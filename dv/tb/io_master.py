import logging
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event
from cocotbext.axi import AxiBurstType, AxiResp
from cocotbext.axi.axi_channels import (
    AxiARBus,
    AxiARSource,
    AxiAWBus,
    AxiAWSource,
    AxiBBus,
    AxiBSink,
    AxiRBus,
    AxiRSink,
    AxiWBus,
    AxiWSource,
)

from .protocol import line_of
from .reference import COMPLETION_BOUND, CheckFailure

DATA_BYTES = 16
MAX_SIZE = 4
PAGE_BYTES = 4096
INCR = AxiBurstType.INCR
WRAP = AxiBurstType.WRAP
FIXED = AxiBurstType.FIXED
WRAP_LENGTHS = (2, 4, 8, 16)


def beat_lanes(addr, length, size, burst):
    """Address and byte lanes of every beat of a burst: (address, lowest lane, highest lane)."""
    width = 1 << size
    aligned = addr & ~(width - 1)
    span = width * length
    wrap_base = addr & ~(span - 1)
    beats = []
    for index in range(length):
        if burst == FIXED or index == 0:
            beat = addr
        elif burst == INCR:
            beat = aligned + index * width
        else:
            beat = wrap_base + (addr - wrap_base + index * width) % span
        low = beat % DATA_BYTES
        high = ((beat & ~(width - 1)) % DATA_BYTES) + width - 1
        beats.append((beat, low, high))
    return beats


def lane_mask(low, high):
    return ((1 << (high + 1)) - 1) & ~((1 << low) - 1)


def legal(addr, length, size, burst):
    if not 1 <= length <= (256 if burst == INCR else 16) or size > MAX_SIZE:
        return False
    width = 1 << size
    if burst == WRAP:
        return length in WRAP_LENGTHS and addr % width == 0
    if burst == INCR:
        return (addr & ~(width - 1)) // PAGE_BYTES == ((addr & ~(width - 1)) + width * length - 1) // PAGE_BYTES
    return True


@dataclass
class IoBurst:
    write: bool
    ident: int
    addr: int
    length: int
    size: int
    burst: AxiBurstType
    io_class: int
    beats: list
    data: list = field(default_factory=list)
    strobes: list = field(default_factory=list)
    submit_cycle: int = 0
    done_cycle: int = -1
    resp: list = field(default_factory=list)
    rdata: list = field(default_factory=list)
    expected_error: set = field(default_factory=set)
    writes: list = field(default_factory=list)
    read: object = None
    event: Event = field(default_factory=Event)

    @property
    def done(self):
        return self.event.is_set()

    @property
    def lines(self):
        seen = []
        for beat, _, _ in self.beats:
            if line_of(beat) not in seen:
                seen.append(line_of(beat))
        return seen

    def visits(self):
        """Beat indices of each line request in beat order, a new one each time the burst changes line."""
        visits = []
        for index, (beat, _, _) in enumerate(self.beats):
            if not visits or visits[-1][0] != line_of(beat):
                visits.append((line_of(beat), []))
            visits[-1][1].append(index)
        return visits

    def pieces(self):
        """Strobed bytes of a write as line requests in beat order, a new one each time the burst changes line."""
        pieces = []
        for (beat, low, high), data, strobe in zip(self.beats, self.data, self.strobes):
            line = line_of(beat)
            if not pieces or pieces[-1][0] != line:
                pieces.append((line, {}))
            written = pieces[-1][1]
            base = beat & ~(DATA_BYTES - 1)
            for lane in range(low, high + 1):
                if strobe >> lane & 1:
                    written[base + lane] = data >> (8 * lane) & 0xFF
        return [(line, word_masks(written)) for line, written in pieces if written]

    def word(self, addr):
        """The 64-bit word at addr from the read data, or None when no beat carried it."""
        for (beat, _, _), data, resp in zip(self.beats, self.rdata, self.resp):
            if beat & ~(DATA_BYTES - 1) == addr & ~(DATA_BYTES - 1) and resp == AxiResp.OKAY:
                return data >> (8 * (addr & 8)) & ((1 << 64) - 1)
        return None


def word_masks(written):
    words = {}
    for byte_addr, value in written.items():
        word_addr = byte_addr & ~7
        shift = (byte_addr & 7) * 8
        mask, data = words.get(word_addr, (0, 0))
        words[word_addr] = (mask | (0xFF << shift), data | (value << shift))
    return words


class DmaMaster:
    """DMA engine on the I/O slave, built on the AXI channel drivers of cocotbext-axi.

    The channel drivers are used directly because the packaged AxiMaster lays bursts out itself: it
    cannot send sparse strobes, splits a WRAP burst at a 4 KiB boundary, and moves the lanes of a
    narrow FIXED burst.
    """

    def __init__(self, dut, clock, reset, reference, cycle, waiter, prefix="s_io_axi", seed=0, io_class=0):
        self.reference = reference
        self.cycle = cycle
        self.waiter = waiter
        self.rng = random.Random(seed)
        self.io_class = io_class
        self.pause_probability = 0.0
        # the channel drivers log every reset edge at INFO
        logging.getLogger(f"cocotb.{dut._name}.{prefix}").setLevel(logging.WARNING)
        self.aw = AxiAWSource(AxiAWBus.from_prefix(dut, prefix), clock, reset, reset_active_level=False)
        self.w = AxiWSource(AxiWBus.from_prefix(dut, prefix), clock, reset, reset_active_level=False)
        self.b = AxiBSink(AxiBBus.from_prefix(dut, prefix), clock, reset, reset_active_level=False)
        self.ar = AxiARSource(AxiARBus.from_prefix(dut, prefix), clock, reset, reset_active_level=False)
        self.r = AxiRSink(AxiRBus.from_prefix(dut, prefix), clock, reset, reset_active_level=False)
        self.id_count = 1 << len(self.aw.bus.awid)
        self.writes_open = {}
        self.reads_open = {}
        self.completed = []
        self.revisited_lines = 0
        # (id, last) of every R beat, kept only when a test sets it to a list
        self.r_log = None
        # The channel sinks run from construction, and before the first reset the block's
        # B and R valid flops hold their random initial values, so beats are taken only once
        # the first reset has ended.
        self.live = False
        cocotb.start_soon(self._collect_b())
        cocotb.start_soon(self._collect_r())

    # errors go to the reference model, which fails the test at its end

    def _error(self, text):
        self.reference.error(self.cycle(), "dma", text)

    # backpressure

    def _pauses(self, hold=0):
        rng = random.Random(self.rng.random())
        probability = self.pause_probability
        for _ in range(hold):
            yield True
        while True:
            yield rng.random() < probability

    def backpressure(self, probability):
        """Valid gaps on AW, W and AR and ready gaps on B and R, each cycle with the given probability."""
        self.pause_probability = probability
        for channel in (self.aw, self.w, self.b, self.ar, self.r):
            if probability:
                channel.set_pause_generator(self._pauses())
            else:
                # clearing the generator leaves the last pause in place
                channel.clear_pause_generator()
                channel.pause = False

    def hold(self, channel, cycles):
        """Holds one channel (aw, w, b, ar or r) for a number of cycles, then returns it to the random gaps."""
        getattr(self, channel).set_pause_generator(self._pauses(cycles))

    # bursts

    def _burst(self, write, addr, length, size, burst, ident, io_class):
        burst = AxiBurstType(burst)
        if not legal(addr, length, size, burst):
            raise ValueError(f"illegal burst {burst.name} addr {addr:#x} length {length} size {size}")
        if not 0 <= ident < self.id_count:
            raise ValueError(f"id {ident} out of range")
        return IoBurst(
            write,
            ident,
            addr,
            length,
            size,
            burst,
            self.io_class if io_class is None else io_class,
            beat_lanes(addr, length, size, burst),
            submit_cycle=self.cycle(),
        )

    def start_write(
        self,
        addr,
        length,
        ident=0,
        size=MAX_SIZE,
        burst=INCR,
        data=None,
        strobes=None,
        io_class=None,
        expected_error=(),
        attributes=None,
    ):
        """Queues a write burst. data and strobes give one 128-bit value and one 16-bit strobe per beat.

        expected_error names lines whose memory fill will fail, which the burst leaves unchanged.
        """
        item = self._burst(True, addr, length, size, burst, ident, io_class)
        item.expected_error = set(expected_error)
        lanes = [lane_mask(low, high) for _, low, high in item.beats]
        item.data = list(data) if data is not None else [self.rng.getrandbits(128) for _ in range(length)]
        item.strobes = [strobe & lane for strobe, lane in zip(strobes, lanes)] if strobes is not None else lanes
        item.writes = self.reference.io_write_begin(ident, item.pieces(), self.cycle())
        failing = [write for write in item.writes if write.line in item.expected_error]
        if failing:
            self.reference.io_write_end(failing, False, self.cycle())
        self.writes_open.setdefault(ident, deque()).append(item)

        aw = self.aw._transaction_obj()
        aw.awid = ident
        aw.awaddr = addr
        aw.awlen = length - 1
        aw.awsize = size
        aw.awburst = int(burst)
        lock, cache, prot, qos = attributes or (0, 0b0011, 0, 0)
        aw.awlock = lock
        aw.awcache = cache
        aw.awprot = prot
        aw.awqos = qos
        aw.awuser = item.io_class
        self.aw.send_nowait(aw)
        for index in range(length):
            beat = self.w._transaction_obj()
            beat.wdata = item.data[index]
            beat.wstrb = item.strobes[index]
            beat.wlast = int(index == length - 1)
            self.w.send_nowait(beat)
        return item

    def start_read(self, addr, length, ident=0, size=MAX_SIZE, burst=INCR, io_class=None, expected_error=(), attributes=None):
        item = self._burst(False, addr, length, size, burst, ident, io_class)
        item.expected_error = set(expected_error)
        item.read = self.reference.io_read_begin(item.lines, self.cycle())
        self.reads_open.setdefault(ident, deque()).append(item)
        ar = self.ar._transaction_obj()
        ar.arid = ident
        ar.araddr = addr
        ar.arlen = length - 1
        ar.arsize = size
        ar.arburst = int(burst)
        lock, cache, prot, qos = attributes or (0, 0b0011, 0, 0)
        ar.arlock = lock
        ar.arcache = cache
        ar.arprot = prot
        ar.arqos = qos
        ar.aruser = item.io_class
        self.ar.send_nowait(ar)
        return item

    def write_line_data(self, addr, payload: bytes, ident=0, io_class=None):
        """Full-width INCR write of line-aligned bytes, in bursts that stop at 4 KiB boundaries."""
        items = []
        offset = 0
        while offset < len(payload):
            start = addr + offset
            room = PAGE_BYTES - start % PAGE_BYTES
            count = min(len(payload) - offset, room, 256 * DATA_BYTES)
            beats = [int.from_bytes(payload[offset + index : offset + index + DATA_BYTES].ljust(DATA_BYTES, b"\0"), "little") for index in range(0, count, DATA_BYTES)]
            items.append(self.start_write(start, len(beats), ident, data=beats, io_class=io_class))
            offset += count
        return items

    def start_word_write(self, addr, value, ident=0, io_class=None):
        """One 8-byte write of an aligned word."""
        shift = 8 * (addr % DATA_BYTES)
        return self.start_write(addr, 1, ident, size=3, data=[value << shift], io_class=io_class)

    async def write(self, addr, length, ident=0, limit=COMPLETION_BOUND, **options):
        item = self.start_write(addr, length, ident, **options)
        await self.wait(item, limit)
        return item

    async def read(self, addr, length, ident=0, limit=COMPLETION_BOUND, **options):
        item = self.start_read(addr, length, ident, **options)
        await self.wait(item, limit)
        return item

    async def wait(self, item, limit=COMPLETION_BOUND):
        if not await self.waiter(lambda: item.done, limit):
            kind = "write" if item.write else "read"
            raise CheckFailure(f"I/O {kind} id {item.ident} addr {item.addr:#x} not answered within {limit} cycles")

    async def wait_all(self, items, limit=COMPLETION_BOUND):
        for item in items:
            await self.wait(item, limit)

    def outstanding(self):
        return sum(len(queue) for queue in self.writes_open.values()) + sum(len(queue) for queue in self.reads_open.values())

    def idle(self):
        return not self.outstanding() and self.aw.empty() and self.w.empty() and self.ar.empty()

    def oldest(self):
        items = [queue[0] for queue in (*self.writes_open.values(), *self.reads_open.values()) if queue]
        return min(items, key=lambda item: item.submit_cycle) if items else None

    def watchdog(self, cycle, bound=COMPLETION_BOUND):
        oldest = self.oldest()
        if oldest is not None and cycle - oldest.submit_cycle > bound:
            kind = "write" if oldest.write else "read"
            text = f"I/O {kind} id {oldest.ident} addr {oldest.addr:#x} issued at cycle {oldest.submit_cycle} has not completed"
            self._error(text)
            raise CheckFailure(f"cycle {cycle}: {text}")

    # responses

    async def _collect_b(self):
        while True:
            response = await self.b.recv()
            if not self.live:
                continue
            ident = int(response.bid)
            resp = AxiResp(int(response.bresp))
            queue = self.writes_open.get(ident)
            if not queue:
                self._error(f"B with id {ident} and no write outstanding on that id")
                continue
            item = queue.popleft()
            item.resp = [resp]
            item.done_cycle = self.cycle()
            expected = AxiResp.SLVERR if item.expected_error & set(item.lines) else AxiResp.OKAY
            if resp != expected:
                self._error(f"write id {ident} addr {item.addr:#x}: B {resp.name}, expected {expected.name}")
            self.reference.io_write_end(item.writes, resp != AxiResp.DECERR, self.cycle())
            self.completed.append(item)
            item.event.set()

    async def _collect_r(self):
        while True:
            beat = await self.r.recv()
            if not self.live:
                continue
            ident = int(beat.rid)
            queue = self.reads_open.get(ident)
            if not queue:
                self._error(f"R beat with id {ident} and no read outstanding on that id")
                continue
            item = queue[0]
            last = int(beat.rlast)
            if self.r_log is not None:
                self.r_log.append((ident, last))
            item.rdata.append(int(beat.rdata))
            item.resp.append(AxiResp(int(beat.rresp)))
            if last != (len(item.rdata) == item.length):
                self._error(f"read id {ident} addr {item.addr:#x}: RLAST {last} on beat {len(item.rdata) - 1} of {item.length}")
            if len(item.rdata) < item.length and not last:
                continue
            queue.popleft()
            item.done_cycle = self.cycle()
            self._check_read(item)
            self.completed.append(item)
            item.event.set()

    def _check_read(self, item):
        # every beat carries the whole 16-byte quarter of the line that holds its address, and a burst
        # that comes back to a line reads it again, so each line request is checked on its own
        lines = set()
        for line, indices in item.visits():
            if line in lines:
                self.revisited_lines += 1
            lines.add(line)
            if line in item.expected_error:
                wrong = [index for index in indices if item.resp[index] != AxiResp.SLVERR]
                if wrong:
                    self._error(f"read id {item.ident} line {line:#x}: beats {wrong} not SLVERR after a memory read error")
                continue
            seen = {}
            for index in indices:
                if item.resp[index] == AxiResp.OKAY:
                    base = item.beats[index][0] & ~(DATA_BYTES - 1)
                    for lane in range(DATA_BYTES):
                        seen[base + lane] = item.rdata[index] >> (8 * lane) & 0xFF
            poison = self.reference.io_read_check(item.read, line, seen, self.cycle(), f"I/O read id {item.ident}")
            if poison is None:
                continue
            for index in indices:
                beat, low, high = item.beats[index]
                base = beat & ~(DATA_BYTES - 1)
                touched = {(base + lane) & ~7 for lane in range(low, high + 1)}
                expected = AxiResp.SLVERR if touched & poison else AxiResp.OKAY
                if item.resp[index] != expected:
                    self._error(
                        f"read id {item.ident} addr {item.addr:#x} beat {index} (line {line:#x}): "
                        f"{item.resp[index].name}, expected {expected.name}"
                    )

    # reset discards every burst in flight

    def reset(self):
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            channel.clear()
        for table in (self.writes_open, self.reads_open):
            for queue in table.values():
                for item in queue:
                    item.event.set()
            table.clear()
        self.reference.io_reset()
