import os
import random
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge

from tb.protocol import AmoOp, Status, amo_apply
from tb_bank_smoke import (
    BANK_REQ,
    Checker,
    ERR_PROTOCOL,
    OP_ATOMIC,
    OP_READ_SHARED,
    OP_READ_UNIQUE,
    OP_WRITE_BACK,
    RSP_ATOMIC,
    BankBench,
    bank_lines,
    line_of,
    set_lines,
)

MASK64 = (1 << 64) - 1
# a replay_t is the request followed by the cause and the wait, opcode first
REPLAY_OPCODE_SHIFT = BANK_REQ.width + 6 - 4
MASK32 = (1 << 32) - 1
ERR_ECC_UNCORRECTED = 1
INJECT_DOUBLE = 0b11000


def word_of(beats, index):
    return (beats[index // 4] >> (64 * (index % 4))) & MASK64


def with_word(beats, index, value):
    beats = list(beats)
    shift = 64 * (index % 4)
    beats[index // 4] = (beats[index // 4] & ~(MASK64 << shift)) | (value << shift)
    return tuple(beats)


class AtomicBench(BankBench):
    """The bank testbench with atomics, their results and the atomic units' inputs observed."""

    def __init__(self, dut, seed, **kwargs):
        super().__init__(dut, seed, lines=[], **kwargs)
        self.atomics = {}
        self.results = []
        self.forwarded = 0
        self.from_array = 0
        self.replayed = 0
        self.slots_shared = 0
        for l1 in self.l1s:
            l1.on_rsp = self.answer(l1, l1.on_rsp)

    def answer(self, l1, on_rsp):
        def handle(rsp):
            if rsp["opcode"] == RSP_ATOMIC:
                request = self.atomics.pop((l1.port, rsp["txn"]))
                self.results.append(dict(request, status=rsp["status"], data=rsp["data"],
                                         id=rsp["id"], cycle=self.cycle))
            on_rsp(rsp)

        return handle

    def atomic(self, port, line, op, operand, compare=0, word=0, size64=True, half=0, offset=None):
        l1 = self.l1s[port]
        if l1.busy(line) or not l1.free_txn:
            return False
        _, txn = l1.request(line, OP_ATOMIC)
        if offset is None:
            offset = 8 * word + 4 * half
        request = BANK_REQ.pack(opcode=OP_ATOMIC, src=port, line=line, offset=offset, txn=txn, amo_op=op,
                                amo_size64=int(size64), age=self.age)
        self.send_atomic(port, request, operand, compare)
        self.atomics[(port, txn)] = dict(port=port, line=line, op=op, operand=operand,
                                         compare=compare, word=word, size64=size64, half=half,
                                         issued=self.cycle)
        return True

    async def step(self):
        await super().step()
        for pipe in range(2):
            lookup = self.dut.g_pipe[pipe].u_pipe
            if int(lookup.pipe_arb_replay_valid_o.value):
                opcode = int(lookup.pipe_arb_replay_o.value) >> REPLAY_OPCODE_SHIFT
                self.replayed += int(opcode == OP_ATOMIC)
            busy = int(self.dut.g_pipe[pipe].u_arb.u_intake.amo_busy_q.value)
            self.slots_shared += int(bin(busy).count("1") > 1)
            unit = self.dut.u_data.g_pipe[pipe].u_pipe.u_atomic
            if int(unit.in_valid_i.value):
                if int(unit.in_forward_i.value):
                    self.forwarded += 1
                else:
                    self.from_array += 1

    def perform(self, line, op, operand, compare=0, word=0, size64=True, half=0):
        """Expected old value of an atomic ordered now, which also becomes the line's value."""
        beats = self.checker.expected(line)
        stored = word_of(beats, word)
        if size64:
            old = stored
            new = amo_apply(op, old, operand, compare, True)
        else:
            shift = 32 * half
            old = (stored >> shift) & MASK32
            new = (stored & ~(MASK32 << shift)) | (amo_apply(op, old, operand, compare, False) << shift)
        self.checker.latest[line] = with_word(beats, word, new)
        return old

    async def one(self, port, line, op, operand, compare=0, word=0, size64=True, half=0):
        """An atomic alone in the bank, checked against the expected old value."""
        old = self.perform(line, op, operand, compare, word, size64, half)
        assert self.atomic(port, line, op, operand, compare, word, size64, half)
        await self.drain()
        result = self.results[-1]
        assert result["status"] == Status.OK and result["id"] == 0, result
        assert result["data"] == old, f"{AmoOp(op).name}: old {result['data']:#x}, expected {old:#x}"
        return result

    async def read(self, port, line):
        grants = self.checker.grants
        self.issue(port, line, OP_READ_SHARED)
        await self.drain()
        assert self.checker.grants == grants + 1

    async def own(self, port, line):
        """Port takes the line in M and writes it."""
        if self.l1s[port].holds(line) == "I":
            self.issue(port, line, OP_READ_UNIQUE)
            await self.drain()
        self.issue(port, line, "write")


def bank_line(upper):
    return line_of(upper, 0)


@cocotb.test()
async def atomic_hit(dut):
    """Atomics on a line in the L2 with no holder, both sizes and both halves."""
    bench = AtomicBench(dut, seed=31)
    await bench.start()
    line = bank_line(0x1203)
    await bench.own(0, line)
    bench.issue(0, line, OP_WRITE_BACK)
    await bench.drain()
    snoops = bench.checker.snoops
    await bench.one(1, line, AmoOp.ADD, 0x1_0000_0001, word=3)
    await bench.one(2, line, AmoOp.MAXU, 0xFFFF_FFF0, word=5, size64=False, half=1)
    await bench.one(3, line, AmoOp.MIN, 0x8000_0000, word=5, size64=False, half=0)
    await bench.one(1, line, AmoOp.CAS, 7, compare=word_of(bench.checker.expected(line), 0), word=0)
    await bench.one(1, line, AmoOp.CAS, 9, compare=1, word=0)
    assert bench.checker.snoops == snoops, "an atomic with no holder sent a snoop"
    await bench.read(2, line)
    assert bench.l1s[2].holds(line) == "E"
    assert not bench.protocol_errors(), bench.protocol_errors()


@cocotb.test()
async def atomic_miss(dut):
    """An atomic that misses fills from memory, and the line stays in the L2."""
    bench = AtomicBench(dut, seed=32)
    await bench.start()
    line = bank_line(0x2311)
    await bench.one(0, line, AmoOp.SWAP, 0x5555_AAAA_0000_FFFF, word=6)
    assert bench.memory.read_count[line] == 1
    await bench.one(1, line, AmoOp.XOR, MASK64, word=6)
    assert bench.memory.read_count[line] == 1, "the atomic's line was not allocated"
    await bench.read(3, line)
    assert bench.counts["miss"] == 1
    assert not bench.protocol_errors(), bench.protocol_errors()


@cocotb.test()
async def atomic_owner(dut):
    """An atomic to a line modified in an L1 invalidates it and uses its data."""
    bench = AtomicBench(dut, seed=33)
    await bench.start()
    line = bank_line(0x3302)
    await bench.own(0, line)
    snoops = bench.checker.snoops
    value = word_of(bench.checker.expected(line), 1)
    await bench.one(1, line, AmoOp.CAS, 0x77, compare=value, word=1)
    assert bench.l1s[0].holds(line) == "I"
    assert bench.checker.snoops == snoops + 1
    assert word_of(bench.checker.expected(line), 1) == 0x77

    # sharers, the requester among them, are all invalidated
    for port in (0, 1, 2):
        await bench.read(port, line)
    await bench.one(1, line, AmoOp.OR, 0xF0, word=7)
    assert [bench.l1s[port].holds(line) for port in (0, 1, 2)] == ["I", "I", "I"]

    # the requester itself holds the line in M
    await bench.own(2, line)
    await bench.one(2, line, AmoOp.ADD, 3, word=7)
    assert bench.l1s[2].holds(line) == "I"
    await bench.read(3, line)
    assert not bench.protocol_errors(), bench.protocol_errors()


@cocotb.test()
async def release_by_store(dut):
    """A lock taken by swap, released by a plain store, and a WriteBack between fetch-and-adds.
    The atomics after each plain write must see it, not the atomic unit's held row."""
    bench = AtomicBench(dut, seed=34)
    await bench.start()
    line = bank_line(0x4101)
    await bench.one(0, line, AmoOp.SWAP, 1, word=0)
    await bench.one(0, line, AmoOp.SWAP, 1, word=0)
    await bench.own(0, line)
    forwarded = bench.forwarded
    result = await bench.one(1, line, AmoOp.SWAP, 1, word=0)
    assert result["data"] != 1, "the lock was never released"
    assert bench.forwarded == forwarded

    await bench.one(2, line, AmoOp.ADD, 1, word=4)
    await bench.own(2, line)
    bench.issue(2, line, OP_WRITE_BACK)
    await bench.drain()
    forwarded = bench.forwarded
    await bench.one(3, line, AmoOp.ADD, 1, word=4)
    assert bench.forwarded == forwarded
    await bench.read(1, line)
    assert not bench.protocol_errors(), bench.protocol_errors()


async def hammer(bench, lines, cycles, per_port, shared, words=(2,)):
    """Each port keeps up to per_port fetch-and-adds outstanding, taking the words in turn. Unless
    the lines are shared, a line has at most one atomic in flight."""
    issued = Counter()
    turn = 0
    for _ in range(cycles):
        busy = {item["line"] for item in bench.atomics.values()}
        for port, l1 in enumerate(bench.l1s):
            if len(l1.pending) >= per_port:
                continue
            line = lines[(port + bench.rng.randrange(len(lines))) % len(lines)]
            word = words[turn % len(words)]
            if (shared or line not in busy) and bench.atomic(port, line, AmoOp.ADD, 1, word=word):
                issued[line, word] += 1
                busy.add(line)
                turn += 1
        await bench.step()
    return issued


def check_counters(bench, start, issued, results):
    """Fetch-and-add by one: the old values of a word are exactly its counts in some order."""
    by_word = {}
    for result in results:
        assert result["status"] == Status.OK, result
        by_word.setdefault((result["line"], result["word"]), []).append(result["data"])
    assert set(by_word) == set(issued)
    for (line, word), olds in by_word.items():
        first = start[line, word]
        count = issued[line, word]
        assert sorted(olds) == [(first + index) & MASK64 for index in range(count)]
        bench.checker.latest[line] = with_word(bench.checker.expected(line), word,
                                               (first + count) & MASK64)


@cocotb.test()
async def same_line_chain(dut):
    """Every port hammers one ticket counter, and the atomic unit forwards along the chain."""
    bench = AtomicBench(dut, seed=35)
    await bench.start()
    line = bank_line(0x5107)
    bench.perform(line, AmoOp.SWAP, 0x1000, word=2)
    start = {(line, 2): 0x1000}
    assert bench.atomic(0, line, AmoOp.SWAP, 0x1000, word=2)
    await bench.drain()
    bench.results.clear()
    forwarded, from_array = bench.forwarded, bench.from_array
    issued = await hammer(bench, [line], 400, 1, shared=True)
    await bench.drain()
    check_counters(bench, start, issued, bench.results)
    chain = bench.forwarded - forwarded
    dut._log.info("%d atomics to one line, %d forwarded, %d read from the array",
                  len(bench.results), chain, bench.from_array - from_array)
    assert len(bench.results) > 40
    assert chain >= len(bench.results) * 3 // 4, "the chain was not forwarded"
    await bench.read(1, line)
    assert not bench.protocol_errors(), bench.protocol_errors()


@cocotb.test()
async def atomic_rates(dut):
    """Back-to-back atomics to one line and to different lines of one bank."""
    bench = AtomicBench(dut, seed=36)
    await bench.start()
    cycles = int(os.environ.get("ALQ_CYCLES", 2000))
    rates = {}
    cases = (("one word", 1, (2,)), ("one line, two rows", 1, (2, 6)), ("64 lines", 64, (2,)))
    for name, count, words in cases:
        lines = [bank_line(0x6000 + 0x100 * len(rates) + index) for index in range(count)]
        start = {}
        for line in lines:
            for word in words:
                start[line, word] = 0x40
                bench.perform(line, AmoOp.SWAP, 0x40, word=word)
                while not bench.atomic(len(start) % bench.ports, line, AmoOp.SWAP, 0x40, word=word):
                    await bench.step()
                await bench.drain()
        bench.results.clear()
        forwarded = bench.forwarded
        issued = await hammer(bench, lines, cycles, 1 if count == 1 else 8, shared=count == 1,
                              words=words)
        done = len(bench.results)
        rates[name] = (done / cycles, (bench.forwarded - forwarded) / max(done, 1))
        await bench.drain()
        check_counters(bench, start, issued, bench.results)
    for name, (rate, share) in rates.items():
        dut._log.info("atomics to %s: %.3f a cycle, %.0f%% forwarded", name, rate, 100 * share)
    assert rates["one word"][0] > 0.2 and rates["one word"][1] > 0.9
    assert rates["64 lines"][0] > 0.8
    assert not bench.protocol_errors(), bench.protocol_errors()


@cocotb.test()
async def forward_beside_array_reads(dut):
    """A forwarded chain on one line and array-read atomics on another line of the same pipe,
    so that forwarded starts meet rows read three cycles earlier at the atomic unit."""
    bench = AtomicBench(dut, seed=38)
    await bench.start()
    chain, other = bank_line(0x7A0), bank_line(0x7A2)
    pipe = (chain >> 2) & 1
    assert (other >> 2) & 1 == pipe and (chain >> 2) & 7 != (other >> 2) & 7
    data_pipe = dut.u_data.g_pipe[pipe].u_pipe
    start = {}
    for line, words in ((chain, (2,)), (other, (2, 6))):
        for word in words:
            start[line, word] = 0x100
            bench.perform(line, AmoOp.SWAP, 0x100, word=word)
            assert bench.atomic(0, line, AmoOp.SWAP, 0x100, word=word)
            await bench.drain()
    bench.results.clear()
    issued = Counter()
    held_back = 0
    for cycle in range(1500):
        for port in range(bench.ports):
            if port < bench.ports // 2:
                line, word = chain, 2
            else:
                line, word = other, (2, 6)[(cycle + port) % 2]
            if bench.atomic(port, line, AmoOp.ADD, 1, word=word):
                issued[line, word] += 1
        await bench.step()
        offered = int(data_pipe.sb_issue_valid.value) & int(data_pipe.forward.value)
        if offered and int(data_pipe.atomic_read_q.value) >> 2 & 1:
            held_back += 1
    await bench.drain()
    check_counters(bench, start, issued, bench.results)
    dut._log.info("%d atomics, forwarded starts held back %d times", len(bench.results), held_back)
    assert held_back > 0, "a forwarded start never met a row read for another atomic"
    await bench.read(1, chain)
    await bench.read(1, other)
    assert not bench.protocol_errors(), bench.protocol_errors()


@cocotb.test()
async def atomic_errors(dut):
    """Misaligned and unknown atomics, a poisoned word and a memory read error."""
    bench = AtomicBench(dut, seed=37, error_lines=[bank_line(0x7301)])
    await bench.start()
    line = bank_line(0x7202)
    await bench.own(0, line)
    snoops = bench.checker.snoops
    protocol = len(bench.protocol_errors())
    for kwargs in (dict(offset=4), dict(offset=2, size64=False), dict(offset=8, op=12)):
        op = kwargs.pop("op", AmoOp.ADD)
        assert bench.atomic(1, line, op, 1, **kwargs)
        await bench.drain()
        assert bench.results[-1]["status"] == Status.UNSUPPORTED
        assert bench.results[-1]["data"] == 0
    assert bench.checker.snoops == snoops and bench.l1s[0].holds(line) == "M"
    assert len(bench.protocol_errors()) == protocol + 3
    assert [(report["line"], report["word"]) for report in bench.protocol_errors()[-3:]] == [
        (line, 1)] * 3, "a protocol error report must name the line and the port"

    # a double-bit error injected into the WriteBack install of word 5
    await FallingEdge(dut.clk_i)
    dut.ctrl_bank_inject_i.value = INJECT_DOUBLE | 5
    await bench.step()
    await FallingEdge(dut.clk_i)
    dut.ctrl_bank_inject_i.value = 0
    bench.issue(0, line, OP_WRITE_BACK)
    await bench.drain()
    bench.errors.clear()
    before = bench.checker.expected(line)
    assert bench.atomic(1, line, AmoOp.ADD, 1, word=5)
    await bench.drain()
    assert bench.results[-1]["status"] == Status.POISONED and bench.results[-1]["data"] == 0
    kinds = [report["kind"] for report in bench.errors]
    assert ERR_ECC_UNCORRECTED in kinds, kinds
    # the other words still work, and the poisoned word stays as it was
    await bench.one(2, line, AmoOp.ADD, 1, word=4)
    bench.errors.clear()
    assert bench.atomic(1, line, AmoOp.SWAP, 0, word=5)
    await bench.drain()
    assert bench.results[-1]["status"] == Status.POISONED
    assert [report["kind"] for report in bench.errors] == [ERR_ECC_UNCORRECTED], bench.errors
    assert word_of(bench.checker.expected(line), 5) == word_of(before, 5)

    # memory returns an error for the fill of an atomic miss
    failed = bank_line(0x7301)
    assert bench.atomic(3, failed, AmoOp.ADD, 1)
    await bench.drain()
    assert bench.results[-1]["status"] == Status.BUS_ERROR
    assert bench.memory.read_count[failed] == 1
    bench.issue(3, failed, OP_READ_SHARED)
    await bench.drain()
    assert bench.memory.read_count[failed] == 2, "the failed line was allocated"
    assert bench.checker.bus_errors == 1


class CounterChecker(Checker):
    """Stores leave word 7 alone and every atomic adds its operand to it, so a grant must show
    between the sums of the atomics answered and of the atomics sent before it."""

    def __init__(self, memory, bench):
        super().__init__(memory)
        self.bench = bench
        self.base = {}

    def total(self, line, field):
        return sum(item["operand"] for item in field if item["line"] == line)

    def write(self, l1, line):
        keep = word_of(l1.data[line], 7)
        super().write(l1, line)
        value = with_word(self.latest[line], 7, keep)
        self.latest[line] = value
        l1.data[line] = value

    def grant(self, l1, line, data):
        self.grants += 1
        expected = self.expected(line)
        for word in range(7):
            assert word_of(data, word) == word_of(expected, word), (
                f"port {l1.port} line {line:#x} word {word}: {word_of(data, word):#x}, "
                f"expected {word_of(expected, word):#x}")
        count = (word_of(data, 7) - self.base[line]) & MASK64
        answered = self.total(line, self.bench.results)
        sent = answered + self.total(line, self.bench.atomics.values())
        assert answered <= count <= sent, (
            f"port {l1.port} line {line:#x}: counter {count}, {answered} answered, {sent} sent")


async def random_with_atomics(dut, seed, lines, cycles, backpressure):
    bench = AtomicBench(dut, seed=seed)
    bench.checker = CounterChecker(bench.memory, bench)
    bench.checker.l1s = bench.l1s
    for l1 in bench.l1s:
        l1.checker = bench.checker
    bench.checker.base = {line: word_of(bench.memory.value(line), 7) for line in lines}
    bench.backpressure = backpressure
    # the operands differ, so that one atomic served with another's operands is seen
    operands = random.Random(seed + 1)
    await bench.start()
    for _ in range(cycles):
        for port in range(bench.ports):
            if bench.rng.random() < 0.3:
                line = bench.rng.choice(lines)
                if bench.rng.random() < 0.25:
                    bench.atomic(port, line, AmoOp.ADD, operands.randrange(1, 1 << 16), word=7)
                else:
                    bench.issue(port, line)
        await bench.step()
    await bench.drain(limit=20000)
    by_line = {}
    for result in bench.results:
        assert result["status"] == Status.OK, result
        by_line.setdefault(result["line"], []).append(result)
    for line, results in by_line.items():
        # every operand is positive and small, so the old values rise in the line's serial order
        results.sort(key=lambda result: result["data"])
        value = bench.checker.base[line]
        for result in results:
            assert result["data"] == value, f"line {line:#x}: old {result['data']:#x}, expected {value:#x}"
            value = (value + result["operand"]) & MASK64
    for line in lines:
        if all(l1.holds(line) == "I" for l1 in bench.l1s):
            await bench.read(0, line)
    assert not bench.protocol_errors(), bench.protocol_errors()[:4]
    l1_counts = {key: sum(l1.counts[key] for l1 in bench.l1s) for key in bench.l1s[0].counts}
    dut._log.info("%d atomics, %d forwarded, %d from the array, %d replayed, %d cycles with two operand "
                  "slots busy, %d grants, %s, events %s", len(bench.results), bench.forwarded, bench.from_array,
                  bench.replayed, bench.slots_shared, bench.checker.grants, l1_counts, bench.counts)
    assert len(bench.results) > cycles // 20
    return bench


@cocotb.test()
async def random_few_lines(dut):
    """Random requests and atomics to six lines, with backpressure."""
    bench = await random_with_atomics(dut, 41, bank_lines(6, 41), 3000, 0.2)
    assert bench.slots_shared > 20, bench.slots_shared


@cocotb.test()
async def random_one_set(dut):
    """Random requests and atomics to twenty lines of one set, so lines under atomics are
    evicted, back-invalidated and refilled from victim entries."""
    bench = await random_with_atomics(dut, 42, set_lines(9, 20), 4000, 0.1)
    assert bench.counts["miss"] > 50 and bench.counts["back_invalidate"] > 0
    # replayed atomics keep their operand slot while later atomics take others
    assert bench.replayed > 50 and bench.slots_shared > 50, (bench.replayed, bench.slots_shared)
