from dataclasses import dataclass, field

from .protocol import (
    WORD_MASK,
    WORDS_PER_LINE,
    ReqOp,
    Status,
    addr_of,
    amo_apply,
    initial_word,
    line_of,
    word_index,
)

WRITERS = ("M", "E")
COMPLETION_BOUND = 20_000


class CheckFailure(AssertionError):
    pass


@dataclass
class PendingAtomic:
    port: int
    txn: int
    addr: int
    amo_op: int
    operand: int
    compare: int
    size64: bool
    cycle: int
    old: int = None


@dataclass
class LineRecord:
    holders: dict = field(default_factory=dict)
    writes: list = field(default_factory=list)
    atomics: list = field(default_factory=list)


# DMA writes and reads through the I/O-coherent port


@dataclass
class IoWrite:
    ident: int
    order: int
    line: int
    words: dict
    cycle: int
    applied: bool = False
    dropped: bool = False


@dataclass
class IoRead:
    lines: dict
    cycle: int


class IoState:
    def __init__(self):
        self.order = 0
        self.pending = {}
        self.by_id = {}
        self.applied = 0
        self.settled = 0


class IoReferenceMixin:
    """Orders DMA writes at their commit, which the testbench sees only between the write data and its B response.

    A write of one line is pending from its submission until it is seen, either in data read back from the
    line or at its B response. Data seen with a pending write already in it places the write, every older
    write of its line and every older write of its AXI ID in the line's serial order at that point.
    """

    _io = None

    def _io_state(self) -> IoState:
        if self._io is None:
            self._io = IoState()
        return self._io

    def io_reset(self):
        self._io = None

    def io_write_begin(self, ident, pieces, cycle):
        state = self._io_state()
        writes = []
        for line, words in pieces:
            write = IoWrite(ident, state.order, line, words, cycle)
            state.order += 1
            state.pending.setdefault(line, []).append(write)
            state.by_id.setdefault(ident, []).append(write)
            writes.append(write)
        return writes

    def io_write_end(self, writes, committed, cycle):
        for write in writes:
            if write.applied or write.dropped:
                continue
            if committed:
                self._io_apply(write, cycle)
            else:
                self._io_forget(write)
                write.dropped = True

    def io_pending(self, line=None):
        state = self._io
        if state is None:
            return 0
        if line is None:
            return sum(len(writes) for writes in state.pending.values())
        return len(state.pending.get(line, ()))

    def _io_forget(self, write):
        state = self._io_state()
        for table, key in ((state.pending, write.line), (state.by_id, write.ident)):
            queue = table.get(key)
            if queue is not None and write in queue:
                queue.remove(write)
                if not queue:
                    del table[key]

    def _io_apply(self, write, cycle):
        # older writes of the same id and of the same line commit first
        state = self._io_state()
        for queue in (state.by_id.get(write.ident, ()), state.pending.get(write.line, ())):
            for older in sorted(queue, key=lambda item: item.order):
                if older.order >= write.order:
                    break
                if not older.applied:
                    self._io_apply(older, cycle)
        record = self._record(write.line)
        for word_addr, (mask, data) in sorted(write.words.items()):
            new = (self.value(word_addr) & ~mask) | (data & mask)
            self.memory[word_addr] = new
            if mask == WORD_MASK:
                self.poison.discard(word_addr)
                self.expected_poison.discard(word_addr)
            record.writes.append((cycle, "io", word_index(word_addr), new))
        if len(record.writes) > self.history:
            del record.writes[: len(record.writes) - self.history]
        write.applied = True
        state.applied += 1
        self._io_forget(write)

    @staticmethod
    def _io_overlay(values, writes):
        values = dict(values)
        for write in sorted(writes, key=lambda item: item.order):
            for word_addr, (mask, data) in write.words.items():
                if word_addr in values:
                    values[word_addr] = (values[word_addr] & ~mask) | (data & mask)
        return values

    def _io_choices(self, line):
        # writes to one line commit in the order of their data, so only a prefix of the pending ones can have
        state = self._io
        pending = state.pending.get(line) if state is not None else None
        if not pending:
            return []
        ordered = sorted(pending, key=lambda item: item.order)
        return [ordered[:count] for count in range(1, len(ordered) + 1)]

    def _io_settle(self, line, seen, cycle, masks=None):
        """Places the pending writes that the data seen must contain. seen maps word addresses to values."""
        if self._io is None or not seen:
            return True
        masks = masks or {}
        current = {word_addr: self.value(word_addr) for word_addr in seen}

        def matches(values):
            return all((values[word_addr] ^ seen[word_addr]) & masks.get(word_addr, WORD_MASK) == 0 for word_addr in seen)

        if matches(current):
            return True
        for chosen in self._io_choices(line):
            if matches(self._io_overlay(current, chosen)):
                for write in sorted(chosen, key=lambda item: item.order):
                    if not write.applied:
                        self._io_apply(write, cycle)
                self._io.settled += 1
                return True
        return False

    def _io_settle_line(self, line, words, poison, cycle):
        if self._io is not None:
            base = addr_of(line)
            self._io_settle(line, {base + 8 * index: word for index, word in enumerate(words) if not poison >> index & 1}, cycle)

    def io_read_begin(self, lines, cycle):
        snapshots = {}
        for line in lines:
            record = self._record(line)
            base = addr_of(line)
            poison = {base + 8 * index for index in range(WORDS_PER_LINE) if base + 8 * index in self.poison}
            marker = record.writes[-1] if record.writes else None
            snapshots[line] = (self.line_value(line), poison, marker)
        return IoRead(snapshots, cycle)

    def _io_history(self, read, line):
        # every value the line held since the read was issued, oldest first
        words, poison, marker = read.lines[line]
        base = addr_of(line)
        words = list(words)
        poison = set(poison)
        yield list(words), set(poison)
        writes = self._record(line).writes
        start = 0
        if marker is not None:
            found = [index for index in range(len(writes) - 1, -1, -1) if writes[index] is marker]
            if not found:
                raise CheckFailure(f"line {line:#x}: more writes during an I/O read than the reference keeps")
            start = found[0] + 1
        for _, _, slot, value in writes[start:]:
            words[slot] = value
            poison.discard(base + 8 * slot)
            yield list(words), set(poison)

    def io_read_check(self, read, line, seen, cycle, source="I/O read"):
        """Checks the bytes of one line returned by a DMA read. seen maps byte addresses to values.

        Returns the set of poisoned word addresses of the value matched, or None after reporting a mismatch.
        """
        base = addr_of(line)
        words_seen = {}
        masks = {}
        for byte_addr, byte in seen.items():
            word_addr = byte_addr & ~7
            shift = (byte_addr & 7) * 8
            words_seen[word_addr] = words_seen.get(word_addr, 0) | (byte << shift)
            masks[word_addr] = masks.get(word_addr, 0) | (0xFF << shift)

        def matches(words, poison):
            for word_addr, value in words_seen.items():
                if word_addr in poison:
                    continue
                if (words[(word_addr - base) >> 3] ^ value) & masks[word_addr]:
                    return False
            return True

        history = list(self._io_history(read, line))
        for words, poison in history[:-1]:
            if matches(words, poison):
                return poison
        current = {word_addr: self.value(word_addr) for word_addr in words_seen}
        live = {word_addr: value for word_addr, value in words_seen.items() if word_addr not in self.poison}
        if self._io_settle(line, live, cycle, masks):
            return {base + 8 * index for index in range(WORDS_PER_LINE) if base + 8 * index in self.poison}
        shown = ", ".join(
            f"w{(word_addr - base) >> 3}={value:#x}/{current[word_addr]:#x}" for word_addr, value in sorted(words_seen.items())
        )
        self.error(cycle, source, f"line {line:#x} read back differs from every value it held (seen/expected {shown})")
        return None


# maintenance operations: lines written to memory or discarded


class MaintenanceReferenceMixin:
    """Keeps the copy of a line that memory is known to hold, for clean and invalidate operations.

    A copy is taken when a clean, a clean-and-invalidate or a flush has written the line, or while the line
    is known to equal memory. It stays valid only until the line is next written to memory, which the
    caller must rule out. An invalidate discards the dirty copies of its line, so the line's expected value
    returns to that copy.
    """

    _maint_copies = None

    def _maint_copy_table(self):
        if self._maint_copies is None:
            self._maint_copies = {}
        return self._maint_copies

    def maint_written(self, lines):
        copies = self._maint_copy_table()
        for line in lines:
            copies[line] = self.line_value(line)

    def maint_copy(self, line):
        return self._maint_copy_table().get(line)

    def maint_discarded(self, line, cycle):
        copy = self.maint_copy(line)
        if copy is None:
            raise CheckFailure(f"line {line:#x} invalidated while its memory copy is unknown")
        record = self._record(line)
        base = addr_of(line)
        for index, word in enumerate(copy):
            if self.value(base + 8 * index) != word:
                self.memory[base + 8 * index] = word
                self.poison.discard(base + 8 * index)
                record.writes.append((cycle, "maint", index, word))
        if len(record.writes) > self.history:
            del record.writes[: len(record.writes) - self.history]

    def maint_image_differences(self, memory, lines=()):
        """Word addresses whose memory value differs from the expected one, over every word written and the lines given."""
        words = set(self.memory)
        for line in lines:
            base = addr_of(line)
            words.update(base + 8 * index for index in range(WORDS_PER_LINE))
        return sorted(word_addr for word_addr in words if memory.read(word_addr) != self.value(word_addr))


class ReferenceModel(IoReferenceMixin, MaintenanceReferenceMixin):
    """Expected value and holders of every line.

    A store changes the expected value of its word in the cycle the L1 performs
    it, which makes the order of performed stores the line's serial order. Loads
    and grants are compared with the expected value in the cycle they happen.
    """

    def __init__(self, bound: int = COMPLETION_BOUND, history: int = 8, fail_fast: bool = False):
        self.bound = bound
        self.history = history
        self.fail_fast = fail_fast
        self.memory = {}
        self.poison = set()
        self.expected_poison = set()
        self.lines = {}
        self.outstanding = {}
        self.completed = 0
        self.bus_errors = 0
        self.errors = []
        self.checks = 0
        self.log = None

    # errors

    def error(self, cycle, source, text):
        message = f"cycle {cycle}: {source}: {text}"
        self.errors.append(message)
        if self.log is not None:
            self.log(message)
        if self.fail_fast:
            raise CheckFailure(message)

    def assert_clean(self, limit: int = 20):
        if self.errors:
            shown = "\n".join(self.errors[:limit])
            raise CheckFailure(f"{len(self.errors)} check failures, first ones:\n{shown}")

    # expected memory

    def value(self, addr: int) -> int:
        word_addr = addr & ~7
        value = self.memory.get(word_addr)
        return initial_word(word_addr) if value is None else value

    def line_value(self, line: int) -> list:
        base = addr_of(line)
        return [self.value(base + 8 * index) for index in range(WORDS_PER_LINE)]

    def _record(self, line) -> LineRecord:
        record = self.lines.get(line)
        if record is None:
            record = self.lines[line] = LineRecord()
        return record

    def expect_poison(self, line: int, mask: int):
        base = addr_of(line)
        for index in range(WORDS_PER_LINE):
            if mask >> index & 1:
                self.expected_poison.add(base + 8 * index)

    # single writer or many readers

    def on_state(self, port, line, old, new, cycle):
        holders = self._record(line).holders
        if new == "I":
            holders.pop(port, None)
        else:
            holders[port] = new
        if len(holders) > 1 and any(state in WRITERS for state in holders.values()):
            shown = ", ".join(f"l1[{holder}]={state}" for holder, state in sorted(holders.items()))
            self.error(cycle, f"line {line:#x}", f"single writer violated: {shown}")

    # values

    def on_store(self, port, addr, value, cycle):
        word_addr = addr & ~7
        self.memory[word_addr] = value
        self.poison.discard(word_addr)
        record = self._record(line_of(addr))
        record.writes.append((cycle, port, word_index(addr), value))
        if len(record.writes) > self.history:
            del record.writes[0]

    def on_load(self, port, addr, value, poisoned, cycle):
        self.checks += 1
        word_addr = addr & ~7
        if not poisoned:
            self._io_settle(line_of(addr), {word_addr: value}, cycle)
        if word_addr in self.poison:
            if not poisoned:
                self.error(cycle, f"l1[{port}]", f"load {addr:#x} missed the poison of its word")
            return
        if poisoned:
            self.error(cycle, f"l1[{port}]", f"load {addr:#x} returned unexpected poison")
            return
        expected = self.value(addr)
        if value != expected:
            self._mismatch(cycle, f"l1[{port}] load", line_of(addr), word_index(addr), value, expected)

    def on_grant(self, port, line, words, poison, cycle, kind):
        self.checks += 1
        if words is None:
            return
        self._settle_atomics(line, words, poison, cycle)
        self._io_settle_line(line, words, poison, cycle)
        self.check_line(cycle, f"l1[{port}] {kind}", line, words, poison)

    def check_line(self, cycle, source, line, words, poison):
        base = addr_of(line)
        for index, word in enumerate(words):
            word_addr = base + 8 * index
            seen = bool(poison >> index & 1)
            if seen:
                if word_addr in self.poison:
                    continue
                if word_addr in self.expected_poison:
                    self.expected_poison.discard(word_addr)
                    self.poison.add(word_addr)
                    continue
                self.error(cycle, source, f"line {line:#x} word {index} poisoned without cause")
                continue
            if word_addr in self.poison:
                self.error(cycle, source, f"line {line:#x} word {index} lost its poison")
                continue
            expected = self.value(word_addr)
            if word != expected:
                self._mismatch(cycle, source, line, index, word, expected)
                return

    def _mismatch(self, cycle, source, line, index, seen, expected):
        writes = self._record(line).writes
        recent = "; ".join(f"@{at} l1[{port}] w{slot}={value:#x}" for at, port, slot, value in writes[-4:])
        self.error(
            cycle,
            source,
            f"line {line:#x} word {index} is {seen:#x}, expected {expected:#x} (recent writes: {recent or 'none'})",
        )

    def on_writeback_data(self, port, line, words, poison, cycle):
        self.check_line(cycle, f"l1[{port}] WriteBack", line, words, poison)

    def on_bus_error(self, port, line, cycle):
        self.bus_errors += 1

    # far atomics: performed at the bank between the last snoop answer and the result

    def on_atomic_request(self, port, txn, op, cycle):
        pending = PendingAtomic(port, txn, op.addr, op.amo_op, op.value, op.compare, op.size64, cycle)
        self._record(line_of(op.addr)).atomics.append(pending)

    def _apply_atomic(self, atomic: PendingAtomic):
        old = self.value(atomic.addr)
        if not atomic.size64:
            shift = (atomic.addr & 4) * 8
            old32 = old >> shift & 0xFFFF_FFFF
            new32 = amo_apply(atomic.amo_op, old32, atomic.operand, atomic.compare, False)
            atomic.old = old32
            new = (old & ~(0xFFFF_FFFF << shift)) | (new32 << shift)
        else:
            atomic.old = old
            new = amo_apply(atomic.amo_op, old, atomic.operand, atomic.compare, True)
        word_addr = atomic.addr & ~7
        self.memory[word_addr] = new
        record = self._record(line_of(atomic.addr))
        record.writes.append((-1, atomic.port, word_index(atomic.addr), new))

    def _settle_atomics(self, line, words, poison, cycle):
        # a grant that already contains a pending atomic's result proves the atomic went first
        record = self.lines.get(line)
        if record is None or not record.atomics:
            return
        for atomic in record.atomics:
            if atomic.old is not None:
                continue
            slot = word_index(atomic.addr)
            if words[slot] == self.value(atomic.addr):
                continue
            saved = self.memory.get(atomic.addr & ~7)
            self._apply_atomic(atomic)
            if words[slot] != self.value(atomic.addr):
                atomic.old = None
                if saved is None:
                    self.memory.pop(atomic.addr & ~7, None)
                else:
                    self.memory[atomic.addr & ~7] = saved

    def _old_value(self, atomic):
        value = self.value(atomic.addr)
        return value if atomic.size64 else value >> ((atomic.addr & 4) * 8) & 0xFFFF_FFFF

    def _order_atomics(self, record, atomic, data):
        # results of one line may arrive in any order, so older pending atomics are applied first while they explain the value seen
        word_addr = atomic.addr & ~7
        saved = self.memory.get(word_addr)
        others = [item for item in record.atomics if item.old is None and item.addr & ~7 == word_addr]
        applied = []
        while self._old_value(atomic) != data and others:
            item = others.pop(0)
            self._apply_atomic(item)
            applied.append(item)
        if self._old_value(atomic) != data:
            for item in applied:
                item.old = None
            if saved is None:
                self.memory.pop(word_addr, None)
            else:
                self.memory[word_addr] = saved

    def on_atomic_result(self, port, txn, op, data, status, cycle):
        record = self._record(line_of(op.addr))
        atomic = next((item for item in record.atomics if item.port == port and item.txn == txn), None)
        if atomic is None:
            self.error(cycle, f"l1[{port}]", f"atomic result for txn {txn} without a request")
            return
        record.atomics.remove(atomic)
        if status != Status.OK:
            return
        if atomic.old is None:
            self._order_atomics(record, atomic, data)
            self._apply_atomic(atomic)
        if data != atomic.old:
            self.error(cycle, f"l1[{port}]", f"atomic {op.addr:#x} returned {data:#x}, expected {atomic.old:#x}")

    # completion of every accepted request

    def on_request(self, port, txn, opcode, line, cycle):
        key = (port, txn)
        if key in self.outstanding:
            self.error(cycle, f"l1[{port}]", f"txn {txn} reused while outstanding")
        self.outstanding[key] = (cycle, ReqOp(opcode), line)

    def on_complete(self, port, txn, cycle):
        if self.outstanding.pop((port, txn), None) is None:
            self.error(cycle, f"l1[{port}]", f"txn {txn} completed twice")
        self.completed += 1

    def oldest(self):
        if not self.outstanding:
            return None
        return min(self.outstanding.items(), key=lambda item: item[1][0])

    def watchdog(self, cycle):
        oldest = self.oldest()
        if oldest is None:
            return
        (port, txn), (start, opcode, line) = oldest
        if cycle - start > self.bound:
            message = f"{opcode.name} txn {txn} to line {line:#x} issued at cycle {start} has not completed"
            self.error(cycle, f"l1[{port}]", message)
            raise CheckFailure(f"cycle {cycle}: l1[{port}]: {message}")

    def reset(self):
        for record in self.lines.values():
            record.holders.clear()
            record.atomics.clear()
        self.outstanding.clear()
