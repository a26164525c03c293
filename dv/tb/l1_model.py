import random
from collections import OrderedDict, deque
from dataclasses import dataclass, field

from .port import CoherentPort
from .protocol import (
    BEATS_PER_LINE,
    TXN_COUNT,
    WORDS_PER_BEAT,
    DatMsg,
    DatOp,
    ReqMsg,
    ReqOp,
    RspMsg,
    RspOp,
    SnpMsg,
    SnpOp,
    SrspMsg,
    SrspOp,
    Stats,
    Status,
    addr_of,
    bank_of,
    beat_poison,
    line_of,
    pack_beat,
    unpack_beat,
    word_index,
)

MODIFIED = "M"
EXCLUSIVE = "E"
SHARED = "S"
INVALID = "I"


@dataclass
class L1Config:
    sets: int = 16
    ways: int = 2
    misses: int = 8
    writebacks: int = 4
    rsp_credits: int = 4
    dat_credits: int = 8
    snp_credits: int = 4
    credit_delay: int = 0
    issue_width: int = 1
    max_ops: int = 32
    evict_rate: float = 0.0


@dataclass
class MemOp:
    kind: str
    addr: int = 0
    value: int = 0
    compare: int = 0
    amo_op: int = 0
    size64: bool = True
    wait: bool = False
    done: bool = False
    result: int = 0
    status: Status = Status.OK
    poisoned: bool = False
    submit_cycle: int = -1
    done_cycle: int = -1

    @property
    def line(self) -> int:
        return line_of(self.addr)


def Load(addr, wait=False):
    return MemOp("load", addr, wait=wait)


def Store(addr, value, wait=False):
    return MemOp("store", addr, value, wait=wait)


def LoadReserved(addr):
    return MemOp("lr", addr, wait=True)


def StoreConditional(addr, value):
    return MemOp("sc", addr, value, wait=True)


def Atomic(addr, amo_op, operand, compare=0, size64=True, wait=True):
    return MemOp("amo", addr, operand, compare, amo_op, size64, wait=wait)


def Fence():
    return MemOp("fence", wait=True)


@dataclass
class CacheLine:
    state: str
    words: list
    poison: int = 0


@dataclass
class Miss:
    line: int
    opcode: ReqOp
    txn: int
    cycle: int
    reserves_way: bool
    op: MemOp = None
    beats: dict = field(default_factory=dict)
    set_index: int = -1


@dataclass
class WritebackEntry:
    line: int
    opcode: ReqOp
    txn: int
    words: list
    poison: int
    handed: bool = False


class L1Model:
    def __init__(self, index: int, port: CoherentPort, config: L1Config = None, reference=None, seed: int = 0):
        self.index = index
        self.name = f"l1[{index}]"
        self.port = port
        self.config = config or L1Config()
        self.reference = reference
        self.rng = random.Random(seed * 7919 + index)
        self.program = None
        self.check_ids = False
        self.port.credit_hooks.append(self._credit_arrived)
        self.reset()

    # reset and configuration

    def reset(self):
        self.sets = [OrderedDict() for _ in range(self.config.sets)]
        self.misses = {}
        self.reserved_ways = [0] * self.config.sets
        self.by_txn = {}
        self.writebacks = {}
        self.free_txns = deque(range(TXN_COUNT))
        self.line_ops = {}
        self.ready_lines = deque()
        self.incoming_ops = deque()
        self.reservation = None
        self.cycle = 0
        self.started = False
        self.pending_returns = {channel: [] for channel in ("rsp", "dat", "snp")}
        self.received = {channel: 0 for channel in ("rsp", "dat", "snp")}
        self.ops_in_flight = 0
        self.program_op = None
        self.stats = Stats()
        self.snoop_log = deque(maxlen=512)
        self.errors = []
        self.port.reset()

    def run(self, program):
        self.program = program
        self.program_op = None

    def _error(self, text):
        self.errors.append(f"cycle {self.cycle}: {self.name}: {text}")
        if self.reference is not None:
            self.reference.error(self.cycle, self.name, text)

    # state lookups

    def _index(self, line):
        # hashed index, so that strided streams spread over every set
        return ((line * 0x9E3779B1) >> 16) % self.config.sets

    def _set_of(self, line):
        return self.sets[self._index(line)]

    def lookup(self, line):
        return self._set_of(line).get(line)

    def state_of(self, line) -> str:
        entry = self.lookup(line)
        return entry.state if entry else INVALID

    def _set_state(self, line, state, entry=None):
        old = self.state_of(line)
        cache_set = self._set_of(line)
        if state == INVALID:
            cache_set.pop(line, None)
            if self.reservation == line:
                self.reservation = None
        elif entry is not None:
            cache_set[line] = entry
            cache_set.move_to_end(line)
        else:
            cache_set[line].state = state
        if self.reference is not None and old != state:
            self.reference.on_state(self.index, line, old, state, self.cycle)

    def idle(self) -> bool:
        return not (self.misses or self.writebacks or self.line_ops or self.incoming_ops or self.port.req or self.port.srsp)

    # credits

    def _credit_arrived(self, channel):
        if channel == "req" and not self.started:
            self.started = True
            self.port.returns["rsp"] += self.config.rsp_credits
            self.port.returns["dat"] += self.config.dat_credits
            self.port.returns["snp"] += self.config.snp_credits

    def _consumed(self, channel):
        self.received[channel] += 1
        if self.received[channel] > self.port.pulsed[channel]:
            self._error(f"{channel} message beyond the credits returned")
        delay = self.rng.randint(0, self.config.credit_delay) if self.config.credit_delay else 0
        self.pending_returns[channel].append(self.cycle + delay)

    def _release_credits(self):
        for channel, due in self.pending_returns.items():
            if due:
                ready = [cycle for cycle in due if cycle <= self.cycle]
                if ready:
                    self.port.returns[channel] += len(ready)
                    self.pending_returns[channel] = [cycle for cycle in due if cycle > self.cycle]

    # cycle

    def step(self, cycle: int):
        self.cycle = cycle
        port = self.port
        while port.snp:
            self._consumed("snp")
            self._snoop(port.snp.popleft())
        while port.rsp:
            self._consumed("rsp")
            self._response(port.rsp.popleft())
        while port.dat:
            self._consumed("dat")
            self._data(port.dat.popleft())

        self._retry_lines()
        self._pull_program()
        self._issue()
        if self.config.evict_rate and self.rng.random() < self.config.evict_rate:
            self._random_evict()
        self._release_credits()

    # program interface

    def submit(self, op: MemOp):
        op.submit_cycle = self.cycle
        self.incoming_ops.append(op)

    def _pull_program(self):
        if self.program is None:
            return
        while len(self.incoming_ops) < self.config.issue_width:
            last = self.program_op
            if last is not None and last.wait and not last.done:
                return
            try:
                op = self.program.send(last) if last is not None else next(self.program)
            except StopIteration:
                self.program = None
                return
            self.program_op = op
            if op is None:
                self.program_op = None
                return
            self.submit(op)
            if op.wait:
                return

    def _issue(self):
        issued = 0
        while self.incoming_ops and issued < self.config.issue_width:
            op = self.incoming_ops[0]
            if op.kind == "fence":
                if self.ops_in_flight or self.misses:
                    return
                self.incoming_ops.popleft()
                self._finish(op)
                issued += 1
                continue
            if self.ops_in_flight >= self.config.max_ops:
                return
            line = op.line
            if line in self.line_ops or line in self.misses:
                self.incoming_ops.popleft()
                self.line_ops.setdefault(line, deque()).append(op)
                self.ops_in_flight += 1
                issued += 1
                continue
            outcome = self._perform(op)
            if outcome == "stall":
                return
            self.incoming_ops.popleft()
            if outcome == "miss":
                self.ops_in_flight += 1
            issued += 1

    def _retry_lines(self):
        for _ in range(len(self.ready_lines)):
            line = self.ready_lines.popleft()
            queue = self.line_ops.get(line)
            if queue is None or line in self.misses:
                continue
            while queue:
                op = queue[0]
                outcome = self._perform(op)
                if outcome == "stall":
                    self.ready_lines.append(line)
                    break
                queue.popleft()
                if outcome == "done":
                    self.ops_in_flight -= 1
                else:
                    break
            if not queue:
                del self.line_ops[line]

    def _finish(self, op: MemOp):
        op.done = True
        op.done_cycle = self.cycle

    # one memory operation against the current state; returns done, miss or stall

    def _perform(self, op: MemOp) -> str:
        line = op.line
        if line in self.writebacks:
            return "stall"
        entry = self.lookup(line)
        kind = op.kind
        if kind in ("load", "lr"):
            if entry is None:
                return self._request(op, ReqOp.READ_SHARED)
            self._read(op, entry)
            if kind == "lr":
                self.reservation = line
            return "done"
        if kind == "sc" and self.reservation != line:
            op.result = 0
            self._finish(op)
            return "done"
        if kind in ("store", "sc"):
            if entry is None:
                if kind == "sc":
                    op.result = 0
                    self._finish(op)
                    return "done"
                return self._request(op, ReqOp.READ_UNIQUE)
            if entry.state == SHARED:
                return self._request(op, ReqOp.UPGRADE)
            if entry.state == EXCLUSIVE:
                self._set_state(line, MODIFIED)
            self._write(op, entry)
            if kind == "sc":
                op.result = 1
                self.reservation = None
            self._finish(op)
            return "done"
        if kind == "amo":
            return self._request(op, ReqOp.ATOMIC)
        raise ValueError(f"unknown operation {kind}")

    def _read(self, op, entry):
        slot = word_index(op.addr)
        op.result = entry.words[slot]
        op.poisoned = bool(entry.poison >> slot & 1)
        self._set_of(op.line).move_to_end(op.line)
        if self.reference is not None:
            self.reference.on_load(self.index, op.addr, op.result, op.poisoned, self.cycle)
        self.stats.add("load_hit" if op.kind == "load" else "lr")
        self._finish(op)

    def _write(self, op, entry):
        slot = word_index(op.addr)
        entry.words[slot] = op.value
        entry.poison &= ~(1 << slot)
        self._set_of(op.line).move_to_end(op.line)
        if self.reference is not None:
            self.reference.on_store(self.index, op.addr, op.value, self.cycle)
        self.stats.add("store")

    # requests

    def _request(self, op, opcode) -> str:
        line = op.line
        if len(self.misses) >= self.config.misses or not self.free_txns:
            return "stall"
        reserves_way = opcode in (ReqOp.READ_SHARED, ReqOp.READ_UNIQUE)
        if reserves_way and not self._make_room(line):
            return "stall"
        if not self.free_txns:
            # the eviction that made room took the last transaction ID
            return "stall"
        txn = self.free_txns.popleft()
        miss = Miss(line, opcode, txn, self.cycle, reserves_way, op, set_index=self._index(line))
        self.misses[line] = miss
        if reserves_way:
            self.reserved_ways[miss.set_index] += 1
        self.by_txn[txn] = miss
        message = ReqMsg(opcode, addr_of(line) if opcode != ReqOp.ATOMIC else op.addr, txn)
        if opcode == ReqOp.ATOMIC:
            message.amo_op = op.amo_op
            message.amo_size64 = int(op.size64)
            message.operand = op.value
            message.compare = op.compare
            if self.reference is not None:
                self.reference.on_atomic_request(self.index, txn, op, self.cycle)
        self.port.req.append(message)
        self.stats.add(opcode.name.lower())
        if self.reference is not None:
            self.reference.on_request(self.index, txn, opcode, line, self.cycle)
        return "miss"

    def _ways_used(self, line):
        cache_set = self._set_of(line)
        index = self._index(line)
        return len(cache_set) + self.reserved_ways[index]

    def _make_room(self, line) -> bool:
        if self._ways_used(line) < self.config.ways:
            return True
        cache_set = self._set_of(line)
        for victim in cache_set:
            if victim not in self.misses:
                return self._evict(victim)
        return False

    def _evict(self, line) -> bool:
        if len(self.writebacks) >= self.config.writebacks or not self.free_txns:
            return False
        entry = self.lookup(line)
        opcode = ReqOp.WRITE_BACK if entry.state == MODIFIED else ReqOp.EVICT
        txn = self.free_txns.popleft()
        self.writebacks[line] = WritebackEntry(line, opcode, txn, list(entry.words), entry.poison)
        self.by_txn[txn] = self.writebacks[line]
        self._set_state(line, INVALID)
        self.port.req.append(ReqMsg(opcode, addr_of(line), txn))
        self.stats.add(opcode.name.lower())
        if self.reference is not None:
            self.reference.on_request(self.index, txn, opcode, line, self.cycle)
        return True

    def _random_evict(self):
        present = [line for cache_set in self.sets for line in cache_set if line not in self.misses]
        if present:
            self._evict(self.rng.choice(present))

    def evict(self, line) -> bool:
        if self.lookup(line) is None or line in self.misses:
            return False
        return self._evict(line)

    def _free_txn(self, txn):
        del self.by_txn[txn]
        self.free_txns.append(txn)
        if self.reference is not None:
            self.reference.on_complete(self.index, txn, self.cycle)

    # snoops are answered at once from the current state

    def _snoop(self, message: SnpMsg):
        line = message.line
        if self.check_ids and message.id >> 6 != bank_of(line):
            self._error(f"snoop id {message.id:#x} does not carry the bank of line {line:#x}")
        self.stats.add(f"snp_{message.opcode.name.lower()}")
        self.snoop_log.append((self.cycle, message.opcode, line, self.state_of(line), line in self.writebacks))
        pending = self.writebacks.get(line)
        entry = self.lookup(line)
        upgrade = self.misses.get(line)
        if upgrade is not None and upgrade.opcode == ReqOp.UPGRADE and message.opcode != SnpOp.DOWN:
            # the way stays reserved for the GrantM with data that will replace the upgrade
            if not upgrade.reserves_way:
                upgrade.reserves_way = True
                self.reserved_ways[upgrade.set_index] += 1
        if pending is not None and pending.opcode == ReqOp.WRITE_BACK:
            pending.handed = True
            self._send_line(SrspOp.SNP_DATA, message.id, pending.words, pending.poison, dirty=1, keep_shared=0)
            return
        if entry is None:
            self.port.srsp.append(SrspMsg(SrspOp.SNP_ACK, message.id))
            self.stats.add("snoop_miss")
            return
        state = entry.state
        if message.opcode == SnpOp.DOWN:
            if state == MODIFIED:
                self._send_line(SrspOp.SNP_DATA, message.id, entry.words, entry.poison, dirty=1, keep_shared=1)
            else:
                self.port.srsp.append(SrspMsg(SrspOp.SNP_ACK, message.id, keep_shared=1))
            if state != SHARED:
                self._set_state(line, SHARED)
            return
        if message.opcode == SnpOp.FWD and state in (MODIFIED, EXCLUSIVE):
            self._send_line(SrspOp.SNP_DATA, message.id, entry.words, entry.poison, dirty=int(state == MODIFIED), keep_shared=0)
        elif state == MODIFIED:
            self._send_line(SrspOp.SNP_DATA, message.id, entry.words, entry.poison, dirty=1, keep_shared=0)
        else:
            self.port.srsp.append(SrspMsg(SrspOp.SNP_ACK, message.id))
        self._set_state(line, INVALID)

    def _send_line(self, opcode, msg_id, words, poison, dirty, keep_shared):
        self.stats.add(f"{opcode.name.lower()}_sent")
        for beat in range(BEATS_PER_LINE):
            self.port.srsp.append(
                SrspMsg(opcode, msg_id, beat, dirty, keep_shared, beat_poison(poison, beat), pack_beat(words, beat))
            )

    # dataless responses

    def _response(self, message: RspMsg):
        record = self.by_txn.get(message.txn)
        if record is None:
            self._error(f"{message.opcode.name} for txn {message.txn} that is not outstanding")
            return
        opcode = message.opcode
        if isinstance(record, WritebackEntry):
            self._writeback_response(record, message)
            return
        miss = record
        if opcode == RspOp.GRANT_M_NO_DATA:
            if miss.opcode != ReqOp.UPGRADE:
                self._error(f"GrantMNoData answers a {miss.opcode.name}")
                return
            entry = self.lookup(miss.line)
            if entry is None or entry.state != SHARED:
                self._error(f"GrantMNoData for line {miss.line:#x} held in {self.state_of(miss.line)}, its data is lost")
                self.port.srsp.append(SrspMsg(SrspOp.COMP_ACK, message.id))
                self._complete(miss, Status.BUS_ERROR)
                return
            self._set_state(miss.line, MODIFIED)
            if self.reference is not None:
                self.reference.on_grant(self.index, miss.line, None, 0, self.cycle, "GrantMNoData")
            self.port.srsp.append(SrspMsg(SrspOp.COMP_ACK, message.id))
            self.stats.add("grant_m_no_data")
            self._complete(miss, Status.OK)
            return
        if opcode == RspOp.ATOMIC_RESULT and miss.opcode == ReqOp.ATOMIC:
            miss.op.result = message.data
            if self.reference is not None:
                self.reference.on_atomic_result(self.index, miss.txn, miss.op, message.data, message.status, self.cycle)
            self._complete(miss, Status(message.status))
            return
        self._error(f"{opcode.name} answers a {miss.opcode.name}")

    def _writeback_response(self, entry: WritebackEntry, message: RspMsg):
        opcode = message.opcode
        if entry.opcode == ReqOp.EVICT:
            if opcode != RspOp.EVICT_ACK:
                self._error(f"{opcode.name} answers an Evict")
                return
        elif opcode == RspOp.WRITE_BACK_GO:
            if entry.handed:
                self._error(f"WriteBackGo for line {entry.line:#x} after its data went to a snoop")
            self._send_line(SrspOp.WB_DATA, message.id, entry.words, entry.poison, dirty=1, keep_shared=0)
            if self.reference is not None:
                self.reference.on_writeback_data(self.index, entry.line, entry.words, entry.poison, self.cycle)
        elif opcode == RspOp.WRITE_BACK_ACK:
            if not entry.handed:
                self._error(f"WriteBackAck for line {entry.line:#x} whose dirty data no snoop has taken")
        else:
            self._error(f"{opcode.name} answers a WriteBack")
            return
        self.stats.add(opcode.name.lower())
        del self.writebacks[entry.line]
        self._free_txn(entry.txn)
        self.ready_lines.append(entry.line)

    # grant beats

    def _data(self, message: DatMsg):
        miss = self.by_txn.get(message.txn)
        if not isinstance(miss, Miss):
            self._error(f"grant beat for txn {message.txn} that is not outstanding")
            return
        if message.beat in miss.beats:
            self._error(f"grant beat {message.beat} repeated for txn {message.txn}")
            return
        if message.beat == 1 and 0 not in miss.beats:
            self._error("grant beat 1 before beat 0")
        if miss.beats and next(iter(miss.beats.values())).opcode != message.opcode:
            self._error("grant beats disagree on the opcode")
        miss.beats[message.beat] = message
        if len(miss.beats) < BEATS_PER_LINE:
            return

        first = miss.beats[0]
        grant = first.opcode
        allowed = {
            ReqOp.READ_SHARED: (DatOp.GRANT_S, DatOp.GRANT_E),
            ReqOp.READ_UNIQUE: (DatOp.GRANT_M,),
            ReqOp.UPGRADE: (DatOp.GRANT_M,),
        }.get(miss.opcode, ())
        if grant not in allowed:
            self._error(f"{grant.name} answers a {miss.opcode.name}")
            if miss.opcode == ReqOp.ATOMIC:
                self.port.srsp.append(SrspMsg(SrspOp.COMP_ACK, first.id))
                return
        if first.id != miss.beats[1].id:
            self._error("grant beats disagree on the grant id")
        if self.check_ids and first.id >> 6 != bank_of(miss.line):
            self._error(f"grant id {first.id:#x} does not carry the bank of line {miss.line:#x}")
        self.port.srsp.append(SrspMsg(SrspOp.COMP_ACK, first.id))
        if miss.opcode == ReqOp.UPGRADE:
            self.stats.add("upgrade_with_data")
        status = max(Status(beat.status) for beat in miss.beats.values())
        self.stats.add(grant.name.lower())
        if status == Status.BUS_ERROR:
            if self.lookup(miss.line) is not None:
                self._set_state(miss.line, INVALID)
            if self.reference is not None:
                self.reference.on_bus_error(self.index, miss.line, self.cycle)
            self._complete(miss, Status.BUS_ERROR)
            return

        words = []
        poison = 0
        for beat in range(BEATS_PER_LINE):
            words += unpack_beat(miss.beats[beat].data)
            poison |= (miss.beats[beat].poison & ((1 << WORDS_PER_BEAT) - 1)) << (beat * WORDS_PER_BEAT)
        state = {DatOp.GRANT_S: SHARED, DatOp.GRANT_E: EXCLUSIVE, DatOp.GRANT_M: MODIFIED}.get(grant, SHARED)
        if self.reference is not None:
            self.reference.on_grant(self.index, miss.line, words, poison, self.cycle, grant.name)
        if self.lookup(miss.line) is not None:
            self._set_state(miss.line, INVALID)
        self._set_state(miss.line, state, CacheLine(state, words, poison))
        self._complete(miss, Status.OK)

    def _complete(self, miss: Miss, status):
        del self.misses[miss.line]
        if miss.reserves_way:
            self.reserved_ways[miss.set_index] -= 1
        self._free_txn(miss.txn)
        op = miss.op
        self.ops_in_flight -= 1
        if op.kind == "amo" or status != Status.OK:
            op.status = status
            self._finish(op)
        else:
            self.line_ops.setdefault(miss.line, deque()).appendleft(op)
            self.ops_in_flight += 1
        self.ready_lines.append(miss.line)
        self._retry_lines()

    # inspection

    def lines(self):
        for cache_set in self.sets:
            yield from cache_set.items()

    def word(self, addr):
        entry = self.lookup(line_of(addr))
        return None if entry is None else entry.words[word_index(addr)]

    def outstanding(self):
        return len(self.misses) + len(self.writebacks)

