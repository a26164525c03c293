import random
from collections import deque
from dataclasses import dataclass, field

from .protocol import (
    BEATS_PER_LINE,
    L2_REQ_CREDITS,
    L2_SRSP_CREDITS,
    WORDS_PER_BEAT,
    AmoOp,
    DatMsg,
    DatOp,
    ReqOp,
    RspMsg,
    RspOp,
    SnpMsg,
    SnpOp,
    SrspOp,
    Status,
    amo_apply,
    beat_poison,
    initial_line,
    line_of,
    pack_beat,
    unpack_beat,
    word_index,
)

ID_COUNT = 256


@dataclass
class Transaction:
    port: int
    opcode: ReqOp
    line: int
    txn: int
    request: object
    id: int = 0
    waiting: set = field(default_factory=set)
    snoop_data: dict = field(default_factory=dict)
    forwarded: list = None
    forwarded_poison: int = 0
    granted: bool = False
    as_unique: bool = False


class SimpleL2:
    """Protocol-level stand-in for the L2, one transaction per line, for testing the L1 models."""

    def __init__(self, ports, seed=0, init_cycles=5, miss_latency=20, max_delay=3, credit_delay=2):
        self.ports = ports
        self.rng = random.Random(seed)
        self.init_cycles = init_cycles
        self.miss_latency = miss_latency
        self.max_delay = max_delay
        self.credit_delay = credit_delay
        self.cycle = 0
        self.data = {}
        self.poison = {}
        self.dirty = set()
        self.sharers = {}
        self.owner = {}
        self.active = {}
        self.chains = {}
        self.replays = deque()
        self.free_ids = deque(range(ID_COUNT))
        self.by_id = {}
        self.writeback_data = {}
        self.outgoing = [{channel: deque() for channel in ("rsp", "dat", "snp")} for _ in ports]
        self.last_ready = [{channel: 0 for channel in ("rsp", "dat", "snp")} for _ in ports]
        self.credits = [{channel: 0 for channel in ("rsp", "dat", "snp")} for _ in ports]
        self.to_return = [{channel: [] for channel in ("req", "srsp")} for _ in ports]
        self.initial_left = [{"req": L2_REQ_CREDITS, "srsp": L2_SRSP_CREDITS} for _ in ports]
        self.errors = []
        self.stats = {}

    def _count(self, name):
        self.stats[name] = self.stats.get(name, 0) + 1

    def _error(self, text):
        self.errors.append(f"cycle {self.cycle}: l2: {text}")

    # line storage

    def line_data(self, line):
        if line not in self.data:
            self.data[line] = initial_line(line)
            self.poison[line] = 0
        return self.data[line]

    def _holders(self, line):
        holders = set(self.sharers.get(line, ()))
        if self.owner.get(line) is not None:
            holders.add(self.owner[line])
        return holders

    def _drop(self, line, port):
        self.sharers.get(line, set()).discard(port)
        if self.owner.get(line) == port:
            self.owner[line] = None

    # message output, in order per channel

    def _send(self, port, channel, message, extra_delay=0):
        ready = max(self.last_ready[port][channel], self.cycle + extra_delay + self.rng.randint(0, self.max_delay))
        self.last_ready[port][channel] = ready
        self.outgoing[port][channel].append((ready, message))

    # cycle

    def step(self, cycle):
        self.cycle = cycle
        for index, port in enumerate(self.ports):
            for channel in ("rsp", "dat", "snp"):
                if port.take_return(channel):
                    self.credits[index][channel] += 1
            for channel in ("req", "srsp"):
                if cycle >= self.init_cycles and self.initial_left[index][channel]:
                    self.initial_left[index][channel] -= 1
                    port.add_credit(channel)
                    continue
                due = self.to_return[index][channel]
                if due and due[0] <= cycle:
                    due.pop(0)
                    port.add_credit(channel)

            message = port.next_message("srsp")
            if message is not None:
                self._credit_later(index, "srsp")
                self._snoop_response(index, message)
            message = port.next_message("req")
            if message is not None:
                self._credit_later(index, "req")
                self._request(index, message)

        for _ in range(len(self.replays)):
            self._writeback(*self.replays.popleft())

        for index, port in enumerate(self.ports):
            for channel in ("rsp", "dat", "snp"):
                queue = self.outgoing[index][channel]
                if queue and queue[0][0] <= cycle and self.credits[index][channel] > 0:
                    self.credits[index][channel] -= 1
                    getattr(port, channel).append(queue.popleft()[1])

    def _credit_later(self, port, channel):
        self.to_return[port][channel].append(self.cycle + self.rng.randint(0, self.credit_delay))

    # requests

    def _request(self, port, message):
        line = line_of(message.addr)
        opcode = ReqOp(message.opcode)
        self._count(opcode.name)
        if opcode in (ReqOp.WRITE_BACK, ReqOp.EVICT):
            self._writeback(port, message)
            return
        transaction = Transaction(port, opcode, line, message.txn, message)
        if line in self.active:
            self.chains.setdefault(line, deque()).append(transaction)
        else:
            self._start(transaction)

    def _writeback(self, port, message):
        line = line_of(message.addr)
        if message.opcode == ReqOp.EVICT:
            self._drop(line, port)
            self._send(port, "rsp", RspMsg(RspOp.EVICT_ACK, message.txn, 0))
            return
        active = self.active.get(line)
        if active is not None:
            if (active.port == port and active.granted) or port in active.waiting:
                self.replays.append((port, message))
                return
            self._count("writeback_stale")
            self._send(port, "rsp", RspMsg(RspOp.WRITE_BACK_ACK, message.txn, 0))
            return
        if self.owner.get(line) != port:
            self._count("writeback_stale")
            self._send(port, "rsp", RspMsg(RspOp.WRITE_BACK_ACK, message.txn, 0))
            return
        if not self.free_ids:
            self.replays.append((port, message))
            return
        transaction = Transaction(port, ReqOp.WRITE_BACK, line, message.txn, message, id=self.free_ids.popleft())
        self.by_id[transaction.id] = transaction
        self.active[line] = transaction
        self._drop(line, port)
        transaction.waiting = {port}
        self._send(port, "rsp", RspMsg(RspOp.WRITE_BACK_GO, message.txn, transaction.id))

    def _start(self, transaction):
        transaction.id = self.free_ids.popleft()
        self.by_id[transaction.id] = transaction
        line = transaction.line
        self.active[line] = transaction
        port = transaction.port
        owner = self.owner.get(line)
        sharers = self.sharers.setdefault(line, set())
        opcode = transaction.opcode
        if opcode == ReqOp.UPGRADE and port not in sharers:
            transaction.as_unique = True
            self._count("upgrade_lost_race")

        targets = {}
        if opcode == ReqOp.READ_SHARED:
            if owner is not None and owner != port:
                targets[owner] = SnpOp.DOWN
        elif opcode == ReqOp.ATOMIC:
            for holder in self._holders(line):
                targets[holder] = SnpOp.INV
        else:
            if owner is not None and owner != port:
                targets[owner] = SnpOp.FWD
            for holder in sharers - {port}:
                targets.setdefault(holder, SnpOp.INV)
        for target, snoop in targets.items():
            transaction.waiting.add(target)
            self._send(target, "snp", SnpMsg(snoop, line, transaction.id))
        if not transaction.waiting:
            self._grant(transaction)

    # snoop responses, acknowledgments and writeback data

    def _snoop_response(self, port, message):
        opcode = SrspOp(message.opcode)
        transaction = self.by_id.get(message.id)
        if transaction is None:
            self._error(f"{opcode.name} from port {port} with unknown id {message.id}")
            return
        if opcode == SrspOp.COMP_ACK:
            if transaction.port != port or not transaction.granted:
                self._error(f"CompAck from port {port} for id {message.id} not granted to it")
                return
            self._finish(transaction)
            return
        if opcode in (SrspOp.SNP_DATA, SrspOp.WB_DATA):
            beats = transaction.snoop_data.setdefault(port, {})
            beats[message.beat] = message
            if len(beats) < BEATS_PER_LINE:
                return
        if port not in transaction.waiting:
            self._error(f"{opcode.name} from port {port} not expected by id {message.id}")
            return
        transaction.waiting.discard(port)
        line = transaction.line
        if opcode in (SrspOp.SNP_DATA, SrspOp.WB_DATA):
            beats = transaction.snoop_data.pop(port)
            words = unpack_beat(beats[0].data) + unpack_beat(beats[1].data)
            poison = beats[0].poison | (beats[1].poison << WORDS_PER_BEAT)
            if beats[0].dirty or opcode == SrspOp.WB_DATA:
                self.line_data(line)
                self.data[line] = words
                self.poison[line] = poison
                self.dirty.add(line)
            transaction.forwarded = words
            transaction.forwarded_poison = poison
        if opcode == SrspOp.WB_DATA:
            self._finish(transaction)
            return
        if not message.keep_shared:
            self._drop(line, port)
        elif self.owner.get(line) == port:
            self.owner[line] = None
            self.sharers[line].add(port)
        if not transaction.waiting:
            self._grant(transaction)

    # grants

    def _grant(self, transaction):
        line = transaction.line
        port = transaction.port
        delay = 0 if line in self.data else self.miss_latency
        words = self.line_data(line)
        poison = self.poison[line]
        opcode = transaction.opcode
        sharers = self.sharers.setdefault(line, set())
        if opcode == ReqOp.ATOMIC:
            request = transaction.request
            slot = word_index(request.addr)
            old = words[slot]
            if request.amo_size64:
                new = amo_apply(request.amo_op, old, request.operand, request.compare, True)
                result = old
            else:
                shift = (request.addr & 4) * 8
                result = old >> shift & 0xFFFF_FFFF
                new32 = amo_apply(request.amo_op, result, request.operand, request.compare, False)
                new = (old & ~(0xFFFF_FFFF << shift)) | (new32 << shift)
            words = list(words)
            words[slot] = new
            self.data[line] = words
            self.dirty.add(line)
            self._count(f"atomic_{AmoOp(request.amo_op).name.lower()}")
            self._send(port, "rsp", RspMsg(RspOp.ATOMIC_RESULT, transaction.txn, transaction.id, Status.OK, result), delay)
            self._finish(transaction)
            return
        transaction.granted = True
        if opcode == ReqOp.UPGRADE and not transaction.as_unique:
            self.sharers[line] = set()
            self.owner[line] = port
            self._send(port, "rsp", RspMsg(RspOp.GRANT_M_NO_DATA, transaction.txn, transaction.id))
            return
        if opcode == ReqOp.READ_SHARED:
            if self._holders(line) - {port}:
                grant = DatOp.GRANT_S
                sharers.add(port)
            else:
                grant = DatOp.GRANT_E
                self.owner[line] = port
        else:
            grant = DatOp.GRANT_M
            if transaction.forwarded is not None:
                words = transaction.forwarded
                poison = transaction.forwarded_poison
            self.sharers[line] = set()
            self.owner[line] = port
        self._count(grant.name)
        for beat in range(BEATS_PER_LINE):
            message = DatMsg(grant, transaction.txn, transaction.id, beat, Status.OK, beat_poison(poison, beat), pack_beat(words, beat))
            self._send(port, "dat", message, delay)

    def _finish(self, transaction):
        del self.by_id[transaction.id]
        self.free_ids.append(transaction.id)
        line = transaction.line
        del self.active[line]
        chain = self.chains.get(line)
        if chain:
            following = chain.popleft()
            if not chain:
                del self.chains[line]
            self._start(following)

    def idle(self):
        return not self.active and not self.replays and all(
            not queue for outgoing in self.outgoing for queue in outgoing.values()
        )
