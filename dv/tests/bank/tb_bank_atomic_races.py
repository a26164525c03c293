import cocotb

from tb.bank_pkg import PKG
from tb.protocol import WORDS_PER_LINE, AmoOp, ReqOp, RspOp, SnpOp, Status, pipe_of
from tb_bank_far_atomic import expect_atomic, holders, issue_atomic, poison_in_memory, started
from tb_bank_io import FULL, IoPort, random_words
from tb_bank_maint import CLEAN, CLEAN_INVAL, INVALIDATE, NAMES, maintain, set_of

RS, RU = ReqOp.READ_SHARED, ReqOp.READ_UNIQUE
POISONED = 3
CLEAN_WORD = 6

# cycles from the acceptance of the refused atomic to the rival's request, reaching past the atomic's answer
DELAYS = range(0, 14)


async def clean_line(env, set_index, poisoned=None):
    """A line brought into the L2 by a read and dropped again, so that it is valid, clean and has no holder."""
    line = env.fresh_line(set_index)
    if poisoned is not None:
        poison_in_memory(env, line, poisoned)
    await env.access(0, RS, line)
    await env.release(line)
    return line


def accepted(env, source, txn, line, since):
    for cycle, popped_source, msg in env.adapter.popped:
        if cycle >= since and popped_source == source and msg.txn == txn and msg.addr >> 6 == line:
            return cycle
    raise AssertionError(f"source {source} txn {txn} on {line:#x} was never accepted")


async def after_acceptance(env, port, atomic, delay):
    """Wait until the bank has taken the atomic, so that a rival sent now is ordered after it, then delay."""
    def taken():
        return any(cycle >= atomic.issued and source == port and msg.txn == atomic.txn
                   for cycle, source, msg in env.adapter.popped)

    await env.wait_for(taken, 1000, f"acceptance of the atomic of port {port}")
    await env.cycles(delay)


def answered(env, port, request):
    for cycle, destination, msg in env.adapter.responses:
        if (cycle >= request.issued and destination == port and msg.txn == request.txn
                and msg.opcode == RspOp.ATOMIC_RESULT):
            return cycle
    raise AssertionError(f"no answer seen for the atomic of port {port} txn {request.txn}")


def refused_atomic(env, port, line, size64):
    offset = 8 * POISONED + (0 if size64 else 4)
    return issue_atomic(env, port, line, offset, AmoOp.ADD, 1, size64=size64)


async def start_refused(env, line, delay):
    """An atomic on the poisoned word, taken by the bank delay cycles before the return."""
    since = env.cycle
    atomic = refused_atomic(env, 1, line, delay % 2 == 0)
    await after_acceptance(env, 1, atomic, delay)
    return since, atomic


def expect_refused(env, request, since, what, reports=1):
    """The atomic hit its line, changed nothing and was answered and logged as poisoned."""
    assert request.answer == RspOp.ATOMIC_RESULT, f"{what}: answered {request.answer}"
    assert request.status == Status.POISONED, f"{what}: status {Status(request.status).name}"
    assert request.data == 0, f"{what}: refused atomic returned {request.data:#x}"
    assert not env.memory_reads_since(since, request.line), f"{what}: the atomic missed on {request.line:#x}"
    found = [report for cycle, report in env.adapter.err_reports
             if cycle >= since and report.line == request.line and report.kind == PKG.ErrEccUncorrected]
    assert len(found) >= reports, f"{what}: {len(found)} uncorrectable-error reports, {reports} expected"


def expect_alone(env, lines, since, what):
    for line in lines:
        assert not env.snoops_since(since, line), f"{what}: snoops {env.snoops_since(since, line)}"
        assert not holders(env, line), f"{what}: holders {holders(env, line)}"


def writes_of(env, line):
    return sum(1 for entry in env.memory.write_log if entry[1] == line)


def memory_holds_model(env, line, what):
    words, poison = env.memory.line(line)
    expected, expected_poison = env.check.value(line)
    assert poison == expected_poison, f"{what}: memory poison {poison:#04x}, model {expected_poison:#04x}"
    wrong = [index for index in range(WORDS_PER_LINE)
             if not (poison >> index) & 1 and words[index] != expected[index]]
    assert not wrong, f"{what}: memory words {wrong} of {line:#x} differ from the model"


async def write_out(env, lines, flush, what):
    """Flush or evict the lines and check memory against the model; returns each line's write count.

    A line must be written at most once, because an unchanged line written once more is allowed."""
    before = {line: writes_of(env, line) for line in lines}
    for line in lines:
        await env.release(line)
    if flush:
        for line in lines:
            await maintain(env, CLEAN_INVAL, line=line)
    else:
        # The first round of fills may only take invalid ways, so a second one follows. A round of
        # misses alone visits every way once under pseudo-LRU.
        sets = sorted({set_of(env, line) for line in lines})
        for _ in range(2):
            fillers = [env.fresh_line(set_index) for set_index in sets for _ in range(env.adapter.ways)]
            await env.run(*[env.agents[2].issue(RS, filler) for filler in fillers])
            held = [filler for filler in fillers if filler in env.agents[2].state]
            await env.run(*[env.agents[2].drop(filler) for filler in held])
    await env.drain()

    counts = {}
    for line in lines:
        counts[line] = writes_of(env, line) - before[line]
        assert counts[line] <= 1, f"{what}: {line:#x} written to memory {counts[line]} times"
        memory_holds_model(env, line, what)

        # the line must have left the L2, and the read of it checks the value against the model
        reads = len(env.memory.read_log)
        await env.access(3, RS, line)
        await env.release(line)
        assert any(entry[1] == line for entry in env.memory.read_log[reads:]), f"{what}: {line:#x} stayed"
    return counts


class Race:
    """Counts, over a case, the rivals accepted after the refused atomic and before its answer."""

    def __init__(self, env, name):
        self.env = env
        self.name = name
        self.inside = 0
        self.rounds = []

    def note(self, atomic, port, rival):
        first = accepted(self.env, port, atomic.txn, atomic.line, atomic.issued)
        answer = answered(self.env, port, atomic)
        self.inside += first < rival < answer
        self.rounds.append([rival - first, answer - first, None])
        return rival > first

    def written(self, *counts):
        self.rounds[-1][2] = "+".join(str(count) for count in counts)

    def finish(self):
        shown = ", ".join(f"{rival}/{answer}/{count}" for rival, answer, count in self.rounds)
        self.env.dut._log.info(f"{self.name}: {self.inside} of {len(self.rounds)} rivals accepted inside the "
                               f"window (rival and answer cycles after the atomic, lines written: {shown})")
        assert self.inside, f"{self.name}: no rival was accepted between the atomic and its answer"


async def agent_rivals(env, kind):
    race = Race(env, f"{kind.name} after a refused atomic")
    for delay in DELAYS:
        what = f"{kind.name} at {delay}"
        line = await clean_line(env, delay % env.adapter.sets, POISONED)
        since, atomic = await start_refused(env, line, delay)
        rival = env.agents[2].issue(kind, line)
        await env.run(atomic, rival)
        expect_refused(env, atomic, since, what)
        assert not env.snoops_since(since, line), f"{what}: snoops {env.snoops_since(since, line)}"
        expected = {2: "E" if kind == RS else "M"}
        assert holders(env, line) == expected, f"{what}: holders {holders(env, line)}"
        assert race.note(atomic, 1, accepted(env, 2, rival.txn, line, since)), f"{what}: accepted first"
        if kind == RU:
            env.agents[2].store(line)
        counts = await write_out(env, [line], delay % 3 == 0, what)
        race.written(counts[line])
    race.finish()
    await env.finish()


@cocotb.test()
async def atomic_refused_meets_read(dut):
    """A ReadShared of the line accepted while its refused atomic is still open gets GrantE with the old data."""
    await agent_rivals(await started(dut, ready_rate=1.0), RS)


@cocotb.test()
async def atomic_refused_meets_read_unique(dut):
    """A ReadUnique of the line accepted while its refused atomic is still open gets GrantM with the old data."""
    await agent_rivals(await started(dut, ready_rate=1.0), RU)


@cocotb.test()
async def atomic_refused_meets_atomic(dut):
    """A second atomic on the same line, on the poisoned word and on a clean word, while the first is open."""
    env = await started(dut, ready_rate=1.0)
    race = Race(env, "same-line atomic after a refused atomic")
    for delay in DELAYS:
        for performed in (False, True):
            what = f"{'performed' if performed else 'refused'} second atomic at {delay}"
            line = await clean_line(env, delay % env.adapter.sets, POISONED)
            since, atomic = await start_refused(env, line, delay)
            if performed:
                rival = issue_atomic(env, 2, line, 8 * CLEAN_WORD, AmoOp.XOR, 0xFF00_FF00_FF00_FF00)
            else:
                rival = refused_atomic(env, 2, line, True)
            await env.run(atomic, rival)
            expect_refused(env, atomic, since, what, reports=1 if performed else 2)
            if performed:
                expect_atomic(env, rival, 8 * CLEAN_WORD, AmoOp.XOR, 0xFF00_FF00_FF00_FF00, 0, True)
            else:
                expect_refused(env, rival, since, what, reports=2)
            expect_alone(env, [line], since, what)
            assert race.note(atomic, 1, accepted(env, 2, rival.txn, line, since)), f"{what}: accepted first"
            counts = await write_out(env, [line], delay % 3 == 0, what)
            race.written(counts[line])
    race.finish()
    await env.finish()


@cocotb.test()
async def atomic_refused_meets_io(dut):
    """An I/O read, a partial I/O write beside the poisoned word and a full-line I/O write while the atomic
    is open."""
    env = await started(dut, ready_rate=1.0)
    io = IoPort(env)
    io_source = env.adapter.ports
    # the partial write leaves the poisoned word and its neighbours alone
    partial = 0xFFFF_FF00_0000_00FF
    kinds = ("read", "partial write", "full write")
    races = {kind: Race(env, f"I/O {kind} after a refused atomic") for kind in kinds}
    for delay in DELAYS:
        for kind, race in races.items():
            what = f"I/O {kind} at {delay}"
            line = await clean_line(env, delay % env.adapter.sets, POISONED)
            since, atomic = await start_refused(env, line, delay)
            if kind == "read":
                tag = io.read_tag
                task = cocotb.start_soon(io.read(line))
            else:
                tag = io.write_tag
                strobe = FULL if kind == "full write" else partial
                task = cocotb.start_soon(io.write(line, strobe, random_words(env)))
            await env.run(atomic)
            outcome = await task
            status = outcome[2] if kind == "read" else outcome
            assert status == Status.OK, f"{what}: status {Status(status).name}"
            if kind == "read":
                assert outcome[1] == 1 << POISONED, f"{what}: poison {outcome[1]:#04x}"
            expect_refused(env, atomic, since, what)
            expect_alone(env, [line], since, what)
            rival = accepted(env, io_source, tag, line, since)
            assert race.note(atomic, 1, rival), f"{what}: accepted first"
            counts = await write_out(env, [line], delay % 3 == 0, what)
            race.written(counts[line])
    for race in races.values():
        race.finish()
    await env.finish()


@cocotb.test()
async def atomic_refused_meets_writeback(dut):
    """The owner's WriteBack crossing an atomic that its poisoned data then refuses; the owner's stores reach
    memory."""
    env = await started(dut, ready_rate=1.0)
    race = Race(env, "WriteBack after a refused atomic")
    stale = 0
    for delay in DELAYS:
        what = f"WriteBack at {delay}"
        line = await clean_line(env, delay % env.adapter.sets, POISONED)
        await env.access(3, RU, line)
        env.agents[3].store(line)
        since, atomic = await start_refused(env, line, delay)

        # the owner may already have answered the snoop, and then it has nothing to write back
        writeback = env.agents[3].writeback(line) if env.agents[3].state.get(line) == "M" else None
        await env.run(atomic, writeback)
        expect_refused(env, atomic, since, what)
        snoops = env.snoops_since(since, line)
        assert snoops == [(3, SnpOp.INV)], f"{what}: snoops {snoops}"
        assert not holders(env, line), f"{what}: holders {holders(env, line)}"
        if writeback is not None:
            stale += writeback.answer == RspOp.WRITE_BACK_ACK
            rival = accepted(env, 3, writeback.txn, line, since)
            assert race.note(atomic, 1, rival), f"{what}: accepted first"
        counts = await write_out(env, [line], delay % 3 == 0, what)
        assert counts[line] == 1, f"{what}: the owner's data was written {counts[line]} times"
        if writeback is not None:
            race.written(counts[line])
    assert stale, "no WriteBack was made stale by the atomic's snoop"
    race.finish()
    await env.finish()


@cocotb.test()
async def atomic_refused_second_line(dut):
    """A second atomic on another clean line of the same lookup pipe, refused or performed, while the first
    atomic's refusal is still open."""
    env = await started(dut, ready_rate=1.0)
    sets = env.adapter.sets
    races = {}
    for delay in DELAYS:
        for same_set in (True, False):
            for performed in (False, True):
                name = (f"{'performed' if performed else 'refused'} atomic in "
                        f"{'the same set' if same_set else 'another set'}")
                what = f"{name} at {delay}"
                race = races.setdefault(name, Race(env, name))
                first_set = delay % sets
                second_set = first_set if same_set else (first_set + 2) % sets
                first_line = await clean_line(env, first_set, POISONED)
                second_line = await clean_line(env, second_set, None if performed else POISONED)
                assert pipe_of(first_line) == pipe_of(second_line) and first_line != second_line
                since, first = await start_refused(env, first_line, delay)
                if performed:
                    second = issue_atomic(env, 2, second_line, 8 * CLEAN_WORD, AmoOp.ADD, 0x1_0000_0001)
                else:
                    second = refused_atomic(env, 2, second_line, delay % 2 == 1)
                await env.run(first, second)
                expect_refused(env, first, since, what)
                if performed:
                    expect_atomic(env, second, 8 * CLEAN_WORD, AmoOp.ADD, 0x1_0000_0001, 0, True)
                else:
                    expect_refused(env, second, since, what)
                expect_alone(env, [first_line, second_line], since, what)
                rival = accepted(env, 2, second.txn, second_line, since)
                assert race.note(first, 1, rival), f"{what}: accepted first"
                counts = await write_out(env, [first_line, second_line], delay % 3 == 0, what)
                race.written(counts[first_line], counts[second_line])
                if performed:
                    assert counts[second_line] == 1, f"{what}: the performed atomic's line written {counts}"
    for race in races.values():
        race.finish()
    await env.finish()


@cocotb.test()
async def atomic_refused_meets_maintenance(dut):
    """A clean, an invalidate and a clean-and-invalidate of the line by address while the atomic is open."""
    env = await started(dut, ready_rate=1.0)
    lanes = env.adapter.maint
    takes = []

    def note_take(cycle):
        if env.adapter._read("bank_maint_take_o"):
            takes.append(cycle)

    env.adapter.monitors.append(note_take)
    races = {opcode: Race(env, f"{NAMES[opcode]} after a refused atomic")
             for opcode in (CLEAN, INVALIDATE, CLEAN_INVAL)}
    for delay in DELAYS:
        for opcode, race in races.items():
            what = f"{NAMES[opcode]} at {delay}"
            line = await clean_line(env, delay % env.adapter.sets, POISONED)
            writes = writes_of(env, line)
            since, atomic = await start_refused(env, line, delay)
            lanes.issue(opcode, line=line)
            await env.run(atomic)
            await env.wait_for(lanes.idle, 5000, what)
            expect_refused(env, atomic, since, what)
            expect_alone(env, [line], since, what)
            rival = next(cycle for cycle in takes if cycle >= since)
            assert race.note(atomic, 1, rival), f"{what}: taken first"
            await write_out(env, [line], delay % 3 == 0, what)
            total = writes_of(env, line) - writes
            assert total <= 1, f"{what}: the unchanged line was written {total} times"
            race.written(total)
    for race in races.values():
        race.finish()
    await env.finish()
