import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from tb.protocol import line_in_bank as line_of

NUM_PIPES = 2
AGE_MASK = 0xFFFF

# opcodes from the package
OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE, OP_WRITE_BACK, OP_EVICT, OP_ATOMIC = range(6)
OP_PREFETCH = 10
RSP_GRANT_M_NO_DATA, RSP_WRITE_BACK_GO, RSP_WRITE_BACK_ACK, RSP_EVICT_ACK, RSP_ATOMIC = range(5)
DAT_GRANT_S, DAT_GRANT_E, DAT_GRANT_M = range(3)
SNP_INV, SNP_DOWN, SNP_FWD = range(3)
SRSP_SNP_ACK, SRSP_SNP_DATA, SRSP_COMP_ACK, SRSP_WB_DATA = range(4)
STATUS_OK, STATUS_BUS_ERROR = 0, 1
ERR_PROTOCOL = 4
SRC_PREFETCH = 9


class Struct:
    """A packed struct, fields listed most significant first."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


BANK_REQ = Struct(
    ("opcode", 4), ("src", 4), ("line", 42), ("offset", 6), ("txn", 5), ("amo_op", 4),
    ("amo_size64", 1), ("amo_slot", 3), ("mask_index", 3), ("io_full", 1), ("age", 16),
)
AMO_VALUE = Struct(("operand", 64), ("compare", 64))
SRSP = Struct(
    ("opcode", 2), ("id", 8), ("beat", 1), ("dirty", 1), ("keep_shared", 1), ("poison", 4),
    ("data", 256),
)
BANK_RSP = Struct(("dst", 3), ("opcode", 3), ("txn", 5), ("id", 8), ("status", 2), ("data", 64))
BANK_DAT = Struct(
    ("dst", 3), ("to_io", 1), ("opcode", 2), ("txn", 5), ("id", 8), ("beat", 1), ("status", 2),
    ("poison", 4), ("data", 256),
)
SNP = Struct(("opcode", 2), ("line", 42), ("id", 8))
MEM_RD = Struct(("line", 42), ("entry", 6))
MEM_RDAT = Struct(("entry", 6), ("beat", 1), ("error", 1), ("poison", 4), ("data", 256))
MEM_WR = Struct(("line", 42), ("tag", 6))
MEM_WDAT = Struct(("beat", 1), ("poison", 4), ("data", 256))
MEM_DONE = Struct(("tag", 6), ("error", 1))
EVENTS = Struct(
    ("lookup", 2), ("hit", 2), ("miss", 2), ("replay", 14), ("snoop", 1), ("back_invalidate", 2),
    ("writeback", 2), ("victim_hit", 2), ("ecc_corrected", 2), ("ecc_uncorrected", 2),
)
REPLAY_CAUSES = ("set_alloc", "no_tracker", "no_victim", "ways_busy", "subbank_full", "victim_drain", "behind_maint")
ERR = Struct(("kind", 3), ("line", 42), ("word", 3), ("syndrome", 8))


def beat_value(line, version, beat):
    return (line << 80) | (version << 8) | beat


def pack_array(struct, items):
    word = 0
    for index, item in enumerate(items):
        word |= item << (index * struct.width)
    return word


def unpack_array(struct, word, count):
    mask = (1 << struct.width) - 1
    return [struct.unpack((word >> (index * struct.width)) & mask) for index in range(count)]


class Memory:
    def __init__(self, latency, error_lines=()):
        self.latency = latency
        self.image = {}
        self.reads = []
        self.beats = deque()
        self.writes = {}
        self.write_order = deque()
        self.done = []
        self.error_lines = set(error_lines)
        self.read_count = {}

    def value(self, line):
        return self.image.get(line, (beat_value(line, 0, 0), beat_value(line, 0, 1)))


class L1:
    """A MESI cache that follows the coherent port rules."""

    def __init__(self, port, rng, checker):
        self.port = port
        self.rng = rng
        self.checker = checker
        self.state = {}
        self.data = {}
        self.pending = {}
        self.writeback = {}
        self.srsp = deque()
        self.beats = {}
        self.free_txn = list(range(32))
        self.completed = 0
        self.counts = {"upgrade_lost": 0, "writeback_stale": 0, "writeback_taken": 0}

    def holds(self, line):
        return self.state.get(line, "I")

    def busy(self, line):
        return line in self.pending or line in self.writeback

    def request(self, line, kind=None):
        state = self.holds(line)
        if kind is None:
            choices = {
                "I": [OP_READ_SHARED, OP_READ_UNIQUE],
                "S": [OP_UPGRADE, OP_EVICT, OP_READ_UNIQUE],
                "E": [OP_EVICT, "write"],
                "M": [OP_WRITE_BACK, "write", "write"],
            }[state]
            kind = self.rng.choice(choices)
        if kind == "write":
            self.checker.write(self, line)
            return None
        if kind == OP_ATOMIC:
            txn = self.free_txn.pop(0)
            self.pending[line] = (kind, txn)
            return kind, txn
        txn = self.free_txn.pop(0)
        self.pending[line] = (kind, txn)
        if kind == OP_WRITE_BACK:
            self.writeback[line] = self.data[line]
            self.state[line] = "I"
        elif kind == OP_EVICT:
            self.state[line] = "I"
        return kind, txn

    def finish(self, line):
        kind, txn = self.pending.pop(line)
        self.free_txn.append(txn)
        self.completed += 1

    def line_of_txn(self, txn):
        for line, (kind, pending_txn) in self.pending.items():
            if pending_txn == txn:
                return line, kind
        raise AssertionError(f"port {self.port}: no request with txn {txn}")

    def on_dat(self, beat):
        line, kind = self.line_of_txn(beat["txn"])
        if beat["beat"] == 0:
            assert beat["txn"] not in self.beats, "beat 0 twice"
            self.beats[beat["txn"]] = beat
            return
        first = self.beats.pop(beat["txn"])
        assert first["opcode"] == beat["opcode"] and first["id"] == beat["id"]
        assert kind in (OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE), f"grant for {kind}"
        if kind == OP_UPGRADE:
            self.counts["upgrade_lost"] += 1
        if beat["status"] == STATUS_OK:
            state = {DAT_GRANT_S: "S", DAT_GRANT_E: "E", DAT_GRANT_M: "M"}[beat["opcode"]]
            if kind != OP_READ_SHARED:
                assert state == "M", f"port {self.port}: grant {state} for a unique request"
            self.checker.grant(self, line, (first["data"], beat["data"]))
            self.state[line] = state
            self.data[line] = (first["data"], beat["data"])
        else:
            self.state[line] = "I"
            self.checker.bus_errors += 1
        self.srsp.append(SRSP.pack(opcode=SRSP_COMP_ACK, id=beat["id"]))
        self.finish(line)

    def on_rsp(self, rsp):
        line, kind = self.line_of_txn(rsp["txn"])
        if rsp["opcode"] == RSP_GRANT_M_NO_DATA:
            assert kind == OP_UPGRADE and self.holds(line) == "S", "GrantMNoData without S"
            self.checker.grant(self, line, self.data[line])
            self.state[line] = "M"
            self.srsp.append(SRSP.pack(opcode=SRSP_COMP_ACK, id=rsp["id"]))
        elif rsp["opcode"] == RSP_WRITE_BACK_GO:
            assert kind == OP_WRITE_BACK
            self.counts["writeback_taken"] += 1
            data = self.writeback.pop(line)
            for beat in range(2):
                self.srsp.append(
                    SRSP.pack(opcode=SRSP_WB_DATA, id=rsp["id"], beat=beat, dirty=1, data=data[beat])
                )
        elif rsp["opcode"] == RSP_WRITE_BACK_ACK:
            assert kind == OP_WRITE_BACK
            self.counts["writeback_stale"] += 1
            self.writeback.pop(line)
        elif rsp["opcode"] == RSP_EVICT_ACK:
            assert kind == OP_EVICT
        else:
            assert kind == OP_ATOMIC
        self.finish(line)

    def on_snoop(self, snoop):
        line = snoop["line"]
        state = self.holds(line)
        reply = dict(id=snoop["id"])
        if line in self.writeback:
            data, dirty, keep, final = self.writeback[line], 1, 0, "I"
            self.state[line] = "I"
        else:
            data = self.data.get(line)
            dirty = int(state == "M")
            if snoop["opcode"] == SNP_INV:
                keep, final, send = 0, "I", state == "M"
            elif snoop["opcode"] == SNP_DOWN:
                keep, final, send = int(state != "I"), ("S" if state != "I" else "I"), state == "M"
            else:
                keep, final, send = 0, "I", state in ("M", "E")
            if not send:
                data = None
            self.state[line] = final
        if data is None:
            self.srsp.append(SRSP.pack(opcode=SRSP_SNP_ACK, keep_shared=keep, **reply))
        else:
            for beat in range(2):
                self.srsp.append(
                    SRSP.pack(
                        opcode=SRSP_SNP_DATA, beat=beat, dirty=dirty, keep_shared=keep,
                        data=data[beat], **reply,
                    )
                )
        self.checker.snoops += 1


class Checker:
    """Values and ownership across every L1."""

    def __init__(self, memory):
        self.memory = memory
        self.latest = {}
        self.versions = {}
        self.l1s = []
        self.grants = 0
        self.snoops = 0
        self.bus_errors = 0

    def expected(self, line):
        return self.latest.get(line, self.memory.value(line))

    def write(self, l1, line):
        assert l1.holds(line) in ("E", "M")
        version = self.versions.get(line, 0) + 1
        self.versions[line] = version
        value = (beat_value(line, version, 0), beat_value(line, version, 1))
        self.latest[line] = value
        l1.data[line] = value
        l1.state[line] = "M"

    def grant(self, l1, line, data):
        self.grants += 1
        assert data == self.expected(line), (
            f"port {l1.port} line {line:#x}: got {data[0]:#x}, expected {self.expected(line)[0]:#x}"
        )

    def ownership(self):
        lines = set()
        for l1 in self.l1s:
            lines.update(line for line, state in l1.state.items() if state != "I")
        for line in lines:
            states = [l1.holds(line) for l1 in self.l1s]
            owners = sum(state in ("E", "M") for state in states)
            holders = sum(state != "I" for state in states)
            assert owners == 0 or holders == 1, f"line {line:#x}: states {states}"


class BankBench:
    def __init__(self, dut, seed, lines, latency=(20, 40), error_lines=()):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ports = len(dut.ing_bank_srsp_valid_i)
        self.sources = self.ports + 2
        self.memory = Memory(latency, error_lines)
        self.checker = Checker(self.memory)
        self.l1s = [L1(port, self.rng, self.checker) for port in range(self.ports)]
        self.checker.l1s = self.l1s
        self.queues = [[deque() for _ in range(NUM_PIPES)] for _ in range(self.sources)]
        # atomics of each port in arrival order, as (request, operands); a port offers only its oldest
        self.amo_order = [deque() for _ in range(self.ports)]
        self.lines = lines
        self.age = 0
        self.cycle = 0
        self.backpressure = 0.0
        self.errors = []
        self.first_beats = []
        self.counts = dict.fromkeys(
            ["lookup", "hit", "miss", "snoop", "back_invalidate", "writeback", "victim_hit",
             *REPLAY_CAUSES], 0)
        self.trace = {int(text, 16) for text in os.environ.get("ALQ_TRACE", "").split(",") if text}

    def log(self, line, text):
        if line in self.trace:
            self.dut._log.info("cycle %d line %#x: %s", self.cycle, line, text)

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.drive_idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        for _ in range(2000):
            await FallingEdge(dut.clk_i)
            if int(dut.bank_init_done_o.value):
                return
        raise AssertionError("state initialisation did not finish")

    def drive_idle(self):
        dut = self.dut
        dut.ing_bank_req_valid_i.value = 0
        dut.ing_bank_req_i.value = 0
        dut.ing_bank_amo_i.value = 0
        dut.ing_bank_srsp_valid_i.value = 0
        dut.ing_bank_srsp_i.value = 0
        dut.egr_bank_rsp_ready_i.value = (1 << NUM_PIPES) - 1
        dut.egr_bank_dat_ready_i.value = 3
        dut.egr_bank_snp_ready_i.value = (1 << self.ports) - 1
        dut.mem_bank_rd_ready_i.value = 1
        dut.mem_bank_rdat_valid_i.value = 0
        dut.mem_bank_rdat_i.value = 0
        dut.mem_bank_wr_ready_i.value = 1
        dut.mem_bank_wdat_ready_i.value = 1
        dut.mem_bank_wr_done_valid_i.value = 0
        dut.mem_bank_wr_done_i.value = 0
        dut.ctrl_bank_port_mask_i.value = (1 << (16 * self.ports)) - 1
        dut.ctrl_bank_io_mask_i.value = (1 << 64) - 1
        dut.ctrl_bank_inject_i.value = 0
        dut.io_bank_commit_valid_i.value = 0
        dut.io_bank_commit_i.value = 0
        # maintenance lanes idle
        dut.maint_bank_valid_i.value = 0
        dut.maint_bank_op_i.value = 0
        dut.maint_bank_drain_i.value = 0

    def send(self, port, kind, line, txn):
        pipe = (line >> 2) & 1
        request = BANK_REQ.pack(opcode=kind, src=port, line=line, txn=txn, age=self.age)
        self.log(line, f"port {port} request {kind} txn {txn}")
        self.queues[port][pipe].append(request)

    def send_atomic(self, port, request, operand, compare):
        pipe = (BANK_REQ.unpack(request)["line"] >> 2) & 1
        self.queues[port][pipe].append(request)
        self.amo_order[port].append((request, AMO_VALUE.pack(operand=operand, compare=compare)))

    def offered(self, source, request):
        if source >= self.ports or BANK_REQ.unpack(request)["opcode"] != OP_ATOMIC:
            return True
        return bool(self.amo_order[source]) and self.amo_order[source][0][0] == request

    def issue(self, port, line, kind=None):
        l1 = self.l1s[port]
        if l1.busy(line) or not l1.free_txn:
            return False
        issued = l1.request(line, kind)
        if issued is None:
            self.log(line, f"port {port} writes version {self.checker.versions[line]}")
        if issued is not None:
            self.send(port, issued[0], line, issued[1])
        return True

    async def step(self):
        """One clock: drive inputs from the models, sample, then update the models."""
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk_i)
        self.age = (self.age + 1) & AGE_MASK
        self.cycle += 1

        # request queue heads
        valid = 0
        heads = []
        for source in range(self.sources):
            for pipe in range(NUM_PIPES):
                queue = self.queues[source][pipe]
                if queue and self.offered(source, queue[0]):
                    valid |= 1 << (source * NUM_PIPES + pipe)
                heads.append(queue[0] if queue else 0)
        dut.ing_bank_req_valid_i.value = valid
        dut.ing_bank_req_i.value = pack_array(BANK_REQ, heads)
        offers = [order[0][1] if order else 0 for order in self.amo_order]
        dut.ing_bank_amo_i.value = pack_array(AMO_VALUE, offers)

        # srsp from each l1
        srsp_valid = 0
        srsp = []
        for l1 in self.l1s:
            if l1.srsp and rng.random() >= self.backpressure:
                srsp_valid |= 1 << l1.port
                srsp.append(l1.srsp[0])
            else:
                srsp.append(0)
        dut.ing_bank_srsp_valid_i.value = srsp_valid
        dut.ing_bank_srsp_i.value = pack_array(SRSP, srsp)

        # egress and memory readiness
        dat_ready = sum(int(rng.random() >= self.backpressure) << pipe for pipe in range(NUM_PIPES))
        rsp_ready = sum(int(rng.random() >= self.backpressure) << pipe for pipe in range(NUM_PIPES))
        snp_ready = sum(int(rng.random() >= self.backpressure) << port for port in range(self.ports))
        dut.egr_bank_dat_ready_i.value = dat_ready
        dut.egr_bank_rsp_ready_i.value = rsp_ready
        dut.egr_bank_snp_ready_i.value = snp_ready
        rd_ready = int(rng.random() >= self.backpressure)
        dut.mem_bank_rd_ready_i.value = rd_ready

        memory = self.memory
        beat = None
        due = [read for read in memory.reads if read[0] <= self.cycle]
        for read in due:
            memory.reads.remove(read)
            _, line, entry = read
            error = int(line in memory.error_lines)
            for index, value in enumerate(memory.value(line)):
                memory.beats.append(MEM_RDAT.pack(entry=entry, beat=index, error=error, data=value))
        if memory.beats:
            beat = memory.beats.popleft()
        dut.mem_bank_rdat_valid_i.value = int(beat is not None)
        dut.mem_bank_rdat_i.value = beat or 0
        done = None
        if memory.done and memory.done[0][0] <= self.cycle:
            done = memory.done.pop(0)[1]
        dut.mem_bank_wr_done_valid_i.value = int(done is not None)
        dut.mem_bank_wr_done_i.value = MEM_DONE.pack(tag=done) if done is not None else 0

        await ReadOnly()

        # requests popped by the bank
        pops = int(dut.bank_ing_req_pop_o.value)
        for source in range(self.sources):
            for pipe in range(NUM_PIPES):
                if (pops >> (source * NUM_PIPES + pipe)) & 1:
                    assert self.queues[source][pipe], "pop of an empty queue"
                    request = self.queues[source][pipe].popleft()
                    if source < self.ports and BANK_REQ.unpack(request)["opcode"] == OP_ATOMIC:
                        assert self.amo_order[source][0][0] == request, "pop of an atomic not offered"
                        self.amo_order[source].popleft()

        srsp_ready = int(dut.bank_ing_srsp_ready_o.value)
        for l1 in self.l1s:
            if (srsp_valid >> l1.port) & 1 and (srsp_ready >> l1.port) & 1:
                l1.srsp.popleft()

        # rsp, dat and snp toward the l1s
        rsp_taken = int(dut.bank_egr_rsp_valid_o.value) & rsp_ready
        if rsp_taken:
            outputs = unpack_array(BANK_RSP, int(dut.bank_egr_rsp_o.value), NUM_PIPES)
            for pipe in range(NUM_PIPES):
                if not (rsp_taken >> pipe) & 1:
                    continue
                rsp = outputs[pipe]
                for line, (kind, txn) in self.l1s[rsp["dst"]].pending.items():
                    if txn == rsp["txn"]:
                        self.log(line, f"rsp {rsp['opcode']} to port {rsp['dst']} id {rsp['id']}")
                self.l1s[rsp["dst"]].on_rsp(rsp)
        dat_valid = int(dut.bank_egr_dat_valid_o.value)
        dats = unpack_array(BANK_DAT, int(dut.bank_egr_dat_o.value), NUM_PIPES)
        for pipe in range(NUM_PIPES):
            if (dat_valid >> pipe) & 1 and (dat_ready >> pipe) & 1:
                for line, (kind, txn) in self.l1s[dats[pipe]["dst"]].pending.items():
                    if txn == dats[pipe]["txn"]:
                        self.log(line, f"dat {dats[pipe]['opcode']} beat {dats[pipe]['beat']} to port "
                                 f"{dats[pipe]['dst']} data {dats[pipe]['data']:#x} status {dats[pipe]['status']}")
                if dats[pipe]["beat"] == 0:
                    self.first_beats.append(self.cycle)
                self.l1s[dats[pipe]["dst"]].on_dat(dats[pipe])
        snp_valid = int(dut.bank_egr_snp_valid_o.value)
        if snp_valid & snp_ready:
            snoop = SNP.unpack(int(dut.bank_egr_snp_o.value))
            for port in range(self.ports):
                if (snp_valid >> port) & 1 and (snp_ready >> port) & 1:
                    self.log(snoop["line"], f"snoop {snoop['opcode']} to port {port} id {snoop['id']} "
                             f"state {self.l1s[port].holds(snoop['line'])}")
                    self.l1s[port].on_snoop(snoop)

        # memory
        if int(dut.bank_mem_rd_valid_o.value) and rd_ready:
            read = MEM_RD.unpack(int(dut.bank_mem_rd_o.value))
            latency = rng.randint(*memory.latency)
            memory.reads.append((self.cycle + latency, read["line"], read["entry"]))
            memory.read_count[read["line"]] = memory.read_count.get(read["line"], 0) + 1
            self.log(read["line"], f"memory read entry {read['entry']} sees {memory.value(read['line'])[0]:#x}")
        if int(dut.bank_mem_wr_valid_o.value):
            write = MEM_WR.unpack(int(dut.bank_mem_wr_o.value))
            memory.write_order.append(write)
        if int(dut.bank_mem_wdat_valid_o.value):
            data = MEM_WDAT.unpack(int(dut.bank_mem_wdat_o.value))
            write = memory.write_order[0]
            memory.writes.setdefault(write["tag"], {})[data["beat"]] = data["data"]
            if data["beat"] == 1:
                memory.write_order.popleft()
                beats = memory.writes.pop(write["tag"])
                memory.image[write["line"]] = (beats[0], beats[1])
                self.log(write["line"], f"memory write tag {write['tag']} {beats[0]:#x}")
                memory.done.append((self.cycle + 5, write["tag"]))

        events = EVENTS.unpack(int(dut.bank_ctrl_events_o.value))
        for name in ("lookup", "hit", "miss", "snoop", "back_invalidate", "writeback", "victim_hit"):
            self.counts[name] += bin(events[name]).count("1")
        for index, cause in enumerate(REPLAY_CAUSES):
            for pipe in range(2):
                self.counts[cause] += (events["replay"] >> (len(REPLAY_CAUSES) * pipe + index)) & 1
        if int(dut.bank_ctrl_err_valid_o.value):
            report = ERR.unpack(int(dut.bank_ctrl_err_o.value))
            self.errors.append(report)
        self.checker.ownership()

    def outstanding(self):
        busy = any(l1.pending or l1.srsp or l1.beats for l1 in self.l1s)
        queued = any(queue for per_source in self.queues for queue in per_source)
        return busy or queued

    async def drain(self, limit=4000):
        for _ in range(limit):
            if not self.outstanding():
                return
            await self.step()
        stuck = {l1.port: dict(l1.pending) for l1 in self.l1s if l1.pending}
        raise AssertionError(f"requests still open after {limit} cycles: {stuck}")

    def protocol_errors(self):
        return [report for report in self.errors if report["kind"] == ERR_PROTOCOL]


def bank_lines(count, seed):
    """Distinct line addresses of bank 0."""
    rng = random.Random(seed)
    lines = []
    while len(lines) < count:
        upper = rng.getrandbits(20)
        line = line_of(upper, 0)
        if line not in lines:
            lines.append(line)
    return lines


@cocotb.test()
async def read_miss_then_hits(dut):
    bench = BankBench(dut, seed=1, lines=[])
    await bench.start()
    line = line_of(0x123, 0)

    bench.issue(0, line, OP_READ_SHARED)
    await bench.drain()
    assert bench.l1s[0].holds(line) == "E"

    bench.issue(1, line, OP_READ_SHARED)
    await bench.drain()
    assert bench.l1s[0].holds(line) == "S" and bench.l1s[1].holds(line) == "S"

    bench.issue(0, line, OP_UPGRADE)
    await bench.drain()
    assert bench.l1s[0].holds(line) == "M" and bench.l1s[1].holds(line) == "I"

    bench.issue(0, line, "write")
    bench.issue(1, line, OP_READ_UNIQUE)
    await bench.drain()
    assert bench.l1s[1].holds(line) == "M" and bench.l1s[0].holds(line) == "I"

    bench.issue(1, line, OP_WRITE_BACK)
    await bench.drain()
    bench.issue(0, line, OP_READ_SHARED)
    await bench.drain()
    assert bench.l1s[0].holds(line) == "E"
    assert not bench.protocol_errors(), bench.protocol_errors()
    assert bench.checker.grants == 5


@cocotb.test()
async def hit_latency(dut):
    """An uncontended hit, counted from the cycle its request heads the queue."""
    bench = BankBench(dut, seed=3, lines=[])
    await bench.start()
    line = line_of(0x3C5, 0)
    bench.issue(0, line, OP_READ_SHARED)
    await bench.drain()
    bench.issue(0, line, OP_EVICT)
    await bench.drain()
    for _ in range(10):
        await bench.step()
    bench.issue(1, line, OP_READ_SHARED)
    start = bench.cycle + 1
    await bench.drain()
    latency = bench.first_beats[-1] - start
    dut._log.info("hit: first beat %d cycles after the request reached the bank", latency)
    # the bank's share of the specification's 14 cycles, the port ingress takes one
    assert latency <= 13, latency


@cocotb.test()
async def prefetch_then_demand(dut):
    """Prefetches fill without a holder and are dropped on a hit, and demands follow them."""
    bench = BankBench(dut, seed=9, lines=[])
    await bench.start()
    lines = [line_of(0x900 + index, 0) for index in range(8)]
    prefetch = bench.ports + 1
    for index, line in enumerate(lines):
        pipe = (line >> 2) & 1
        bench.queues[prefetch][pipe].append(
            BANK_REQ.pack(opcode=OP_PREFETCH, src=SRC_PREFETCH, line=line, age=bench.age)
        )
        if index % 3 == 0:
            bench.issue(index % bench.ports, line, OP_READ_SHARED)
        await bench.step()
    await bench.drain()
    grants = bench.checker.grants
    for line in lines:
        if bench.l1s[0].holds(line) == "I":
            bench.issue(0, line, OP_READ_UNIQUE)
            await bench.drain()
    assert bench.checker.grants > grants
    assert not bench.protocol_errors(), bench.protocol_errors()
    dut._log.info("events %s", bench.counts)


@cocotb.test()
async def prefetch_takeover(dut):
    """A demand that meets a prefetch still waiting for memory takes over its entry."""
    bench = BankBench(dut, seed=14, lines=[], latency=(30, 30))
    await bench.start()
    prefetch = bench.ports + 1
    for delay in range(2, 40, 3):
        line = line_of(0xB00 + delay, 0)
        pipe = (line >> 2) & 1
        bench.queues[prefetch][pipe].append(
            BANK_REQ.pack(opcode=OP_PREFETCH, src=SRC_PREFETCH, line=line, age=bench.age)
        )
        for _ in range(delay):
            await bench.step()
        hits = bench.counts["hit"]
        bench.issue(0, line, OP_READ_SHARED)
        await bench.drain()
        assert bench.l1s[0].holds(line) == "E", delay
        assert bench.memory.read_count[line] == 1, delay
        if delay < 20:
            # taken over: the demand is granted by the fill and never looks the line up
            assert bench.counts["hit"] == hits, delay
    assert not bench.protocol_errors(), bench.protocol_errors()


@cocotb.test()
async def same_line_burst(dut):
    """Every port asks for one line in the same cycle, then again after writes."""
    bench = BankBench(dut, seed=2, lines=[])
    await bench.start()
    line = line_of(0x2F1, 0)
    for round_index in range(6):
        for port in range(bench.ports):
            if bench.l1s[port].holds(line) in ("E", "M"):
                bench.issue(port, line, "write")
            kind = OP_READ_UNIQUE if (port + round_index) % 2 else OP_READ_SHARED
            if bench.l1s[port].holds(line) == "I":
                bench.issue(port, line, kind)
        await bench.drain()
    assert not bench.protocol_errors(), bench.protocol_errors()


def set_lines(set_index, count, first_tag=1):
    """Lines of bank 0 that share one set of the smallest build (and so of every build)."""
    return [line_of((tag << 9) | set_index, 0) for tag in range(first_tag, first_tag + count)]


@cocotb.test()
async def same_line_pairs(dut):
    """Two ports meet on one line in the same cycle, for every pair of request kinds."""
    bench = BankBench(dut, seed=4, lines=[])
    await bench.start()
    kinds = [OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE, OP_WRITE_BACK, OP_EVICT]
    needs = {OP_READ_SHARED: "I", OP_READ_UNIQUE: "I", OP_UPGRADE: "S", OP_WRITE_BACK: "M",
             OP_EVICT: "S"}
    upper = 0x400
    for first in kinds:
        for second in kinds:
            upper += 8
            line = line_of(upper, 0)
            # bring both ports to the states the two requests need
            for port, kind in ((0, first), (1, second)):
                if needs[kind] in ("S",):
                    bench.issue(port, line, OP_READ_SHARED)
                    await bench.drain()
            if OP_WRITE_BACK in (first, second):
                port = 0 if first == OP_WRITE_BACK else 1
                if bench.l1s[port].holds(line) == "S":
                    bench.issue(port, line, OP_UPGRADE)
                else:
                    bench.issue(port, line, OP_READ_UNIQUE)
                await bench.drain()
                bench.issue(port, line, "write")
            for port, kind in ((0, first), (1, second)):
                state = bench.l1s[port].holds(line)
                if kind in (OP_READ_SHARED, OP_READ_UNIQUE) and state != "I":
                    kind = OP_EVICT if state != "M" else OP_WRITE_BACK
                if kind == OP_UPGRADE and state != "S":
                    kind = OP_READ_UNIQUE if state == "I" else OP_EVICT
                if kind == OP_EVICT and state in ("I", "M"):
                    kind = OP_READ_SHARED if state == "I" else OP_WRITE_BACK
                if kind == OP_WRITE_BACK and state != "M":
                    kind = OP_READ_UNIQUE if state == "I" else OP_EVICT
                bench.issue(port, line, kind)
            await bench.drain()
    assert not bench.protocol_errors(), bench.protocol_errors()


@cocotb.test()
async def chain_on_acknowledgment(dut):
    """A second request to a line lands at every distance from the first grant's acknowledgment."""
    bench = BankBench(dut, seed=5, lines=[], latency=(8, 8))
    await bench.start()
    for delay in range(40):
        line = line_of(0x800 + 4 * delay, 0)
        bench.issue(0, line, OP_READ_UNIQUE)
        for _ in range(delay):
            await bench.step()
        bench.issue(1, line, OP_READ_SHARED)
        await bench.drain()
        assert bench.l1s[1].holds(line) == "S", delay
    assert not bench.protocol_errors(), bench.protocol_errors()


@cocotb.test()
async def same_set_distances(dut):
    """Requests to one set and different lines, one to four cycles apart."""
    bench = BankBench(dut, seed=6, lines=[])
    await bench.start()
    for distance in range(1, 5):
        lines = set_lines(3 + 4 * distance, 4)
        for round_index in range(4):
            for index, line in enumerate(lines):
                port = (index + round_index) % bench.ports
                if not bench.l1s[port].busy(line):
                    bench.issue(port, line)
                for _ in range(distance):
                    await bench.step()
        await bench.drain()
    assert not bench.protocol_errors(), bench.protocol_errors()


@cocotb.test()
async def back_invalidate_while_waiting(dut):
    """A modified line is evicted by misses to its set while another port asks for it."""
    bench = BankBench(dut, seed=8, lines=[], latency=(5, 12))
    await bench.start()
    for delay in range(0, 24, 2):
        lines = set_lines(5, 3, first_tag=16 + 4 * delay)
        target, others = lines[0], lines[1:]
        bench.issue(0, target, OP_READ_SHARED)
        await bench.drain()
        bench.issue(1, target, OP_READ_SHARED)
        await bench.drain()
        bench.issue(0, target, OP_EVICT)
        await bench.drain()
        bench.issue(1, target, OP_UPGRADE)
        await bench.drain()
        bench.issue(1, target, "write")
        for line in others:
            bench.issue(0, line, OP_READ_UNIQUE)
        for _ in range(delay):
            await bench.step()
        bench.issue(bench.ports - 1 if bench.ports > 2 else 0, target, OP_READ_SHARED)
        await bench.drain()
        for line in others:
            if bench.l1s[0].holds(line) == "M":
                bench.issue(0, line, OP_WRITE_BACK)
        await bench.drain()
    assert not bench.protocol_errors(), bench.protocol_errors()
    dut._log.info("events %s", bench.counts)
    assert bench.counts["back_invalidate"] > 0


async def random_run(dut, seed, cycles, line_count, backpressure, error_lines=0):
    lines = bank_lines(line_count, seed)
    errors = lines[:error_lines]
    seed = int(os.environ.get("ALQ_SEED", seed))
    bench = BankBench(dut, seed=seed, lines=lines, error_lines=errors)
    bench.backpressure = backpressure
    await bench.start()
    for _ in range(cycles):
        for port in range(bench.ports):
            if bench.rng.random() < 0.3:
                bench.issue(port, bench.rng.choice(lines))
        await bench.step()
    await bench.drain()
    assert not bench.protocol_errors(), bench.protocol_errors()[:4]
    completed = sum(l1.completed for l1 in bench.l1s)
    counts = {key: sum(l1.counts[key] for l1 in bench.l1s) for key in bench.l1s[0].counts}
    dut._log.info(
        "seed %d: %d requests, %d grants, %d snoops, %d bus errors, %s, events %s",
        seed, completed, bench.checker.grants, bench.checker.snoops, bench.checker.bus_errors,
        counts, bench.counts,
    )
    assert completed > cycles * bench.ports // 40


@cocotb.test()
async def random_few_lines(dut):
    await random_run(dut, seed=11, cycles=3000, line_count=6, backpressure=0.0)


@cocotb.test()
async def random_evictions(dut):
    await random_run(dut, seed=12, cycles=4000, line_count=40, backpressure=0.2)


@cocotb.test()
async def random_bus_errors(dut):
    await random_run(dut, seed=13, cycles=2000, line_count=20, backpressure=0.1, error_lines=3)
