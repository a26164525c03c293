import random
from collections import defaultdict, deque
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi import AxiBus, AxiMaster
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

from io_model import LINE_BYTES, BankModel, Memory

FIXED, INCR, WRAP = 0, 1, 2
OKAY, SLVERR = 0, 2
BEAT_BYTES = 16
INIT_CYCLES = 24
WATCHDOG = 20_000
STALL_LIMIT = 2_000


class PortView:
    """The unit's AXI ports under the plain names that cocotbext-axi looks up."""

    def __init__(self, dut, prefix="s_axi"):
        self._log = dut._log
        self._name = dut._name
        self._handles = {}
        for channel in ("aw", "w", "b", "ar", "r"):
            for suffix in ("_i", "_o"):
                for name in dir(dut):
                    if name.startswith(f"{prefix}_{channel}") and name.endswith(suffix):
                        self._handles[name[: -len(suffix)]] = getattr(dut, name)

    def __dir__(self):
        return list(self._handles) + ["_log", "_name"]

    def __getattr__(self, name):
        try:
            return self.__dict__["_handles"][name]
        except KeyError:
            raise AttributeError(name) from None


def beat_addresses(addr, beats, size, burst):
    """Beat addresses of an AXI4 burst."""
    step = 1 << size
    if burst == FIXED:
        return [addr] * beats
    if burst == INCR:
        aligned = addr - addr % step
        return [addr] + [aligned + k * step for k in range(1, beats)]
    total = step * beats
    lower = addr - addr % total
    result = []
    current = addr
    for _ in range(beats):
        result.append(current)
        current += step
        if current >= lower + total:
            current = lower
    return result


def beat_lanes(addr, size):
    step = 1 << size
    first = addr % BEAT_BYTES
    last = (addr - addr % step) % BEAT_BYTES + step - 1
    return range(first, last + 1)


def random_pause(rng, busy):
    while True:
        yield rng.random() < busy


class IoEnv:
    def __init__(self, dut, seed, latency=(8, 8), pop_rate=1.0, commit_rate=1.0, ready_rate=1.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = BankModel(dut, self.rng, latency, pop_rate, commit_rate, ready_rate)
        self.model.on_commit = self._committed
        self.ref = Memory()
        self.cycle = 0
        self.w_accepted = 0
        self.waits = 0
        self.in_reset = False
        self.raw = True
        self.open_bursts = 0
        self.idle_cycles = 0
        self.held = defaultdict(int)
        self.serial = 0
        self.clear_bookkeeping()

    def clear_bookkeeping(self):
        self.records = []
        self.open_records = defaultdict(deque)
        self.id_records = defaultdict(list)
        self.b_pending = defaultdict(deque)
        self.r_pending = defaultdict(deque)
        self.outstanding = 0
        self.w_sent = 0
        self.errors = []
        self.b_seen = 0
        self.r_beats = 0
        self.r_errors = 0
        self.stats = defaultdict(int)
        # bursts in the order their B or last R beat came back
        self.b_order = []
        self.r_order = []

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def check(self):
        self.model.check()
        assert not self.errors, "; ".join(self.errors[:5])

    async def start(self, raw=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.init_done_i.value = 0
        dut.age_i.value = 0
        self.model._drive(0, 0, [None] * 4, None)
        view = PortView(dut)
        self.raw = raw
        # the AXI master keeps one AxUSER for a transfer across pages
        self.model.check_class = raw
        if raw:
            self.aw = AxiAWSource(AxiAWBus.from_prefix(view, "s_axi"), dut.clk_i, dut.rst_ni, False)
            self.w = AxiWSource(AxiWBus.from_prefix(view, "s_axi"), dut.clk_i, dut.rst_ni, False)
            self.b = AxiBSink(AxiBBus.from_prefix(view, "s_axi"), dut.clk_i, dut.rst_ni, False)
            self.ar = AxiARSource(AxiARBus.from_prefix(view, "s_axi"), dut.clk_i, dut.rst_ni, False)
            self.r = AxiRSink(AxiRBus.from_prefix(view, "s_axi"), dut.clk_i, dut.rst_ni, False)
            cocotb.start_soon(self._b_loop())
            cocotb.start_soon(self._r_loop())
        else:
            self.master = AxiMaster(AxiBus.from_prefix(view, "s_axi"), dut.clk_i, dut.rst_ni, False)
        cocotb.start_soon(self.model.run())
        cocotb.start_soon(self._monitor())
        await self.reset()

    async def reset(self, cycles=5):
        dut = self.dut
        self.in_reset = True
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.init_done_i.value = 0
        await ClockCycles(dut.clk_i, cycles)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.released = self.cycle
        await ClockCycles(dut.clk_i, INIT_CYCLES)
        await FallingEdge(dut.clk_i)
        dut.init_done_i.value = 1
        self.init_cycle = self.cycle
        self.in_reset = False

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            dut.age_i.value = self.cycle & 0xFFFF
            if not dut.rst_ni.value or not dut.init_done_i.value:
                ready = [int(getattr(dut, f"s_axi_{name}ready_o").value) for name in ("aw", "w", "ar")]
                if ready != [0, 0, 0]:
                    self.fail(f"ready (aw, w, ar) {ready} during reset or initialisation")
            fired = {}
            for name, direction in (("aw", "i"), ("w", "i"), ("b", "o"), ("ar", "i"), ("r", "o")):
                valid = bool(getattr(dut, f"s_axi_{name}valid_{direction}").value)
                ready = bool(getattr(dut, f"s_axi_{name}ready_{'o' if direction == 'i' else 'i'}").value)
                fired[name] = valid and ready
                if valid and not ready and dut.init_done_i.value:
                    self.held[name] += 1
            if fired["w"]:
                self.w_accepted += 1

            # a raised watchdog ends the test, so no wait in a test can hang it
            if not dut.rst_ni.value:
                self.open_bursts = 0
            else:
                self.open_bursts += fired["aw"] + fired["ar"] - fired["b"]
                self.open_bursts -= fired["r"] and bool(dut.s_axi_rlast_o.value)
            waiting = self.open_bursts > 0 or any(
                getattr(dut, f"s_axi_{name}valid_i").value for name in ("aw", "w", "ar")
            )
            self.idle_cycles = self.idle_cycles + 1 if waiting and not any(fired.values()) else 0
            if self.idle_cycles > STALL_LIMIT:
                raise AssertionError(
                    f"cycle {self.cycle}: no AXI transfer for {STALL_LIMIT} cycles "
                    f"with {self.open_bursts} bursts open"
                )
            if self.cycle > WATCHDOG:
                raise AssertionError(f"cycle {self.cycle}: test still running after {WATCHDOG} cycles")

    # write bursts
    def write_burst(self, awid, addr, beats, size, burst, strobe="random", lock=0, data=None):
        addresses = beat_addresses(addr, beats, size, burst)
        user = (addr >> 12) & 3
        wbeats = []
        burst_record = SimpleNamespace(id=awid, records=[], resp=OKAY, done=False, serial=self.serial)
        self.serial += 1
        current = None
        for index, beat_addr in enumerate(addresses):
            lanes = list(beat_lanes(beat_addr, size))
            if strobe == "all":
                chosen = lanes
            elif strobe == "none":
                chosen = []
            else:
                chosen = [lane for lane in lanes if self.rng.random() < 0.7]
            value = self.rng.getrandbits(128) if data is None else data[index]
            strb = sum(1 << lane for lane in chosen)
            wbeats.append((value, strb, index == beats - 1))
            line = beat_addr >> 6
            if current is None or current.line != line:
                current = SimpleNamespace(
                    line=line, id=awid, bytes={}, last_beat=0, committed=False, burst=burst_record
                )
                burst_record.records.append(current)
            base = beat_addr - beat_addr % BEAT_BYTES
            for lane in chosen:
                current.bytes[(base + lane) % LINE_BYTES] = (value >> (8 * lane)) & 0xFF
            current.last_beat = self.w_sent + index + 1
        self.w_sent += beats

        lines = [record.line for record in burst_record.records]
        if len(set(lines)) < len(lines):
            self.stats["line_revisits"] += 1
        if burst == FIXED and beats > 1:
            self.stats["fixed_multi"] += 1
        if any(strb == 0 for _, strb, _ in wbeats):
            self.stats["empty_beats"] += 1
        for record in burst_record.records:
            full = len(record.bytes) == LINE_BYTES
            self.stats["full_lines" if full else "partial_lines"] += 1
            record.failed = record.line in self.model.fill_fail and not full
            if record.failed:
                burst_record.resp = SLVERR
            else:
                contents = self.ref.line(record.line)
                for offset, value in record.bytes.items():
                    contents[offset] = value
            self.records.append(record)
            self.open_records[record.line].append(record)
            self.id_records[awid].append(record)
        self.b_pending[awid].append(burst_record)
        self.outstanding += 1

        aw = self.aw._transaction_obj()
        aw.awid = awid
        aw.awaddr = addr
        aw.awlen = beats - 1
        aw.awsize = size
        aw.awburst = burst
        aw.awlock = lock
        aw.awuser = user
        self.aw.send_nowait(aw)
        for value, strb, last in wbeats:
            w = self.w._transaction_obj()
            w.wdata = value
            w.wstrb = strb
            w.wlast = int(last)
            self.w.send_nowait(w)
        return burst_record

    def _committed(self, line, status, cycle):
        if not self.raw:
            return
        queue = self.open_records.get(line)
        if not queue:
            self.fail(f"commit of line {line:#x} that no write holds")
            return
        record = queue.popleft()
        record.committed = True
        for older in self.id_records[record.id]:
            if older is record:
                break
            if not older.committed:
                self.fail(f"id {record.id} line {line:#x} committed before an older write")
        if queue and queue[0].last_beat <= self.w_accepted:
            self.waits += 1

    async def _b_loop(self):
        while True:
            b = await self.b.recv()
            bid = int(b.bid)
            if not self.b_pending[bid]:
                self.fail(f"B for id {bid} with no burst")
                continue
            burst = self.b_pending[bid].popleft()
            if int(b.bresp) != burst.resp:
                self.fail(f"id {bid} bresp {int(b.bresp)} expected {burst.resp}")
            if not all(record.committed for record in burst.records):
                self.fail(f"id {bid} B before the commit of its last line")
            burst.done = True
            self.b_order.append(burst)
            self.b_seen += 1
            self.outstanding -= 1

    # read bursts
    def read_burst(self, arid, addr, beats, size, burst, lock=0):
        addresses = beat_addresses(addr, beats, size, burst)
        expected = []
        for beat_addr in addresses:
            line = beat_addr >> 6
            base = beat_addr - beat_addr % BEAT_BYTES
            lanes = list(beat_lanes(beat_addr, size))
            values = {lane: self.ref.line(line)[(base + lane) % LINE_BYTES] for lane in lanes}
            words = {((base + lane) % LINE_BYTES) // 8 for lane in lanes}
            poisoned = any((self.model.poison.get(line, 0) >> word) & 1 for word in words)
            resp = SLVERR if (line in self.model.read_errors or poisoned) else OKAY
            expected.append((values, resp, beat_addr))
        read = SimpleNamespace(id=arid, beats=expected, index=0, done=False, serial=self.serial)
        self.serial += 1
        self.r_pending[arid].append(read)
        self.outstanding += 1
        ar = self.ar._transaction_obj()
        ar.arid = arid
        ar.araddr = addr
        ar.arlen = beats - 1
        ar.arsize = size
        ar.arburst = burst
        ar.arlock = lock
        ar.aruser = (addr >> 12) & 3
        self.ar.send_nowait(ar)
        return read

    async def _r_loop(self):
        while True:
            r = await self.r.recv()
            rid = int(r.rid)
            if not self.r_pending[rid]:
                self.fail(f"R for id {rid} with no burst")
                continue
            read = self.r_pending[rid][0]
            # a beat of another id between the beats of an open burst
            if any(queue and queue[0].index > 0 for other, queue in self.r_pending.items() if other != rid):
                self.stats["r_interleaved"] += 1
            values, resp, beat_addr = read.beats[read.index]
            data = int(r.rdata)
            self.r_errors += int(r.rresp) == SLVERR
            if int(r.rresp) != resp:
                self.fail(f"id {rid} beat {read.index} rresp {int(r.rresp)} expected {resp}")
            if resp == OKAY:
                for lane, value in values.items():
                    if (data >> (8 * lane)) & 0xFF != value:
                        self.fail(
                            f"id {rid} beat {read.index} at {beat_addr:#x} lane {lane}: "
                            f"{(data >> (8 * lane)) & 0xFF:#x} expected {value:#x}"
                        )
                        break
            read.index += 1
            self.r_beats += 1
            last = read.index == len(read.beats)
            if int(r.rlast) != int(last):
                self.fail(f"id {rid} rlast {int(r.rlast)} at beat {read.index}")
            if last:
                self.r_pending[rid].popleft()
                read.done = True
                self.r_order.append(read)
                self.outstanding -= 1

    async def drain(self, limit=STALL_LIMIT * 4):
        for _ in range(limit):
            if self.outstanding == 0:
                await ClockCycles(self.dut.clk_i, 4)
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"{self.outstanding} bursts still open after {limit} cycles")

    def compare_memory(self):
        for line, contents in self.ref.lines.items():
            if self.model.memory.line(line) != contents:
                self.fail(f"line {line:#x} differs from the reference image")

    @staticmethod
    def overtakes(order):
        """Bursts that completed before an older burst of another ID."""
        count = 0
        latest = -1
        for burst in order:
            if burst.serial < latest:
                count += 1
            latest = max(latest, burst.serial)
        return count

    def pause_all(self, busy):
        for channel in (self.aw, self.w, self.b, self.ar, self.r):
            channel.set_pause_generator(random_pause(self.rng, busy))
