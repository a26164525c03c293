import random
from collections import deque

from cocotb.triggers import ClockCycles, Event, First

from tb.protocol import (
    WORDS_PER_LINE,
    DatOp,
    ProtocolError,
    ReqMsg,
    ReqOp,
    RspOp,
    SnpOp,
    SrspMsg,
    SrspOp,
    Status,
    beat_poison,
    initial_line,
    pack_beat,
    unpack_beat,
)

GRANT_STATE = {DatOp.GRANT_S: "S", DatOp.GRANT_E: "E", DatOp.GRANT_M: "M"}
ALLOWED_GRANTS = {
    ReqOp.READ_SHARED: {DatOp.GRANT_S, DatOp.GRANT_E},
    ReqOp.READ_UNIQUE: {DatOp.GRANT_M},
    ReqOp.UPGRADE: {DatOp.GRANT_M},
}


class LineCheck:
    """Single writer or many readers per line, and every grant carries the last written value."""

    def __init__(self):
        self.latest = {}
        self.history = {}
        self.holders = {}
        self.errors = []
        self.grants = 0

    def restart(self, memory_lines):
        """After a reset only memory holds data."""
        self.latest = {line: (list(words), poison) for line, (words, poison) in memory_lines.items()}
        self.history = {line: [list(words)] for line, (words, _) in memory_lines.items()}
        self.holders = {}

    def value(self, line):
        return self.latest.get(line, (initial_line(line), 0))

    def error(self, cycle, text):
        self.errors.append(ProtocolError(cycle, "check", text))

    def install(self, cycle, port, line, state):
        holders = self.holders.setdefault(line, {})
        others = {other: held for other, held in holders.items() if other != port}
        if state in ("E", "M") and others:
            self.error(cycle, f"port {port} got {state} on {line:#x} while {others} hold it")
        elif any(held in ("E", "M") for held in others.values()):
            self.error(cycle, f"port {port} got {state} on {line:#x} while {others} own it")
        holders[port] = state

    def drop(self, port, line, state=None):
        holders = self.holders.setdefault(line, {})
        if state is None:
            holders.pop(port, None)
        else:
            holders[port] = state

    def compare(self, cycle, port, line, words, poison, what):
        expected, expected_poison = self.value(line)
        self.grants += 1
        if poison != expected_poison:
            self.error(cycle, f"{what} to port {port} on {line:#x}: poison {poison:#04x}, "
                              f"expected {expected_poison:#04x}")
        for index in range(WORDS_PER_LINE):
            if not (poison >> index) & 1 and words[index] != expected[index]:
                self.error(cycle, f"{what} to port {port} on {line:#x}: word {index} is {words[index]:#x}, "
                                  f"expected {expected[index]:#x}")
                break

    def write(self, line, words, poison=None):
        previous = self.value(line)[1]
        self.history.setdefault(line, [self.value(line)[0]]).append(list(words))
        self.latest[line] = (list(words), previous if poison is None else poison)

    def check_memory_writes(self, write_log):
        """Every memory write of a line carries a value of its history, never an older one than before."""
        position = {}
        for cycle, line, tag, words, poison in write_log:
            history = self.history.get(line, [initial_line(line)])
            matches = [index for index, value in enumerate(history)
                       if all((poison >> word) & 1 or value[word] == words[word] for word in range(WORDS_PER_LINE))]
            if not matches:
                self.error(cycle, f"memory write of {line:#x} (tag {tag}) carries a value never written")
                continue
            later = [index for index in matches if index >= position.get(line, 0)]
            if not later:
                self.error(cycle, f"memory write of {line:#x} (tag {tag}) goes back to an older value")
            else:
                position[line] = min(later)


class Request:
    def __init__(self, op, line, txn, cycle):
        self.op = op
        self.line = line
        self.txn = txn
        self.issued = cycle
        self.done = Event()
        self.finished = None
        self.answer = None
        self.status = None
        self.grant_id = None
        self.words = None
        self.poison = 0
        self.data = None
        self.beats = []
        self.snooped = False


class PortAgent:
    """Scripted L1 for directed bank tests: answers snoops and acknowledges grants on its own."""

    def __init__(self, adapter, port, check, seed=1, snoop_delay=(0, 2), ack_delay=(0, 0)):
        self.adapter = adapter
        self.port = port
        self.link = adapter.links[port]
        self.check = check
        self.rng = random.Random(seed * 131 + port)
        self.snoop_delay = snoop_delay
        self.ack_delay = ack_delay
        self.state = {}
        self.data = {}
        self.requests = {}
        self.busy = {}
        self.writebacks = {}
        self.free_txns = deque(range(32))
        self.snoops = deque()
        self.acks = deque()
        self.hold_snoops = False
        self.hold_acks = False
        self.log = []
        self.errors = check.errors
        self.credits = {"rsp": 2, "dat": 4, "snp": 2}
        self.started = False
        self.link.credit_hooks.append(self._credit)
        adapter.hooks.append(self.step)

    def _credit(self, channel):
        if channel == "req" and not self.started:
            self.started = True
            for inbound, count in self.credits.items():
                self.link.returns[inbound] += count

    def error(self, text):
        self.errors.append(ProtocolError(self.adapter.cycle, f"port {self.port}", text))

    def clear(self):
        self.state.clear()
        self.data.clear()
        self.requests.clear()
        self.busy.clear()
        self.writebacks.clear()
        self.free_txns = deque(range(32))
        self.snoops.clear()
        self.acks.clear()
        self.started = False

    # requests

    def issue(self, op, line, offset=0, amo_op=0, amo_size64=1, operand=0, compare=0):
        if line in self.busy:
            raise RuntimeError(f"port {self.port}: {line:#x} already has a request outstanding")
        held = self.state.get(line)
        if op == ReqOp.WRITE_BACK and held != "M":
            raise RuntimeError(f"port {self.port}: WriteBack of {line:#x} from {held}")
        if op == ReqOp.EVICT and held not in ("S", "E"):
            raise RuntimeError(f"port {self.port}: Evict of {line:#x} from {held}")
        if op == ReqOp.UPGRADE and held != "S":
            raise RuntimeError(f"port {self.port}: Upgrade of {line:#x} from {held}")
        txn = self.free_txns.popleft()
        request = Request(op, line, txn, self.adapter.cycle)
        self.requests[txn] = request
        self.busy[line] = request
        if op == ReqOp.WRITE_BACK:
            request.words, request.poison = self.data.pop(line)
            self.writebacks[line] = request
            self._leave(line)
        elif op == ReqOp.EVICT:
            self.data.pop(line, None)
            self._leave(line)
        self.link.req.append(ReqMsg(op, (line << 6) | offset, txn, amo_op, amo_size64, operand, compare))
        self.log.append((self.adapter.cycle, "req", op, line))
        return request

    def upgrade(self, line):
        return self.issue(ReqOp.UPGRADE, line)

    def writeback(self, line):
        return self.issue(ReqOp.WRITE_BACK, line)

    def evict(self, line):
        return self.issue(ReqOp.EVICT, line)

    def drop(self, line):
        """WriteBack or Evict, whichever the line's state asks for."""
        if self.state.get(line) == "M":
            return self.writeback(line)
        return self.evict(line)

    def store(self, line, words=None):
        if self.state.get(line) not in ("E", "M"):
            raise RuntimeError(f"port {self.port}: store to {line:#x} in {self.state.get(line)}")
        if words is None:
            words = [self.rng.getrandbits(64) for _ in range(WORDS_PER_LINE)]
        poison = self.data[line][1]
        self.state[line] = "M"
        self.data[line] = (list(words), poison)
        self.check.install(self.adapter.cycle, self.port, line, "M")
        self.check.write(line, words)
        return words

    def _leave(self, line, state=None):
        if state is None:
            self.state.pop(line, None)
        else:
            self.state[line] = state
        self.check.drop(self.port, line, state)

    def _finish(self, request):
        request.finished = self.adapter.cycle
        del self.requests[request.txn]
        if self.busy.get(request.line) is request:
            del self.busy[request.line]
        self.free_txns.append(request.txn)
        request.done.set()

    def release_acks(self):
        self.hold_acks = False

    def release_snoops(self):
        self.hold_snoops = False

    # per cycle

    def step(self, cycle):
        link = self.link
        while link.dat:
            link.returns["dat"] += 1
            self._on_dat(link.dat.popleft())
        while link.rsp:
            link.returns["rsp"] += 1
            self._on_rsp(link.rsp.popleft())
        while link.snp:
            link.returns["snp"] += 1
            msg = link.snp.popleft()
            self.log.append((cycle, "snp", msg.opcode, msg.line))
            self.snoops.append((cycle + self.rng.randint(*self.snoop_delay), msg))
        while self.snoops and not self.hold_snoops and self.snoops[0][0] <= cycle:
            self._answer(self.snoops.popleft()[1])
        while self.acks and not self.hold_acks and self.acks[0][0] <= cycle:
            link.srsp.append(self.acks.popleft()[1])

    def _ack(self, grant_id):
        self.acks.append((self.adapter.cycle + self.rng.randint(*self.ack_delay),
                          SrspMsg(SrspOp.COMP_ACK, grant_id)))

    def _on_dat(self, msg):
        request = self.requests.get(msg.txn)
        if request is None or request.op not in ALLOWED_GRANTS:
            self.error(f"{msg.opcode.name} beat for txn {msg.txn} with no read outstanding")
            return
        if msg.beat != len(request.beats):
            self.error(f"{msg.opcode.name} txn {msg.txn}: beat {msg.beat} after {len(request.beats)} beats")
            return
        if request.beats and (msg.opcode, msg.id, msg.status) != (request.beats[0].opcode, request.beats[0].id,
                                                                   request.beats[0].status):
            self.error(f"txn {msg.txn}: beats disagree on opcode, id or status")
        request.beats.append(msg)
        if len(request.beats) < 2:
            return
        cycle = self.adapter.cycle
        first, second = request.beats
        request.answer = first.opcode
        request.status = first.status
        request.grant_id = first.id
        request.words = unpack_beat(first.data) + unpack_beat(second.data)
        request.poison = first.poison | (second.poison << 4)
        self.log.append((cycle, "dat", first.opcode, request.line))
        if first.opcode not in ALLOWED_GRANTS[request.op]:
            self.error(f"{request.op.name} on {request.line:#x} answered {first.opcode.name}")
        if first.status == Status.OK:
            state = GRANT_STATE.get(first.opcode, "S")
            self.check.compare(cycle, self.port, request.line, request.words, request.poison,
                               first.opcode.name)
            self.check.install(cycle, self.port, request.line, state)
            self.state[request.line] = state
            self.data[request.line] = (request.words, request.poison)
        elif first.status == Status.BUS_ERROR:
            if request.op == ReqOp.UPGRADE:
                self._leave(request.line)
        else:
            self.error(f"grant on {request.line:#x} with status {first.status.name}")
        self._ack(first.id)
        self._finish(request)

    def _on_rsp(self, msg):
        request = self.requests.get(msg.txn)
        cycle = self.adapter.cycle
        if request is None:
            self.error(f"{msg.opcode.name} for txn {msg.txn} with nothing outstanding")
            return
        self.log.append((cycle, "rsp", msg.opcode, request.line))
        request.answer = msg.opcode
        request.status = msg.status
        request.grant_id = msg.id
        request.data = msg.data
        expected = {
            ReqOp.UPGRADE: {RspOp.GRANT_M_NO_DATA},
            ReqOp.WRITE_BACK: {RspOp.WRITE_BACK_GO, RspOp.WRITE_BACK_ACK},
            ReqOp.EVICT: {RspOp.EVICT_ACK},
            ReqOp.ATOMIC: {RspOp.ATOMIC_RESULT},
        }.get(request.op, set())
        if msg.opcode not in expected:
            self.error(f"{request.op.name} on {request.line:#x} answered {msg.opcode.name}")
            return
        if msg.opcode == RspOp.GRANT_M_NO_DATA:
            if self.state.get(request.line) != "S":
                self.error(f"GrantMNoData on {request.line:#x} after the line left S")
            else:
                self.check.install(cycle, self.port, request.line, "M")
                self.state[request.line] = "M"
            self._ack(msg.id)
        elif msg.opcode == RspOp.WRITE_BACK_GO:
            if request.snooped:
                self.error(f"WriteBackGo on {request.line:#x} after a snoop took the data")
            for beat in (0, 1):
                self.link.srsp.append(SrspMsg(SrspOp.WB_DATA, msg.id, beat, 1, 0,
                                              beat_poison(request.poison, beat), pack_beat(request.words, beat)))
            self.writebacks.pop(request.line, None)
        elif msg.opcode == RspOp.WRITE_BACK_ACK:
            if not request.snooped:
                self.error(f"WriteBackAck on {request.line:#x} before any snoop took the data")
            self.writebacks.pop(request.line, None)
        self._finish(request)

    def _answer(self, snoop):
        line = snoop.line
        held = self.state.get(line)
        pending = self.writebacks.get(line)
        data = None
        keep = 0
        dirty = 0
        if pending is not None:
            pending.snooped = True
            data, dirty = (pending.words, pending.poison), 1
        elif held == "M":
            data, dirty = self.data[line], 1
            keep = int(snoop.opcode == SnpOp.DOWN)
        elif held == "E":
            if snoop.opcode == SnpOp.FWD:
                data = self.data[line]
            keep = int(snoop.opcode == SnpOp.DOWN)
        elif held == "S":
            keep = int(snoop.opcode == SnpOp.DOWN)
        if held is not None:
            if keep:
                self._leave(line, "S")
            else:
                self.data.pop(line, None)
                self._leave(line)
        self.log.append((self.adapter.cycle, "srsp", snoop.opcode, line, data is not None, keep))
        if data is None:
            self.link.srsp.append(SrspMsg(SrspOp.SNP_ACK, snoop.id, 0, 0, keep))
            return
        words, poison = data
        for beat in (0, 1):
            self.link.srsp.append(SrspMsg(SrspOp.SNP_DATA, snoop.id, beat, dirty, keep, beat_poison(poison, beat),
                                          pack_beat(words, beat)))

    def idle(self):
        return not (self.requests or self.snoops or self.acks)


async def wait_done(adapter, requests, limit=3000, what="requests"):
    """Wait for every request, failing with the open ones when the bound passes."""
    requests = [request for request in requests if request is not None]
    start = adapter.cycle
    while True:
        open_requests = [request for request in requests if request.finished is None]
        if not open_requests:
            return
        if adapter.cycle - start > limit:
            listed = ", ".join(f"{request.op.name} {request.line:#x} txn {request.txn}" for request in open_requests)
            raise AssertionError(f"{what} still open after {limit} cycles: {listed}")
        await First(open_requests[0].done.wait(), ClockCycles(adapter.dut.clk_i, 50))
