from collections import deque
from dataclasses import dataclass, field

import cocotb

from part_bench import (
    TRACKERS,
    CycleBench,
    VICTIM_ID_BASE,
    bits,
    check_width,
    fields_of,
    known_fields,
    pack_layout_array,
    parameter,
    reset_in_traffic,
    start,
    value,
)
from tb.bank_pkg import Layout

PIPES = 2
LINE_BITS = 42
ALLOC = Layout("vb_alloc_t", [("victim", 4), ("line", LINE_BITS), ("l2_dirty", 1), ("read_array", 1),
                              ("back_invalidate", 1), ("drain_only", 1)])
REFILL = Layout("vb_refill_t", [("victim", 4), ("entry", 6)])
VICTIM_BEAT = Layout("victim_beat_t", [("victim", 4), ("beat", 1), ("dirty", 1), ("poison", 4), ("data", 256)])
SLOT_BEAT = Layout("slot_beat_t", [("src", 2), ("entry", 6), ("beat", 1), ("poison", 4), ("data", 256)])
WRITE_REQUEST = Layout("mem_wr_req_t", [("line", LINE_BITS), ("tag", 6)])
WRITE_BEAT = Layout("mem_wr_dat_t", [("beat", 1), ("poison", 4), ("data", 256)])
WRITE_DONE = Layout("mem_wr_done_t", [("tag", 6), ("error", 1)])
SLOT_VICTIM_COPY = 3

IDLE = {
    "alloc_valid_i": 0, "alloc_i": 0, "refill_valid_i": 0, "refill_i": 0,
    "release_valid_i": 0, "release_i": 0, "fill_valid_i": 0, "fill_i": 0,
    "srsp_accept_i": 0, "srsp_accept_victim_i": 0, "srsp_valid_i": 0, "srsp_i": 0,
    "copy_ready_i": 0, "mem_wr_ready_i": 0, "mem_wdat_ready_i": 0,
    "unmatch_valid_i": 0, "unmatch_i": 0, "io_wr_valid_i": 0, "io_wr_i": 0,
    "io_slot_ok_i": 0, "io_slot_rdata_i": 0, "maint_drain_i": 0,
    "mem_wr_done_valid_i": 0, "mem_wr_done_i": 0,
}


@dataclass
class Entry:
    stamp: int
    line: int
    l2_dirty: bool
    back_invalidate: bool
    drain_only: bool
    snoop_outcome: str
    released: bool
    snoop_pending: list = field(default_factory=list)
    array: dict = field(default_factory=dict)
    snoop: dict = field(default_factory=dict)
    snoop_dirty: bool = False
    accepted_beats: int = 0
    written: bool = False
    done: bool = False
    refilled: bool = False
    copy_slot: int | None = None
    copied_beats: set = field(default_factory=set)

    def beat(self, index):
        return self.snoop.get(index, self.array.get(index))

    def needs_write(self):
        return self.l2_dirty or self.snoop_dirty

    def settled(self):
        array_in = not self.l2_dirty or len(self.array) == 2
        snoop_in = len(self.snoop) in (0, 2) and self.accepted_beats == len(self.snoop)
        return array_in and snoop_in


class VictimBench(CycleBench):
    def __init__(self, dut, victims, seed):
        super().__init__(dut, seed, [
            "alloc", "both_pipes", "single_turns", "writes", "clean_finish", "array_after_snoop",
            "snoop_after_array", "refills", "refill_in_flight", "refill_at_match_end", "copies", "frees",
            "given_up", "drain_only"])
        self.victims = victims
        self.entries = {}
        self.open_writes = [0] * victims
        self.answered_cycle = [-10] * victims
        self.short_of_entries = [False] * victims
        self.fill_queue = [deque() for _ in range(PIPES)]
        self.fill_driven = [None] * PIPES
        self.accept_queue = deque()
        self.snoop_queue = deque()
        self.snoop_driven = None
        self.accept_driven = None
        self.release_driven = None
        self.answer_driven = None
        self.allocations = [None] * PIPES
        self.refills = [None] * PIPES
        self.release_queue = []
        self.done_queue = []
        self.copies_in_transit = {}
        self.beats_expected = deque()
        self.last_written_stamp = -1
        self.matchable_before = [0] * victims
        self.matchable_now = [0] * victims
        self.first_victims = set()
        self.write_ready = 0.6
        self.last_request = None

    # decisions at the falling edge, from the state the flops hold

    def check_state(self):
        valid = bits(value(self.dut.valid_o), self.victims)
        matchable = bits(value(self.dut.matchable_o), self.victims)
        lines = known_fields(self.dut.line_o, LINE_BITS, self.victims)

        if self.cycle == 1 and self.first_victims:
            assert all(valid[victim] for victim in self.first_victims), (
                f"entries {sorted(self.first_victims)} allocated in the first cycle after reset, valid {valid}")

        freed = []
        for victim in range(self.victims):
            entry = self.entries.get(victim)
            if entry is None:
                assert not valid[victim], f"cycle {self.cycle}: entry {victim} valid but never allocated"
                continue
            if not valid[victim]:
                freed.append(victim)
                continue
            assert lines[victim] == entry.line, f"cycle {self.cycle}: entry {victim} line {lines[victim]}"
            expected = self.expected_match(victim, entry)
            if expected is not None:
                assert matchable[victim] == expected, (
                    f"cycle {self.cycle}: entry {victim} matchable {matchable[victim]}, model {expected}")
        assert len(freed) <= 1, f"cycle {self.cycle}: entries {freed} freed in one cycle"
        for victim in freed:
            self.free(victim)
        self.matchable_before, self.matchable_now = self.matchable_now, matchable

        free_count = self.victims - len(self.entries)
        if free_count < 2:
            for victim in range(self.victims):
                self.short_of_entries[victim] = True

    def expected_match(self, victim, entry):
        if entry.drain_only or entry.refilled or not entry.needs_write():
            return 0
        if not entry.done:
            return 1
        # an entry in flight may be given up, and matching stops a cycle before the free
        return None

    def free(self, victim):
        entry = self.entries.pop(victim)
        assert entry.released and entry.settled(), f"cycle {self.cycle}: entry {victim} freed before it settled"
        # the copy has been read once the entry can be freed, though its beats may still wait
        if entry.copy_slot is not None and len(entry.copied_beats) < 2:
            self.copies_in_transit[entry.copy_slot] = entry
        if entry.needs_write():
            assert entry.done, f"cycle {self.cycle}: entry {victim} freed before its write"
            if self.open_writes[victim]:
                assert self.short_of_entries[victim] or entry.refilled or entry.drain_only, (
                    f"cycle {self.cycle}: entry {victim} freed with {self.open_writes[victim]} writes open")
                if not (entry.refilled or entry.drain_only):
                    self.counts["given_up"] += 1
        else:
            self.counts["clean_finish"] += 1
        self.counts["frees"] += 1
        if victim in self.first_victims:
            self.first_victims.remove(victim)
            if not self.first_victims:
                self.handled_first()

    def check_offers(self):
        offer_valid = bits(value(self.dut.free_valid_o), PIPES)
        offer_index = fields_of(value(self.dut.free_index_o), 4, PIPES)
        self.check_pair_offer(offer_valid, offer_index,
                              [victim for victim in range(self.victims) if victim not in self.entries])
        return offer_valid, offer_index

    # stimulus

    def drive(self):
        dut = self.dut
        self.check_state()
        offer_valid, offer_index = self.check_offers()

        # busy and quiet spells, so that entries in flight are both given up and refilled from
        rate = 0.35 if (self.cycle // 100) % 2 == 0 else 0.04
        allocations = [None] * PIPES
        for pipe in range(PIPES):
            if self.generating and offer_valid[pipe] and self.random.random() < rate:
                allocations[pipe] = self.new_entry(offer_index[pipe])

        # one or both pipes allocate in the first cycle after a reset
        if self.after_reset and self.cycle == 0:
            assert offer_valid == [1, 1], f"offers {offer_valid} in the first cycle after reset"
            for pipe in self.random.choice([[0], [1], [0, 1]]):
                allocations[pipe] = allocations[pipe] or self.new_entry(offer_index[pipe])
                self.first_victims.add(offer_index[pipe])
        dut.alloc_valid_i.value = sum(1 << pipe for pipe in range(PIPES) if allocations[pipe])
        dut.alloc_i.value = pack_layout_array(ALLOC, [allocation or {} for allocation in allocations])
        self.allocations = allocations

        refills = [None] * PIPES
        chosen = set()
        for pipe in range(PIPES):
            if self.random.random() < 0.08:
                candidates = [victim for victim in self.refill_candidates() if victim not in chosen]
                in_flight = [victim for victim in candidates if self.entries[victim].done]
                if in_flight and self.random.random() < 0.7:
                    candidates = in_flight
                if candidates:
                    victim = self.random.choice(candidates)
                    chosen.add(victim)
                    busy = {entry.copy_slot for entry in self.entries.values()} | set(self.copies_in_transit)
                    slot = self.random.choice([slot for slot in range(TRACKERS) if slot not in busy])
                    refills[pipe] = (victim, slot)
        dut.refill_valid_i.value = sum(1 << pipe for pipe in range(PIPES) if refills[pipe])
        dut.refill_i.value = pack_layout_array(
            REFILL, [{"victim": refill[0], "entry": refill[1]} if refill else {} for refill in refills])
        self.refills = refills

        fills = []
        for pipe in range(PIPES):
            queue = self.fill_queue[pipe]
            beat = queue[0] if queue and queue[0][0] <= self.cycle else None
            self.fill_driven[pipe] = beat
            fills.append(beat[1] if beat else {})
        dut.fill_valid_i.value = sum(1 << pipe for pipe in range(PIPES) if self.fill_driven[pipe])
        dut.fill_i.value = pack_layout_array(VICTIM_BEAT, fills)

        accept = self.accept_queue[0] if self.accept_queue and self.accept_queue[0][0] <= self.cycle else None
        dut.srsp_accept_i.value = int(accept is not None)
        dut.srsp_accept_victim_i.value = accept[1] if accept else 0
        self.accept_driven = accept
        self.snoop_driven = self.snoop_queue[0] if self.snoop_queue else None
        dut.srsp_valid_i.value = int(self.snoop_driven is not None)
        dut.srsp_i.value = VICTIM_BEAT.pack(self.snoop_driven or {})

        due = [item for item in self.release_queue if item[0] <= self.cycle and self.entries[item[1]].accepted_beats
               == len(self.entries[item[1]].snoop_pending)]
        release = min(due) if due else None
        dut.release_valid_i.value = int(release is not None)
        dut.release_i.value = release[1] if release else 0
        self.release_driven = release

        answer = min(self.done_queue) if self.done_queue and min(self.done_queue)[0] <= self.cycle else None
        dut.mem_wr_done_valid_i.value = int(answer is not None)
        dut.mem_wr_done_i.value = WRITE_DONE.pack({"tag": answer[1]} if answer else {})
        self.answer_driven = answer

        dut.copy_ready_i.value = int(self.random.random() < 0.7)
        dut.mem_wr_ready_i.value = int(self.random.random() < self.write_ready)
        dut.mem_wdat_ready_i.value = int(self.random.random() < 0.6)

    def new_entry(self, victim):
        kind = self.random.choice(["dirty", "dirty", "dirty_owned", "owned", "owned", "clean_op"])
        l2_dirty = kind != "owned"
        back_invalidate = kind in ("dirty_owned", "owned")
        drain_only = kind == "clean_op"
        outcome = self.random.choice(["none", "clean", "dirty"]) if back_invalidate else "none"
        entry = Entry(
            stamp=self.cycle, line=self.random.getrandbits(LINE_BITS), l2_dirty=l2_dirty,
            back_invalidate=back_invalidate, drain_only=drain_only, snoop_outcome=outcome,
            released=not back_invalidate, snoop_pending=[] if outcome == "none" else [0, 1])
        return {"victim": victim, "line": entry.line, "l2_dirty": int(l2_dirty), "read_array": int(l2_dirty),
                "back_invalidate": int(back_invalidate), "drain_only": int(drain_only), "model": entry}

    def refill_candidates(self):
        candidates = []
        for victim, entry in self.entries.items():
            if entry.drain_only or entry.refilled or not entry.needs_write():
                continue
            if not self.matchable_before[victim]:
                continue
            in_flight = entry.done and (self.open_writes[victim] or self.cycle - self.answered_cycle[victim] <= 2)
            if entry.done and not in_flight:
                continue
            candidates.append(victim)
        return candidates

    # transfers seen once the inputs have settled

    def observe(self):
        dut = self.dut
        for allocation in self.allocations:
            if allocation:
                self.allocate(allocation)
        if all(self.allocations):
            self.counts["both_pipes"] += 1

        for refill in self.refills:
            if refill:
                victim, slot = refill
                entry = self.entries[victim]
                entry.refilled = True
                entry.copy_slot = slot
                self.counts["refills"] += 1
                if entry.done:
                    self.counts["refill_in_flight"] += 1
                if not self.matchable_now[victim]:
                    self.counts["refill_at_match_end"] += 1

        fill_ready = bits(value(dut.fill_ready_o), PIPES)
        for pipe in range(PIPES):
            driven = self.fill_driven[pipe]
            if driven and fill_ready[pipe]:
                self.fill_queue[pipe].popleft()
                beat = driven[1]
                entry = self.entries[beat["victim"]]
                if beat["beat"] in entry.snoop:
                    self.counts["array_after_snoop"] += 1
                entry.array[beat["beat"]] = (beat["data"], beat["poison"])

        if self.accept_driven:
            self.accept_queue.popleft()
            victim, beat = self.accept_driven[1], self.accept_driven[2]
            self.entries[victim].accepted_beats += 1
            self.snoop_queue.append(beat)
        if self.snoop_driven and value(dut.srsp_ready_o):
            self.snoop_queue.popleft()
            beat = self.snoop_driven
            entry = self.entries[beat["victim"]]
            if beat["beat"] in entry.array:
                self.counts["snoop_after_array"] += 1
            entry.snoop[beat["beat"]] = (beat["data"], beat["poison"])
            entry.snoop_dirty = entry.snoop_dirty or bool(beat["dirty"])

        if self.release_driven:
            self.release_queue.remove(self.release_driven)
            self.entries[self.release_driven[1]].released = True

        if self.answer_driven:
            self.done_queue.remove(self.answer_driven)
            victim = self.answer_driven[1] - VICTIM_ID_BASE
            self.open_writes[victim] -= 1
            self.answered_cycle[victim] = self.cycle

        if value(dut.copy_valid_o) and value(dut.copy_ready_i):
            self.copy(vars(SLOT_BEAT.unpack(value(dut.copy_o))))
        if value(dut.mem_wr_valid_o) and value(dut.mem_wr_ready_i):
            self.write_request(vars(WRITE_REQUEST.unpack(value(dut.mem_wr_o))))
        if value(dut.mem_wdat_valid_o) and value(dut.mem_wdat_ready_i):
            self.write_beat(vars(WRITE_BEAT.unpack(value(dut.mem_wdat_o))))
        assert not value(dut.io_wr_ready_o) and not value(dut.io_slot_read_o), f"cycle {self.cycle}: i/o write read"

    def allocate(self, allocation):
        victim = allocation["victim"]
        entry = allocation["model"]
        assert victim not in self.entries
        self.entries[victim] = entry
        self.short_of_entries[victim] = False
        self.counts["alloc"] += 1
        self.counts["drain_only"] += entry.drain_only
        if entry.l2_dirty:
            for beat in (0, 1):
                pipe = self.random.randrange(PIPES)
                data = {"victim": victim, "beat": beat, "data": self.random.getrandbits(256),
                        "poison": self.random.choice([0] * 7 + [self.random.getrandbits(4)])}
                self.fill_queue[pipe].append((self.cycle + self.random.randint(1, 12), data))
        start = self.cycle + self.random.randint(1, 6)
        for index, beat in enumerate(entry.snoop_pending):
            data = {"victim": victim, "beat": beat, "dirty": int(entry.snoop_outcome == "dirty"),
                    "data": self.random.getrandbits(256), "poison": 0}
            self.accept_queue.append((start + index, victim, data))
        if entry.back_invalidate:
            self.release_queue.append((self.cycle + self.random.randint(2, 16), victim))

    def copy(self, beat):
        assert beat["src"] == SLOT_VICTIM_COPY, f"cycle {self.cycle}: copy source {beat['src']}"
        owners = [victim for victim, entry in self.entries.items() if entry.copy_slot == beat["entry"]]
        if beat["entry"] in self.copies_in_transit:
            entry = self.copies_in_transit[beat["entry"]]
            owners = ["freed"]
        else:
            assert len(owners) == 1, f"cycle {self.cycle}: copy to slot {beat['entry']} that no refill named"
            entry = self.entries[owners[0]]
        assert entry.released and entry.settled(), f"cycle {self.cycle}: copy of entry {owners[0]} before it settled"
        assert beat["beat"] not in entry.copied_beats, f"cycle {self.cycle}: beat {beat['beat']} copied twice"
        assert (beat["data"], beat["poison"]) == entry.beat(beat["beat"]), (
            f"cycle {self.cycle}: copy of entry {owners[0]} beat {beat['beat']} carries other data")
        entry.copied_beats.add(beat["beat"])
        if len(entry.copied_beats) == 2:
            self.counts["copies"] += 1
            self.copies_in_transit.pop(beat["entry"], None)

    def write_request(self, request):
        victim = request["tag"] - VICTIM_ID_BASE
        entry = self.entries.get(victim)
        assert entry is not None and 0 <= victim < self.victims, f"cycle {self.cycle}: write with tag {request['tag']}"
        assert entry.needs_write() and not entry.written, f"cycle {self.cycle}: entry {victim} written without need"
        assert request["line"] == entry.line, (
            f"cycle {self.cycle}: entry {victim} written to line {request['line']:#x}")
        assert entry.released and entry.settled(), f"cycle {self.cycle}: entry {victim} written before it settled"
        assert entry.stamp >= self.last_written_stamp, (
            f"cycle {self.cycle}: entry {victim} written out of creation order")
        older = [other for other, item in self.entries.items()
                 if item.stamp < entry.stamp and item.needs_write() and not item.written]
        assert not older, f"cycle {self.cycle}: entry {victim} written ahead of older entries {older}"
        self.last_written_stamp = entry.stamp
        self.last_request = self.cycle
        entry.written = True
        self.open_writes[victim] += 1
        self.beats_expected.append((victim, 0, entry.beat(0)))
        self.beats_expected.append((victim, 1, entry.beat(1)))
        self.counts["writes"] += 1

    def write_beat(self, beat):
        assert self.beats_expected, f"cycle {self.cycle}: write beat with no request"
        victim, index, (data, poison) = self.beats_expected.popleft()
        assert beat["beat"] == index and beat["data"] == data and beat["poison"] == poison, (
            f"cycle {self.cycle}: write beat {beat['beat']} of entry {victim} carries other data")
        if index == 1:
            self.entries[victim].done = True
            self.done_queue.append((self.cycle + self.random.randint(1, 20), VICTIM_ID_BASE + victim))

    def idle(self):
        return not (self.entries or self.done_queue or self.beats_expected or self.copies_in_transit)

    def open_work(self):
        # an entry still waiting for data, a release or its write cannot be freed at the next edge
        return sum(not (entry.released and entry.settled()) or (entry.needs_write() and not entry.done)
                   for entry in self.entries.values())

    def busy(self):
        return f"entries {sorted(self.entries)}, {len(self.done_queue)} writes unanswered"

    def hazards(self):
        dut = self.dut
        found = set()
        if self.beats_expected and self.last_request != self.cycle:
            found.add("write_data_owed")
        if value(dut.mem_wr_valid_o) and not value(dut.mem_wr_ready_i):
            found.add("request_waiting")
        if value(dut.copy_valid_o) and not value(dut.copy_ready_i):
            found.add("copy_waiting")
        return found


@cocotb.test(timeout_time=100, timeout_unit="us")
async def random_victims(dut):
    victims = parameter("Victims", 16)
    check_width(dut.valid_o, victims, "Victims")
    await start(dut, IDLE)
    bench = VictimBench(dut, victims, cocotb.RANDOM_SEED)
    await bench.run(cycles=1000, limit=5000)
    bench.check_state()
    bench.check_counts("victim buffer", {
        "alloc": 100, "both_pipes": 2, "writes": 60, "clean_finish": 10, "refills": 20, "copies": 20,
        "refill_in_flight": 1, "array_after_snoop": 5, "snoop_after_array": 3, "single_turns": 20,
        "drain_only": 5, "given_up": 1})


@cocotb.test(timeout_time=100, timeout_unit="us")
async def reset_in_traffic_victims(dut):
    victims = parameter("Victims", 16)
    check_width(dut.valid_o, victims, "Victims")
    reset_state = {
        "valid_o": 0, "matchable_o": 0, "free_valid_o": 3, "free_index_o": (victims - 1) << 4, "freed_o": 0,
        "copy_valid_o": 0, "mem_wr_valid_o": 0, "mem_wdat_valid_o": 0, "io_wr_ready_o": 0,
        "io_wr_accepted_valid_o": 0, "io_slot_read_o": 0, "maint_busy_o": 0, "maint_released_o": 0}
    await start(dut, IDLE)

    # slow write requests, so that write data waits for its request
    def make_bench(seed):
        bench = VictimBench(dut, victims, seed)
        bench.write_ready = bench.random.choice([0.6, 0.15])
        return bench

    bench = await reset_in_traffic(
        dut, IDLE, reset_state, make_bench, cocotb.RANDOM_SEED,
        hazards=["write_data_owed", "request_waiting", "copy_waiting"], resets=6, cycles=(20, 120), final=200,
        limit=2000)
    bench.check_state()
    bench.check_counts("victim buffer", {"alloc": 60, "writes": 20, "copies": 3, "frees": 40})
