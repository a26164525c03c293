import sys
from collections import deque
from dataclasses import dataclass
from pathlib import Path

import cocotb

from part_bench import CycleBench, known_bits, parameter, start, value
from tb.bank_pkg import Layout

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "bank_data"))
from bank_data_model import POISON_CHECK_FLIP, check_bits, decode  # noqa: E402

SUBBANKS = 8
QUEUE_DEPTH = 4
WORDS = 4
WORD_BITS = 64
CHECK_BITS = 8
BEAT_BITS = WORDS * WORD_BITS
ROW_BITS = BEAT_BITS + WORDS * CHECK_BITS
READ_LATENCY = 3

DA_READ_GRANT, DA_READ_VICTIM, DA_READ_SLOT, DA_WRITE_SLOT, DA_SLOT_GRANT, DA_ATOMIC = 0, 1, 2, 3, 4, 7
KIND_OF = {DA_READ_GRANT: 0, DA_READ_VICTIM: 1, DA_READ_SLOT: 2, DA_WRITE_SLOT: 3, DA_SLOT_GRANT: 4, DA_ATOMIC: 6}
KIND_SCRUB = 5

QUEUE_CMD = Layout("queue_cmd_t", [
    ("opcode", 3), ("set", 9), ("way", 4), ("entry", 6), ("line", 42), ("grant_valid", 1), ("grant", 21),
    ("amo_offset", 6), ("amo_slot", 3)])

IDLE = {
    "cmd_valid_i": 0, "cmd_i": 0, "scrub_valid_i": 0, "scrub_set_i": 0, "scrub_way_i": 0, "start_i": 0,
    "slot_wdata_i": 0, "scrub_write_i": 0, "scrub_wdata_i": 0, "atomic_forward_i": 0, "atomic_done_i": 0,
    "atomic_write_i": 0, "atomic_wdata_i": 0,
}


def known_field(signal, layout, name):
    """One field of a struct port, None while any of its bits is unknown."""
    text = str(signal.value)
    for field_name, _, offset, width in layout.fields:
        if field_name == name:
            return known_bits(text, offset, width)
    raise KeyError(name)


def encode_row(words, poison=0):
    row = 0
    for index, word in enumerate(words):
        check = check_bits(word) ^ (POISON_CHECK_FLIP if poison >> index & 1 else 0)
        row |= word << (index * WORD_BITS)
        row |= check << (BEAT_BITS + index * CHECK_BITS)
    return row


def word_bit(index, bit):
    """Row position of bit 0..71 of a word, data bits first and then its check bits."""
    if bit < WORD_BITS:
        return index * WORD_BITS + bit
    return BEAT_BITS + index * CHECK_BITS + bit - WORD_BITS


def decode_row(row):
    """Decoded words as (data, kind) with kind ok, single, double or poison."""
    result = []
    for index in range(WORDS):
        word = (row >> (index * WORD_BITS)) & ((1 << WORD_BITS) - 1)
        check = (row >> (BEAT_BITS + index * CHECK_BITS)) & ((1 << CHECK_BITS) - 1)
        data, kind, _ = decode(word, check)
        result.append((data, kind))
    return result


def reencode(decoded):
    return encode_row([data for data, _ in decoded],
                      sum(1 << index for index, (_, kind) in enumerate(decoded) if kind == "poison"))


@dataclass
class Running:
    kind: int
    set: int
    way: int


class SubbankBench(CycleBench):
    def __init__(self, dut, sets, ways, seed):
        super().__init__(dut, seed, [
            "writes", "row_reads", "slot_grants", "atomics", "forwarded", "refused", "injected_single",
            "injected_double", "poison_words", "corrected", "written_back", "clean_after_write_back",
            "uncorrectable", "uncorrectable_again", "scrubs", "dropped_for_write", "dropped_waiting",
            "start_held", "queue_full"])
        self.low_set = self.random.randrange(SUBBANKS)
        self.lines = [((high * SUBBANKS) | self.low_set, way)
                      for high in range(max(sets // SUBBANKS, 1)) for way in range(ways)]
        self.hot = self.random.sample(self.lines, 3)
        # every line is written before the random mix, so that no read meets an unwritten row
        self.preload = deque(self.random.sample(self.lines, len(self.lines)))
        self.sweep = deque(self.random.sample(self.lines, len(self.lines)))
        self.rows = {}
        self.queue = deque()
        self.credits = QUEUE_DEPTH
        self.scrub_pending = deque()
        self.scrub_requests = []
        self.running = None
        self.busy_until = -1
        self.held = None
        self.reads_due = {}
        self.writes_due = {}
        self.scrub_writes_due = {}
        self.atomic_due = {}
        self.credit_due = set()
        self.repaired = set()
        self.bad_rows = set()
        self.last_atomic = None

    # commands

    def new_command(self):
        if self.preload:
            return self.command(DA_WRITE_SLOT, self.preload.popleft())
        if self.generating:
            line = self.random.choice(self.hot if self.random.random() < 0.6 else self.lines)
            opcode = self.random.choice([DA_READ_GRANT] * 3 + [DA_READ_VICTIM, DA_READ_SLOT, DA_SLOT_GRANT]
                                        + [DA_WRITE_SLOT] * 3 + [DA_ATOMIC] * 2)
            command = self.command(opcode, line)
            # runs of atomics to one word, which the atomic unit forwards
            if opcode == DA_ATOMIC:
                if self.last_atomic and self.random.random() < 0.6:
                    command.update(self.last_atomic)
                self.last_atomic = {name: command[name] for name in ("set", "way", "amo_offset")}
            return command
        if self.sweep:
            return self.command(DA_READ_GRANT, self.sweep.popleft())
        return None

    def command(self, opcode, line):
        return {
            "opcode": opcode, "set": line[0], "way": line[1], "entry": self.random.randrange(48),
            "line": self.random.getrandbits(42), "grant_valid": self.random.getrandbits(1),
            "grant": self.random.getrandbits(21), "amo_offset": self.random.randrange(8) * 8,
            "amo_slot": self.random.randrange(8),
        }

    def slot_row(self):
        """A row as the slot write path delivers it, now and then with an injected flip or a poisoned word."""
        words = [self.random.getrandbits(WORD_BITS) for _ in range(WORDS)]
        chance = self.random.random()
        if self.preload or chance > 0.36:
            return encode_row(words)
        word = self.random.randrange(WORDS)
        if chance < 0.05:
            self.counts["poison_words"] += 1
            return encode_row(words, 1 << word)
        row = encode_row(words)
        if chance < 0.26:
            self.counts["injected_single"] += 1
            return row ^ (1 << word_bit(word, self.random.randrange(WORD_BITS + CHECK_BITS)))
        while True:
            first, second = self.random.sample(range(WORD_BITS + CHECK_BITS), 2)
            flipped = row ^ (1 << word_bit(word, first)) ^ (1 << word_bit(word, second))
            if decode_row(flipped)[word][1] == "double":
                self.counts["injected_double"] += 1
                return flipped

    # decisions at the falling edge

    def drive(self):
        dut = self.dut
        offered = self.check_issue()
        cycle = self.cycle

        # write-back requests from the ecc stage, judged against the queues before this cycle's start
        dut.scrub_valid_i.value = 0
        if self.scrub_requests:
            line = self.scrub_requests.pop(0)
            dut.scrub_valid_i.value = 1
            dut.scrub_set_i.value, dut.scrub_way_i.value = line
            self.scrub_request(line)

        # row data, random where the sub-bank must not take it
        dut.slot_wdata_i.value = self.random.getrandbits(ROW_BITS)
        dut.scrub_wdata_i.value = self.random.getrandbits(ROW_BITS)
        dut.atomic_wdata_i.value = self.random.getrandbits(ROW_BITS)
        dut.scrub_write_i.value = 0
        dut.atomic_done_i.value = 0
        dut.atomic_write_i.value = self.random.getrandbits(1)
        if cycle in self.writes_due:
            key, row = self.writes_due.pop(cycle)
            dut.slot_wdata_i.value = row
            self.store(key, row)
        if cycle in self.scrub_writes_due:
            key, row = self.scrub_writes_due.pop(cycle)
            dut.scrub_write_i.value = 1
            dut.scrub_wdata_i.value = row
            self.store(key, row)
            self.repaired.add(key)
            self.counts["written_back"] += 1
        if cycle in self.atomic_due:
            key, row = self.atomic_due.pop(cycle)
            dut.atomic_done_i.value = 1
            dut.atomic_write_i.value = int(row is not None)
            if row is not None:
                dut.atomic_wdata_i.value = row
                self.store(key, row)
                self.held = key

        # start, held back in spells as a pipe with a full lane would
        forward = (offered is not None and offered[0] == KIND_OF[DA_ATOMIC]
                   and self.held == self.atomic_row(offered[1]))
        dut.atomic_forward_i.value = int(forward)
        rate = 0.9 if (cycle // 64) % 2 == 0 else 0.35
        go = offered is not None and self.random.random() < rate
        dut.start_i.value = int(go)
        if offered is not None and not go:
            self.counts["start_held"] += 1
        if go:
            self.launch(*offered, forward)

        # new command into the queue
        command = None
        if self.credits:
            if self.random.random() < 0.6:
                command = self.new_command()
        elif self.generating:
            self.counts["queue_full"] += 1
        dut.cmd_valid_i.value = int(command is not None)
        dut.cmd_i.value = QUEUE_CMD.pack(command or self.command(DA_READ_GRANT, self.lines[0]))
        if command:
            self.credits -= 1
            self.queue.append(command)

    def check_issue(self):
        dut = self.dut
        expected = self.expected_issue()
        valid = value(dut.issue_valid_o)
        assert valid == int(expected is not None), (
            f"cycle {self.cycle}: issue valid {valid}, model {expected}, busy until {self.busy_until}")
        if not valid:
            return None
        kind, command = expected
        seen_kind = value(dut.issue_kind_o)
        assert seen_kind == kind, f"cycle {self.cycle}: issue kind {seen_kind}, model {kind}"
        if kind == KIND_SCRUB:
            # only the line of a write-back is defined
            seen = tuple(known_field(dut.issue_cmd_o, QUEUE_CMD, name) for name in ("set", "way"))
            assert seen == (command["set"], command["way"]), f"cycle {self.cycle}: write-back {seen}, model {command}"
        else:
            seen = vars(QUEUE_CMD.unpack(value(dut.issue_cmd_o)))
            assert seen == command, f"cycle {self.cycle}: issued {seen}, model {command}"
        return expected

    def expected_issue(self):
        if self.cycle <= self.busy_until:
            return None
        if self.scrub_pending:
            line = self.scrub_pending[0]
            return KIND_SCRUB, {"set": line[0], "way": line[1]}
        if self.queue:
            return KIND_OF[self.queue[0]["opcode"]], self.queue[0]
        return None

    def scrub_request(self, line):
        running_write = (self.running is not None and self.running.kind == KIND_OF[DA_WRITE_SLOT]
                         and (self.running.set, self.running.way) == line and self.cycle <= self.busy_until)
        queued_write = any(item["opcode"] == DA_WRITE_SLOT and (item["set"], item["way"]) == line
                           for item in self.queue)
        if running_write or queued_write:
            self.counts["dropped_for_write"] += 1
        elif line in self.scrub_pending:
            self.counts["dropped_waiting"] += 1
        else:
            assert len(self.scrub_pending) < 4, f"cycle {self.cycle}: a fifth write-back waits"
            self.scrub_pending.append(line)

    def atomic_row(self, command):
        return command["set"], command["way"], command["amo_offset"] >> 5

    def launch(self, kind, command, forward):
        cycle = self.cycle
        line = (command["set"], command["way"])
        if kind == KIND_SCRUB:
            self.scrub_pending.popleft()
            self.counts["scrubs"] += 1
        else:
            self.queue.popleft()
            self.credit_due.add(cycle + 1)
        if kind != KIND_OF[DA_ATOMIC] and self.held and self.held[:2] == line:
            self.held = None

        if kind == KIND_OF[DA_WRITE_SLOT]:
            for beat in (0, 1):
                self.writes_due[cycle + 3 + beat] = (line + (beat,), self.slot_row())
            until = cycle + 4
            self.counts["writes"] += 1
        elif kind == KIND_SCRUB:
            self.expect_reads(line, kind)
            until = cycle + 5
        elif kind == KIND_OF[DA_SLOT_GRANT]:
            until = cycle + 1
            self.counts["slot_grants"] += 1
        elif kind == KIND_OF[DA_ATOMIC]:
            key = self.atomic_row(command)
            self.counts["atomics"] += 1
            if forward:
                self.counts["forwarded"] += 1
                until = cycle + 3
                self.atomic_due[until] = (key, self.atomic_result(key, decode_row(self.rows[key])))
            else:
                self.reads_due[cycle + READ_LATENCY] = (key, self.rows[key], kind)
                until = cycle + READ_LATENCY + 3
        else:
            self.expect_reads(line, kind)
            until = cycle + 1
        self.running = Running(kind, line[0], line[1])
        self.busy_until = until

    def expect_reads(self, line, kind):
        for beat in (0, 1):
            key = line + (beat,)
            self.reads_due[self.cycle + READ_LATENCY + beat] = (key, self.rows[key], kind)

    def atomic_result(self, key, decoded):
        """The row the atomic unit writes back, None when a poisoned or uncorrectable word refuses it."""
        if any(kind in ("double", "poison") for _, kind in decoded):
            self.counts["refused"] += 1
            self.held = None
            return None
        words = [data for data, _ in decoded]
        words[self.random.randrange(WORDS)] = self.random.getrandbits(WORD_BITS)
        return encode_row(words)

    def store(self, key, row):
        self.rows[key] = row
        self.repaired.discard(key)
        self.bad_rows.discard(key)

    # outputs once the inputs have settled

    def observe(self):
        dut = self.dut
        credit = value(dut.credit_o)
        assert credit == int(self.cycle in self.credit_due), f"cycle {self.cycle}: credit {credit}"
        if credit:
            self.credit_due.discard(self.cycle)
            self.credits += 1

        due = self.reads_due.pop(self.cycle, None)
        rvalid = value(dut.rvalid_o)
        assert rvalid == int(due is not None), f"cycle {self.cycle}: rvalid {rvalid}, model {due and due[0]}"
        if due:
            key, expected, kind = due
            row = value(dut.rdata_o)
            assert row == expected, (
                f"cycle {self.cycle}: row {key} read {row:#x}, model {expected:#x} (differ {row ^ expected:#x})")
            self.ecc_stage(key, row, kind)

    def ecc_stage(self, key, row, kind):
        self.counts["row_reads"] += 1
        decoded = decode_row(row)
        kinds = [word_kind for _, word_kind in decoded]
        single = "single" in kinds
        double = "double" in kinds
        if kind == KIND_SCRUB:
            if single and not double:
                self.scrub_writes_due[self.cycle + 1] = (key, reencode(decoded))
            return
        if kind == KIND_OF[DA_ATOMIC]:
            self.atomic_due[self.cycle + 3] = (key, self.atomic_result(key, decoded))
        if single:
            self.counts["corrected"] += 1
            if not double:
                self.scrub_requests.append(key[:2])
        if double:
            self.counts["uncorrectable"] += 1
            if key in self.bad_rows:
                self.counts["uncorrectable_again"] += 1
            self.bad_rows.add(key)
        if key in self.repaired and not single and not double:
            self.counts["clean_after_write_back"] += 1
            self.repaired.discard(key)

    def idle(self):
        return not (self.queue or self.scrub_pending or self.scrub_requests or self.reads_due or self.writes_due
                    or self.scrub_writes_due or self.atomic_due or self.sweep or self.preload
                    or self.cycle <= self.busy_until + 1)

    def busy(self):
        return f"{len(self.queue)} queued, {len(self.scrub_pending)} write-backs waiting, busy until {self.busy_until}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def random_rows(dut):
    sets = parameter("Sets", 512)
    ways = parameter("Ways", 16)
    await start(dut, IDLE)
    bench = SubbankBench(dut, sets, ways, cocotb.RANDOM_SEED)
    await bench.run(cycles=4000, limit=8000)
    assert bench.credits == QUEUE_DEPTH, f"{bench.credits} credits back of {QUEUE_DEPTH}"
    bench.check_counts("sub-bank", {
        "writes": 150, "row_reads": 600, "slot_grants": 30, "atomics": 60, "forwarded": 15, "refused": 8,
        "injected_single": 50, "injected_double": 25, "poison_words": 10, "corrected": 40, "written_back": 25,
        "clean_after_write_back": 12, "uncorrectable": 50, "uncorrectable_again": 30, "scrubs": 25,
        "dropped_for_write": 4, "dropped_waiting": 2, "start_held": 400, "queue_full": 1000})
