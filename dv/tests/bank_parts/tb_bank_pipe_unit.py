from collections import deque
from dataclasses import dataclass, field, replace

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from part_bench import BANK_REQ, CycleBench, check_width, known_bits, parameter, start, value
from tb.bank_pkg import PKG
from tb.plru import TreePlru
from tb.protocol import line_in_bank
from tb_bank_arb_unit import REPLAY
from tb_snoop_engine_unit import SNOOP_REQUEST
from tb_tracker_unit import PIPE_OP, TRK_CMD

PORTS = 8
BANK_ID = 0
STAGES = 4
SUBBANK_DEPTH = 4
MAINT_QUEUE = 2
IN_FLIGHT_LIMIT = 8
OWN_TRACKERS = 8
OWN_VICTIMS = 4
AGE_MASK = 0xFFFF
WAY_MASK_BITS = 16

DARR_CMD = PKG.types["darr_cmd_t"]
BANK_RSP = PKG.types["bank_rsp_t"]
VB_ALLOC = PKG.types["vb_alloc_t"]
VB_REFILL = PKG.types["vb_refill_t"]
MAINT_OP = PKG.types["maint_op_t"]

KIND_REQUEST, KIND_WAKE, KIND_RESUME, KIND_FILL = range(4)
PHASE_CHAINED, PHASE_FILL, PHASE_SNOOP, PHASE_ACK, PHASE_DRAIN = 1, 2, 3, 4, 6
REPOST_PHASE = {KIND_WAKE: PHASE_CHAINED, KIND_RESUME: PHASE_SNOOP, KIND_FILL: PHASE_FILL}
WAIT_NONE, WAIT_TRACKER, WAIT_VICTIM, WAIT_UNLOCK, WAIT_CREDIT = range(5)

LINE_OPS = (PKG.OpClean, PKG.OpInvalidate, PKG.OpCleanInval)
REPLAY_NAMES = {
    PKG.ReplaySetAlloc: "set_alloc", PKG.ReplayNoTracker: "no_tracker", PKG.ReplayNoVictim: "no_victim",
    PKG.ReplayWaysBusy: "ways_busy", PKG.ReplaySubbankFull: "subbank_full",
    PKG.ReplayVictimDrain: "victim_drain", PKG.ReplayBehindMaint: "behind_maint"}

IDLE = {
    "arb_pipe_valid_i": 0, "arb_pipe_req_i": 0, "trk_pipe_valid_i": 0, "trk_pipe_op_i": 0, "issue_allow_i": 0,
    "trk_line_i": 0, "trk_tail_i": 0, "trk_vlock_i": 0, "trk_vline_i": 0, "trk_hold_i": 0, "trk_way_i": 0,
    "trk_release_i": 0, "trk_release_next_i": 0, "trk_prefetch_i": 0, "trk_alloc_valid_i": 0,
    "trk_alloc_entry_i": 0, "trk_free_count_i": 0, "trk_pipe_bypass_tail_valid_i": 0,
    "trk_pipe_bypass_tail_i": 0, "data_pipe_vb_valid_i": 0, "data_pipe_vb_matchable_i": 0,
    "data_pipe_vb_line_i": 0, "data_pipe_vb_free_valid_i": 0, "data_pipe_vb_free_idx_i": 0,
    "data_pipe_credit_i": 0, "data_pipe_operand_credit_i": 0, "data_pipe_refused_clean_i": 0,
    "ctrl_bank_port_mask_i": 0, "ctrl_bank_io_mask_i": 0, "arb_pipe_amo_i": 0, "maint_pipe_valid_i": 0,
    "maint_pipe_op_i": 0,
}


def decode(text, layout):
    """Fields of a packed struct from its bit string, None where a field holds X."""
    fields = {}
    for name, kind, offset, width in layout.fields:
        if isinstance(kind, int):
            fields[name] = known_bits(text, offset, width)
        else:
            fields[name] = decode(text[len(text) - offset - width:len(text) - offset], kind)
    return fields


def mismatches(expected, seen, prefix=""):
    found = []
    for name, wanted in expected.items():
        if isinstance(wanted, dict):
            found += mismatches(wanted, seen[name], f"{prefix}{name}.")
        elif seen[name] != wanted:
            found.append(f"{prefix}{name} {seen[name]} expected {wanted}")
    return found


@dataclass
class Directory:
    valid: int = 0
    dirty: int = 0
    sharers: int = 0
    owner_valid: int = 0
    owner: int = 0


class CacheSet:
    def __init__(self, ways):
        self.tags = [None] * ways
        self.dirs = [Directory() for _ in range(ways)]
        self.plru = TreePlru(ways)


@dataclass
class Operation:
    issued: int
    kind: int
    req: dict
    entry: int = 0
    way_valid: int = 0
    way: int = 0
    fill_error: int = 0
    snoop: dict = field(default_factory=dict)
    tags: list = field(default_factory=list)
    valid_ways: list = field(default_factory=list)
    plru: TreePlru | None = None
    tag_match: list = field(default_factory=list)
    lookup: dict = field(default_factory=dict)

    @property
    def line_op(self):
        return self.req["src"] == PKG.SrcMaint and self.req["opcode"] in LINE_OPS


@dataclass
class Entry:
    number: int
    line: int
    src: int
    txn: int
    opcode: int
    phase: int
    way_valid: int = 0
    way: int = 0
    successor: int | None = None
    locked_line: int | None = None
    unlock_at: int | None = None
    release_at: int | None = None
    released: bool = False
    free_at: int | None = None
    reenter_at: int | None = None
    reenter_kind: int = 0
    fill_error: int = 0
    snoop: dict = field(default_factory=dict)


class PipeBench(CycleBench):
    def __init__(self, dut, seed, sets, ways, trackers, victims):
        super().__init__(dut, seed, [
            "requests", "hits", "misses", "evictions", "masked_victims", "dirty_victims", "owned_victims",
            "back_invalidates", "victim_hits", "snoops_down", "snoops_forward", "snoops_invalidate", "grants_s",
            "grants_e", "grants_m", "upgrades", "evicts", "evicts_dropping", "fills", "fill_errors", "resumes",
            "resumes_dirty", "reposts", "stale_plru", "chained", "chained_ahead", "released_behind_ahead",
            "tail_released", "wakes", "wake_hits", "wakes_without_way", "line_ops", "line_ops_by_way",
            "line_op_snoops", "line_op_victims", "line_op_invalidates", "line_op_misses", "line_op_chained",
            "line_op_returns", "line_op_wakes", "line_op_releases", "replay_set_alloc", "replay_no_tracker",
            "replay_no_victim", "replay_ways_busy", "replay_unlock", "replay_subbank_full", "replay_victim_drain",
            "replay_behind_maint", "replay_wait_none"])
        self.sets = sets
        self.set_bits = sets.bit_length() - 1
        self.ways = ways
        self.trackers = trackers
        self.victims = victims
        self.cache = {}
        self.lines = []
        for subbank in range(0, 8, 2):
            index = (self.random.randrange(max(1, sets // 8)) * 8 + subbank) % sets
            self.cache[index] = CacheSet(ways)
            tags = self.random.sample(range(1, 1 << 20), ways + 3 + ways // 4)
            self.lines += [line_in_bank(tag << self.set_bits | index, BANK_ID) for tag in tags]
        self.warm = []
        for index in self.cache:
            self.warm += [line for line in self.lines if self.set_of(line) == index][:ways]
        self.masks = [(1 << ways) - 1]
        for _ in range(PORTS - 1):
            allowed = self.random.sample(range(ways), self.random.randint(1, ways // 4 + 1))
            self.masks.append((1 << ways) - 1 if self.random.random() < 0.5 else sum(1 << way for way in allowed))

        # entries above the first few are held by the other pipe, on lines of its own sets
        self.other_lines = {number: line_in_bank(self.random.getrandbits(30) << self.set_bits | 1, BANK_ID)
                            for number in range(OWN_TRACKERS, trackers)}
        self.other_ways = {number: self.random.randrange(ways) for number in self.other_lines}
        self.other_victims = {index: line_in_bank(self.random.getrandbits(30) << self.set_bits | 1, BANK_ID)
                              for index in range(OWN_VICTIMS, victims)}
        self.pipe = deque()
        self.views = {}
        self.entries = {}
        self.victim_entries = {}
        self.credits = [SUBBANK_DEPTH] * 8
        self.credit_due = [[] for _ in range(8)]
        self.replays = []
        self.line_ops = []
        self.maint_queue = deque()
        self.maint_turn = False
        self.age = 0
        self.last_line = None
        self.repeat = False
        self.tag_write_at = {}
        self.left_p3 = {}
        self.last_tag_write = -9
        self.offer = None
        self.request = None
        self.maint_offer = None

    def set_of(self, line):
        return (line >> 2) & (self.sets - 1)

    def tag_of(self, line):
        return line >> (2 + self.set_bits)

    # the bank's side of the pipe

    def warming(self):
        return any(tag is None for cache_set in self.cache.values() for tag in cache_set.tags)

    def new_request(self):
        if self.warming():
            waiting = [line for line in self.warm if self.tag_of(line) not in self.cache[self.set_of(line)].tags]
            line = next((line for line in waiting if all(op.req["line"] != line for op in self.pipe)), None)
            if line is None or any(entry.line == line for entry in self.entries.values()):
                return None
            return self.make_request(0, PKG.OpReadUnique, line)
        line = self.random.choice(self.lines)
        roll = self.random.random()
        acked = [entry.line for entry in self.entries.values() if entry.release_at and not entry.released]
        if self.last_line is not None and (roll < 0.15 or self.repeat):
            line = self.last_line
        elif self.victim_entries and roll < 0.25:
            line = self.random.choice([victim["line"] for victim in self.victim_entries.values()])
        elif acked and roll < 0.35:
            line = self.random.choice(acked)
        self.repeat = line in acked and not self.repeat
        self.last_line = line
        cache_set = self.cache[self.set_of(line)]
        holders = [way_dir for tag, way_dir in zip(cache_set.tags, cache_set.dirs)
                   if tag == self.tag_of(line) and way_dir.valid and way_dir.sharers]
        port = self.random.randrange(PORTS)
        roll = self.random.random()
        if roll < 0.2:
            opcode = PKG.OpEvict
        elif roll < 0.4:
            opcode = PKG.OpUpgrade
        else:
            opcode = PKG.OpReadShared if roll < 0.75 else PKG.OpReadUnique
        if opcode in (PKG.OpEvict, PKG.OpUpgrade) and holders and self.random.random() < 0.7:
            port = self.random.choice([bit for bit in range(PORTS) if holders[0].sharers >> bit & 1])
        return self.make_request(port, opcode, line)

    def make_request(self, port, opcode, line):
        self.age = (self.age + 1) & AGE_MASK
        return {"opcode": opcode, "src": port, "line": line, "offset": self.random.randrange(64),
                "txn": self.random.getrandbits(5), "age": self.age}

    def pick_request(self):
        ready = [item for item in self.replays if item[0] <= self.cycle]
        if ready:
            return min(ready, key=lambda item: item[0])
        if not self.generating:
            return None
        in_flight = len(self.replays) + sum(op.kind == KIND_REQUEST and not op.line_op for op in self.pipe)
        if in_flight >= IN_FLIGHT_LIMIT or self.random.random() < 0.3:
            return None
        request = self.new_request()
        return None if request is None else (self.cycle, request)

    def pick_line_op(self):
        ready = [item for item in self.line_ops if item[0] <= self.cycle]
        if ready:
            return min(ready, key=lambda item: item[0])
        if not self.generating or self.warming() or self.random.random() > 0.08:
            return None
        opcode = self.random.choice(LINE_OPS)
        if self.random.random() < 0.5:
            self.last_line = self.random.choice(self.lines)
            return (self.cycle, {"opcode": opcode, "by_way": 0, "line": self.last_line, "way": 0})
        index = self.random.choice(list(self.cache))
        way = self.random.randrange(self.ways)
        return (self.cycle, {"opcode": opcode, "by_way": 1, "line": index << 2, "way": way})

    def drive(self):
        dut = self.dut
        self.hasten_release()
        view = self.tracker_view()
        self.views[self.cycle] = view
        self.views.pop(self.cycle - 8, None)

        dut.trk_line_i.value = sum(line << (42 * number) for number, line in view["lines"].items())
        dut.trk_tail_i.value = sum(1 << number for number in view["tails"])
        dut.trk_hold_i.value = sum(1 << number for number in view["holds"])
        dut.trk_way_i.value = sum(way << (4 * number) for number, way in view["holds"].items())
        dut.trk_vlock_i.value = sum(1 << number for number in view["locks"])
        dut.trk_vline_i.value = sum(line << (42 * number) for number, line in view["locks"].items())
        dut.trk_release_next_i.value = sum(1 << number for number in view["release_next"])
        dut.trk_release_i.value = sum(1 << number for number in view["releasing"])

        free = [number for number in range(min(self.trackers, OWN_TRACKERS)) if number not in self.entries]
        self.alloc = free[0] if free and self.random.random() < 0.9 else None
        dut.trk_alloc_valid_i.value = int(self.alloc is not None)
        dut.trk_alloc_entry_i.value = self.alloc or 0
        dut.trk_free_count_i.value = len(free)
        self.free_count = len(free)

        dut.data_pipe_vb_valid_i.value = sum(1 << index for index in view["victims"])
        dut.data_pipe_vb_matchable_i.value = sum(
            1 << index for index, (_, matchable) in view["victims"].items() if matchable)
        dut.data_pipe_vb_line_i.value = sum(line << (42 * index) for index, (line, _) in view["victims"].items())
        idle_victims = [index for index in range(min(self.victims, OWN_VICTIMS)) if index not in self.victim_entries]
        self.victim_free = idle_victims[0] if idle_victims and self.random.random() < 0.85 else None
        self.victims_full = not idle_victims
        dut.data_pipe_vb_free_valid_i.value = int(self.victim_free is not None)
        dut.data_pipe_vb_free_idx_i.value = self.victim_free or 0

        self.returned = [bool(due) and due[0] <= self.cycle for due in self.credit_due]
        dut.data_pipe_credit_i.value = sum(1 << subbank for subbank, back in enumerate(self.returned) if back)

        dut.ctrl_bank_port_mask_i.value = sum(mask << (WAY_MASK_BITS * port) for port, mask in enumerate(self.masks))
        dut.ctrl_bank_io_mask_i.value = (1 << (4 * WAY_MASK_BITS)) - 1

        # one op at a time while tag rows still hold unwritten ways, whose X a gate netlist spreads
        quiet = not self.warming() or (not self.pipe and self.cycle - self.last_tag_write > 2)
        self.offer = self.pick_reentry() if quiet else None
        dut.trk_pipe_valid_i.value = int(self.offer is not None)
        if self.offer is not None:
            dut.trk_pipe_op_i.value = PIPE_OP.pack(self.offer_op(self.offer))
        self.request = self.pick_request() if quiet else None
        dut.arb_pipe_valid_i.value = int(self.request is not None)
        if self.request is not None:
            dut.arb_pipe_req_i.value = BANK_REQ.pack(self.request[1])
        self.maint_offer = self.pick_line_op()
        dut.maint_pipe_valid_i.value = int(self.maint_offer is not None)
        if self.maint_offer is not None:
            dut.maint_pipe_op_i.value = MAINT_OP.pack(self.maint_offer[1])
        self.allow = self.random.random() < 0.92
        dut.issue_allow_i.value = int(self.allow)

    def hasten_release(self):
        """Acknowledge a tail early, so that it is released as the second of two same-line requests leaves P2."""
        ahead = next((op for op in self.pipe if op.issued == self.cycle - STAGES), None)
        behind = next((op for op in self.pipe if op.issued == self.cycle - STAGES + 1), None)
        if ahead is None or behind is None or KIND_REQUEST != ahead.kind or KIND_REQUEST != behind.kind:
            return
        if ahead.req["line"] != behind.req["line"]:
            return
        for entry in self.entries.values():
            acked = entry.release_at is not None and entry.release_at > self.cycle + 1
            if acked and entry.line == ahead.req["line"] and entry.successor is None and not entry.released:
                entry.release_at = self.cycle + 1

    def tracker_view(self):
        view = {"lines": dict(self.other_lines), "tails": set(self.other_lines), "holds": dict(self.other_ways),
                "locks": {}, "release_next": set(), "releasing": set(),
                "victims": {index: (line, True) for index, line in self.other_victims.items()}}
        for number, entry in self.entries.items():
            if not entry.released:
                view["lines"][number] = entry.line
                if entry.successor is None:
                    view["tails"].add(number)
                if entry.way_valid:
                    view["holds"][number] = entry.way
                if entry.release_at == self.cycle + 1:
                    view["release_next"].add(number)
                if entry.release_at == self.cycle:
                    view["releasing"].add(number)
            if entry.locked_line is not None:
                view["locks"][number] = entry.locked_line
        for index, victim in self.victim_entries.items():
            view["victims"][index] = (victim["line"], victim["drain_at"] > self.cycle)
        return view

    def pick_reentry(self):
        ready = [entry for entry in self.entries.values()
                 if entry.reenter_at is not None and entry.reenter_at <= self.cycle]
        return min(ready, key=lambda entry: entry.reenter_at) if ready else None

    def offer_op(self, entry):
        req = {"opcode": entry.opcode, "src": entry.src, "line": entry.line, "txn": entry.txn}
        op = {"kind": entry.reenter_kind, "req": req, "entry": entry.number, "way_valid": entry.way_valid,
              "way": entry.way, "fill_error": entry.fill_error}
        if entry.reenter_kind == KIND_RESUME:
            op.update(snoop_data=entry.snoop["data"], snoop_dirty=entry.snoop["dirty"],
                      snoop_targets=entry.snoop["targets"], snoop_keep=entry.snoop["keep"])
        return op

    # issue: re-entries first, then line operations and new requests in turn

    def observe(self):
        dut = self.dut
        trk_take, arb_take = value(dut.pipe_trk_take_o), value(dut.pipe_arb_take_o)
        queue_room = len(self.maint_queue) < MAINT_QUEUE
        assert value(dut.pipe_maint_take_o) == int(self.maint_offer is not None and queue_room), (
            f"cycle {self.cycle}: maintenance take with {len(self.maint_queue)} queued")
        can_issue = self.allow and self.last_tag_write != self.cycle - 1
        head = bool(self.maint_queue)
        expect_trk = can_issue and self.offer is not None
        expect_pop = can_issue and not expect_trk and head and (self.maint_turn or self.request is None)
        expect_arb = can_issue and not expect_trk and self.request is not None and (not head or not self.maint_turn)
        assert (trk_take, arb_take) == (expect_trk, expect_arb), (
            f"cycle {self.cycle}: takes re-entry {trk_take} request {arb_take}, "
            f"expected {int(expect_trk)} {int(expect_arb)} (line operation queued {head}, turn {self.maint_turn})")
        issued = None
        if trk_take:
            issued = self.issue_reentry(self.offer)
        elif arb_take:
            issued = self.issue_request(self.request)
            self.maint_turn = True
        elif expect_pop:
            issued = self.issue_line_op(self.maint_queue.popleft())
            self.maint_turn = False
        if self.maint_offer is not None and queue_room:
            self.maint_queue.append(self.maint_offer[1])
            self.line_ops = [other for other in self.line_ops if other is not self.maint_offer]
        if issued is not None:
            cache_set = self.cache[self.set_of(issued.req["line"])]
            issued.tags = list(cache_set.tags)
            issued.valid_ways = [way_dir.valid for way_dir in cache_set.dirs]
            issued.plru = cache_set.plru.copy()

        requests = sum(op.kind == KIND_REQUEST for op in self.pipe)
        assert value(dut.pipe_op_count_o) == len(self.pipe), f"cycle {self.cycle}: op count"
        assert value(dut.pipe_request_count_o) == requests, f"cycle {self.cycle}: request count"

        at_p3 = self.pipe.popleft() if self.pipe and self.pipe[0].issued == self.cycle - STAGES else None
        expected = self.decide(at_p3) if at_p3 is not None else {}
        self.compare(at_p3, expected)
        if at_p3 is not None:
            self.apply(at_p3, expected)
        at_p2 = next((op for op in self.pipe if op.issued == self.cycle - STAGES + 1), None)
        if at_p2 is not None:
            self.lookup(at_p2, at_p3)
        if issued is not None:
            self.pipe.append(issued)
        self.advance()

    def issue_request(self, item):
        self.replays = [other for other in self.replays if other is not item]
        self.counts["requests"] += 1
        return Operation(self.cycle, KIND_REQUEST, dict(item[1]))

    def issue_line_op(self, maint):
        self.counts["line_ops"] += 1
        self.counts["line_ops_by_way"] += maint["by_way"]
        req = {"opcode": maint["opcode"], "src": PKG.SrcMaint, "line": maint["line"], "txn": 0, "age": 0}
        return Operation(self.cycle, KIND_REQUEST, req, way_valid=maint["by_way"], way=maint["way"])

    def issue_reentry(self, entry):
        entry.reenter_at = None
        op = self.offer_op(entry)
        return Operation(self.cycle, op["kind"], op["req"], entry.number, entry.way_valid, entry.way,
                         entry.fill_error, dict(entry.snoop))

    # P2, from the rows read at issue

    def lookup(self, op, ahead):
        index = self.set_of(op.req["line"])
        if op.kind == KIND_REQUEST and op.req["src"] == PKG.SrcMaint and op.way_valid:
            assert op.tags[op.way] is not None, f"cycle {self.cycle}: line operation on an unwritten way"
            op.req["line"] = line_in_bank(op.tags[op.way] << self.set_bits | index, BANK_ID)
        line = op.req["line"]
        op.tag_match = [known == self.tag_of(line) for known in op.tags]
        before = self.views[self.cycle - 1]
        busy = {way for number, way in before["holds"].items() if self.set_of(before["lines"][number]) == index}
        ahead_ways = set()
        if ahead is not None and self.set_of(ahead.req["line"]) == index:
            ahead_ways |= {way for way, match in enumerate(ahead.tag_match) if match}
            if ahead.way_valid:
                ahead_ways.add(ahead.way)
        left = self.left_p3.get(self.cycle - 1, {})
        if "held" in left and left["held"][0] == index:
            ahead_ways.add(left["held"][1])
        src = op.req["src"]
        mask = self.masks[src] if src < PORTS else (1 << self.ways) - 1
        open_ways = [way for way in range(self.ways) if mask >> way & 1 and way not in busy]
        allowed = [way for way in open_ways if way not in ahead_ways]
        free = [way for way in allowed if not op.valid_ways[way]]
        victim = None
        if allowed:
            victim = free[0] if free else op.plru.walk(allowed)
        view = self.views[self.cycle]
        tails = [number for number in view["tails"] if view["lines"][number] == line]
        matches = [(index, matchable) for index, (victim_line, matchable) in view["victims"].items()
                   if victim_line == line]
        refill = [index for index, matchable in matches if matchable]
        same_line = ahead is not None and ahead.req["line"] == line
        op.lookup = {
            "conflict": any(self.tag_write_at.get(cycle) == index for cycle in range(self.cycle - 3, self.cycle + 1)),
            "victim": victim, "victim_ahead": bool(open_ways), "restricted": mask != (1 << self.ways) - 1,
            "locked": line in view["locks"].values(), "tail": tails[0] if tails else None,
            "tail_release": bool(tails) and tails[0] in view["release_next"], "same_line": same_line,
            "behind_maint": same_line and ahead.req["src"] == PKG.SrcMaint,
            "refill": refill[0] if refill else None, "drain": any(not matchable for _, matchable in matches)}

    # P3: the order of the protocol decision and of line operations

    def decide(self, op):
        found = op.lookup
        tail = None
        if op.kind == KIND_REQUEST:
            ahead = self.left_p3.get(self.cycle - 1, {}).get("alloc")
            now = self.views[self.cycle]
            if found["same_line"] and ahead is not None:
                tail = ahead
                self.counts["chained_ahead"] += 1
                self.counts["released_behind_ahead"] += found["tail_release"]
            elif found["tail"] is not None and found["tail"] in now["tails"]:
                tail = None if found["tail_release"] else found["tail"]
                self.counts["tail_released"] += found["tail_release"]
        if op.line_op:
            return self.decide_line_op(op, tail)
        if op.kind in (KIND_REQUEST, KIND_WAKE):
            return self.decide_request(op, tail)
        if op.kind == KIND_FILL:
            return self.decide_fill(op)
        return self.decide_resume(op)

    def credit_ok(self, op):
        return self.credits[self.set_of(op.req["line"]) & 7] > 0

    def retry(self, op, cause, wait_on):
        if op.kind == KIND_REQUEST:
            return {"replay": (cause, wait_on)}
        trk = {"entry": op.entry, "repost": 1, "repost_kind": op.kind, "repost_wait": wait_on,
               "phase": REPOST_PHASE[op.kind]}
        return {"trk": trk, "retried": (cause, wait_on)}

    def no_victim(self, op):
        return self.retry(op, PKG.ReplayNoVictim, WAIT_VICTIM if self.victims_full else WAIT_NONE)

    def chain(self, op, tail, opcode):
        entry = self.alloc
        trk = {"entry": entry, "alloc": 1, "line": op.req["line"], "opcode": opcode, "phase": PHASE_CHAINED,
               "way_valid": 0, "chain": 1, "prev": tail, "repost": 0}
        return {"trk": trk, "slot_clear": entry}

    def decide_request(self, op, tail):
        req, found = op.req, op.lookup
        line, port, opcode = req["line"], req["src"], req["opcode"]
        fresh = op.kind == KIND_REQUEST
        cache_set = self.cache[self.set_of(line)]
        requester = 1 << port
        hits = [way for way in range(self.ways) if op.tag_match[way] and cache_set.dirs[way].valid]
        hit_way = hits[0] if hits else None
        hit_dir = cache_set.dirs[hit_way] if hits else Directory()
        owns = bool(hits) and hit_dir.owner_valid and hit_dir.owner == port
        if opcode == PKG.OpUpgrade and not (hits and hit_dir.sharers & requester):
            opcode = PKG.OpReadUnique

        if found["conflict"]:
            return self.retry(op, PKG.ReplaySetAlloc, WAIT_NONE)
        if fresh and found["behind_maint"]:
            return self.retry(op, PKG.ReplayBehindMaint, WAIT_NONE)
        rsp = {"dst": port, "msg": {"txn": req["txn"], "status": PKG.StatusOk}}
        if fresh and opcode == PKG.OpEvict:
            rsp["msg"].update(opcode=PKG.RspEvictAck, id=0)
            outcome = {"rsp": rsp, "hit": bool(hits), "dropping": bool(hits and hit_dir.sharers & requester)}
            if hits:
                dropped = replace(hit_dir, sharers=hit_dir.sharers & ~requester,
                                  owner_valid=int(hit_dir.owner_valid and not owns))
                outcome["row"] = (hit_way, dropped, False)
            return outcome
        if found["locked"]:
            return self.retry(op, PKG.ReplayWaysBusy, WAIT_UNLOCK)
        tracker_wait = WAIT_NONE if self.free_count else WAIT_TRACKER
        if fresh and tail is not None:
            if self.alloc is None:
                return self.retry(op, PKG.ReplayNoTracker, tracker_wait)
            return self.chain(op, tail, req["opcode"])
        if fresh and self.alloc is None:
            return self.retry(op, PKG.ReplayNoTracker, tracker_wait)

        entry = self.alloc if fresh else op.entry
        rsp["msg"]["id"] = BANK_ID << 6 | entry
        data = {"set": self.set_of(line), "entry": entry, "line": line}
        trk = {"entry": entry, "alloc": int(fresh), "line": line, "opcode": opcode, "src": port, "txn": req["txn"],
               "chain": 0, "subbank": self.set_of(line) & 7, "repost": 0}
        outcome = {"trk": trk, "hit": bool(hits)}
        if fresh:
            outcome["slot_clear"] = entry
        if hits:
            others = hit_dir.sharers & ~requester
            owner_other = hit_dir.owner_valid and hit_dir.owner != port
            trk.update(way_valid=1, way=hit_way)
            if (opcode == PKG.OpReadShared and owner_other) or (opcode != PKG.OpReadShared and others):
                if opcode == PKG.OpReadShared:
                    snoop = (PKG.SnpDown, 1 << hit_dir.owner)
                else:
                    snoop = (PKG.SnpFwd, 1 << hit_dir.owner) if owner_other else (PKG.SnpInv, others)
                outcome["snp"] = {"entry": entry, "back_invalidate": 0, "opcode": snoop[0], "targets": snoop[1],
                                  "line": line}
                trk["phase"] = PHASE_SNOOP
                outcome["row"] = (hit_way, hit_dir, True)
                return outcome
            if opcode != PKG.OpUpgrade and not self.credit_ok(op):
                return self.retry(op, PKG.ReplaySubbankFull, WAIT_CREDIT)
            trk["phase"] = PHASE_ACK
            owner = Directory(1, hit_dir.dirty, requester, 1, port)
            if opcode == PKG.OpUpgrade:
                rsp["msg"]["opcode"] = PKG.RspGrantMNoData
                outcome["rsp"] = rsp
                outcome["row"] = (hit_way, owner, True)
                return outcome
            grant = PKG.DatGrantS
            if opcode == PKG.OpReadShared and others:
                outcome["row"] = (hit_way, Directory(1, hit_dir.dirty, hit_dir.sharers | requester, 0, 0), True)
            else:
                grant = PKG.DatGrantE if opcode == PKG.OpReadShared else PKG.DatGrantM
                outcome["row"] = (hit_way, owner, True)
            outcome["data"] = self.grant(data, PKG.DaReadGrant, hit_way, port, grant, req["txn"], entry)
            return outcome

        if found["drain"] and found["refill"] is None:
            return self.retry(op, PKG.ReplayVictimDrain, WAIT_VICTIM)
        way = found["victim"]
        if way is None:
            return self.retry(op, PKG.ReplayWaysBusy, WAIT_NONE if found["victim_ahead"] else WAIT_TRACKER)
        victim = cache_set.dirs[way]
        needs_buffer = victim.valid and (victim.dirty or victim.owner_valid)
        if needs_buffer and self.victim_free is None:
            return self.no_victim(op)
        if victim.valid and victim.dirty and not self.credit_ok(op):
            return self.retry(op, PKG.ReplaySubbankFull, WAIT_CREDIT)

        victim_line = line_in_bank(op.tags[way] << self.set_bits | self.set_of(line), BANK_ID) if victim.valid else None
        trk.update(phase=PHASE_FILL, way_valid=1, way=way, mem_read=int(found["refill"] is None),
                   victim_lock=int(bool(victim.valid and victim.sharers)))
        outcome.update(row=(way, Directory(), True), tag_write=way, victim=(way, victim, victim_line),
                       stale=op.plru.nodes != cache_set.plru.nodes)
        if found["refill"] is not None:
            outcome["vb_refill"] = {"victim": found["refill"], "entry": entry}
        if needs_buffer:
            outcome["vb_alloc"] = {"victim": self.victim_free, "line": victim_line, "l2_dirty": victim.dirty,
                                   "read_array": victim.dirty, "back_invalidate": int(victim.sharers != 0),
                                   "drain_only": 0}
        if victim.valid and victim.dirty:
            outcome["data"] = {"opcode": PKG.DaReadVictim, "set": self.set_of(line), "way": way,
                               "entry": self.victim_free, "line": victim_line, "grant_valid": 0}
        if victim.valid and victim.sharers:
            trk["victim_line"] = victim_line
            outcome["snp"] = {"entry": entry, "back_invalidate": 1, "victim_valid": int(needs_buffer),
                              "opcode": PKG.SnpInv, "targets": victim.sharers, "line": victim_line}
            if needs_buffer:
                outcome["snp"]["victim"] = self.victim_free
        return outcome

    def decide_line_op(self, op, tail):
        req = op.req
        line, opcode = req["line"], req["opcode"]
        keep_data = opcode != PKG.OpInvalidate
        cache_set = self.cache[self.set_of(line)]
        if op.kind == KIND_RESUME:
            return self.resume_line_op(op, cache_set.dirs[op.way], keep_data)
        by_way = op.kind == KIND_REQUEST and op.way_valid
        hits = [way for way in range(self.ways) if op.tag_match[way] and cache_set.dirs[way].valid]
        way = op.way if by_way else (hits[0] if hits else 0)
        way_dir = cache_set.dirs[way] if by_way or hits else Directory()
        targets = way_dir.sharers
        if opcode == PKG.OpClean:
            targets = 1 << way_dir.owner if way_dir.owner_valid else 0
        if not way_dir.valid:
            targets = 0

        if op.lookup["conflict"]:
            return self.retry(op, PKG.ReplaySetAlloc, WAIT_NONE)
        if by_way and not way_dir.valid:
            return self.line_op_done(op, way, way_dir, {"empty": True})
        if op.kind == KIND_REQUEST and tail is not None:
            if self.alloc is None:
                return self.retry(op, PKG.ReplayNoTracker, WAIT_TRACKER)
            return self.chain(op, tail, opcode)
        if not way_dir.valid:
            return self.line_op_done(op, way, way_dir, {"empty": True})
        if targets:
            if op.kind == KIND_REQUEST and self.alloc is None:
                return self.retry(op, PKG.ReplayNoTracker, WAIT_TRACKER)
            entry = self.alloc if op.kind == KIND_REQUEST else op.entry
            trk = {"entry": entry, "alloc": int(op.kind == KIND_REQUEST), "line": line, "opcode": opcode,
                   "phase": PHASE_SNOOP, "way_valid": 1, "way": way, "repost": 0}
            outcome = {"trk": trk, "snp": {"entry": entry, "back_invalidate": 0, "targets": targets, "line": line,
                                           "opcode": PKG.SnpDown if opcode == PKG.OpClean else PKG.SnpInv}}
            if op.kind == KIND_REQUEST:
                outcome["slot_clear"] = entry
            return outcome
        if keep_data and way_dir.dirty:
            if self.victim_free is None:
                return self.no_victim(op)
            if not self.credit_ok(op):
                return self.retry(op, PKG.ReplaySubbankFull, WAIT_CREDIT)
            kept = replace(way_dir, dirty=0) if opcode == PKG.OpClean else Directory()
            outcome = {"row": (way, kept, False), "vb_alloc": {
                "victim": self.victim_free, "line": line, "l2_dirty": 1, "read_array": 1, "back_invalidate": 0,
                "drain_only": int(opcode == PKG.OpClean)}, "data": {
                "opcode": PKG.DaReadVictim, "set": self.set_of(line), "way": way, "entry": self.victim_free,
                "grant_valid": 0}}
            return self.line_op_done(op, way, way_dir, outcome)
        outcome = {} if opcode == PKG.OpClean else {"row": (way, Directory(), False)}
        return self.line_op_done(op, way, way_dir, outcome)

    def line_op_done(self, op, way, way_dir, outcome):
        """A woken operation releases the line, and after a clean the next entry of the line keeps its way."""
        outcome["done"] = True
        if op.kind == KIND_WAKE:
            keeps_way = int(bool(way_dir.valid) and op.req["opcode"] == PKG.OpClean)
            outcome["trk"] = {"entry": op.entry, "alloc": 0, "phase": PHASE_DRAIN, "release_line": 1,
                              "way_valid": keeps_way, "repost": 0}
            if keeps_way:
                outcome["trk"]["way"] = way
        return outcome

    def resume_line_op(self, op, old, keep_data):
        snoop = op.snoop
        write_back = keep_data and snoop["dirty"]
        if write_back and not self.credit_ok(op):
            return self.retry(op, PKG.ReplaySubbankFull, WAIT_CREDIT)
        dropped = snoop["targets"] & ~snoop["keep"]
        row = replace(old, sharers=old.sharers & ~dropped, owner_valid=0, dirty=1 if write_back else old.dirty)
        trk = {"entry": op.entry, "phase": PHASE_CHAINED, "repost": 1, "repost_kind": KIND_WAKE,
               "repost_wait": WAIT_NONE}
        outcome = {"trk": trk, "row": (op.way, row, False)}
        if write_back:
            outcome["data"] = {"opcode": PKG.DaWriteSlot, "set": self.set_of(op.req["line"]), "way": op.way,
                               "entry": op.entry}
        return outcome

    def grant(self, data, opcode, way, port, grant, txn, entry, status=None):
        header = {"dst": port, "to_io": 0, "opcode": grant, "txn": txn, "id": BANK_ID << 6 | entry,
                  "status": PKG.StatusOk if status is None else status}
        return {**data, "opcode": opcode, "way": way, "grant_valid": 1, "grant": header}

    def completion(self, op, phase):
        return {"entry": op.entry, "alloc": 0, "line": op.req["line"], "opcode": op.req["opcode"],
                "phase": phase, "way_valid": 1, "way": op.way, "repost": 0}

    def decide_fill(self, op):
        if not self.credit_ok(op):
            return self.retry(op, PKG.ReplaySubbankFull, WAIT_CREDIT)
        req = op.req
        data = {"set": self.set_of(req["line"]), "entry": op.entry, "line": req["line"]}
        outcome = {"trk": self.completion(op, PHASE_ACK)}
        if op.fill_error:
            grant = PKG.DatGrantS if req["opcode"] == PKG.OpReadShared else PKG.DatGrantM
            outcome["data"] = self.grant(data, PKG.DaSlotGrant, op.way, req["src"], grant, req["txn"], op.entry,
                                         PKG.StatusBusError)
            return outcome
        grant = PKG.DatGrantE if req["opcode"] == PKG.OpReadShared else PKG.DatGrantM
        outcome["data"] = self.grant(data, PKG.DaWriteSlot, op.way, req["src"], grant, req["txn"], op.entry)
        outcome["row"] = (op.way, Directory(1, 0, 1 << req["src"], 1, req["src"]), False)
        return outcome

    def decide_resume(self, op):
        req, snoop = op.req, op.snoop
        upgrade = req["opcode"] == PKG.OpUpgrade
        if not upgrade and not self.credit_ok(op):
            return self.retry(op, PKG.ReplaySubbankFull, WAIT_CREDIT)
        old = self.cache[self.set_of(req["line"])].dirs[op.way]
        requester = 1 << req["src"]
        dirty = int(old.dirty or snoop["dirty"])
        outcome = {"trk": self.completion(op, PHASE_ACK)}
        if req["opcode"] == PKG.OpReadShared:
            kept = old.sharers & ~(snoop["targets"] & ~snoop["keep"])
            outcome["row"] = (op.way, Directory(old.valid, dirty, kept | requester, 0, 0), False)
        else:
            outcome["row"] = (op.way, Directory(old.valid, dirty, requester, 1, req["src"]), False)
        if upgrade:
            outcome["rsp"] = {"dst": req["src"], "msg": {"opcode": PKG.RspGrantMNoData, "txn": req["txn"],
                                                         "id": BANK_ID << 6 | op.entry, "status": PKG.StatusOk}}
        else:
            data = {"set": self.set_of(req["line"]), "entry": op.entry, "line": req["line"]}
            opcode = PKG.DaWriteSlot if snoop["dirty"] else PKG.DaReadGrant
            grant = PKG.DatGrantS if req["opcode"] == PKG.OpReadShared else PKG.DatGrantM
            outcome["data"] = self.grant(data, opcode, op.way, req["src"], grant, req["txn"], op.entry)
        return outcome

    # outputs against the model

    def compare(self, op, expected):
        dut = self.dut
        label = "nothing" if op is None else f"kind {op.kind} {op.req}"
        trk = decode(str(dut.pipe_trk_cmd_o.value), TRK_CMD)
        assert trk["valid"] is not None, f"cycle {self.cycle}: tracker update valid is X"
        replay = expected.get("replay")
        line_op_request = op is not None and op.kind == KIND_REQUEST and op.line_op
        flags = {
            "trk": (trk["valid"], "trk" in expected),
            "snp": (value(dut.pipe_snp_valid_o), "snp" in expected),
            "data": (value(dut.pipe_data_cmd_valid_o), "data" in expected),
            "vb_alloc": (value(dut.pipe_data_vb_alloc_valid_o), "vb_alloc" in expected),
            "vb_refill": (value(dut.pipe_data_vb_refill_valid_o), "vb_refill" in expected),
            "rsp": (value(dut.pipe_rsp_valid_o), "rsp" in expected),
            "slot_clear": (value(dut.pipe_data_slot_clear_valid_o), "slot_clear" in expected),
            "replay": (value(dut.pipe_arb_replay_valid_o), replay is not None and not line_op_request),
            "maint_result": (value(dut.pipe_maint_result_valid_o), line_op_request),
            "maint_retry": (value(dut.pipe_maint_retry_o), line_op_request and replay is not None),
            "unmatch": (value(dut.pipe_data_unmatch_valid_o), False),
            "error": (value(dut.pipe_err_valid_o), False),
            "writeback": (value(dut.pipe_writeback_o), False),
            "atomic_clean": (value(dut.pipe_data_atomic_clean_o), False),
            "amo_release": (value(dut.pipe_arb_amo_release_o), False),
        }
        looked_up = (op is not None and not op.line_op and "hit" in expected
                     and (op.kind == KIND_WAKE or not expected.get("trk", {}).get("chain")))
        flags.update({
            "lookup": (value(dut.pipe_lookup_o), looked_up),
            "hit": (value(dut.pipe_hit_o), looked_up and expected["hit"]),
            "miss": (value(dut.pipe_miss_o), looked_up and not expected["hit"]),
            "back_invalidate": (value(dut.pipe_back_invalidate_o), expected.get("snp", {}).get("back_invalidate")),
            "victim_hit": (value(dut.pipe_victim_hit_o), "vb_refill" in expected),
        })
        wrong = [f"{name} {int(seen)} expected {int(wanted)}" for name, (seen, wanted) in flags.items()
                 if bool(seen) != bool(wanted)]
        assert not wrong, f"cycle {self.cycle}: P3 of {label}: {wrong}"

        outputs = {"trk": trk, "snp": (dut.pipe_snp_o, SNOOP_REQUEST), "data": (dut.pipe_data_cmd_o, DARR_CMD),
                   "vb_alloc": (dut.pipe_data_vb_alloc_o, VB_ALLOC),
                   "vb_refill": (dut.pipe_data_vb_refill_o, VB_REFILL), "rsp": (dut.pipe_rsp_o, BANK_RSP)}
        for name, source in outputs.items():
            if name in expected:
                seen = source if isinstance(source, dict) else decode(str(source[0].value), source[1])
                wrong = mismatches(expected[name], seen)
                assert not wrong, f"cycle {self.cycle}: {name} of {label}: {wrong}"
        if "slot_clear" in expected:
            assert value(dut.pipe_data_slot_clear_entry_o) == expected["slot_clear"], f"cycle {self.cycle}: slot clear"
        if line_op_request:
            seen = decode(str(dut.pipe_maint_op_o.value), MAINT_OP)
            wanted = {"opcode": op.req["opcode"], "by_way": op.way_valid, "line": op.req["line"]}
            if op.way_valid:
                wanted["way"] = op.way
            wrong = mismatches(wanted, seen)
            assert not wrong, f"cycle {self.cycle}: line operation result of {label}: {wrong}"
        elif replay is not None:
            seen = decode(str(dut.pipe_arb_replay_o.value), REPLAY)
            wanted = {"cause": replay[0], "wait_on": replay[1], "req": {
                name: op.req[name] for name in ("opcode", "src", "line", "txn", "age")}}
            wrong = mismatches(wanted, seen)
            assert not wrong, f"cycle {self.cycle}: replay of {label}: {wrong}"

    # model state and the bank's view after P3

    def apply(self, op, outcome):
        line = op.req["line"]
        cache_set = self.cache[self.set_of(line)]
        if "row" in outcome:
            way, way_dir, touch = outcome["row"]
            cache_set.dirs[way] = way_dir
            if touch:
                cache_set.plru.touch(way)
        if "tag_write" in outcome:
            cache_set.tags[outcome["tag_write"]] = self.tag_of(line)
            self.tag_write_at[self.cycle] = self.set_of(line)
            self.last_tag_write = self.cycle
        self.tag_write_at.pop(self.cycle - 8, None)
        trk = outcome.get("trk")
        left = self.left_p3.setdefault(self.cycle, {})
        self.left_p3.pop(self.cycle - 8, None)
        if trk is not None and trk.get("way_valid") and not trk["repost"]:
            left["held"] = (self.set_of(line), trk["way"])
        if trk is not None and trk.get("alloc") and not trk.get("release_line"):
            left["alloc"] = trk["entry"]

        if "data" in outcome:
            subbank = self.set_of(line) & 7
            self.credits[subbank] -= 1
            delay = self.random.choice([2, 3, 5, 8, 20, 40])
            start_at = max([self.cycle] + self.credit_due[subbank][-1:])
            self.credit_due[subbank].append(start_at + delay)
        if "vb_alloc" in outcome:
            allocation = outcome["vb_alloc"]
            held = self.random.randint(10, 50)
            drain = self.random.randint(5, 20) if allocation["drain_only"] or self.random.random() < 0.7 else 0
            self.victim_entries[allocation["victim"]] = {
                "line": allocation["line"], "free_at": self.cycle + held, "drain_at": self.cycle + held - drain}
            if allocation["drain_only"]:
                self.victim_entries[allocation["victim"]]["drain_at"] = self.cycle
        if "vb_refill" in outcome:
            refilled = self.victim_entries[outcome["vb_refill"]["victim"]]
            refilled["drain_at"] = min(refilled["drain_at"], self.cycle + 1)
        self.count(op, outcome)

        if "replay" in outcome:
            again = self.cycle + (1 if outcome["replay"][1] == WAIT_NONE else self.random.randint(2, 8))
            if op.line_op:
                maint = {"opcode": op.req["opcode"], "by_way": op.way_valid, "line": line, "way": op.way}
                self.line_ops.append((again + self.random.randint(0, 6), maint))
            else:
                self.replays.append((again, op.req))
            return
        if trk is None:
            return
        if trk.get("alloc"):
            entry = Entry(trk["entry"], line, op.req["src"], op.req.get("txn", 0), trk["opcode"], trk["phase"])
            self.entries[entry.number] = entry
            if trk.get("chain"):
                self.entries[trk["prev"]].successor = entry.number
        else:
            entry = self.entries[op.entry]
        if trk["repost"]:
            entry.reenter_at = self.cycle + self.random.randint(1, 6)
            entry.reenter_kind = trk["repost_kind"]
            return
        entry.phase = trk["phase"]
        if "opcode" in trk:
            entry.opcode = trk["opcode"]
        entry.way_valid = trk["way_valid"]
        entry.way = trk.get("way", entry.way)
        if trk.get("victim_lock"):
            entry.locked_line = trk["victim_line"]
            entry.unlock_at = self.cycle + self.random.randint(3, 30)
        if entry.phase == PHASE_FILL:
            entry.reenter_at = self.cycle + self.random.randint(4, 30)
            entry.reenter_kind = KIND_FILL
            entry.fill_error = int(self.random.random() < 0.06)
        elif entry.phase == PHASE_SNOOP:
            self.snoop_answer(entry, outcome["snp"])
        elif entry.phase == PHASE_ACK:
            entry.release_at = self.cycle + self.random.randint(2, 12)
        elif entry.phase == PHASE_DRAIN:
            self.release(entry)
            entry.free_at = self.cycle + self.random.randint(1, 8)

    def snoop_answer(self, entry, snoop):
        owner_snoop = snoop["opcode"] != PKG.SnpInv
        data = int(owner_snoop and self.random.random() < 0.6)
        keep = snoop["targets"] if snoop["opcode"] == PKG.SnpDown and self.random.random() < 0.5 else 0
        entry.snoop = {"targets": snoop["targets"], "data": data, "dirty": int(data and self.random.random() < 0.6),
                       "keep": keep}
        entry.reenter_at = self.cycle + self.random.randint(3, 20)
        entry.reenter_kind = KIND_RESUME

    def release(self, entry):
        """The line passes to the next entry of its chain, which takes over the way unless its fill failed."""
        entry.released = True
        if entry.successor is None:
            return
        successor = self.entries[entry.successor]
        successor.way_valid = int(entry.way_valid and not entry.fill_error)
        successor.way = entry.way
        successor.reenter_at = self.cycle + self.random.randint(1, 4)
        successor.reenter_kind = KIND_WAKE

    def count(self, op, outcome):
        counts = self.counts
        retried = outcome.get("replay") or outcome.get("retried")
        if retried:
            cause, wait_on = retried
            counts[f"replay_{REPLAY_NAMES[cause]}"] += 1
            counts["replay_unlock"] += wait_on == WAIT_UNLOCK
            counts["replay_wait_none"] += wait_on == WAIT_NONE and cause not in (
                PKG.ReplaySetAlloc, PKG.ReplayBehindMaint)
            counts["reposts"] += "retried" in outcome
            counts["line_op_returns"] += op.line_op and op.kind == KIND_REQUEST
            return
        trk = outcome.get("trk", {})
        if op.line_op:
            counts["line_op_chained"] += bool(trk.get("chain"))
            counts["line_op_snoops"] += "snp" in outcome
            counts["line_op_victims"] += "vb_alloc" in outcome
            counts["line_op_misses"] += bool(outcome.get("empty"))
            counts["line_op_invalidates"] += "row" in outcome and not outcome["row"][1].valid
            counts["line_op_wakes"] += op.kind == KIND_WAKE
            counts["line_op_releases"] += bool(trk.get("release_line"))
            return
        if trk.get("chain"):
            counts["chained"] += 1
            return
        if op.kind == KIND_WAKE:
            counts["wakes"] += 1
            counts["wake_hits"] += outcome["hit"]
            counts["wakes_without_way"] += not op.way_valid
        if op.kind == KIND_FILL:
            counts["fills"] += 1
            counts["fill_errors"] += op.fill_error
        elif op.kind == KIND_RESUME:
            counts["resumes"] += 1
            counts["resumes_dirty"] += op.snoop["dirty"]
        elif op.req["opcode"] == PKG.OpEvict:
            counts["evicts"] += 1
            counts["evicts_dropping"] += outcome["dropping"]
        else:
            counts["hits" if outcome["hit"] else "misses"] += 1
            if "victim" in outcome:
                _, victim, _ = outcome["victim"]
                counts["evictions"] += victim.valid
                counts["masked_victims"] += op.lookup["restricted"]
                counts["dirty_victims"] += victim.valid and victim.dirty
                counts["owned_victims"] += victim.valid and victim.owner_valid
                counts["back_invalidates"] += bool(victim.valid and victim.sharers)
                counts["victim_hits"] += "vb_refill" in outcome
                counts["stale_plru"] += outcome["stale"]
            if "snp" in outcome and not outcome["snp"]["back_invalidate"]:
                kind = {PKG.SnpDown: "down", PKG.SnpFwd: "forward", PKG.SnpInv: "invalidate"}[outcome["snp"]["opcode"]]
                counts[f"snoops_{kind}"] += 1
        if outcome.get("data", {}).get("grant_valid"):
            counts[{PKG.DatGrantS: "grants_s", PKG.DatGrantE: "grants_e", PKG.DatGrantM: "grants_m"}[
                outcome["data"]["grant"]["opcode"]]] += 1
        if outcome.get("rsp", {}).get("msg", {}).get("opcode") == PKG.RspGrantMNoData:
            counts["upgrades"] += 1

    def advance(self):
        for subbank, back in enumerate(self.returned):
            if back:
                self.credit_due[subbank].pop(0)
                self.credits[subbank] += 1
        for index, victim in list(self.victim_entries.items()):
            if victim["free_at"] <= self.cycle:
                del self.victim_entries[index]
        for number, entry in list(self.entries.items()):
            if entry.release_at == self.cycle:
                self.release(entry)
            if entry.unlock_at == self.cycle:
                entry.locked_line = None
            drained = entry.free_at is None or entry.free_at <= self.cycle
            if entry.released and entry.locked_line is None and drained:
                del self.entries[number]

    def idle(self):
        return (not self.entries and not self.pipe and not self.replays and not self.line_ops
                and not self.maint_queue and not any(self.credit_due))

    def busy(self):
        return (f"entries {sorted(self.entries)}, {len(self.replays)} replays, {len(self.line_ops)} line operations "
                f"returned, {len(self.pipe)} ops in the pipe")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def random_lookups(dut):
    """Port requests and line operations, with the fills, snoop resumes, wakes, credits and victim entries that
    answer them.

    Checked against the model at every P3: issue order, tag match, hit or miss, the directory entry written,
    the victim way under the way masks, busy ways and pseudo-LRU, victim-buffer allocation and refill,
    back-invalidation, snoops of hits and of line operations, grants and rsp messages, chaining behind the
    line's tail or the allocation one stage ahead, tracker updates, returned line operations and every replay
    cause with its wait. Not driven, so not checked: atomics, I/O requests, prefetches, WriteBack, refused
    atomics and drain counts.
    """
    sets = parameter("Sets", 512)
    ways = parameter("Ways", 16)
    trackers = parameter("Trackers", 48)
    victims = parameter("Victims", 16)
    check_width(dut.trk_tail_i, trackers, "Trackers")
    check_width(dut.data_pipe_vb_valid_i, victims, "Victims")

    await start(dut, IDLE)
    for _ in range(sets):
        await ReadOnly()
        if value(dut.pipe_init_done_o):
            break
        await FallingEdge(dut.clk_i)
    assert value(dut.pipe_init_done_o), f"state walk not done after {sets} cycles"
    await FallingEdge(dut.clk_i)

    bench = PipeBench(dut, cocotb.RANDOM_SEED, sets, ways, trackers, victims)
    await bench.run(cycles=5000, limit=7000)
    bench.check_counts("pipe", {
        "requests": 500, "hits": 100, "misses": 100, "evictions": 40, "masked_victims": 20, "dirty_victims": 5,
        "owned_victims": 25, "back_invalidates": 30, "victim_hits": 5, "snoops_down": 30, "snoops_forward": 30,
        "snoops_invalidate": 10, "grants_s": 40, "grants_e": 50, "grants_m": 100, "upgrades": 15, "evicts": 50,
        "evicts_dropping": 15, "fills": 100, "fill_errors": 5, "resumes": 70, "resumes_dirty": 20, "reposts": 50,
        "stale_plru": 5, "chained": 25, "chained_ahead": 8, "released_behind_ahead": 1,
        "tail_released": 3, "wakes": 25, "wake_hits": 20,
        "wakes_without_way": 3, "line_ops": 100, "line_ops_by_way": 60, "line_op_snoops": 50, "line_op_victims": 10,
        "line_op_invalidates": 40, "line_op_misses": 30, "line_op_chained": 5, "line_op_returns": 30,
        "line_op_wakes": 60, "line_op_releases": 60, "replay_set_alloc": 50, "replay_no_tracker": 100,
        "replay_no_victim": 10, "replay_ways_busy": 3, "replay_unlock": 2, "replay_subbank_full": 30,
        "replay_victim_drain": 1, "replay_behind_maint": 1, "replay_wait_none": 40})
