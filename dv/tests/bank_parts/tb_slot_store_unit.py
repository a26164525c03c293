from collections import deque
from dataclasses import dataclass, field

import cocotb

from part_bench import CycleBench, bits, known_bits, pack_layout_array, parameter, start, value
from tb.bank_pkg import Layout

PIPES = 2
WORDS = 4
WORD_BYTES = 8
BEAT_BYTES = WORDS * WORD_BYTES
BEAT_BITS = BEAT_BYTES * 8
ENTRY_BITS = 6
READ_LATENCY = 3
SLOT_MEM_FILL, SLOT_SRSP_DATA, SLOT_ARRAY_READ, SLOT_VICTIM_COPY = 0, 1, 2, 3
EVENT_LANE = {SLOT_MEM_FILL: 0, SLOT_SRSP_DATA: 1, SLOT_ARRAY_READ: 2, SLOT_VICTIM_COPY: 2}
LOCAL_WRITERS = ["fill0", "fill1", "copy"]

SLOT_BEAT = Layout("slot_beat_t", [("src", 2), ("entry", 6), ("beat", 1), ("poison", 4), ("data", 256)])
MEM_BEAT = Layout("mem_rd_dat_t", [("entry", 6), ("beat", 1), ("error", 1), ("poison", 4), ("data", 256)])
COMMIT = Layout("io_commit_t", [("entry", 6), ("beat", 1), ("strobe", 32), ("data", 256)])
SLOT_EVENT = Layout("slot_event_t", [("src", 2), ("entry", 6), ("error", 1), ("poisoned", 1)])

IDLE = {
    "clear_valid_i": 0, "clear_entry_i": 0, "mem_valid_i": 0, "mem_i": 0, "fill_valid_i": 0, "fill_i": 0,
    "copy_valid_i": 0, "copy_i": 0, "srsp_valid_i": 0, "srsp_i": 0, "commit_valid_i": 0, "commit_i": 0,
    "read_i": 0, "read_entry_i": 0, "read_beat_i": 0,
}

# the sources that fill one slot: a miss, snoop data, an array read, a victim refill and their races
PLANS = [
    ["mem"], ["mem"], ["srsp"], ["fill"], ["copy"], ["srsp", "mem"], ["fill", "srsp"], ["copy", "srsp"], [],
]
SOURCE_OF = {"mem": SLOT_MEM_FILL, "srsp": SLOT_SRSP_DATA, "fill": SLOT_ARRAY_READ, "copy": SLOT_VICTIM_COPY}


def stored_bytes(signal):
    """Data bytes and poison bits of the read port, None where a bit is unknown."""
    text = str(signal.value)
    data = [known_bits(text, index * 8, 8) for index in range(BEAT_BYTES)]
    poison = [known_bits(text, BEAT_BITS + word, 1) for word in range(WORDS)]
    return data, poison


@dataclass
class Slot:
    commit: bool
    data: list = field(default_factory=lambda: [[None] * BEAT_BYTES for _ in range(2)])
    filled: list = field(default_factory=lambda: [[False] * BEAT_BYTES for _ in range(2)])
    poison: list = field(default_factory=lambda: [[None] * WORDS for _ in range(2)])
    seen: dict = field(default_factory=dict)
    error: dict = field(default_factory=dict)
    poisoned: dict = field(default_factory=dict)
    events_left: int = 0
    free_at: int | None = None


class SlotBench(CycleBench):
    def __init__(self, dut, trackers, seed):
        super().__init__(dut, seed, [
            "allocations", "both_clears", "writes", "mem_beats", "first_writer_kept", "events_mem", "events_srsp",
            "events_local", "error_events", "poisoned_events", "commits", "partial_words", "poison_cleared",
            "reads", "bytes_checked", "read_beside_write", "fill_held", "copy_held", "srsp_held",
            "commit_held", "local_turns"])
        self.trackers = trackers
        self.slots = {}
        self.queues = {name: deque() for name in ["mem", "fill0", "fill1", "copy", "srsp", "commit"]}
        self.driven = {}
        self.reads_due = {}
        self.events_due = {}
        self.commit_done_due = {}
        self.last_local = len(LOCAL_WRITERS) - 1
        self.read_now = None

    # allocation, as the tracker does: the slot is cleared and its writers follow

    def allocate(self, entry, cycle):
        plan = self.random.choice(PLANS)
        slot = Slot(commit=not plan or self.random.random() < 0.4, events_left=len(plan))
        self.slots[entry] = slot
        self.counts["allocations"] += 1
        for source in plan:
            writer = f"fill{self.random.randrange(PIPES)}" if source == "fill" else source
            first = cycle + self.random.randint(1, 12)
            error_beat = self.random.choice([None] * 5 + [0, 1]) if source == "mem" else None
            for beat in (0, 1):
                item = {"src": SOURCE_OF[source], "entry": entry, "beat": beat,
                        "poison": self.random.choice([0] * 6 + [self.random.getrandbits(WORDS)]),
                        "data": self.random.getrandbits(BEAT_BITS), "error": int(error_beat == beat)}
                self.queues[writer].append((first + beat * self.random.randint(1, 4), item))
        if not plan:
            self.queue_commit(entry, full=True)

    def queue_commit(self, entry, full=False):
        ready = self.cycle + self.random.randint(1, 8)
        for beat in (0, 1):
            if full:
                strobe = (1 << BEAT_BYTES) - 1
            else:
                strobe = self.random.choice([
                    self.random.getrandbits(BEAT_BYTES), (1 << BEAT_BYTES) - 1, 0,
                    sum(0xFF << (WORD_BYTES * word) for word in range(WORDS) if self.random.random() < 0.5)])
            item = {"entry": entry, "beat": beat, "strobe": strobe, "data": self.random.getrandbits(BEAT_BITS)}
            self.queues["commit"].append((ready + beat, item))

    # decisions at the falling edge

    def drive(self):
        dut = self.dut
        cycle = self.cycle

        # frees and clears
        for entry, slot in list(self.slots.items()):
            if slot.free_at is not None and slot.free_at <= cycle:
                del self.slots[entry]
        clears = [None] * PIPES
        free = [entry for entry in range(self.trackers) if entry not in self.slots]
        for pipe in range(PIPES):
            if self.generating and free and self.random.random() < 0.15:
                clears[pipe] = free.pop(self.random.randrange(len(free)))
                self.allocate(clears[pipe], cycle)
        if all(entry is not None for entry in clears):
            self.counts["both_clears"] += 1
        dut.clear_valid_i.value = sum(1 << pipe for pipe in range(PIPES) if clears[pipe] is not None)
        dut.clear_entry_i.value = sum(
            (entry if entry is not None else self.random.getrandbits(ENTRY_BITS)) << (pipe * ENTRY_BITS)
            for pipe, entry in enumerate(clears))

        # writers offer their oldest beat once it is due, with random payloads while idle
        self.driven = {}
        for name, queue in self.queues.items():
            if queue and queue[0][0] <= cycle:
                self.driven[name] = queue[0][1]
        dut.mem_valid_i.value = int("mem" in self.driven)
        dut.mem_i.value = MEM_BEAT.pack(self.driven.get("mem") or self.noise(MEM_BEAT))
        dut.fill_valid_i.value = sum(1 << pipe for pipe in range(PIPES) if f"fill{pipe}" in self.driven)
        dut.fill_i.value = pack_layout_array(SLOT_BEAT, [self.driven.get(f"fill{pipe}") or self.noise(SLOT_BEAT)
                                                         for pipe in range(PIPES)])
        dut.copy_valid_i.value = int("copy" in self.driven)
        dut.copy_i.value = SLOT_BEAT.pack(self.driven.get("copy") or self.noise(SLOT_BEAT))
        dut.srsp_valid_i.value = int("srsp" in self.driven)
        dut.srsp_i.value = SLOT_BEAT.pack(self.driven.get("srsp") or self.noise(SLOT_BEAT))
        dut.commit_valid_i.value = int("commit" in self.driven)
        dut.commit_i.value = COMMIT.pack(self.driven.get("commit") or self.noise(COMMIT))

        # reads of any slot, taken before this cycle's write
        self.read_now = None
        read = self.random.random() < 0.45
        dut.read_i.value = int(read)
        entry, beat = self.random.randrange(self.trackers), self.random.getrandbits(1)
        dut.read_entry_i.value = entry
        dut.read_beat_i.value = beat
        if read:
            slot = self.slots.get(entry)
            known = (list(slot.data[beat]), list(slot.poison[beat])) if slot else ([None] * BEAT_BYTES, [None] * WORDS)
            self.reads_due[cycle + READ_LATENCY] = (entry, beat, known)
            self.read_now = (entry, beat)

    def noise(self, layout):
        return {name: self.random.getrandbits(width) for name, _, _, width in layout.fields}

    # the write port, read once the ready outputs have settled

    def observe(self):
        dut = self.dut
        cycle = self.cycle
        self.check_reads()
        self.check_events()

        fill_ready = bits(value(dut.fill_ready_o), PIPES)
        ready = {"fill0": fill_ready[0], "fill1": fill_ready[1], "copy": value(dut.copy_ready_o),
                 "srsp": value(dut.srsp_ready_o), "commit": value(dut.commit_ready_o)}
        expected = self.expected_ready()
        assert ready == expected, f"cycle {cycle}: ready {ready}, model {expected}, offered {sorted(self.driven)}"
        for name in ("fill0", "fill1", "copy", "srsp", "commit"):
            if name in self.driven and not ready[name]:
                self.counts[f"{name.rstrip('01')}_held"] += 1

        taken = next((name for name in ("mem", "commit", "fill0", "fill1", "copy", "srsp")
                      if name in self.driven and (name == "mem" or ready[name])), None)
        if taken is None:
            return
        self.queues[taken].popleft()
        item = self.driven[taken]
        if taken in LOCAL_WRITERS:
            self.last_local = LOCAL_WRITERS.index(taken)
        if self.read_now == (item["entry"], item["beat"]):
            self.counts["read_beside_write"] += 1
        if taken == "commit":
            self.commit(item)
        else:
            self.write(item, SLOT_MEM_FILL if taken == "mem" else item["src"])

    def expected_ready(self):
        offered = self.driven
        blocked = "mem" in offered or "commit" in offered
        locals_offered = [name for name in LOCAL_WRITERS if name in offered]
        expected = {"fill0": 0, "fill1": 0, "copy": 0, "srsp": int(not blocked and not locals_offered),
                    "commit": int("mem" not in offered)}
        if not blocked and locals_offered:
            order = [(self.last_local + step) % len(LOCAL_WRITERS) for step in range(1, len(LOCAL_WRITERS) + 1)]
            winner = next(LOCAL_WRITERS[index] for index in order if LOCAL_WRITERS[index] in offered)
            expected[winner] = 1
            if len(locals_offered) > 1:
                self.counts["local_turns"] += 1
        return expected

    def write(self, item, source):
        slot = self.slots[item["entry"]]
        beat = item["beat"]
        self.counts["writes"] += 1
        self.counts["mem_beats"] += source == SLOT_MEM_FILL
        if any(slot.filled[beat]):
            self.counts["first_writer_kept"] += 1
        for word in range(WORDS):
            if not any(slot.filled[beat][word * WORD_BYTES:(word + 1) * WORD_BYTES]):
                slot.poison[beat][word] = item["poison"] >> word & 1
        for index in range(BEAT_BYTES):
            if not slot.filled[beat][index]:
                slot.filled[beat][index] = True
                slot.data[beat][index] = item["data"] >> (8 * index) & 0xFF

        # an event once both beats of the source are in
        seen = slot.seen.setdefault(source, set())
        assert beat not in seen, f"cycle {self.cycle}: beat {beat} of source {source} written twice"
        seen.add(beat)
        slot.error[source] = slot.error.get(source, 0) | (item.get("error", 0) if source == SLOT_MEM_FILL else 0)
        slot.poisoned[source] = slot.poisoned.get(source, 0) | int(item["poison"] != 0)
        if len(seen) == 2:
            event = {"src": source, "entry": item["entry"], "error": slot.error[source],
                     "poisoned": slot.poisoned[source]}
            assert self.cycle + 1 not in self.events_due
            self.events_due[self.cycle + 1] = event

    def commit(self, item):
        slot = self.slots[item["entry"]]
        beat = item["beat"]
        for index in range(BEAT_BYTES):
            if item["strobe"] >> index & 1:
                slot.data[beat][index] = item["data"] >> (8 * index) & 0xFF
        for word in range(WORDS):
            strobes = item["strobe"] >> (word * WORD_BYTES) & 0xFF
            if strobes == 0xFF:
                if slot.poison[beat][word]:
                    self.counts["poison_cleared"] += 1
                slot.poison[beat][word] = 0
            elif strobes:
                self.counts["partial_words"] += 1
        if beat == 1:
            self.commit_done_due[self.cycle + 1] = item["entry"]

    # outputs

    def check_reads(self):
        due = self.reads_due.pop(self.cycle, None)
        if due is None:
            return
        entry, beat, (data, poison) = due
        seen_data, seen_poison = stored_bytes(self.dut.rdata_o)
        self.counts["reads"] += 1
        for index, byte in enumerate(data):
            if byte is not None:
                assert seen_data[index] == byte, (
                    f"cycle {self.cycle}: slot {entry} beat {beat} byte {index} read {seen_data[index]}, model {byte}")
                self.counts["bytes_checked"] += 1
        for word, flag in enumerate(poison):
            if flag is not None:
                assert seen_poison[word] == flag, (
                    f"cycle {self.cycle}: slot {entry} beat {beat} word {word} poison {seen_poison[word]}, "
                    f"model {flag}")

    def check_events(self):
        dut = self.dut
        expected = self.events_due.pop(self.cycle, None)
        valid = bits(value(dut.event_valid_o), 3)
        lanes = [0, 0, 0]
        if expected:
            lanes[EVENT_LANE[expected["src"]]] = 1
        assert valid == lanes, f"cycle {self.cycle}: events {valid}, model {expected}"
        if expected:
            lane = EVENT_LANE[expected["src"]]
            event = vars(SLOT_EVENT.unpack(value(dut.event_o) >> (lane * SLOT_EVENT.width)))
            assert event == expected, f"cycle {self.cycle}: event {event}, model {expected}"
            self.counts[["events_mem", "events_srsp", "events_local"][lane]] += 1
            self.counts["error_events"] += expected["error"]
            self.counts["poisoned_events"] += expected["poisoned"]
            slot = self.slots[expected["entry"]]
            slot.events_left -= 1
            if slot.events_left == 0:
                if slot.commit:
                    self.queue_commit(expected["entry"])
                else:
                    slot.free_at = self.cycle + self.random.randint(2, 30)

        done_entry = self.commit_done_due.pop(self.cycle, None)
        done = value(dut.commit_done_valid_o)
        assert done == int(done_entry is not None), f"cycle {self.cycle}: commit done {done}, model {done_entry}"
        if done:
            entry = value(dut.commit_done_entry_o)
            assert entry == done_entry, f"cycle {self.cycle}: commit done for slot {entry}, model {done_entry}"
            self.counts["commits"] += 1
            self.slots[entry].free_at = self.cycle + self.random.randint(2, 30)

    def idle(self):
        return not (self.slots or any(self.queues.values()) or self.reads_due or self.events_due
                    or self.commit_done_due)

    def busy(self):
        return f"slots {sorted(self.slots)}, queued {[(name, len(queue)) for name, queue in self.queues.items()]}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def random_slots(dut):
    trackers = parameter("Trackers", 48)
    await start(dut, IDLE)
    bench = SlotBench(dut, trackers, cocotb.RANDOM_SEED)
    await bench.run(cycles=3000, limit=6000)
    bench.check_counts("slot store", {
        "allocations": 300, "both_clears": 15, "writes": 800, "mem_beats": 150, "first_writer_kept": 200,
        "events_mem": 80, "events_srsp": 150, "events_local": 150, "error_events": 20, "poisoned_events": 100,
        "commits": 120, "partial_words": 150, "poison_cleared": 20, "reads": 600, "bytes_checked": 10000,
        "read_beside_write": 30, "fill_held": 100, "copy_held": 80, "srsp_held": 350, "commit_held": 40,
        "local_turns": 35})
