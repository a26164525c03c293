import os
from collections import deque
from dataclasses import dataclass, field, replace

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from part_bench import BANK_REQ, CycleBench, check_width, pack_layout_array, parameter, start, value
from tb.bank_pkg import PKG
from tb_bank_arb_unit import REPLAY
from tb_snoop_engine_unit import SNOOP_REQUEST
from tb_tracker_unit import PIPE_OP, TRK_CMD

PORTS = 8
BANK_ID = 0
STAGES = 4
SUBBANK_DEPTH = 4
IN_FLIGHT_LIMIT = 8
AGE_MASK = 0xFFFF
WAY_MASK_BITS = 16

DARR_CMD = PKG.types["darr_cmd_t"]
BANK_RSP = PKG.types["bank_rsp_t"]
VB_ALLOC = PKG.types["vb_alloc_t"]
VB_REFILL = PKG.types["vb_refill_t"]

KIND_REQUEST, KIND_RESUME, KIND_FILL = 0, 2, 3
PHASE_FILL, PHASE_SNOOP, PHASE_ACK = 2, 3, 4
WAIT_NONE, WAIT_TRACKER, WAIT_VICTIM, WAIT_UNLOCK, WAIT_CREDIT = range(5)

ALLOCATING = (PKG.OpReadShared, PKG.OpReadUnique, PKG.OpUpgrade)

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


def line_of(upper):
    low = BANK_ID
    for shift in range(0, 10, 2):
        low ^= (upper >> shift) & 3
    return upper << 2 | low


def decode(text, layout):
    """Fields of a packed struct from its bit string, None where a field holds X."""
    fields = {}
    for name, kind, offset, width in layout.fields:
        chunk = text[len(text) - offset - width:len(text) - offset]
        if not isinstance(kind, int):
            fields[name] = decode(chunk, kind)
        else:
            fields[name] = int(chunk, 2) if set(chunk) <= {"0", "1"} else None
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


class TreePlru:
    """Binary tree over the ways, heap ordered. A node that is set points the victim walk right."""

    def __init__(self, ways):
        self.ways = ways
        self.nodes = [False] * (ways - 1)

    def touch(self, way):
        node, low, span = 0, 0, self.ways
        while span > 1:
            span //= 2
            right = way >= low + span
            self.nodes[node] = not right
            low += span if right else 0
            node = 2 * node + (2 if right else 1)

    def walk(self, allowed):
        node, low, span = 0, 0, self.ways
        while span > 1:
            span //= 2
            left_open = any(low <= way < low + span for way in allowed)
            right_open = any(low + span <= way < low + 2 * span for way in allowed)
            right = right_open if self.nodes[node] else not left_open
            low += span if right else 0
            node = 2 * node + (2 if right else 1)
        return low

    def copy(self):
        twin = TreePlru(self.ways)
        twin.nodes = list(self.nodes)
        return twin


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
    outcome: dict = field(default_factory=dict)


@dataclass
class Entry:
    number: int
    line: int
    src: int
    txn: int
    opcode: int
    phase: int
    way_valid: int
    way: int
    locked_line: int | None = None
    unlock_at: int | None = None
    release_at: int | None = None
    reenter_at: int | None = None
    reenter_kind: int = 0
    fill_error: int = 0
    snoop: dict = field(default_factory=dict)
    released: bool = False


class PipeBench(CycleBench):
    def __init__(self, dut, seed, sets, ways, trackers, victims):
        super().__init__(dut, seed, [
            "requests", "hits", "misses", "evictions", "masked_victims", "dirty_victims", "owned_victims",
            "back_invalidates", "victim_hits", "snoops_down", "snoops_forward", "snoops_invalidate", "grants_s",
            "grants_e", "grants_m", "upgrades", "evicts", "evicts_dropping", "fills", "fill_errors", "resumes",
            "resumes_dirty", "reposts", "stale_plru", "replay_set_alloc", "replay_no_tracker", "replay_no_victim",
            "replay_ways_busy", "replay_unlock", "replay_subbank_full", "replay_victim_drain", "replay_wait_none"])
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
            tags = self.random.sample(range(1, 1 << 20), ways + 3)
            self.lines += [line_of(tag << self.set_bits | index) for tag in tags]
        self.warm = [line for line in self.lines if self.tag_of(line) in
                     [self.tag_of(other) for other in self.lines if self.set_of(other) == self.set_of(line)][:ways]]
        self.masks = [(1 << ways) - 1] + [
            (1 << ways) - 1 if self.random.random() < 0.5 else self.random.randrange(1, 1 << ways)
            for _ in range(PORTS - 1)]
        self.pipe = deque()
        self.ops_by_cycle = {}
        self.views = {}
        self.entries = {}
        self.victim_entries = {}
        self.credits = [SUBBANK_DEPTH] * 8
        self.credit_due = [[] for _ in range(8)]
        self.replays = []
        self.age = 0
        self.tag_write_at = {}
        self.held_at = {}
        self.offer = None
        self.request = None

    def set_of(self, line):
        return (line >> 2) & (self.sets - 1)

    def tag_of(self, line):
        return line >> (2 + self.set_bits)

    # the bank's side of the pipe

    def warming(self):
        return any(tag is None for cache_set in self.cache.values() for tag in cache_set.tags)

    def new_request(self):
        if self.warming():
            waiting = [line for line in self.warm if self.cache[self.set_of(line)].tags.count(self.tag_of(line)) == 0]
            line = next((line for line in waiting if self.line_free(line)), None)
            if line is None:
                return None
            return self.make_request(0, PKG.OpReadUnique, line)
        line = self.random.choice(self.lines)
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
        if opcode in ALLOCATING and not self.line_free(line):
            return None
        return self.make_request(port, opcode, line)

    def make_request(self, port, opcode, line):
        self.age = (self.age + 1) & AGE_MASK
        return {"opcode": opcode, "src": port, "line": line, "offset": self.random.randrange(64),
                "txn": self.random.getrandbits(5), "age": self.age}

    def line_free(self, line):
        """An allocating request goes only to an idle line, so no request here chains."""
        if any(entry.line == line and not entry.released for entry in self.entries.values()):
            return False
        return all(op.req["line"] != line for op in self.pipe)

    def pick_request(self):
        ready = [item for item in self.replays if item[0] <= self.cycle]
        for item in sorted(ready, key=lambda item: item[0]):
            if item[1]["opcode"] not in ALLOCATING or self.line_free(item[1]["line"]):
                return item
        if not self.generating:
            return None
        in_flight = len(self.replays) + sum(op.kind == KIND_REQUEST for op in self.pipe)
        if in_flight >= IN_FLIGHT_LIMIT or self.random.random() < 0.3:
            return None
        request = self.new_request()
        return None if request is None else (self.cycle, request)

    def drive(self):
        dut = self.dut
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

        free = [number for number in range(self.trackers) if number not in self.entries]
        self.alloc = free[0] if free and self.random.random() < 0.9 else None
        dut.trk_alloc_valid_i.value = int(self.alloc is not None)
        dut.trk_alloc_entry_i.value = self.alloc or 0
        dut.trk_free_count_i.value = len(free)
        self.free_count = len(free)

        dut.data_pipe_vb_valid_i.value = sum(1 << index for index in view["victims"])
        dut.data_pipe_vb_matchable_i.value = sum(
            1 << index for index, (_, matchable) in view["victims"].items() if matchable)
        dut.data_pipe_vb_line_i.value = sum(line << (42 * index) for index, (line, _) in view["victims"].items())
        idle_victims = [index for index in range(self.victims) if index not in self.victim_entries]
        self.victim_free = idle_victims[0] if idle_victims and self.random.random() < 0.85 else None
        self.victims_full = not idle_victims
        dut.data_pipe_vb_free_valid_i.value = int(self.victim_free is not None)
        dut.data_pipe_vb_free_idx_i.value = self.victim_free or 0

        self.returned = [bool(due) and due[0] <= self.cycle for due in self.credit_due]
        dut.data_pipe_credit_i.value = sum(1 << subbank for subbank, back in enumerate(self.returned) if back)

        dut.ctrl_bank_port_mask_i.value = sum(mask << (WAY_MASK_BITS * port) for port, mask in enumerate(self.masks))
        dut.ctrl_bank_io_mask_i.value = (1 << (4 * WAY_MASK_BITS)) - 1

        # one op a time while the tag rows still hold unwritten ways, whose X a gate netlist spreads
        quiet = not self.warming() or (not self.pipe and self.cycle - self.tag_write_at.get("last", -9) > 2)
        self.offer = self.pick_reentry() if quiet else None
        dut.trk_pipe_valid_i.value = int(self.offer is not None)
        if self.offer is not None:
            dut.trk_pipe_op_i.value = PIPE_OP.pack(self.offer_op(self.offer))
        self.request = self.pick_request() if quiet else None
        dut.arb_pipe_valid_i.value = int(self.request is not None)
        if self.request is not None:
            dut.arb_pipe_req_i.value = BANK_REQ.pack(self.request[1])
        self.allow = self.random.random() < 0.92
        dut.issue_allow_i.value = int(self.allow)

    def tracker_view(self):
        view = {"lines": {}, "tails": set(), "holds": {}, "locks": {}, "release_next": set(), "releasing": set(),
                "victims": {}}
        for number, entry in self.entries.items():
            if not entry.released:
                view["lines"][number] = entry.line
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

    # cycle results

    def observe(self):
        dut = self.dut
        issued = None
        trk_take, arb_take = value(dut.pipe_trk_take_o), value(dut.pipe_arb_take_o)
        assert not value(dut.pipe_maint_take_o), f"cycle {self.cycle}: maintenance take with none offered"
        assert not (trk_take and self.offer is None), f"cycle {self.cycle}: re-entry taken with none offered"
        assert not (arb_take and self.request is None), f"cycle {self.cycle}: request taken with none offered"
        if trk_take:
            issued = self.issue_reentry(self.offer)
        elif arb_take:
            issued = self.issue_request(self.request)
        stalled = not self.allow or self.tag_write_at.get("last") == self.cycle - 1
        if stalled:
            assert issued is None, f"cycle {self.cycle}: issue while the pipe must hold"
        elif self.offer is not None:
            assert trk_take, f"cycle {self.cycle}: re-entry of entry {self.offer.number} not taken"
        elif self.request is not None:
            assert arb_take, f"cycle {self.cycle}: request not taken with the pipe free"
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

    def issue_reentry(self, entry):
        entry.reenter_at = None
        op = self.offer_op(entry)
        return Operation(self.cycle, op["kind"], op["req"], entry.number, entry.way_valid, entry.way,
                         entry.fill_error, dict(entry.snoop))

    # P2, from the rows read at issue

    def lookup(self, op, ahead):
        line = op.req["line"]
        index = self.set_of(line)
        tag = self.tag_of(line)
        op.tag_match = [known == tag for known in op.tags]
        busy = {way for number, way in self.views[self.cycle - 1]["holds"].items()
                if self.set_of(self.views[self.cycle - 1]["lines"][number]) == index}
        ahead_ways = set()
        if ahead is not None and self.set_of(ahead.req["line"]) == index:
            ahead_ways |= {way for way, match in enumerate(ahead.tag_match) if match}
            if ahead.way_valid:
                ahead_ways.add(ahead.way)
        held = self.held_at.get(self.cycle - 1)
        if held is not None and held[0] == index:
            ahead_ways.add(held[1])
        mask = self.masks[op.req["src"]] if op.req["src"] < PORTS else (1 << self.ways) - 1
        open_ways = [way for way in range(self.ways) if mask >> way & 1 and way not in busy]
        allowed = [way for way in open_ways if way not in ahead_ways]
        free = [way for way in allowed if not op.valid_ways[way]]
        victim = None
        if allowed:
            victim = free[0] if free else op.plru.walk(allowed)
        view = self.views[self.cycle]
        matches = [(index, matchable) for index, (victim_line, matchable) in view["victims"].items()
                   if victim_line == line]
        refill = [index for index, matchable in matches if matchable]
        op.lookup = {
            "conflict": any(self.tag_write_at.get(cycle) == index for cycle in range(self.cycle - 3, self.cycle + 1)),
            "victim": victim, "victim_ahead": bool(open_ways), "restricted": mask != (1 << self.ways) - 1,
            "locked": line in view["locks"].values(),
            "tail": any(view["lines"][number] == line for number in view["tails"]),
            "refill": refill[0] if refill else None, "drain": any(not matchable for _, matchable in matches)}

    # P3: the architecture's decision order for requests, fills and resumes

    def decide(self, op):
        if op.kind == KIND_REQUEST:
            return self.decide_request(op)
        if op.kind == KIND_FILL:
            return self.decide_fill(op)
        return self.decide_resume(op)

    def credit_ok(self, op):
        return self.credits[self.set_of(op.req["line"]) & 7] > 0

    def replay(self, cause, wait_on):
        return {"replay": (cause, wait_on)}

    def decide_request(self, op):
        req, found = op.req, op.lookup
        line, port, opcode = req["line"], req["src"], req["opcode"]
        cache_set = self.cache[self.set_of(line)]
        requester = 1 << port
        hits = [way for way in range(self.ways) if op.tag_match[way] and cache_set.dirs[way].valid]
        hit_way = hits[0] if hits else None
        hit_dir = cache_set.dirs[hit_way] if hits else Directory()
        owns = hits and hit_dir.owner_valid and hit_dir.owner == port
        if opcode == PKG.OpUpgrade and not (hits and hit_dir.sharers & requester):
            opcode = PKG.OpReadUnique

        if found["conflict"]:
            return self.replay(PKG.ReplaySetAlloc, WAIT_NONE)
        rsp = {"dst": port, "msg": {"txn": req["txn"], "status": PKG.StatusOk}}
        if opcode == PKG.OpEvict:
            rsp["msg"].update(opcode=PKG.RspEvictAck, id=0)
            outcome = {"rsp": rsp, "lookup": hits, "dropping": bool(hits and hit_dir.sharers & requester)}
            if hits:
                dropped = replace(hit_dir, sharers=hit_dir.sharers & ~requester,
                                  owner_valid=int(hit_dir.owner_valid and not owns))
                outcome["row"] = (hit_way, dropped, False)
            return outcome
        if found["locked"]:
            return self.replay(PKG.ReplayWaysBusy, WAIT_UNLOCK)
        assert not found["tail"], f"cycle {self.cycle}: request to line {line:#x} met a tail"
        if self.alloc is None:
            return self.replay(PKG.ReplayNoTracker, WAIT_NONE if self.free_count else WAIT_TRACKER)

        entry = self.alloc
        rsp["msg"]["id"] = BANK_ID << 6 | entry
        data = {"set": self.set_of(line), "entry": entry, "line": line}
        trk = {"entry": entry, "alloc": 1, "line": line, "opcode": opcode, "src": port, "txn": req["txn"],
               "chain": 0, "subbank": self.set_of(line) & 7, "repost": 0}
        outcome = {"trk": trk, "slot_clear": entry, "lookup": hits}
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
                return self.replay(PKG.ReplaySubbankFull, WAIT_CREDIT)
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
            return self.replay(PKG.ReplayVictimDrain, WAIT_VICTIM)
        way = found["victim"]
        if way is None:
            return self.replay(PKG.ReplayWaysBusy, WAIT_NONE if found["victim_ahead"] else WAIT_TRACKER)
        victim = cache_set.dirs[way]
        needs_buffer = victim.valid and (victim.dirty or victim.owner_valid)
        if needs_buffer and self.victim_free is None:
            elsewhere = not self.victims_full
            return self.replay(PKG.ReplayNoVictim, WAIT_NONE if elsewhere else WAIT_VICTIM)
        if victim.valid and victim.dirty and not self.credit_ok(op):
            return self.replay(PKG.ReplaySubbankFull, WAIT_CREDIT)

        victim_line = line_of(op.tags[way] << self.set_bits | self.set_of(line)) if victim.valid else None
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

    def grant(self, data, opcode, way, port, grant, txn, entry, status=None):
        header = {"dst": port, "to_io": 0, "opcode": grant, "txn": txn, "id": BANK_ID << 6 | entry,
                  "status": PKG.StatusOk if status is None else status}
        return {**data, "opcode": opcode, "way": way, "grant_valid": 1, "grant": header}

    def repost(self, op, phase, kind):
        return {"trk": {"entry": op.entry, "repost": 1, "repost_kind": kind, "repost_wait": WAIT_CREDIT,
                        "phase": phase}, "reposted": True}

    def completion(self, op, phase):
        return {"entry": op.entry, "alloc": 0, "line": op.req["line"], "opcode": op.req["opcode"],
                "phase": phase, "way_valid": 1, "way": op.way, "repost": 0}

    def decide_fill(self, op):
        if not self.credit_ok(op):
            return self.repost(op, PHASE_FILL, KIND_FILL)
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
            return self.repost(op, PHASE_SNOOP, KIND_RESUME)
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
        request_replay = replay is not None and op.kind == KIND_REQUEST
        flags = {
            "trk": (trk["valid"], "trk" in expected),
            "snp": (value(dut.pipe_snp_valid_o), "snp" in expected),
            "data": (value(dut.pipe_data_cmd_valid_o), "data" in expected),
            "vb_alloc": (value(dut.pipe_data_vb_alloc_valid_o), "vb_alloc" in expected),
            "vb_refill": (value(dut.pipe_data_vb_refill_valid_o), "vb_refill" in expected),
            "rsp": (value(dut.pipe_rsp_valid_o), "rsp" in expected),
            "slot_clear": (value(dut.pipe_data_slot_clear_valid_o), "slot_clear" in expected),
            "replay": (value(dut.pipe_arb_replay_valid_o), request_replay),
            "unmatch": (value(dut.pipe_data_unmatch_valid_o), False),
            "error": (value(dut.pipe_err_valid_o), False),
            "writeback": (value(dut.pipe_writeback_o), False),
            "atomic_clean": (value(dut.pipe_data_atomic_clean_o), False),
            "amo_release": (value(dut.pipe_arb_amo_release_o), False),
            "maint_result": (value(dut.pipe_maint_result_valid_o), False),
        }
        looked_up = op is not None and op.kind == KIND_REQUEST and replay is None
        hit = looked_up and bool(expected.get("lookup"))
        flags.update({
            "lookup": (value(dut.pipe_lookup_o), looked_up),
            "hit": (value(dut.pipe_hit_o), hit),
            "miss": (value(dut.pipe_miss_o), looked_up and not hit),
            "back_invalidate": (value(dut.pipe_back_invalidate_o), bool(expected.get("snp", {}).get("back_invalidate"))),
            "victim_hit": (value(dut.pipe_victim_hit_o), "vb_refill" in expected),
        })
        wrong = [f"{name} {int(seen)} expected {int(wanted)}" for name, (seen, wanted) in flags.items()
                 if bool(seen) != bool(wanted)]
        assert not wrong, f"cycle {self.cycle}: P3 of {label}: {wrong}"

        outputs = {"trk": trk, "snp": (dut.pipe_snp_o, SNOOP_REQUEST), "data": (dut.pipe_data_cmd_o, DARR_CMD),
                   "vb_alloc": (dut.pipe_data_vb_alloc_o, VB_ALLOC), "vb_refill": (dut.pipe_data_vb_refill_o, VB_REFILL),
                   "rsp": (dut.pipe_rsp_o, BANK_RSP)}
        for name, source in outputs.items():
            if name in expected:
                seen = source if isinstance(source, dict) else decode(str(source[0].value), source[1])
                wrong = mismatches(expected[name], seen)
                assert not wrong, f"cycle {self.cycle}: {name} of {label}: {wrong}"
        if "slot_clear" in expected:
            assert value(dut.pipe_data_slot_clear_entry_o) == expected["slot_clear"], f"cycle {self.cycle}: slot clear"
        if request_replay:
            seen = decode(str(dut.pipe_arb_replay_o.value), REPLAY)
            wanted = {"cause": replay[0], "wait_on": replay[1], "req": {
                name: op.req[name] for name in ("opcode", "src", "line", "txn", "age")}}
            wrong = mismatches(wanted, seen)
            assert not wrong, f"cycle {self.cycle}: replay of {label}: {wrong}"

    # model state and the bank's view after P3

    def apply(self, op, outcome):
        line = op.req["line"]
        cache_set = self.cache[self.set_of(line)]
        self.ops_by_cycle[self.cycle] = op
        if "row" in outcome:
            way, way_dir, touch = outcome["row"]
            cache_set.dirs[way] = way_dir
            if touch:
                cache_set.plru.touch(way)
        if "tag_write" in outcome:
            cache_set.tags[outcome["tag_write"]] = self.tag_of(line)
            self.tag_write_at[self.cycle] = self.set_of(line)
            self.tag_write_at["last"] = self.cycle
        trk = outcome.get("trk")
        if trk is not None and trk.get("way_valid") and not trk.get("repost"):
            self.held_at[self.cycle] = (self.set_of(line), trk["way"])
        for old in [cycle for cycle in self.tag_write_at if cycle != "last" and cycle < self.cycle - 8]:
            del self.tag_write_at[old]
        self.held_at.pop(self.cycle - 8, None)

        if "data" in outcome:
            subbank = self.set_of(line) & 7
            self.credits[subbank] -= 1
            delay = self.random.choice([2, 3, 5, 8, 20, 40])
            start_at = max([self.cycle] + self.credit_due[subbank][-1:])
            self.credit_due[subbank].append(start_at + delay)
        self.count(op, outcome)
        if "replay" in outcome:
            if op.kind == KIND_REQUEST:
                cause, wait_on = outcome["replay"]
                self.replays.append((self.cycle + (1 if wait_on == WAIT_NONE else self.random.randint(2, 8)), op.req))
            return
        if outcome.get("reposted"):
            self.entries[op.entry].reenter_at = self.cycle + self.random.randint(1, 6)
            return
        if trk is None:
            return
        if op.kind == KIND_REQUEST:
            entry = Entry(trk["entry"], line, op.req["src"], op.req["txn"], trk["opcode"], trk["phase"], 1, trk["way"])
            self.entries[entry.number] = entry
        else:
            entry = self.entries[op.entry]
            entry.phase = trk["phase"]
        if "vb_alloc" in outcome:
            allocation = outcome["vb_alloc"]
            held = self.random.randint(10, 50)
            self.victim_entries[allocation["victim"]] = {
                "line": allocation["line"], "free_at": self.cycle + held,
                "drain_at": self.cycle + held - (self.random.randint(3, 15) if self.random.random() < 0.4 else 0)}
        if "vb_refill" in outcome:
            refilled = self.victim_entries[outcome["vb_refill"]["victim"]]
            refilled["drain_at"] = min(refilled["drain_at"], self.cycle + 1)
        if trk.get("victim_lock"):
            entry.locked_line = trk["victim_line"]
            entry.unlock_at = self.cycle + self.random.randint(3, 30)
        if entry.phase == PHASE_FILL:
            entry.reenter_at = self.cycle + self.random.randint(4, 30)
            entry.reenter_kind = KIND_FILL
            entry.fill_error = int(self.random.random() < 0.06)
        elif entry.phase == PHASE_SNOOP:
            snoop = outcome["snp"]
            owner_snoop = snoop["opcode"] != PKG.SnpInv
            data = int(owner_snoop and self.random.random() < 0.6)
            entry.snoop = {"targets": snoop["targets"], "data": data, "dirty": int(data and self.random.random() < 0.6),
                           "keep": snoop["targets"] if snoop["opcode"] == PKG.SnpDown and self.random.random() < 0.5
                           else 0}
            entry.reenter_at = self.cycle + self.random.randint(3, 20)
            entry.reenter_kind = KIND_RESUME
        else:
            entry.release_at = self.cycle + self.random.randint(2, 12)

    def count(self, op, outcome):
        counts = self.counts
        if outcome.get("reposted"):
            counts["reposts"] += 1
            return
        if "replay" in outcome:
            cause, wait_on = outcome["replay"]
            name = {PKG.ReplaySetAlloc: "set_alloc", PKG.ReplayNoTracker: "no_tracker", PKG.ReplayNoVictim: "no_victim",
                    PKG.ReplayWaysBusy: "ways_busy", PKG.ReplaySubbankFull: "subbank_full",
                    PKG.ReplayVictimDrain: "victim_drain"}[cause]
            counts[f"replay_{name}"] += 1
            counts["replay_unlock"] += wait_on == WAIT_UNLOCK
            counts["replay_wait_none"] += wait_on == WAIT_NONE and cause != PKG.ReplaySetAlloc
            return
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
            counts["hits" if outcome.get("lookup") else "misses"] += 1
            if "victim" in outcome:
                way, victim, _ = outcome["victim"]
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
        if "data" in outcome and outcome["data"].get("grant_valid"):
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
                entry.released = True
            if entry.unlock_at == self.cycle:
                entry.locked_line = None
            if entry.released and entry.locked_line is None:
                del self.entries[number]

    def idle(self):
        return not self.entries and not self.pipe and not self.replays and not any(self.credit_due)

    def busy(self):
        return f"entries {sorted(self.entries)}, {len(self.replays)} replays, {len(self.pipe)} ops in the pipe"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def random_lookups(dut):
    """Requests from the ports, with the fills, snoop resumes, credits and victim entries that answer them.

    Checked against the model at every P3: tag match, hit or miss, the directory entry written, the
    victim way under the way masks, busy ways and pseudo-LRU, victim-buffer allocation and refill,
    back-invalidation, snoops of hits, grants and rsp messages, tracker updates and every replay cause
    with its wait. Not driven, so not checked: atomics, I/O requests, prefetches, WriteBack, line
    operations, chaining and wakes, and the drain counts of the tracker updates.
    """
    sets = parameter("Sets", 512)
    ways = parameter("Ways", 16)
    trackers = parameter("Trackers", 48)
    victims = parameter("Victims", 16)
    check_width(dut.trk_tail_i, trackers, "Trackers")
    check_width(dut.data_pipe_vb_valid_i, victims, "Victims")
    cycles = int(os.environ.get("ALQ_PIPE_CYCLES", 2500))

    await start(dut, IDLE)
    for _ in range(sets):
        await ReadOnly()
        if value(dut.pipe_init_done_o):
            break
        await FallingEdge(dut.clk_i)
    assert value(dut.pipe_init_done_o), f"state walk not done after {sets} cycles"
    await FallingEdge(dut.clk_i)

    bench = PipeBench(dut, cocotb.RANDOM_SEED, sets, ways, trackers, victims)
    await bench.run(cycles=cycles, limit=cycles + 1000)
    least = {"requests": 200, "hits": 40, "misses": 40, "evictions": 10, "masked_victims": 5, "dirty_victims": 3,
             "owned_victims": 5, "back_invalidates": 5, "victim_hits": 2, "snoops_down": 5, "snoops_forward": 3,
             "snoops_invalidate": 3, "grants_s": 5, "grants_e": 10, "grants_m": 10, "upgrades": 5, "evicts": 20,
             "evicts_dropping": 5, "fills": 40, "fill_errors": 1, "resumes": 10, "resumes_dirty": 2, "reposts": 1,
             "stale_plru": 1, "replay_set_alloc": 5, "replay_no_tracker": 5, "replay_no_victim": 1,
             "replay_ways_busy": 3, "replay_unlock": 1, "replay_subbank_full": 1, "replay_wait_none": 1}
    scale = min(1.0, cycles / 2500)
    bench.check_counts("pipe", {name: max(1, int(least_count * scale)) for name, least_count in least.items()})
