from dataclasses import dataclass, field

from .protocol import (
    WORD_MASK,
    WORDS_PER_LINE,
    AmoOp,
    ReqOp,
    Status,
    addr_of,
    amo_extend,
    amo_field,
    amo_word,
    initial_word,
    line_of,
    word_index,
)

WRITERS = ("M", "E")
COMPLETION_BOUND = 20_000
AMO_OPS = frozenset(int(op) for op in AmoOp)
ATOMIC_ERROR_STATUS = Status.UNSUPPORTED
CHAIN_BUDGET = 50_000


class CheckFailure(AssertionError):
    pass


@dataclass(eq=False)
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
    status: Status = None
    done: int = None


@dataclass
class Gap:
    start: int
    before: list
    end: int = None
    after: list = None


@dataclass
class LineRecord:
    holders: dict = field(default_factory=dict)
    writes: list = field(default_factory=list)
    atomics: list = field(default_factory=list)
    gaps: list = field(default_factory=list)
    empty_since: int = 0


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
        self.atomics_done = 0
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
        record = self._record(line)
        holders = record.holders
        if new == "I":
            holders.pop(port, None)
            if not holders:
                record.empty_since = cycle
                self._open_gap(line, record, cycle)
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
        self._io_settle_line(line, words, poison, cycle)
        record = self.lines.get(line)
        if record is not None and not record.holders and record.gaps and record.gaps[-1].end is None:
            touched = self._close_gap(line, record, words, cycle)
            base = addr_of(line)
            mask = sum(1 << index for index in range(WORDS_PER_LINE) if base + 8 * index in touched)
            self.check_line(cycle, f"l1[{port}] {kind}", line, words, poison, skip=mask)
            return
        self.check_line(cycle, f"l1[{port}] {kind}", line, words, poison)

    def check_line(self, cycle, source, line, words, poison, skip=0):
        base = addr_of(line)
        for index, word in enumerate(words):
            word_addr = base + 8 * index
            if skip >> index & 1 and not poison >> index & 1:
                continue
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

    # far atomics

    # An atomic is performed at the bank while no L1 holds its line, so it falls in a gap between the last
    # holder leaving and the next grant. Its place in the line's serial order is found from the values seen:
    # the old values it returns and the line data of the grant that ends its gap.

    def on_atomic_request(self, port, txn, op, cycle):
        line = line_of(op.addr)
        record = self._record(line)
        pending = PendingAtomic(port, txn, op.addr, op.amo_op, op.value, op.compare, op.size64, cycle)
        record.atomics.append(pending)
        if not record.holders and not (record.gaps and record.gaps[-1].end is None):
            record.gaps.append(Gap(record.empty_since, self.line_value(line)))

    def atomic_error(self, op) -> bool:
        size = 8 if op.size64 else 4
        return op.addr % size != 0 or op.amo_op not in AMO_OPS

    def on_atomic_result(self, port, txn, op, data, status, cycle):
        line = line_of(op.addr)
        record = self._record(line)
        atomic = next((item for item in record.atomics if item.port == port and item.txn == txn and item.done is None),
                      None)
        if atomic is None:
            self.error(cycle, f"l1[{port}]", f"atomic result for txn {txn} without a request")
            return
        atomic.done = cycle
        atomic.status = Status(status)
        atomic.old = data
        self.atomics_done += 1
        if self.atomic_error(op):
            if atomic.status != ATOMIC_ERROR_STATUS:
                self.error(cycle, f"l1[{port}]", f"atomic {op.addr:#x} op {op.amo_op} size64 {int(op.size64)} "
                                                 f"answered {atomic.status.name}, expected {ATOMIC_ERROR_STATUS.name}")
        elif atomic.status == Status.POISONED:
            if (op.addr & ~7) not in self.poison:
                self.error(cycle, f"l1[{port}]", f"atomic {op.addr:#x} answered StatusPoisoned on a clean word")
        elif atomic.status == Status.BUS_ERROR:
            self.bus_errors += 1
        elif atomic.status != Status.OK:
            self.error(cycle, f"l1[{port}]", f"atomic {op.addr:#x} answered {atomic.status.name}")
        elif (op.addr & ~7) in self.poison:
            self.error(cycle, f"l1[{port}]", f"atomic {op.addr:#x} performed on a poisoned word")
        if atomic.status != Status.OK and data:
            self.error(cycle, f"l1[{port}]", f"atomic {op.addr:#x} answered {atomic.status.name} with data {data:#x}")
        elif not op.size64 and amo_extend(data & 0xFFFF_FFFF, False) != data:
            self.error(cycle, f"l1[{port}]", f"32-bit atomic {op.addr:#x} returned {data:#x} beyond its 32 bits")
        if all(item.done is not None for item in record.atomics):
            self._settle(line, record, cycle)

    def _open_gap(self, line, record, cycle):
        if record.atomics and not (record.gaps and record.gaps[-1].end is None):
            record.gaps.append(Gap(cycle, self.line_value(line)))

    def _close_gap(self, line, record, words, cycle):
        # words that a pending atomic may have changed are taken as seen and checked when the atomics settle
        gap = record.gaps[-1]
        gap.end = cycle
        gap.after = list(words)
        base = addr_of(line)
        touched = {atomic.addr & ~7 for atomic in record.atomics}
        for index, word in enumerate(words):
            if base + 8 * index in touched:
                self.memory[base + 8 * index] = word
        return touched

    @staticmethod
    def _field(atomic, value):
        return amo_field(value, atomic.addr, atomic.size64)

    @staticmethod
    def _perform(atomic, value):
        return amo_word(value, atomic.addr, atomic.amo_op, atomic.operand, atomic.compare, atomic.size64)

    def _chain(self, start, goal, mandatory, optional):
        """Order atomics of one word from start to goal (None: any end), as (order, end, unused) or None."""
        budget = [CHAIN_BUDGET]

        def search(value, mandatory, optional, order):
            budget[0] -= 1
            if budget[0] < 0:
                return None

            # atomics that leave the value unchanged go in at once
            still = [atomic for atomic in mandatory + optional
                     if self._field(atomic, value) == self.result_field(atomic)
                     and self._perform(atomic, value) == value]
            if still:
                order = order + still
                mandatory = [atomic for atomic in mandatory if atomic not in still]
                optional = [atomic for atomic in optional if atomic not in still]
            if not mandatory and (goal is None and not optional or goal == value):
                return order, value, optional
            tried = set()
            for atomic in mandatory + optional:
                if self._field(atomic, value) != self.result_field(atomic):
                    continue
                following = self._perform(atomic, value)
                key = (following, atomic in mandatory)
                if key in tried:
                    continue
                tried.add(key)
                found = search(following, [item for item in mandatory if item is not atomic],
                               [item for item in optional if item is not atomic], order + [atomic])
                if found is not None:
                    return found
            return None

        return search(start, list(mandatory), list(optional), [])

    def result_field(self, atomic):
        # the upper half of a 32-bit result is checked when it arrives
        return atomic.old if atomic.size64 else atomic.old & 0xFFFF_FFFF

    def _settle(self, line, record, cycle):
        # a word whose atomics all failed must come through its gaps unchanged, unless its data is poison
        performed = [atomic for atomic in record.atomics if atomic.status == Status.OK]
        base = addr_of(line)
        words = {atomic.addr & ~7 for atomic in record.atomics} - self.poison
        for word_addr in sorted(words):
            index = (word_addr - base) // 8
            left = [atomic for atomic in performed if atomic.addr & ~7 == word_addr]
            value = None
            for position, gap in enumerate(record.gaps):
                value = gap.before[index]
                following = record.gaps[position + 1] if position + 1 < len(record.gaps) else None
                fits = [atomic for atomic in left if atomic.cycle <= (gap.end if gap.end is not None else cycle)
                        and atomic.done >= gap.start]
                if following is None:
                    mandatory, optional = fits, []
                else:
                    mandatory = [atomic for atomic in fits if atomic.done < following.start]
                    optional = [atomic for atomic in fits if atomic.done >= following.start]
                goal = None if gap.end is None else gap.after[index]
                found = self._chain(value, goal, mandatory, optional)
                if found is None:
                    self._unordered(line, index, gap, mandatory, optional, goal, cycle)
                    left = []
                    value = goal if goal is not None else value
                    break
                order, value, _ = found
                left = [atomic for atomic in left if atomic not in order]
                step = gap.before[index]
                for atomic in order:
                    step = self._perform(atomic, step)
                    record.writes.append((atomic.done, atomic.port, index, step))
            if left:
                shown = ", ".join(f"l1[{atomic.port}] txn {atomic.txn} from cycle {atomic.cycle}" for atomic in left)
                self.error(cycle, f"line {line:#x}", f"word {index}: atomics performed while an L1 held the line: "
                                                     f"{shown}")
            if record.gaps and record.gaps[-1].end is None and value is not None:
                self.memory[word_addr] = value
        record.atomics.clear()
        record.gaps.clear()
        del record.writes[:-self.history]

    def _unordered(self, line, index, gap, mandatory, optional, goal, cycle):
        shown = "; ".join(f"l1[{atomic.port}] op {atomic.amo_op} operand {atomic.operand:#x} old {atomic.old:#x} "
                          f"cycles {atomic.cycle}-{atomic.done}" for atomic in mandatory + optional)
        goal_text = "any" if goal is None else f"{goal:#x}"
        self.error(cycle, f"line {line:#x}", f"word {index}: no serial order of the atomics takes "
                                             f"{gap.before[index]:#x} to {goal_text} between cycles {gap.start} "
                                             f"and {gap.end}: {shown}")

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
            record.gaps.clear()
        self.outstanding.clear()
