import inspect
import itertools
import random

import cocotb
from cocotb_coverage.coverage import CoverCross, CoverPoint

from tb.bank_env import BankEnv, prepare
from tb.bank_pkg import PKG
from tb.protocol import (
    AmoOp,
    DatOp,
    ReqOp,
    RspOp,
    SnpOp,
    Status,
    amo_field,
    amo_result,
    amo_word,
)
from tb.reference import ATOMIC_ERROR_STATUS, PendingAtomic, ReferenceModel

RS, RU, WB, AT = ReqOp.READ_SHARED, ReqOp.READ_UNIQUE, ReqOp.WRITE_BACK, ReqOp.ATOMIC

# operands at the sign and carry boundaries of both sizes
BOUNDARIES_64 = [0, 1, 2, 0x7FFF_FFFF, 0x8000_0000, 0xFFFF_FFFF, 0x1_0000_0000, 0x7FFF_FFFF_FFFF_FFFF,
                 0x8000_0000_0000_0000, 0x8000_0000_0000_0001, 0xFFFF_FFFF_FFFF_FFFE, 0xFFFF_FFFF_FFFF_FFFF]
BOUNDARIES_32 = [0, 1, 2, 0x7FFF, 0x7FFF_FFFF, 0x8000_0000, 0x8000_0001, 0xFFFF_FFFE, 0xFFFF_FFFF]


OPERATIONS = [op.name for op in AmoOp]
STATUSES = [status.name for status in Status]


@CoverPoint("bank.atomic.op", xf=lambda op, size, directory: op, bins=OPERATIONS)
@CoverPoint("bank.atomic.size", xf=lambda op, size, directory: size, bins=[32, 64])
@CoverPoint("bank.atomic.directory", xf=lambda op, size, directory: directory, bins=["none", "sharers", "owner"])
@CoverCross("bank.atomic.op_x_size", items=["bank.atomic.op", "bank.atomic.size"])
def sample_atomic(op, size, directory):
    pass


@CoverPoint("bank.atomic.status", xf=lambda status: status, bins=STATUSES)
def sample_atomic_status(status):
    pass


@CoverPoint("bank.atomic.same_line_distance", xf=lambda distance: distance, bins=[1, 2, 3, 4])
def sample_atomic_distance(distance):
    pass


class AtomicCoverage:
    """Atomics popped by the bank and their answers, sampled at the bank boundary."""

    def __init__(self, env):
        self.env = env
        self.seen = 0
        self.last = {}
        env.adapter.monitors.append(self.sample)
        env.adapter.message_listeners.append(self.on_message)

    def sample(self, cycle):
        popped = self.env.adapter.popped
        for _, _, msg in popped[self.seen:]:
            if msg.opcode != AT:
                continue
            line = msg.addr >> 6
            name = AmoOp(msg.amo_op).name if msg.amo_op in AmoOp._value2member_map_ else "other"
            sample_atomic(name, 64 if msg.amo_size64 else 32, self.env.coverage.directory(line))
            previous = self.last.get(line)
            if previous is not None and 1 <= cycle - previous <= 4:
                sample_atomic_distance(cycle - previous)
            self.last[line] = cycle
        self.seen = len(popped)

    def on_message(self, channel, msg):
        if channel == "rsp" and msg.opcode == RspOp.ATOMIC_RESULT:
            sample_atomic_status(Status(msg.status).name)


async def started(dut, **options):
    name = inspect.stack()[1].function
    env = BankEnv(dut, seed=options.pop("seed", 4), name=name, **options)
    env.atomic_coverage = AtomicCoverage(env)
    await env.start()
    return env


def issue_atomic(env, port, line, offset, op, operand, compare=0, size64=True):
    return env.agents[port].issue(AT, line, offset=offset, amo_op=int(op), amo_size64=int(size64),
                                  operand=operand, compare=compare)


def expect_atomic(env, request, offset, op, operand, compare, size64):
    """Check one atomic performed alone on its line, and record its write in the line checker."""
    words, poison = env.check.value(request.line)
    index = offset >> 3
    old = words[index]
    what = f"{AmoOp(op).name} size64={int(size64)} offset {offset} old {old:#x} operand {operand:#x}"
    assert request.answer == RspOp.ATOMIC_RESULT, f"{what}: answered {request.answer}"
    assert request.status == Status.OK, f"{what}: status {Status(request.status).name}"
    expected = amo_result(old, offset, size64)
    assert request.data == expected, f"{what}: returned {request.data:#x}, expected {expected:#x}"
    words = list(words)
    words[index] = amo_word(old, offset, op, operand, compare, size64)
    env.check.write(request.line, words)
    return old


async def atomic(env, port, line, offset, op, operand, compare=0, size64=True):
    request = issue_atomic(env, port, line, offset, op, operand, compare, size64)
    await env.run(request)
    expect_atomic(env, request, offset, op, operand, compare, size64)
    return request


async def read_back(env, port, line):
    """A ReadShared after atomics finds no holder, gets GrantE and the values the checker expects."""
    start = env.cycle
    request = await env.access(port, RS, line)
    assert not env.snoops_since(start, line), f"line {line:#x} still had holders after its atomics"
    assert request.answer == DatOp.GRANT_E, f"read after atomics answered {request.answer}"
    await env.release(line)
    return request


def holders(env, line):
    return {agent.port: agent.state[line] for agent in env.agents if line in agent.state}


def with_word(env, line, index, value):
    words = list(env.check.value(line)[0])
    words[index] = value
    return words


def accept_either(env, line, index, values):
    """Let a grant of the line carry any of values in one word, because an atomic racing it may come first."""
    original = env.check.compare

    def compare(cycle, port, seen_line, words, poison, what):
        expected = env.check.value(line)
        if seen_line == line and words[index] in values:
            env.check.latest[line] = (with_word(env, line, index, words[index]), expected[1])
            original(cycle, port, seen_line, words, poison, what)
            env.check.latest[line] = expected
            return
        original(cycle, port, seen_line, words, poison, what)

    env.check.compare = compare
    return lambda: setattr(env.check, "compare", original)


async def store_word(env, port, line, index, value):
    """Port takes the line in M and writes one word, keeping the others."""
    if env.agents[port].state.get(line) not in ("E", "M"):
        await env.access(port, RU, line)
    env.agents[port].store(line, with_word(env, line, index, value))


@cocotb.test()
async def atomic_arithmetic(dut):
    """Every operation at both sizes against the reference arithmetic, over boundary and random operands."""
    env = await started(dut)
    rng = random.Random(41)
    performed = {}

    async def worker(port, cases):
        line = env.fresh_line(port % env.adapter.sets)
        for count, (op, size64, offset, old, operand) in enumerate(cases):
            compare = old if op == AmoOp.CAS and rng.random() < 0.5 else rng.choice([old ^ 1, operand])
            await atomic(env, port, line, offset, AmoOp.SWAP, old, size64=size64)
            await atomic(env, port, line, offset, op, operand, compare, size64)
            performed[(op, size64)] = performed.get((op, size64), 0) + 1
            if count % 16 == 15:
                await read_back(env, (port + 1) % env.adapter.ports, line)
        await read_back(env, (port + 1) % env.adapter.ports, line)

    cases = []
    for op in AmoOp:
        for size64, offset in ((True, 8), (False, 16), (False, 20)):
            values = BOUNDARIES_64 if size64 else BOUNDARIES_32
            mask = (1 << (64 if size64 else 32)) - 1
            pairs = [(rng.choice(values), rng.choice(values)) for _ in range(6)]
            pairs += [(rng.getrandbits(64) & mask, rng.getrandbits(64) & mask) for _ in range(2)]
            pairs += [(value, value) for value in rng.sample(values, 2)]
            cases += [(op, size64, offset, old, operand) for old, operand in pairs]
    rng.shuffle(cases)
    ports = min(env.adapter.ports, 4)
    tasks = [cocotb.start_soon(worker(port, cases[port::ports])) for port in range(ports)]
    for task in tasks:
        await task
    missing = [(op.name, size64) for op in AmoOp for size64 in (True, False) if not performed.get((op, size64))]
    assert not missing, f"operations never performed: {missing}"
    await env.finish()


@cocotb.test()
async def atomic_compare_and_swap(dut):
    """Compare-and-swap that succeeds and that fails, at both sizes and both halves of a word."""
    env = await started(dut)
    line = env.fresh_line(1)
    outcomes = set()
    for size64, offset in ((True, 0), (False, 0), (False, 4), (True, 56), (False, 60)):
        old = 0x0123_4567_89AB_CDEF if size64 else 0x89AB_CDEF
        for succeed in (True, False):
            await atomic(env, 0, line, offset, AmoOp.SWAP, old, size64=size64)
            compare = old if succeed else old ^ 0x100
            request = await atomic(env, 1, line, offset, AmoOp.CAS, 0x5555_AAAA_5555_AAAA, compare, size64)
            current = amo_field(env.check.value(line)[0][offset >> 3], offset, size64)
            changed = current != old
            assert changed == succeed, f"CAS size64={int(size64)} offset {offset} succeed={succeed}: {current:#x}"
            outcomes.add((size64, succeed))
    assert len(outcomes) == 4
    await read_back(env, 2, line)
    await env.finish()


@cocotb.test()
async def atomic_meets_holders(dut):
    """An atomic that meets M, E, S in several L1s, the requester itself, and a miss."""
    env = await started(dut)
    p, q, r = 0, 1, 2
    cases = [
        ("miss", {}, p),
        ("l2", {}, p),
        ("M", {q: "M"}, p),
        ("own M", {p: "M"}, p),
        ("E", {q: "E"}, p),
        ("S", {q: "S", r: "S"}, p),
        ("own S", {p: "S", q: "S"}, p),
    ]
    for index, (what, states, port) in enumerate(cases):
        line = env.fresh_line(index % env.adapter.sets)
        if what != "miss":
            await env.access(3, RS, line)
            await env.release(line)
        await prepare(env, line, states, helper=3)
        before = set(holders(env, line))
        start = env.cycle
        request = await atomic(env, port, line, 8 * (index % 8), AmoOp.ADD, 0x1_0000_0001)
        snooped = dict(env.snoops_since(start, line))
        assert snooped == {holder: SnpOp.INV for holder in before}, f"{what}: snoops {snooped}, holders {before}"
        assert not holders(env, line), f"{what}: holders {holders(env, line)} after the atomic"
        assert bool(env.memory_reads_since(start, line)) == (what == "miss"), f"{what}: memory read mismatch"
        assert request.status == Status.OK

        # the line is left dirty with no holder
        await read_back(env, 3, line)
    await env.finish()


@cocotb.test()
async def atomic_dirty_line_written(dut):
    """The line an atomic leaves dirty reaches memory with the new value when it is evicted."""
    env = await started(dut)
    set_index = 2
    line = env.fresh_line(set_index)
    await atomic(env, 0, line, 24, AmoOp.XOR, 0xF0F0_F0F0_F0F0_F0F0)
    fillers = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
    await env.run(*[env.agents[1].issue(RS, filler) for filler in fillers])
    await env.drain()
    writes = [entry for entry in env.memory.write_log if entry[1] == line]
    assert writes, "the line an atomic changed was never written to memory"
    assert writes[-1][3] == env.check.value(line)[0], "memory write does not carry the atomic's result"
    for filler in fillers:
        await env.release(filler)
    await read_back(env, 2, line)
    await env.finish()


@cocotb.test()
async def atomic_victim_hit(dut):
    """An atomic that misses on a line still waiting in the victim buffer refills from it."""
    env = await started(dut)
    set_index = 3
    line = env.fresh_line(set_index)
    await env.access(0, RU, line)
    env.agents[0].store(line)
    await env.release(line)
    env.adapter.mem_wdat_ready.hold = True
    fillers = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
    await env.run(*[env.agents[1].issue(RS, filler) for filler in fillers])
    for filler in fillers[:1]:
        await env.release(filler)
    hits = env.adapter.events_of("victim_hit")
    start = env.cycle
    request = issue_atomic(env, 2, line, 40, AmoOp.MAXU, 0x8000_0000_0000_0000)
    await env.cycles(100)
    env.adapter.mem_wdat_ready.hold = False
    await env.run(request)
    expect_atomic(env, request, 40, AmoOp.MAXU, 0x8000_0000_0000_0000, 0, True)
    assert env.adapter.events_of("victim_hit") > hits, "the atomic did not refill from the victim"
    assert not [entry for entry in env.memory.read_log if entry[0] >= start and entry[1] == line], (
        "the atomic read memory instead of the victim entry")
    for filler in fillers[1:]:
        await env.release(filler)
    await read_back(env, 3, line)
    await env.finish()


@cocotb.test()
async def atomic_meets_writeback(dut):
    """An atomic crossing the holder's WriteBack, at distances of -3 to 3 cycles and with the snoop held."""
    env = await started(dut)
    stale = 0
    for distance in range(-3, 4):
        line = env.fresh_line(distance % env.adapter.sets)
        await store_word(env, 0, line, 1, 0x1111 * (distance + 4))
        if distance >= 0:
            writeback = env.agents[0].writeback(line)
            await env.cycles(distance)
            request = issue_atomic(env, 1, line, 8, AmoOp.ADD, 5)
        else:
            request = issue_atomic(env, 1, line, 8, AmoOp.ADD, 5)
            await env.cycles(-distance)
            writeback = env.agents[0].writeback(line)
        await env.run(writeback, request)
        expect_atomic(env, request, 8, AmoOp.ADD, 5, 0, True)
        stale += writeback.answer == RspOp.WRITE_BACK_ACK
        await read_back(env, 2, line)

    # the snoop waits in the egress while the WriteBack is sent, so the WriteBack must be stale
    line = env.fresh_line(1)
    await store_word(env, 0, line, 1, 0x7777)
    env.adapter.snp_ready[0].hold = True
    request = issue_atomic(env, 1, line, 8, AmoOp.ADD, 5)
    await env.cycles(30)
    writeback = env.agents[0].writeback(line)
    await env.cycles(80)
    assert writeback.finished is None and request.finished is None, "answered while the snoop was held"
    env.adapter.snp_ready[0].hold = False
    await env.run(request, writeback)
    expect_atomic(env, request, 8, AmoOp.ADD, 5, 0, True)
    assert writeback.answer == RspOp.WRITE_BACK_ACK, f"crossing WriteBack answered {writeback.answer.name}"
    assert writeback.snooped, "the atomic's snoop did not take the WriteBack data"
    stale += 1
    await read_back(env, 2, line)
    assert stale, "no atomic met a pending WriteBack"
    await env.finish()


@cocotb.test()
async def atomic_poisoned_word(dut):
    """An atomic on a poisoned word is not performed; one on a clean word of the same line is."""
    env = await started(dut)
    line = env.fresh_line(0)
    await env.access(0, RU, line)
    words = env.agents[0].store(line)
    await env.cycles(20)
    bad = 5
    env.adapter.inject = {"enable": 1, "double_bit": 1, "word": bad}
    await env.release(line)
    env.check.write(line, words, poison=1 << bad)

    start = env.cycle
    request = issue_atomic(env, 1, line, 8 * bad, AmoOp.ADD, 1)
    await env.run(request)
    assert request.answer == RspOp.ATOMIC_RESULT and request.status == Status.POISONED, (
        f"atomic on a poisoned word answered {request.answer} {Status(request.status).name}")
    assert request.data == 0, f"poisoned atomic returned data {request.data:#x}"
    await atomic(env, 2, line, 8 * 2, AmoOp.OR, 0x100)
    assert not holders(env, line)
    kinds = [report.kind for cycle, report in env.adapter.err_reports if cycle >= start and report.line == line]
    assert PKG.ErrEccUncorrected in kinds, f"no uncorrectable error logged for {line:#x}: {kinds}"

    # the word stays poisoned and unchanged
    await read_back(env, 3, line)
    await env.finish()


def poison_in_memory(env, line, word):
    words = list(env.check.value(line)[0])
    env.memory.lines[line] = (list(words), 1 << word)
    env.check.write(line, words, poison=1 << word)


async def refuse(env, line, word):
    request = issue_atomic(env, 1, line, 8 * word, AmoOp.ADD, 1)
    await env.run(request)
    assert request.status == Status.POISONED, f"atomic on a poisoned word answered {Status(request.status).name}"


async def evicted_writes(env, set_index, line):
    """Fresh lines fill the line's set; returns the line's memory writes since, once a read finds it gone."""
    writes = len([entry for entry in env.memory.write_log if entry[1] == line])
    fillers = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
    await env.run(*[env.agents[2].issue(RS, filler) for filler in fillers])
    await env.drain()
    written = [entry for entry in env.memory.write_log if entry[1] == line][writes:]
    for filler in fillers:
        await env.release(filler)
    reads = len(env.memory.read_log)
    await env.access(3, RS, line)
    await env.release(line)
    assert any(entry[1] == line for entry in env.memory.read_log[reads:]), f"line {line:#x} was not evicted"
    return written


@cocotb.test()
async def atomic_refused_keeps_state(dut):
    """An atomic refused for a poisoned word leaves a clean line clean, so its eviction writes nothing."""
    env = await started(dut)
    set_index = 2
    line = env.fresh_line(set_index)
    poison_in_memory(env, line, 3)
    await env.access(0, RS, line)
    await env.release(line)
    await refuse(env, line, 3)
    written = await evicted_writes(env, set_index, line)
    assert not written, f"the clean line was written to memory {len(written)} times after a refused atomic"
    await env.finish()


@cocotb.test()
async def atomic_refused_keeps_dirty(dut):
    """An atomic refused for a poisoned word leaves a dirty line dirty, so its eviction writes it once."""
    env = await started(dut)
    set_index = 1
    line = env.fresh_line(set_index)
    await env.access(0, RU, line)
    words = env.agents[0].store(line)
    await env.cycles(20)
    env.adapter.inject = {"enable": 1, "double_bit": 1, "word": 6}
    await env.release(line)
    env.check.write(line, words, poison=1 << 6)
    await refuse(env, line, 6)
    written = await evicted_writes(env, set_index, line)
    assert len(written) == 1, f"the dirty line was written to memory {len(written)} times after a refused atomic"
    await env.finish()


@cocotb.test()
async def atomic_refused_after_miss(dut):
    """An atomic that misses and is refused for a word poisoned in memory leaves the filled line clean."""
    env = await started(dut)
    set_index = 3
    line = env.fresh_line(set_index)
    poison_in_memory(env, line, 1)
    await refuse(env, line, 1)
    assert any(entry[1] == line for entry in env.memory.read_log), "the atomic did not miss"
    written = await evicted_writes(env, set_index, line)
    assert not written, f"the clean line was written to memory {len(written)} times after a refused atomic"
    await env.finish()


@cocotb.test()
async def atomic_errors(dut):
    """A misaligned atomic or an unknown operation is a protocol error with no effect."""
    env = await started(dut)
    cases = [("misaligned 64", 4, AmoOp.ADD, True), ("misaligned 32", 2, AmoOp.ADD, False),
             ("misaligned 32 odd", 7, AmoOp.SWAP, False), ("unknown op 10", 0, 10, True),
             ("unknown op 15", 8, 15, False)]
    for index, (what, offset, op, size64) in enumerate(cases):
        line = env.fresh_line(index % env.adapter.sets)
        await store_word(env, 0, line, offset >> 3, 0x42)
        start = env.cycle
        reports = len(env.adapter.err_reports)
        request = issue_atomic(env, 1, line, offset, op, 1, size64=size64)
        await env.run(request)
        assert request.answer == RspOp.ATOMIC_RESULT, f"{what}: answered {request.answer}"
        assert request.status == ATOMIC_ERROR_STATUS, f"{what}: status {Status(request.status).name}"
        assert request.data == 0, f"{what}: data {request.data:#x}"
        assert holders(env, line) == {0: "M"}, f"{what}: holders {holders(env, line)}"
        assert not env.snoops_since(start, line), f"{what}: snooped {env.snoops_since(start, line)}"
        await env.cycles(20)
        kinds = [report.kind for _, report in env.adapter.err_reports[reports:]]
        assert PKG.ErrProtocol in kinds, f"{what}: not logged as a protocol error ({kinds})"
        await env.release(line)
        await read_back(env, 2, line)
    await env.finish()


@cocotb.test()
async def atomic_forward_count(dut):
    """Serial atomics whose forwarding the testbench predicts, checked against the bank's event."""
    env = await started(dut)
    pipe_sets = [index for index in range(env.adapter.sets) if index % 2 == 1]
    line_a = env.fresh_line(pipe_sets[0])
    line_b = env.fresh_line(pipe_sets[-1])
    if line_b == line_a or pipe_sets[-1] == pipe_sets[0]:
        line_b = env.fresh_line(pipe_sets[0])
    # A lookup pipe's atomic unit keeps the row (line and half) of its last performed atomic, and
    # any other data command on that line drops it; both lines map to the same pipe.
    kept = None
    expected = 0

    async def step(line, offset, op=AmoOp.ADD, operand=3):
        nonlocal kept, expected
        expected += kept == (line, offset >> 5)
        await atomic(env, 0, line, offset, op, operand)
        kept = (line, offset >> 5)

    before = env.adapter.events_of("atomic_forward")
    await step(line_a, 8)
    await step(line_a, 16)
    await step(line_a, 40, AmoOp.XOR, 0xFF)
    await step(line_a, 48, AmoOp.MAXU, 1 << 63)
    await step(line_a, 0)

    # a grant read of the line drops the kept row
    await env.access(1, RS, line_a)
    await env.release(line_a)
    kept = None
    await step(line_a, 8)
    await step(line_a, 8, AmoOp.SWAP, 0x1234)

    # an atomic on another line of the pipe takes the kept row
    await step(line_b, 8)
    await step(line_a, 8)
    await step(line_a, 24, AmoOp.CAS, 5)
    await env.cycles(10)
    counted = env.adapter.events_of("atomic_forward") - before
    assert expected == 4, f"the sequence predicts {expected} forwarded atomics"
    assert counted == expected, f"{counted} atomics counted as forwarded, {expected} expected"
    await read_back(env, 2, line_a)
    await read_back(env, 2, line_b)
    await env.finish()


@cocotb.test()
async def atomic_memory_read_error(dut):
    """An atomic that misses and gets a memory read error is not performed and allocates nothing."""
    env = await started(dut)
    line = env.fresh_line(2)
    env.memory.read_errors.add(line)
    request = issue_atomic(env, 0, line, 16, AmoOp.ADD, 3)
    await env.run(request)
    assert request.answer == RspOp.ATOMIC_RESULT and request.status == Status.BUS_ERROR, (
        f"atomic with a read error answered {request.answer} {Status(request.status).name}")
    assert request.data == 0, f"failed atomic returned data {request.data:#x}"

    # nothing was allocated, so the next atomic reads memory again and finds the old value
    env.memory.read_errors.clear()
    start = env.cycle
    await atomic(env, 1, line, 16, AmoOp.ADD, 3)
    assert env.memory_reads_since(start, line), "the failed atomic allocated its line"
    await read_back(env, 2, line)
    await env.finish()


def settle_chain(env, line, offset, start, requests, size64=True):
    """Find a serial order of the atomics of one word that explains every old value, and record its end."""
    solver = ReferenceModel()
    pending = []
    for request, op, operand, compare in requests:
        assert request.status == Status.OK, f"chained {AmoOp(op).name} status {Status(request.status).name}"
        atomic = PendingAtomic(0, request.txn, offset, op, operand, compare, size64, 0, request.data, Status.OK, 1)
        pending.append(atomic)
    found = solver._chain(start, None, pending, [])
    olds = [hex(request.data) for request, *_ in requests]
    assert found is not None, f"no serial order explains the old values {olds} from {start:#x}"
    index = offset >> 3
    env.check.write(line, with_word(env, line, index, found[1]))
    return found[1]


@cocotb.test()
async def atomic_chains(dut):
    """Same-line atomics from every port back to back, alone and mixed with reads and stores of the line."""
    env = await started(dut, ready_rate=1.0, srsp_rate=1.0)
    ports = env.adapter.ports
    rng = random.Random(7)
    close = 0
    for round_index in range(12):
        line = env.fresh_line(round_index % env.adapter.sets)
        offset = 8 * (round_index % 8)
        start = env.check.value(line)[0][offset >> 3]
        chained = []
        for _ in range(3):
            batch = []
            for port in range(ports):
                op = rng.choice([AmoOp.ADD, AmoOp.ADD, AmoOp.XOR, AmoOp.SWAP, AmoOp.MAXU, AmoOp.CAS])
                operand = rng.getrandbits(64)
                compare = rng.choice([operand, start])
                batch.append((issue_atomic(env, port, line, offset, op, operand, compare), op, operand, compare))
                if round_index % 3 == 1:
                    await env.cycles(1)
            await env.run(*[request for request, *_ in batch])
            chained += batch
        settle_chain(env, line, offset, start, chained)
        pops = [cycle for cycle, _, msg in env.adapter.popped if msg.addr >> 6 == line and msg.opcode == AT]
        close += sum(1 for first, second in zip(pops, pops[1:]) if second - first <= 2)
        if round_index % 2:
            # a reader and a writer between chains
            await env.access(0, RS, line)
            await store_word(env, 1, line, offset >> 3, rng.getrandbits(64))
            start = env.check.value(line)[0][offset >> 3]
            batch = [(issue_atomic(env, port, line, offset, AmoOp.ADD, port + 1), AmoOp.ADD, port + 1, 0)
                     for port in range(ports)]
            await env.run(*[request for request, *_ in batch])
            settle_chain(env, line, offset, start, batch)
        await read_back(env, 0, line)
    assert close >= 10, f"only {close} same-line atomics popped within two cycles of the previous one"
    await env.finish()


@cocotb.test()
async def atomic_release_by_store(dut):
    """A test&set lock released by a plain store, and fetch-and-add around a WriteBack, at close distances."""
    env = await started(dut, ready_rate=1.0, srsp_rate=1.0)
    released = 0
    for distance, by_writeback in itertools.product(range(0, 6), (False, True)):
        line = env.fresh_line(distance % env.adapter.sets)
        lock = 0
        await atomic(env, 0, line, lock, AmoOp.SWAP, 0)
        taken = await atomic(env, 0, line, lock, AmoOp.SWAP, 1)
        assert taken.data == 0

        # port 1 keeps trying while port 0 releases with a store
        failed = issue_atomic(env, 1, line, lock, AmoOp.SWAP, 1)
        release = env.agents[0].issue(RU, line)
        await env.run(failed, release)
        expect_atomic(env, failed, lock, AmoOp.SWAP, 1, 0, True)
        assert failed.data == 1, "lock taken while held"
        await store_word(env, 0, line, 0, 0)
        if by_writeback:
            await env.run(env.agents[0].writeback(line))
        if distance:
            await env.cycles(distance)
        second = await atomic(env, 1, line, lock, AmoOp.SWAP, 1)
        assert second.data == 0, f"distance {distance}: the released lock read {second.data:#x}"
        released += 1

        # fetch-and-add interleaved with a store and a WriteBack of the same line
        counter = 8
        current = env.check.value(line)[0][1]
        restore = accept_either(env, line, 1, (current, (current + 1) & (2**64 - 1)))
        first = issue_atomic(env, 2, line, counter, AmoOp.ADD, 1)
        writer = env.agents[3].issue(RU, line)
        await env.run(first, writer)
        restore()
        expect_atomic(env, first, counter, AmoOp.ADD, 1, 0, True)
        await store_word(env, 3, line, 1, 1000 + distance)
        writeback = env.agents[3].writeback(line)
        if distance > 1:
            await env.cycles(distance - 1)
        after = issue_atomic(env, 2, line, counter, AmoOp.ADD, 1)
        await env.run(writeback, after)
        expect_atomic(env, after, counter, AmoOp.ADD, 1, 0, True)
        assert after.data == 1000 + distance, f"distance {distance}: fetch-and-add read {after.data:#x}"
        await read_back(env, 0, line)
    assert released == 12
    await env.finish()


def mixed_traffic(port, lines, hot, operations, rng, idle=0.2):
    from tb.l1_model import Atomic, Fence, Load, Store
    from tb.traffic import ValueSource

    values = ValueSource(port)
    for _ in range(operations):
        if rng.random() < idle:
            yield None
            continue
        line = rng.choice(hot if rng.random() < 0.6 else lines)
        addr = line * 64 + rng.randrange(8) * 8
        draw = rng.random()
        if draw < 0.55:
            yield Load(addr)
        elif draw < 0.75:
            yield Store(addr, values.next())
        else:
            size64 = rng.random() < 0.6
            offset = 0 if size64 else rng.choice([0, 4])
            op = rng.choice(list(AmoOp))
            operand = rng.choice([rng.getrandbits(64), 1, 0xFFFF_FFFF_FFFF_FFFF, 0x8000_0000])
            yield Atomic(addr + offset, op, operand, compare=rng.choice([0, operand, values.count]), size64=size64,
                         wait=rng.random() < 0.5)
    yield Fence()


@cocotb.test()
async def atomic_random(dut):
    """L1 models mixing loads, stores and atomics on a few lines, checked by the reference model."""
    from tb_bank_random import RandomBench, pick_lines, read_back as read_lines

    seed = cocotb.RANDOM_SEED
    rng = random.Random(seed)
    bench = RandomBench(dut, rng, seed)
    adapter, reference, l1s = bench.adapter, bench.reference, bench.l1s
    await bench.start()
    full = adapter.sets > 16
    lines = pick_lines(adapter, rng, 2, adapter.ways + 2)
    hot = lines[:2]
    operations = 150 if full else 500
    programs = [mixed_traffic(port, lines, hot, operations, random.Random(seed * 37 + port))
                for port in range(adapter.ports)]
    await bench.run(programs, 60000, "mixed atomic traffic")
    await bench.run([read_lines(lines) for _ in l1s], 20000, "read-back")

    bench.check()
    performed = sum(l1.stats.counts.get("atomic", 0) for l1 in l1s)
    assert performed > operations // 4, f"only {performed} atomics sent"
    assert reference.atomics_done == performed
    dut._log.info(f"{performed} atomics, {reference.checks} values checked")
