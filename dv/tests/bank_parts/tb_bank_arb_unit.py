from collections import deque
from dataclasses import dataclass

import cocotb

from part_bench import (
    AGE_BITS,
    BANK_REQ,
    CycleBench,
    bits,
    check_width,
    pack_layout_array,
    parameter,
    reset_in_traffic,
    start,
    value,
)
from tb.bank_pkg import Layout

AGE_MASK = (1 << AGE_BITS) - 1
REPLAY_SLOTS = 8
OPERAND_SLOTS = 8
FIFO_DEPTH = 2
PIPE_STAGES = 3
EVENT_WINDOW = 4
WAITS = 5
WAIT_NONE = 0

OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE, OP_WRITE_BACK, OP_EVICT, OP_ATOMIC = range(6)
OP_IO_READ, OP_IO_WRITE, OP_PREFETCH = 8, 9, 10

AMO_VALUE = Layout("amo_value_t", [("operand", 64), ("compare", 64)])
REPLAY = Layout("replay_t", [("req", BANK_REQ), ("cause", 3), ("wait_on", 3)])
COMPARED = ["opcode", "src", "line", "offset", "txn", "amo_op", "amo_size64", "mask_index", "io_full", "age"]

IDLE = {
    "init_done_i": 0, "ing_bank_req_valid_i": 0, "ing_bank_req_i": 0, "ing_bank_amo_i": 0,
    "pipe_arb_replay_valid_i": 0, "pipe_arb_replay_i": 0, "wait_events_i": 0, "wait_recent_i": 0,
    "pipe_request_count_i": 0, "pipe_arb_take_i": 0, "pipe_arb_amo_slot_i": 0, "pipe_arb_amo_release_i": 0,
}


@dataclass
class Request:
    number: int
    fields: dict
    operand: int = 0
    compare: int = 0
    slot: int | None = None

    @property
    def atomic(self):
        return self.fields["opcode"] == OP_ATOMIC


@dataclass
class ReplaySlot:
    request: Request
    wait_on: int
    inserted: int


def older(first, second):
    """Ages are compared modulo 2^16. Equal ages leave the choice to the index."""
    return ((second - first) & AGE_MASK) < (1 << (AGE_BITS - 1))


class ArbiterModel:
    def __init__(self, ports):
        self.ports = ports
        self.sources = ports + 2
        self.fifos = [deque() for _ in range(self.sources)]
        self.slots = [None] * REPLAY_SLOTS
        self.allowed = None
        self.after = -1
        self.operands_held = 0
        self.event_cycles = [[] for _ in range(WAITS)]

    def eligible(self, slot, cycle):
        if slot.wait_on == WAIT_NONE:
            return True
        # the window of already seen events ends at the replay cycle, and events reach a slot a cycle late
        first = slot.inserted - EVENT_WINDOW - 1
        return any(first <= event <= cycle - 2 for event in self.event_cycles[slot.wait_on])

    def pops(self, heads, init_done):
        popped = [False] * self.sources
        for source, head in enumerate(heads):
            if not init_done or head is None or len(self.fifos[source]) >= FIFO_DEPTH:
                continue
            if source < self.ports and head.atomic and self.allowed != source:
                continue
            popped[source] = True
        return popped

    def choice(self, pipe_count, cycle):
        room = sum(slot is not None for slot in self.slots) + pipe_count < REPLAY_SLOTS
        candidates = []
        if room:
            candidates += [(source, fifo[0]) for source, fifo in enumerate(self.fifos) if fifo]
        candidates += [(self.sources + index, slot.request) for index, slot in enumerate(self.slots)
                       if slot is not None and self.eligible(slot, cycle)]
        oldest = None
        for index, request in candidates:
            if oldest is None or not older(oldest, request.fields["age"]):
                oldest = request.fields["age"]
        ties = [(index, request) for index, request in candidates if request.fields["age"] == oldest]
        # the lower index wins a tie, and which replay slot a replay takes is not specified
        if ties and ties[0][0] < self.sources:
            ties = ties[:1]
        return ties, room

    def advance(self, heads, popped, winner, taken, replay, cycle, released):
        if taken and winner is not None:
            index = winner[0]
            if index < self.sources:
                self.fifos[index].popleft()
            else:
                self.slots[index - self.sources] = None
        for source, head in enumerate(heads):
            if popped[source]:
                self.fifos[source].append(head)
        if replay is not None:
            free = self.slots.index(None)
            self.slots[free] = ReplaySlot(replay[0], replay[1], cycle)

        # operand slots and the atomic turn
        took = [port for port in range(self.ports) if popped[port] and heads[port].atomic]
        self.operands_held += len(took) - released
        if took:
            self.after = took[0]
        waiting = [port for port in range(self.ports)
                   if heads[port] is not None and heads[port].atomic and not popped[port]]
        if self.operands_held >= OPERAND_SLOTS:
            self.allowed = None
        elif waiting:
            above = [port for port in waiting if port > self.after]
            self.allowed = (above or waiting)[0]


class ArbiterBench(CycleBench):
    def __init__(self, dut, ports, seed, init_cycles=12):
        super().__init__(dut, seed, [
            "pops", "back_to_back", "issued", "from_replay", "replay_over_intake", "age_ties", "age_wraps",
            "no_room", "replays", "waited_replays", "atomics", "atomic_waits", "operands_full", "init_hold",
            "completed", "first_cycle_pops"])
        self.ports = ports
        self.sources = ports + 2
        self.model = ArbiterModel(ports)
        self.numbers = 0
        self.age = AGE_MASK - 300
        self.ingress = [deque() for _ in range(self.sources)]
        self.heads = [None] * self.sources
        self.pipe = deque()
        self.slot_owner = {}
        self.outstanding = {}
        self.events = deque([0] * (EVENT_WINDOW + 1), maxlen=EVENT_WINDOW + 1)
        self.popped_before = [False] * self.sources
        self.init_cycles = init_cycles
        self.first_number = None
        self.allowed_before = None

    def new_request(self, source):
        self.numbers += 1
        if source < self.ports:
            opcode = self.random.choice(
                [OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE, OP_WRITE_BACK, OP_EVICT] + [OP_ATOMIC] * 3)
        elif source == self.ports:
            opcode = self.random.choice([OP_IO_READ, OP_IO_WRITE])
        else:
            opcode = OP_PREFETCH
        # ages stamped close together and across the wrap, with ties
        age = (self.age - self.random.choice([0, 0, 1, 2, 5, 9])) & AGE_MASK
        fields = {
            "opcode": opcode, "src": source, "line": self.random.getrandbits(42),
            "offset": self.random.getrandbits(6), "txn": self.random.getrandbits(5),
            "amo_op": self.random.getrandbits(4) if opcode == OP_ATOMIC else 0,
            "amo_size64": self.random.getrandbits(1), "mask_index": self.random.getrandbits(3),
            "io_full": self.random.getrandbits(1) if opcode == OP_IO_WRITE else 0, "age": age,
        }
        request = Request(self.numbers, fields, self.random.getrandbits(64), self.random.getrandbits(64))
        self.outstanding[request.number] = request
        return request

    def drive(self):
        dut = self.dut
        init_done = self.cycle >= self.init_cycles
        self.allowed_before = self.model.allowed
        self.age = (self.age + 1) & AGE_MASK

        # ingress heads, each source busy in spells
        for source in range(self.sources):
            busy = ((self.cycle // 40) + source) % 3 != 0
            if self.generating and busy and len(self.ingress[source]) < 3 and self.random.random() < 0.6:
                self.ingress[source].append(self.new_request(source))

        # one head offered in the first cycle after a reset
        if self.after_reset and self.cycle == 0:
            source = self.random.randrange(self.sources)
            if not self.ingress[source]:
                self.ingress[source].append(self.new_request(source))
            self.first_number = self.ingress[source][0].number

        for source in range(self.sources):
            self.heads[source] = self.ingress[source][0] if self.ingress[source] else None
        dut.ing_bank_req_valid_i.value = sum(1 << source for source, head in enumerate(self.heads) if head)
        dut.ing_bank_req_i.value = pack_layout_array(
            BANK_REQ, [head.fields if head else {} for head in self.heads])
        operands = []
        for port in range(self.ports):
            head = self.heads[port]
            if head is not None and head.atomic:
                operands.append({"operand": head.operand, "compare": head.compare})
            else:
                operands.append({"operand": self.random.getrandbits(64), "compare": self.random.getrandbits(64)})
        dut.ing_bank_amo_i.value = pack_layout_array(AMO_VALUE, operands)
        dut.init_done_i.value = int(init_done)

        # the pipe: a request reaches P3 three cycles after its issue
        pipe_count = len(self.pipe)
        at_p3 = self.pipe[0][1] if self.pipe and self.pipe[0][0] == self.cycle else None
        self.replay = None
        self.released = 0
        if at_p3 is not None:
            self.pipe.popleft()
            if self.random.random() < 0.3:
                wait_on = self.random.choice([WAIT_NONE, WAIT_NONE, 1, 2, 3, 4])
                self.replay = (at_p3, wait_on)
            elif at_p3.atomic:
                self.released = 1
        dut.pipe_arb_replay_valid_i.value = int(self.replay is not None)
        dut.pipe_arb_replay_i.value = REPLAY.pack({
            "req": dict(at_p3.fields, amo_slot=at_p3.slot or 0), "cause": self.random.getrandbits(3),
            "wait_on": self.replay[1]} if self.replay else {})
        self.at_p3 = at_p3
        dut.pipe_arb_amo_slot_i.value = at_p3.slot if at_p3 is not None and at_p3.atomic else 0
        dut.pipe_arb_amo_release_i.value = self.released
        dut.pipe_request_count_i.value = pipe_count

        # wait events, with the recent window as the bank forms it
        event = sum(1 << wait for wait in range(1, WAITS) if self.random.random() < 0.04)
        if not self.generating and self.cycle % 8 == 0:
            event = (1 << WAITS) - 2
        for wait in range(WAITS):
            if event >> wait & 1:
                self.model.event_cycles[wait].append(self.cycle)
        self.events.append(event)
        recent = 0
        for past in self.events:
            recent |= past
        dut.wait_events_i.value = event
        dut.wait_recent_i.value = recent

        # predictions for this cycle
        self.popped = self.model.pops(self.heads, init_done)
        self.choices, room = self.model.choice(pipe_count, self.cycle)
        self.winner = None
        self.taken = bool(self.choices) and self.random.random() < 0.8
        dut.pipe_arb_take_i.value = int(self.taken)
        if not room and any(self.model.fifos):
            self.counts["no_room"] += 1
        if not init_done and any(self.heads):
            self.counts["init_hold"] += 1

    def observe(self):
        self.check()
        self.account()

    def check(self):
        dut = self.dut
        popped = bits(value(dut.bank_ing_req_pop_o), self.sources)
        assert popped == [int(flag) for flag in self.popped], (
            f"cycle {self.cycle}: pops {popped}, model {[int(flag) for flag in self.popped]}")
        valid = value(dut.arb_pipe_valid_o)
        assert valid == int(bool(self.choices)), f"cycle {self.cycle}: offer {valid}, model {self.choices}"
        if self.choices:
            offered = BANK_REQ.unpack(value(dut.arb_pipe_req_o))
            matches = [(index, request) for index, request in self.choices
                       if all(getattr(offered, name) == request.fields[name] for name in COMPARED)]
            assert matches, (
                f"cycle {self.cycle}: offered {offered}, model {[request.fields for _, request in self.choices]}")
            self.winner = matches[0]
            index, request = self.winner
            if request.atomic and self.taken:
                self.issue_atomic(request, offered.amo_slot)
        if self.at_p3 is not None and self.at_p3.atomic:
            operands = AMO_VALUE.unpack(value(dut.arb_pipe_amo_o))
            assert (operands.operand, operands.compare) == (self.at_p3.operand, self.at_p3.compare), (
                f"cycle {self.cycle}: operand slot {self.at_p3.slot} holds other operands")

    def issue_atomic(self, request, slot):
        if request.slot is None:
            owner = self.slot_owner.get(slot)
            assert owner is None, f"cycle {self.cycle}: operand slot {slot} given to request {request.number}, " \
                f"still held by request {owner}"
            request.slot = slot
            self.slot_owner[slot] = request.number
        else:
            assert slot == request.slot, f"cycle {self.cycle}: replayed atomic changed slot {request.slot} to {slot}"

    def account(self):
        counts = self.counts
        for source in range(self.sources):
            if self.popped[source]:
                counts["pops"] += 1
                if self.popped_before[source]:
                    counts["back_to_back"] += 1
                self.ingress[source].popleft()
                if self.heads[source].atomic:
                    counts["atomics"] += 1
                if self.after_reset and self.cycle == 0:
                    counts["first_cycle_pops"] += 1
            elif self.heads[source] is not None and self.heads[source].atomic and source < self.ports:
                counts["atomic_waits"] += 1
        self.popped_before = self.popped
        if self.model.operands_held >= OPERAND_SLOTS:
            counts["operands_full"] += 1

        if self.winner is not None:
            index, request = self.winner
            ages = [slot.request.fields["age"] for slot in self.model.slots if slot] + \
                [fifo[0].fields["age"] for fifo in self.model.fifos if fifo]
            if ages.count(request.fields["age"]) > 1:
                counts["age_ties"] += 1
            if any(age > AGE_MASK - 64 for age in ages) and any(age < 64 for age in ages):
                counts["age_wraps"] += 1
            if self.taken:
                counts["issued"] += 1
                if index >= self.sources:
                    counts["from_replay"] += 1
                    if any(self.model.fifos):
                        counts["replay_over_intake"] += 1
                self.pipe.append((self.cycle + PIPE_STAGES, request))

        if self.replay is not None:
            counts["replays"] += 1
            counts["waited_replays"] += self.replay[1] != WAIT_NONE
        elif self.at_p3 is not None:
            counts["completed"] += 1
            del self.outstanding[self.at_p3.number]
            if self.at_p3.number == self.first_number:
                self.handled_first()
            if self.at_p3.atomic:
                del self.slot_owner[self.at_p3.slot]

        self.model.advance(self.heads, self.popped, self.winner, self.taken,
                           self.replay, self.cycle, self.released)

    def idle(self):
        return not self.outstanding

    def hazards(self):
        found = set()
        if sum(slot is not None for slot in self.model.slots) > 1:
            found.add("replay_held")
        if self.model.operands_held > 1:
            found.add("operands_held")
        if self.allowed_before is not None and self.model.allowed is not None:
            found.add("atomic_port_chosen")
        return found

    def open_work(self):
        held = sum(len(fifo) for fifo in self.model.fifos) + sum(slot is not None for slot in self.model.slots)
        return held + self.model.operands_held

    def busy(self):
        return f"{len(self.outstanding)} requests not completed"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def random_issue(dut):
    ports = parameter("Ports", 8)
    check_width(dut.ing_bank_req_valid_i, ports + 2, "Ports")
    await start(dut, IDLE)
    bench = ArbiterBench(dut, ports, cocotb.RANDOM_SEED)
    await bench.run(cycles=800, limit=4000)

    bench.check_counts("arbiter", {
        "pops": 300, "back_to_back": 50, "from_replay": 50, "replay_over_intake": 20, "age_ties": 10,
        "age_wraps": 10, "no_room": 10, "waited_replays": 20, "atomics": 50, "atomic_waits": 50,
        "operands_full": 1, "init_hold": 5})


@cocotb.test(timeout_time=100, timeout_unit="us")
async def reset_in_traffic_issue(dut):
    ports = parameter("Ports", 8)
    check_width(dut.ing_bank_req_valid_i, ports + 2, "Ports")
    reset_state = {"bank_ing_req_pop_o": 0, "arb_pipe_valid_o": 0}
    await start(dut, IDLE)

    # the first bench waits for the initialisation, and some after a reset do
    choices = iter([12, 0, 6, 0, 0, 4, 0])
    bench = await reset_in_traffic(
        dut, IDLE, reset_state, lambda seed: ArbiterBench(dut, ports, seed, next(choices)), cocotb.RANDOM_SEED,
        hazards=["replay_held", "operands_held", "atomic_port_chosen"], resets=6, cycles=(20, 100), final=150,
        limit=2000)
    bench.check_counts("arbiter", {"pops": 150, "from_replay": 20, "atomics": 20, "init_hold": 3,
                                    "first_cycle_pops": 3})
