import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

LINE_BITS = 42
BEAT_BITS = 256
WORDS = 4
TRACKERS = 48
WRITES_OUTSTANDING = 96
TAGS = 64
ID_BANK_SHIFT = 6
BURST_LEN = 1
BURST_SIZE = 5
BURST_INCR = 1
CACHE_NORMAL = 0b0011
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
ERR_MEM_READ = 2
ERR_MEM_WRITE = 3

# packed struct layouts, first field most significant
RD_REQ = [("line", LINE_BITS), ("entry", 6)]
RD_DAT = [("entry", 6), ("beat", 1), ("error", 1), ("poison", WORDS), ("data", BEAT_BITS)]
WR_REQ = [("line", LINE_BITS), ("tag", 6)]
WR_DAT = [("beat", 1), ("poison", WORDS), ("data", BEAT_BITS)]
WR_DONE = [("tag", 6), ("error", 1)]
ERR = [("kind", 3), ("line", LINE_BITS), ("word", 3), ("syndrome", 8)]


def design_parameter(dut, name, default):
    # A netlist keeps no parameters, so its runner passes the build's values as ALQ_PARAM_<name>.
    # On the RTL the two must agree.
    passed = os.environ.get(f"ALQ_PARAM_{name}")
    try:
        value = int(getattr(dut, name).value)
    except AttributeError:
        value = None
    if passed is not None and value is not None:
        assert int(passed) == value, f"{name} is {value} in the design but {passed} in ALQ_PARAM_{name}"
    if value is None:
        value = default if passed is None else int(passed)
    dut._log.info("%s %d", name, value)
    return value


def width(layout):
    return sum(bits for _, bits in layout)


def pack(layout, **values):
    word = 0
    for name, bits in layout:
        word = (word << bits) | (values.get(name, 0) & ((1 << bits) - 1))
    return word


def unpack(layout, word):
    values = {}
    for name, bits in reversed(layout):
        values[name] = word & ((1 << bits) - 1)
        word >>= bits
    return values


def pack_pair(layout, items):
    bits = width(layout)
    return sum(pack(layout, **item) << (bank * bits) for bank, item in enumerate(items))


def unpack_bank(layout, value, bank):
    # only this bank's slice, because the other bank's payload is unknown on a netlist
    bits = width(layout)
    return unpack(layout, int(value[(bank + 1) * bits - 1:bank * bits]))


def initial_line(line):
    return random.Random(line * 7919 + 13).getrandbits(2 * BEAT_BITS), 0


class AxiMemory:
    """AXI4 slave: reads and writes by ID, out of order and interleaved, with error lines."""

    def __init__(self, rng, latency, ready_rate, bad_read, bad_write, entries, write_slots, write_latency=None):
        self.rng = rng
        self.entries = entries
        self.write_slots = write_slots
        self.latency = latency
        self.write_latency = write_latency or latency
        self.ready_rate = ready_rate
        self.bad_read = bad_read
        self.bad_write = bad_write
        self.lines = {}
        self.aw_hold = False
        self.reset()

    def reset(self):
        self.reads = []
        self.aw = deque()
        self.w = deque()
        self.writes = []
        self.r_beat = None
        self.b_out = None
        self.now = 0
        self.r_beats = 0
        self.w_beats = 0
        self.read_lines = Counter()
        self.write_lines = Counter()
        self.aw_line = None

    def value(self, line):
        return self.lines.get(line, initial_line(line))

    def due(self, latency=None):
        low, high = latency or self.latency
        return self.now + self.rng.randint(low, high)

    def drive(self, dut):
        self.aw_line = None
        self.arready = self.rng.random() < self.ready_rate
        self.awready = self.rng.random() < self.ready_rate and not self.aw_hold
        self.wready = self.rng.random() < self.ready_rate
        dut.m_axi_arready_i.value = self.arready
        dut.m_axi_awready_i.value = self.awready
        dut.m_axi_wready_i.value = self.wready

        # pick a read beat, interleaving bursts of different ids
        if self.r_beat is None:
            ready = [read for read in self.reads if read["due"] <= self.now]
            if ready:
                read = self.rng.choice(ready)
                beat = read["sent"]
                data, poison = self.value(read["line"])
                resp = read["resp"][beat]
                self.r_beat = (read, beat)
                self.r_fields = dict(
                    id=read["id"],
                    data=(data >> (beat * BEAT_BITS)) & ((1 << BEAT_BITS) - 1) if resp == RESP_OKAY else 0,
                    user=(poison >> (beat * WORDS)) & 0xF if resp == RESP_OKAY else 0,
                    resp=resp,
                    last=beat,
                )
        dut.m_axi_rvalid_i.value = self.r_beat is not None
        if self.r_beat is not None:
            dut.m_axi_rid_i.value = self.r_fields["id"]
            dut.m_axi_rdata_i.value = self.r_fields["data"]
            dut.m_axi_ruser_i.value = self.r_fields["user"]
            dut.m_axi_rresp_i.value = self.r_fields["resp"]
            dut.m_axi_rlast_i.value = self.r_fields["last"]

        if self.b_out is None:
            ready = [write for write in self.writes if write["due"] <= self.now]
            if ready:
                self.b_out = self.rng.choice(ready)
        dut.m_axi_bvalid_i.value = self.b_out is not None
        if self.b_out is not None:
            dut.m_axi_bid_i.value = self.b_out["id"]
            dut.m_axi_bresp_i.value = self.b_out["resp"]

    def sample(self, dut):
        if int(dut.m_axi_arvalid_o.value) and self.arready:
            line = self.check_address(dut, "ar")
            ident = int(dut.m_axi_arid_o.value)
            assert ident >> ID_BANK_SHIFT == line & 1, f"arid {ident:#x} names the other bank"
            assert ident & ((1 << ID_BANK_SHIFT) - 1) < self.entries, f"arid {ident:#x} names no tracker entry"
            assert not any(read["id"] == ident for read in self.reads), f"arid {ident} reused"
            assert self.write_lines[line] == 0, f"read of line {line:#x} overtook a write"
            pattern = self.bad_read.get(line, (RESP_OKAY, RESP_OKAY))
            self.reads.append(dict(id=ident, line=line, due=self.due(), sent=0, resp=pattern))
            self.read_lines[line] += 1

        if int(dut.m_axi_awvalid_o.value) and self.awready:
            line = self.check_address(dut, "aw")
            ident = int(dut.m_axi_awid_o.value)
            assert ident >> ID_BANK_SHIFT == line & 1, f"awid {ident:#x} names the other bank"
            assert ident & ((1 << ID_BANK_SHIFT) - 1) < self.write_slots, f"awid {ident:#x} outside the write pool"
            assert not any(write["id"] == ident for write in self.writes), f"awid {ident} reused"
            assert all(aw["id"] != ident for aw in self.aw), f"awid {ident} reused"
            assert self.write_lines[line] == 0, f"write of line {line:#x} overtook a write"
            self.write_lines[line] += 1
            self.aw.append(dict(id=ident, line=line))
            self.aw_line = line

        if int(dut.m_axi_wvalid_o.value) and self.wready:
            assert int(dut.m_axi_wstrb_o.value) == (1 << (BEAT_BITS // 8)) - 1
            self.w.append(
                (int(dut.m_axi_wdata_o.value), int(dut.m_axi_wuser_o.value), int(dut.m_axi_wlast_o.value))
            )
            self.w_beats += 1

        # a write is complete once its address and both beats have arrived
        while self.aw and len(self.w) >= 2:
            aw = self.aw.popleft()
            (data0, user0, last0), (data1, user1, last1) = self.w.popleft(), self.w.popleft()
            assert (last0, last1) == (0, 1), "wlast out of place"
            resp = self.bad_write.get(aw["line"], RESP_OKAY)
            aw.update(
                data=data0 | (data1 << BEAT_BITS),
                poison=user0 | (user1 << WORDS),
                resp=resp,
                due=self.due(self.write_latency),
            )
            self.writes.append(aw)

        if self.r_beat is not None and int(dut.m_axi_rready_o.value):
            read, beat = self.r_beat
            read["sent"] += 1
            self.r_beats += 1
            if read["sent"] == 2:
                self.reads.remove(read)
                self.read_lines[read["line"]] -= 1
            self.r_beat = None

        if self.b_out is not None and int(dut.m_axi_bready_o.value):
            write = self.b_out
            if write["resp"] == RESP_OKAY:
                self.lines[write["line"]] = (write["data"], write["poison"])
            self.writes.remove(write)
            self.write_lines[write["line"]] -= 1
            self.b_out = None
        self.now += 1

    def check_address(self, dut, channel):
        addr = int(getattr(dut, f"m_axi_{channel}addr_o").value)
        assert addr % 64 == 0, f"{channel} address {addr:#x} not line aligned"
        assert int(getattr(dut, f"m_axi_{channel}len_o").value) == BURST_LEN
        assert int(getattr(dut, f"m_axi_{channel}size_o").value) == BURST_SIZE
        assert int(getattr(dut, f"m_axi_{channel}burst_o").value) == BURST_INCR
        assert int(getattr(dut, f"m_axi_{channel}cache_o").value) == CACHE_NORMAL
        assert int(getattr(dut, f"m_axi_{channel}lock_o").value) == 0
        assert int(getattr(dut, f"m_axi_{channel}prot_o").value) == 0
        assert int(getattr(dut, f"m_axi_{channel}qos_o").value) == 0
        return addr >> 6

    def idle(self):
        return not (self.reads or self.aw or self.w or self.writes)


class BankModel:
    """One bank: misses by tracker entry and victim writes by tag, under the bank's own rules."""

    def __init__(self, rng, bank, lines, memory, entries, read_rate, write_rate, wdat_rate):
        self.rng = rng
        self.bank = bank
        self.entries = entries
        self.lines = lines
        # lines that fail a write are never read back, because their content is unknown
        self.read_lines = [line for line in lines if line not in memory.bad_write]
        self.memory = memory
        self.read_rate = read_rate
        self.write_rate = write_rate
        self.wdat_rate = wdat_rate
        self.image = {}
        self.active = True
        self.fresh = False
        self.stacked = False
        self.written = set()
        self.reset()

    def reset(self):
        self.free_entries = list(range(self.entries))
        self.free_tags = list(range(TAGS))
        self.reads = {}
        self.writes = {}
        self.wdat = deque()
        self.rd_req = None
        self.wr_req = None
        self.busy_lines = Counter()
        self.draining = Counter()
        self.before_aw = Counter()
        self.read_count = 0
        self.write_count = 0

    def expected(self, line):
        return self.image.get(line, initial_line(line))

    def sync_image(self):
        # after a reset the memory holds whatever writes were answered
        self.image = {line: self.memory.value(line) for line in self.lines}

    def drive(self, rd_items, wr_items, wdat_items, valids):
        if self.rd_req is None and self.active and self.free_entries and self.rng.random() < self.read_rate:
            candidates = [
                line for line in self.read_lines if not self.busy_lines[line] and not self.draining[line]
            ]
            if candidates:
                line = self.rng.choice(candidates)
                entry = self.free_entries.pop(self.rng.randrange(len(self.free_entries)))
                self.rd_req = dict(line=line, entry=entry)
                self.busy_lines[line] += 1
        if self.wr_req is None and self.active and self.free_tags and self.rng.random() < self.write_rate:
            candidates = [
                line
                for line in self.lines
                if not self.busy_lines[line] and (self.stacked or not self.draining[line])
                and not (self.fresh and line in self.written)
            ]
            if candidates:
                line = self.rng.choice(candidates)
                self.written.add(line)
                tag = self.free_tags.pop(self.rng.randrange(len(self.free_tags)))
                data = self.rng.getrandbits(2 * BEAT_BITS)
                poison = self.rng.getrandbits(2 * WORDS) if self.rng.random() < 0.2 else 0
                self.wr_req = dict(line=line, tag=tag, data=data, poison=poison)
                self.draining[line] += 1
        wdat_valid = bool(self.wdat) and self.rng.random() < self.wdat_rate
        rd_items[self.bank] = self.rd_req or {}
        wr_items[self.bank] = {k: self.wr_req[k] for k in ("line", "tag")} if self.wr_req else {}
        wdat_items[self.bank] = self.wdat[0][0] if self.wdat else {}
        valids["rd"] |= (self.rd_req is not None) << self.bank
        valids["wr"] |= (self.wr_req is not None) << self.bank
        valids["wdat"] |= wdat_valid << self.bank

    def sample(self, dut, valids, errors):
        bank = self.bank
        if (valids["rd"] >> bank) & 1 and (int(dut.mem_bank_rd_ready_o.value) >> bank) & 1:
            req = self.rd_req
            data, poison = self.expected(req["line"])
            self.reads[req["entry"]] = dict(line=req["line"], data=data, poison=poison, beats=0, failed=False)
            self.rd_req = None
            self.read_count += 1

        if (valids["wr"] >> bank) & 1 and (int(dut.mem_bank_wr_ready_o.value) >> bank) & 1:
            req = self.wr_req
            self.writes[req["tag"]] = dict(line=req["line"])
            self.before_aw[req["line"]] += 1
            for beat in range(2):
                item = dict(
                    beat=beat,
                    data=(req["data"] >> (beat * BEAT_BITS)) & ((1 << BEAT_BITS) - 1),
                    poison=(req["poison"] >> (beat * WORDS)) & 0xF,
                )
                self.wdat.append((item, req))
            self.wr_req = None
            self.write_count += 1

        if (valids["wdat"] >> bank) & 1 and (int(dut.mem_bank_wdat_ready_o.value) >> bank) & 1:
            item, req = self.wdat.popleft()
            if item["beat"] == 1:
                # the victim entry is free once its data has been taken
                if req["line"] not in self.memory.bad_write:
                    self.image[req["line"]] = (req["data"], req["poison"])
                self.draining[req["line"]] -= 1

        if (int(dut.mem_bank_rdat_valid_o.value) >> bank) & 1:
            beat_in = unpack_bank(RD_DAT, dut.mem_bank_rdat_o.value, bank)
            read = self.reads.get(beat_in["entry"])
            assert read is not None, f"bank {bank}: data for idle entry {beat_in['entry']}"
            beat = read["beats"]
            assert beat_in["beat"] == beat, f"bank {bank}: beat {beat_in['beat']} where {beat} expected"
            pattern = self.memory.bad_read.get(read["line"], (RESP_OKAY, RESP_OKAY))
            error = pattern[beat] != RESP_OKAY
            assert beat_in["error"] == error, f"bank {bank}: error flag on line {read['line']:#x}"
            if not error:
                assert beat_in["data"] == (read["data"] >> (beat * BEAT_BITS)) & ((1 << BEAT_BITS) - 1), (
                    f"bank {bank}: stale data on line {read['line']:#x} beat {beat}"
                )
                assert beat_in["poison"] == (read["poison"] >> (beat * WORDS)) & 0xF
            read["failed"] |= error
            read["beats"] += 1
            if read["beats"] == 2:
                del self.reads[beat_in["entry"]]
                self.free_entries.append(beat_in["entry"])
                self.busy_lines[read["line"]] -= 1
                if read["failed"]:
                    errors[(ERR_MEM_READ, read["line"])] += 1

        if (int(dut.mem_bank_wr_done_valid_o.value) >> bank) & 1:
            done = unpack_bank(WR_DONE, dut.mem_bank_wr_done_o.value, bank)
            write = self.writes.pop(done["tag"], None)
            assert write is not None, f"bank {bank}: done for idle tag {done['tag']}"
            error = write["line"] in self.memory.bad_write
            assert done["error"] == error, f"bank {bank}: write error flag on line {write['line']:#x}"
            self.free_tags.append(done["tag"])
            if error:
                errors[(ERR_MEM_WRITE, write["line"])] += 1

    def idle(self):
        return not (self.reads or self.writes or self.wdat or self.rd_req or self.wr_req)


def line_pool(rng, bank, count):
    lines = set()
    while len(lines) < count:
        line = rng.getrandbits(LINE_BITS)
        # bank bit in the low line bit keeps the two banks' lines apart
        lines.add((line & ~1) | bank)
        if rng.random() < 0.3:
            lines.add(((line ^ (1 << rng.randrange(1, LINE_BITS))) & ~1) | bank)
    return sorted(lines)[:count]


class Bench:
    def __init__(self, dut, seed, lines_per_bank=24, latency=(2, 60), ready_rate=0.7, read_rate=0.5,
                 write_rate=0.3, wdat_rate=0.8, bad_lines=2, write_latency=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.trackers = design_parameter(dut, "Trackers", TRACKERS)
        self.writes_outstanding = design_parameter(dut, "WritesOutstanding", WRITES_OUTSTANDING)
        pools = [line_pool(self.rng, bank, lines_per_bank) for bank in range(2)]
        bad_read = {}
        bad_write = {}
        for bank in range(2):
            for line in pools[bank][:bad_lines]:
                bad_read[line] = self.rng.choice(
                    [(RESP_SLVERR, RESP_SLVERR), (RESP_OKAY, RESP_DECERR), (RESP_DECERR, RESP_OKAY)]
                )
            for line in pools[bank][bad_lines : 2 * bad_lines]:
                bad_write[line] = self.rng.choice([RESP_SLVERR, RESP_DECERR])
        self.memory = AxiMemory(self.rng, latency, ready_rate, bad_read, bad_write, self.trackers,
                                self.writes_outstanding // 2, write_latency)
        self.banks = [
            BankModel(self.rng, bank, pools[bank], self.memory, self.trackers, read_rate, write_rate, wdat_rate)
            for bank in range(2)
        ]
        self.release = False
        self.errors_expected = Counter()
        self.errors_seen = Counter()
        self.rbeat_pulses = 0
        self.wbeat_pulses = 0
        self.aw_with_younger = 0
        self.cycle = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.idle_inputs()
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def idle_inputs(self):
        dut = self.dut
        for name in ("bank_mem_rd_valid_i", "bank_mem_wr_valid_i", "bank_mem_wdat_valid_i",
                     "bank_mem_rd_i", "bank_mem_wr_i", "bank_mem_wdat_i"):
            getattr(dut, name).value = 0
        for name in ("m_axi_arready_i", "m_axi_awready_i", "m_axi_wready_i", "m_axi_rvalid_i",
                     "m_axi_bvalid_i", "m_axi_rid_i", "m_axi_rdata_i", "m_axi_rresp_i", "m_axi_rlast_i",
                     "m_axi_ruser_i", "m_axi_bid_i", "m_axi_bresp_i"):
            getattr(dut, name).value = 0

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        rd_items = [{}, {}]
        wr_items = [{}, {}]
        wdat_items = [{}, {}]
        valids = dict(rd=0, wr=0, wdat=0)
        if self.release:
            dut.rst_ni.value = 1
            self.release = False
        for model in self.banks:
            model.drive(rd_items, wr_items, wdat_items, valids)
        dut.bank_mem_rd_valid_i.value = valids["rd"]
        dut.bank_mem_wr_valid_i.value = valids["wr"]
        dut.bank_mem_wdat_valid_i.value = valids["wdat"]
        dut.bank_mem_rd_i.value = pack_pair(RD_REQ, rd_items)
        dut.bank_mem_wr_i.value = pack_pair(WR_REQ, wr_items)
        dut.bank_mem_wdat_i.value = pack_pair(WR_DAT, wdat_items)
        self.memory.drive(dut)

        await ReadOnly()
        for model in self.banks:
            model.sample(dut, valids, self.errors_expected)
        self.memory.sample(dut)
        if self.memory.aw_line is not None:
            model = self.banks[self.memory.aw_line & 1]
            model.before_aw[self.memory.aw_line] -= 1
            self.aw_with_younger += model.before_aw[self.memory.aw_line] > 0
        if int(dut.mem_ctrl_err_valid_o.value):
            report = unpack(ERR, int(dut.mem_ctrl_err_o.value))
            self.errors_seen[(report["kind"], report["line"])] += 1
        self.rbeat_pulses += int(dut.mem_ctrl_rbeat_o.value)
        self.wbeat_pulses += int(dut.mem_ctrl_wbeat_o.value)
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=4000):
        for model in self.banks:
            model.active = False
        for _ in range(limit):
            await self.step()
            if all(model.idle() for model in self.banks) and self.memory.idle():
                break
        else:
            raise AssertionError("traffic did not drain")
        # reports and beat pulses trail the last handshake by a few cycles
        for _ in range(12):
            await self.step()
        for model in self.banks:
            model.active = True

    def check_counts(self):
        assert self.errors_seen == self.errors_expected, (
            f"error reports {dict(self.errors_seen)} expected {dict(self.errors_expected)}"
        )
        assert self.rbeat_pulses == self.memory.r_beats
        assert self.wbeat_pulses == self.memory.w_beats

    async def reset_pulse(self, cycles):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        self.idle_inputs()
        await ClockCycles(dut.clk_i, cycles)
        self.memory.reset()
        for model in self.banks:
            model.reset()
            model.sync_image()
        self.errors_expected.clear()
        self.errors_seen.clear()
        self.rbeat_pulses = 0
        self.wbeat_pulses = 0
        self.release = True


@cocotb.test()
async def random_traffic(dut):
    bench = Bench(dut, seed=11)
    await bench.start()
    await bench.run(8000)
    await bench.drain()
    bench.check_counts()
    reads = sum(model.read_count for model in bench.banks)
    writes = sum(model.write_count for model in bench.banks)
    assert reads > 1500 and writes > 1000, f"only {reads} reads and {writes} writes"
    assert bench.errors_expected[(ERR_MEM_READ, bench.banks[0].lines[0])] > 0


@cocotb.test()
async def line_hazards(dut):
    # few lines, long write responses, so reads and writes keep meeting open writes
    bench = Bench(dut, seed=23, lines_per_bank=6, latency=(20, 120), ready_rate=0.9, read_rate=0.4,
                  write_rate=0.6, wdat_rate=1.0, bad_lines=1)
    await bench.start()
    await bench.run(6000)
    await bench.drain()
    bench.check_counts()


@cocotb.test()
async def backpressure(dut):
    bench = Bench(dut, seed=37, latency=(0, 8), ready_rate=0.25, read_rate=0.9, write_rate=0.9,
                  wdat_rate=0.5, bad_lines=3)
    await bench.start()
    await bench.run(5000)
    await bench.drain()
    bench.check_counts()


@cocotb.test()
async def streaming_reads(dut):
    # a 150-cycle memory with 96 reads in flight keeps the R channel busy
    bench = Bench(dut, seed=41, lines_per_bank=200, latency=(150, 150), ready_rate=1.0, read_rate=1.0,
                  write_rate=0.0, bad_lines=0)
    await bench.start()
    await bench.run(400)
    start = bench.memory.r_beats
    window = 2000
    await bench.run(window)
    utilisation = (bench.memory.r_beats - start) / window
    dut._log.info("R channel utilisation %.3f beats a cycle", utilisation)
    assert utilisation >= 0.95, f"R channel utilisation {utilisation:.3f}"
    await bench.drain()
    bench.check_counts()


@cocotb.test()
async def reset_under_traffic(dut):
    bench = Bench(dut, seed=53, latency=(2, 40))
    await bench.start()
    for length in (700, 1100, 900):
        await bench.run(length)
        await bench.reset_pulse(bench.rng.randint(1, 5))
        # traffic is presented in the first cycle after reset ends
        for model in bench.banks:
            model.read_rate = 1.0
        await bench.run(4)
        for model in bench.banks:
            model.read_rate = 0.5
    await bench.run(1500)
    await bench.drain()
    bench.check_counts()


@cocotb.test()
async def write_pool_full(dut):
    # slow write responses fill each bank's write ids, and no line is written twice so that
    # no write waits behind an older write of its line
    bench = Bench(dut, seed=67, lines_per_bank=1500, latency=(250, 300), ready_rate=1.0, read_rate=0.1,
                  write_rate=1.0, wdat_rate=1.0, bad_lines=2)
    for model in bench.banks:
        model.fresh = True
    await bench.start()
    peak = 0
    for _ in range(1200):
        await bench.step()
        peak = max(peak, len(bench.memory.writes) + len(bench.memory.aw))
    dut._log.info("peak writes outstanding %d", peak)
    assert peak == bench.writes_outstanding, f"peak of {peak} writes outstanding"
    await bench.drain()
    bench.check_counts()


@cocotb.test()
async def held_read_bypass(dut):
    # a read held behind an open write of its line lets later reads of the bank pass
    bench = Bench(dut, seed=71, lines_per_bank=8, latency=(10, 10), ready_rate=1.0, read_rate=0.0,
                  write_rate=0.0, wdat_rate=1.0, bad_lines=0, write_latency=(300, 300))
    await bench.start()
    bank = bench.banks[0]
    held, *others = bank.read_lines[:4]

    bank.free_tags.remove(9)
    bank.draining[held] += 1
    bank.wr_req = dict(line=held, tag=9, data=bench.rng.getrandbits(2 * BEAT_BITS), poison=0)
    while bank.draining[held]:
        await bench.step()

    start = bench.cycle
    for entry, line in enumerate([held, *others]):
        bank.free_entries.remove(entry)
        bank.busy_lines[line] += 1
        bank.rd_req = dict(line=line, entry=entry)
        while bank.rd_req is not None:
            await bench.step()
    assert bench.cycle - start < 20, f"reads took {bench.cycle - start} cycles to be accepted"
    await bench.run(60)
    assert list(bank.reads) == [0], f"reads still open: {sorted(bank.reads)}"
    await bench.drain()
    bench.check_counts()


@cocotb.test()
async def write_behind_held_write(dut):
    # three writes of one line: the second waits in the hold stage for the first's B while the
    # third has already taken a slot, and the second must leave without waiting for the third
    bench = Bench(dut, seed=83, lines_per_bank=8, latency=(10, 10), ready_rate=1.0, read_rate=0.0,
                  write_rate=0.0, wdat_rate=1.0, bad_lines=0, write_latency=(200, 200))
    await bench.start()
    bank = bench.banks[1]
    line = bank.lines[0]
    pushed = []

    for tag in (20, 21, 22):
        bank.free_tags.remove(tag)
        bank.draining[line] += 1
        data = bench.rng.getrandbits(2 * BEAT_BITS)
        bank.wr_req = dict(line=line, tag=tag, data=data, poison=0)
        pushed.append(data)
        while bank.wr_req is not None:
            await bench.step()
        # the first write is on AW before the others are pushed
        while tag == 20 and bench.memory.write_lines[line] == 0:
            await bench.step()

    await bench.drain()
    bench.check_counts()
    assert bench.aw_with_younger >= 1, "no write left AW with a younger write of its line waiting"
    assert bench.memory.value(line) == (pushed[-1], 0), f"line {line:#x} does not hold the last write"


@cocotb.test()
async def stacked_line_writes(dut):
    # writes of a line are pushed before the previous one's data has left, as a victim entry
    # reused within a write's latency does
    bench = Bench(dut, seed=89, lines_per_bank=4, latency=(20, 150), ready_rate=0.8, read_rate=0.3,
                  write_rate=0.5, wdat_rate=0.9, bad_lines=1)
    for model in bench.banks:
        model.stacked = True
    await bench.start()
    await bench.run(5000)
    await bench.drain()
    bench.check_counts()
    dut._log.info("%d writes left AW with a younger write of their line waiting", bench.aw_with_younger)
    assert bench.aw_with_younger >= 20, f"only {bench.aw_with_younger} writes left with a younger one waiting"


@cocotb.test()
async def read_before_younger_write(dut):
    # a read held behind a write of its line leaves with the B, while a younger write of the line
    # waits on AW; the read is ordered before that write and must not wait for it
    bench = Bench(dut, seed=97, lines_per_bank=8, latency=(10, 10), ready_rate=1.0, read_rate=0.0,
                  write_rate=0.0, wdat_rate=1.0, bad_lines=0, write_latency=(200, 200))
    await bench.start()
    bank = bench.banks[0]
    line = bank.read_lines[0]
    pushed = []

    async def push_write(tag):
        bank.free_tags.remove(tag)
        bank.draining[line] += 1
        data = bench.rng.getrandbits(2 * BEAT_BITS)
        bank.wr_req = dict(line=line, tag=tag, data=data, poison=0)
        pushed.append(data)
        while bank.wr_req is not None:
            await bench.step()

    await push_write(9)
    while bank.draining[line] or bench.memory.write_lines[line] == 0:
        await bench.step()

    bank.free_entries.remove(0)
    bank.busy_lines[line] += 1
    bank.rd_req = dict(line=line, entry=0)
    while bank.rd_req is not None:
        await bench.step()
    bench.memory.aw_hold = True
    await push_write(10)

    # the read returns the first write's data while the second write still waits on AW
    for _ in range(400):
        if not bank.reads:
            break
        await bench.step()
    assert not bank.reads, "the read did not complete"
    assert bench.memory.read_lines[line] == 0 and bench.memory.write_lines[line] == 0
    assert 10 in bank.writes, "the younger write completed before the read"
    bench.memory.aw_hold = False
    await bench.drain()
    bench.check_counts()
    assert bench.memory.value(line) == (pushed[-1], 0), f"line {line:#x} does not hold the last write"
