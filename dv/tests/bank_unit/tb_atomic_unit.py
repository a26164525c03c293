import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from tb.protocol import AmoOp, Status, amo_apply

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "bank_data"))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "bank_parts"))
from bank_data_model import POISON_CHECK_FLIP, check_bits  # noqa: E402
from part_bench import pulse_reset  # noqa: E402

MASK64 = (1 << 64) - 1
MASK32 = (1 << 32) - 1
RSP_ATOMIC_RESULT = 4

# written for the default parameters, so a netlist built at others is refused
if any(name.startswith("ALQ_PARAM_") for name in os.environ):
    raise RuntimeError("tb_atomic_unit runs only at the default parameters of alq_atomic")

CMD = [
    ("opcode", 3), ("set", 9), ("way", 4), ("entry", 6), ("line", 42), ("grant_valid", 1),
    ("dst", 3), ("to_io", 1), ("grant_opcode", 2), ("txn", 5), ("id", 8), ("status", 2),
    ("amo_op", 4), ("size64", 1), ("offset", 6), ("operand", 64), ("compare", 64),
]
RSP = [("dst", 3), ("opcode", 3), ("txn", 5), ("id", 8), ("status", 2), ("data", 64)]

BOUNDARY64 = [
    0, 1, 2, MASK64, MASK64 - 1, 1 << 63, (1 << 63) - 1, (1 << 63) + 1,
    MASK32, 1 << 32, 1 << 31, (1 << 31) - 1, MASK32 << 32,
]
BOUNDARY32 = [0, 1, 2, MASK32, MASK32 - 1, 1 << 31, (1 << 31) - 1, (1 << 31) + 1]

IDLE = {
    "start_i": 0, "in_valid_i": 0, "in_forward_i": 0, "in_cmd_i": 0, "in_index_i": 0, "in_data_i": 0,
    "in_poison_i": 0, "clear_valid_i": 0, "clear_set_i": 0, "clear_way_i": 0, "rsp_ready_i": 1,
}


def pack(fields, values):
    word = 0
    for name, bits in fields:
        word = (word << bits) | (values.get(name, 0) & ((1 << bits) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, bits in reversed(fields):
        values[name] = word & ((1 << bits) - 1)
        word >>= bits
    return values


def get_word(row, index):
    return (row >> (64 * index)) & MASK64


def set_word(row, index, value):
    return (row & ~(MASK64 << (64 * index))) | (value << (64 * index))


def expected(row, op, size64, offset, operand, compare):
    """Old value and new row, from the reference amo_apply."""
    index = (offset >> 3) & 3
    stored = get_word(row, index)
    if size64:
        old = stored
        new_word = amo_apply(op, old, operand, compare, True)
    else:
        shift = 32 if offset & 4 else 0
        old = (stored >> shift) & MASK32
        new32 = amo_apply(op, old, operand, compare, False)
        new_word = (stored & ~(MASK32 << shift)) | (new32 << shift)
    return old, set_word(row, index, new_word)


class AluBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.rows = {}
        self.held = None
        self.pending = deque()
        self.writing = deque()
        self.busy = set()
        self.counts = {"forward": 0, "array": 0, "poisoned": 0, "ops": dict.fromkeys(AmoOp, 0),
                       "size32": 0, "cleared": 0}
        self.forward_events = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name, level in IDLE.items():
            getattr(dut, name).value = level
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1

    def value(self, bits):
        choices = BOUNDARY64 if bits == 64 else BOUNDARY32
        if self.rng.random() < 0.6:
            return self.rng.choice(choices)
        return self.rng.getrandbits(bits)

    def row(self, key):
        if key not in self.rows:
            self.rows[key] = sum(self.value(64) << (64 * index) for index in range(4))
        return self.rows[key]

    def operation(self, key, forward):
        rng = self.rng
        row = self.row(key)
        op = AmoOp(rng.randrange(len(AmoOp)))
        size64 = rng.random() < 0.5
        word = rng.randrange(4)
        offset = (key[2] << 5) | (word << 3)
        if size64:
            operand = self.value(64)
            compare = self.value(64)
        else:
            offset |= rng.choice((0, 4))
            # the upper halves of a 32-bit operand and compare value must be ignored
            operand = self.value(32) | (rng.getrandbits(32) << 32)
            compare = self.value(32) | (rng.getrandbits(32) << 32)
            self.counts["size32"] += 1
        if op == AmoOp.CAS and rng.random() < 0.5:
            old, _ = expected(row, AmoOp.SWAP, size64, offset, 0, 0)
            compare = old | (compare & ~MASK32 if not size64 else 0)
        poison = 0
        if not forward and rng.random() < 0.1:
            poison = 1 << rng.randrange(4)
        return dict(op=op, size64=int(size64), offset=offset, operand=operand, compare=compare,
                    poison=poison, key=key, forward=forward, txn=rng.randrange(32),
                    dst=rng.randrange(8), index=rng.randrange(4))

    async def run(self, count):
        self.prepare(count)
        cycles = 0
        while self.results < count:
            await FallingEdge(self.dut.clk_i)
            cycles += 1
            assert cycles < count * 40, "atomic unit stalled"
            await self.step()
        return cycles

    def prepare(self, count):
        rng = self.rng
        self.keys = [(rng.randrange(512), rng.randrange(16), rng.randrange(2)) for _ in range(6)]
        self.limit = count
        self.issued = 0
        self.results = 0

    def reset_model(self):
        self.held = None
        self.pending.clear()
        self.writing.clear()
        self.busy.clear()

    async def step(self, first=False):
        """One cycle from its falling edge. With `first` an operation starts whenever it can."""
        dut = self.dut
        rng = self.rng
        started = None
        dut.in_valid_i.value = 0
        dut.start_i.value = 0
        dut.clear_valid_i.value = 0
        dut.rsp_ready_i.value = int(rng.random() < 0.7)

        # the held copy must be the last row written without poison
        held = (int(dut.held_valid_o.value), int(dut.held_set_o.value),
                int(dut.held_way_o.value), int(dut.held_beat_o.value))
        if self.held is None:
            assert held[0] == 0, f"row held after {self.counts}: {held}"
        else:
            assert held == (1, *self.held), f"held {held}, expected {self.held}"

        free = [key for key in self.keys if key not in self.busy]
        if self.issued < self.limit and free and int(dut.room_o.value) and (rng.random() < 0.8 or first):
            can_forward = self.held is not None and self.held not in self.busy
            forward = can_forward and rng.random() < 0.6
            key = self.held if forward else rng.choice(free)
            item = self.operation(key, forward)
            row = self.row(key)
            old, new_row = expected(row, item["op"], item["size64"], item["offset"],
                                    item["operand"], item["compare"])
            poisoned = bool(item["poison"] >> ((item["offset"] >> 3) & 3) & 1)
            item.update(old=old, new_row=new_row if not poisoned else row, poisoned=poisoned)
            cmd = pack(CMD, dict(set=key[0], way=key[1], dst=item["dst"], txn=item["txn"],
                                 amo_op=item["op"], size64=item["size64"],
                                 offset=item["offset"], operand=item["operand"],
                                 compare=item["compare"], line=rng.getrandbits(42),
                                 entry=rng.randrange(48)))
            dut.start_i.value = 1
            dut.in_valid_i.value = 1
            dut.in_forward_i.value = int(forward)
            dut.in_cmd_i.value = cmd
            dut.in_index_i.value = item["index"]
            dut.in_data_i.value = 0 if forward else row
            dut.in_poison_i.value = item["poison"]
            self.busy.add(key)
            self.pending.append(item)
            self.writing.append(item)
            self.issued += 1
            started = item
            self.counts["forward" if forward else "array"] += 1
            self.counts["ops"][item["op"]] += 1
        elif self.held is not None and self.held not in self.busy and rng.random() < 0.05:
            # another command of the pipe to the held row
            dut.clear_valid_i.value = 1
            dut.clear_set_i.value = self.held[0]
            dut.clear_way_i.value = self.held[1]
            self.held = None
            self.counts["cleared"] += 1

        await ReadOnly()
        self.forward_events += int(dut.forward_o.value)
        if int(dut.done_valid_o.value):
            item = self.writing.popleft()
            assert int(dut.done_index_o.value) == item["index"]
            assert int(dut.done_write_o.value) == int(not item["poisoned"]), item
            written = int(dut.done_row_o.value)
            if not item["poisoned"]:
                data = written & ((1 << 256) - 1)
                assert data == item["new_row"], (
                    f"{item['op'].name} size64 {item['size64']} offset {item['offset']} "
                    f"operand {item['operand']:#x} compare {item['compare']:#x}: "
                    f"row {data:#x}, expected {item['new_row']:#x}")
                for index in range(4):
                    check = (written >> (256 + 8 * index)) & 0xFF
                    flip = POISON_CHECK_FLIP if (item["poison"] >> index) & 1 else 0
                    assert check == check_bits(get_word(data, index)) ^ flip, index
                self.rows[item["key"]] = item["new_row"]
                self.held = item["key"] if item["poison"] == 0 else None
            else:
                self.held = None
                self.counts["poisoned"] += 1
            item["written"] = True
            self.busy.discard(item["key"])
        if int(dut.rsp_valid_o.value) and int(dut.rsp_ready_i.value):
            item = self.pending.popleft()
            assert item.get("written"), "answer before the write"
            rsp = unpack(RSP, int(dut.rsp_o.value))
            status = Status.POISONED if item["poisoned"] else Status.OK
            data = 0 if item["poisoned"] else item["old"]
            assert rsp == dict(dst=item["dst"], opcode=RSP_ATOMIC_RESULT, txn=item["txn"], id=0,
                               status=status, data=data), (
                f"{item['op'].name} size64 {item['size64']} offset {item['offset']}: "
                f"{rsp}, expected old {item['old']:#x}")
            item["answered"] = True
            self.results += 1
        return started


@cocotb.test()
async def alu_against_reference(dut):
    """Random operations with sign and carry boundaries, both sizes, forwarded and from the array."""
    seed = int(os.environ.get("ALQ_SEED", 21))
    bench = AluBench(dut, seed)
    await bench.start()
    cycles = await bench.run(4000)
    counts = bench.counts
    dut._log.info("%d operations in %d cycles: %s", 4000, cycles, counts)
    assert counts["forward"] > 500 and counts["array"] > 500
    assert counts["poisoned"] > 20 and counts["cleared"] > 10 and counts["size32"] > 1000
    assert min(counts["ops"].values()) > 200
    assert bench.forward_events == counts["forward"], f"{bench.forward_events} forward events"


@cocotb.test()
async def back_to_back_forwarding(dut):
    """One row hammered with fetch-and-add, each operation after the first forwarded as soon as
    the one before has written, which is every fourth cycle."""
    bench = AluBench(dut, 22)
    await bench.start()
    key = (5, 3, 1)
    row = bench.row(key)
    word = 2
    value = get_word(row, word)
    olds = []

    async def collect():
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.rsp_valid_o.value):
                olds.append(int(unpack(RSP, int(dut.rsp_o.value))["data"]))

    cocotb.start_soon(collect())
    for index in range(40):
        await FallingEdge(dut.clk_i)
        assert int(dut.room_o.value)
        assert int(dut.held_valid_o.value) == int(index > 0)
        cmd = pack(CMD, dict(set=key[0], way=key[1], txn=index % 32, amo_op=AmoOp.ADD, size64=1,
                             offset=(key[2] << 5) | (word << 3), operand=index + 1))
        dut.start_i.value = 1
        dut.in_valid_i.value = 1
        dut.in_forward_i.value = int(index > 0)
        dut.in_cmd_i.value = cmd
        dut.in_data_i.value = row if index == 0 else 0
        dut.in_poison_i.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
            dut.start_i.value = 0
            dut.in_valid_i.value = 0
        await ReadOnly()
        assert int(dut.done_valid_o.value), "row not written three cycles after the start"
    for _ in range(6):
        await FallingEdge(dut.clk_i)
    expected_olds = []
    for index in range(40):
        expected_olds.append(value)
        value = (value + index + 1) & MASK64
    assert olds == expected_olds


@cocotb.test()
async def reset_in_traffic(dut):
    """Random operations cut by resets while operations are in flight. An operation starts in
    the first cycle after each reset and must be answered before the next one."""
    bench = AluBench(dut, 23)
    await bench.start()
    bench.prepare(1000)
    reset_state = {"room_o": 1, "held_valid_o": 0, "done_valid_o": 0, "rsp_valid_o": 0, "forward_o": 0}
    hazards = ["results_queued", "row_held"]
    resets = 6
    opened = []
    first = None
    for index in range(resets):
        hazard = hazards[index % len(hazards)]
        cycles = bench.rng.randint(10, 60)
        for cycle in range(400):
            await FallingEdge(dut.clk_i)
            before = len(bench.pending)
            await bench.step()
            open_now = min(before, len(bench.pending))
            found = set()
            if int(dut.rsp_valid_o.value) and not int(dut.rsp_ready_i.value):
                found.add("results_queued")
            if int(dut.held_valid_o.value) and bench.held is not None:
                found.add("row_held")
            if cycle >= cycles and open_now and hazard in found and (first is None or first.get("answered")):
                break
        else:
            raise AssertionError(f"no reset point with operations in flight and {hazard}")
        opened.append(open_now)
        await pulse_reset(dut, IDLE, reset_state, bench.rng)
        bench.reset_model()
        first = await bench.step(first=True)
        assert first is not None, "no operation started in the first cycle after reset"
        assert not first["forward"]

    # answers for every operation started since the last reset
    bench.limit = bench.issued
    for _ in range(400):
        if not bench.pending:
            break
        await FallingEdge(dut.clk_i)
        await bench.step()
    dut._log.info("operations in flight at each reset: %s, counts %s", opened, bench.counts)
    assert not bench.pending, f"{len(bench.pending)} operations not answered"
    assert first.get("answered"), "the operation of the first cycle after the last reset was not answered"
    assert len(opened) == resets and min(opened) > 0, f"resets with nothing in flight: {opened}"
    assert bench.counts["forward"] > 10, bench.counts
