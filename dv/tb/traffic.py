import random

from .l1_model import Atomic, Fence, Load, LoadReserved, Store, StoreConditional
from .protocol import LINE_BYTES, AmoOp


class ValueSource:
    """Unique store values, so that every read names the write it saw."""

    def __init__(self, port: int):
        self.port = port
        self.count = 0

    def next(self) -> int:
        self.count += 1
        return ((self.port + 1) << 56) | (self.count << 8) | 0x5A


def shared_traffic(port, base, lines, operations, read_fraction=0.8, seed=0, idle=0.0):
    rng = random.Random(seed * 977 + port)
    values = ValueSource(port)
    for _ in range(operations):
        if idle and rng.random() < idle:
            yield None
            continue
        addr = base + rng.randrange(lines) * LINE_BYTES + rng.randrange(8) * 8
        if rng.random() < read_fraction:
            yield Load(addr)
        else:
            yield Store(addr, values.next())


def warm(base, lines, port, ports):
    for index in range(port, lines, ports):
        yield Load(base + index * LINE_BYTES)
    yield Fence()


# synchronisation programs, counters checked by the caller


class LockLog:
    """Acquisitions of one lock: when each was asked for, ordered, taken and released."""

    def __init__(self, kind):
        self.kind = kind
        self.entries = []

    def add(self, port, asked, ordered, acquired, released):
        self.entries.append((port, asked, ordered, acquired, released))

    def shares(self):
        counts = {}
        for port, *_ in self.entries:
            counts[port] = counts.get(port, 0) + 1
        return counts

    def longest_wait(self):
        waits = {}
        for port, asked, _, acquired, _ in self.entries:
            waits[port] = max(waits.get(port, 0), acquired - asked)
        return waits

    def handovers(self):
        """Per port, the most acquisitions by other ports between its place being decided and its own."""
        taken = sorted(acquired for _, _, _, acquired, _ in self.entries)
        most = {}
        for port, _, ordered, acquired, _ in self.entries:
            others = sum(1 for cycle in taken if ordered < cycle < acquired)
            most[port] = max(most.get(port, 0), others)
        return most

    def overtaken(self):
        """Per port, the most acquisitions by other ports between asking for the lock and taking it."""
        taken = sorted(acquired for _, _, _, acquired, _ in self.entries)
        most = {}
        for port, asked, _, acquired, _ in self.entries:
            others = sum(1 for cycle in taken if asked < cycle < acquired)
            most[port] = max(most.get(port, 0), others)
        return most

    def overlaps(self):
        held = sorted((acquired, released, port) for port, _, _, acquired, released in self.entries)
        return [(first, second) for first, second in zip(held, held[1:]) if second[0] <= first[1]]


def critical_section(counter_addr):
    value = yield Load(counter_addr, wait=True)
    yield Store(counter_addr, value.result + 1, wait=True)
    yield Fence()


def lr_sc_counter(counter_addr, increments):
    done = 0
    while done < increments:
        reserved = yield LoadReserved(counter_addr)
        stored = yield StoreConditional(counter_addr, reserved.result + 1)
        if stored.result:
            done += 1
    yield Fence()


def fetch_add_counter(counter_addr, increments):
    for _ in range(increments):
        yield Atomic(counter_addr, AmoOp.ADD, 1)
    yield Fence()


def test_and_set_lock(lock_addr, counter_addr, increments, seed=0, backoff_limit=64, port=0, log=None):
    rng = random.Random(seed)
    for _ in range(increments):
        backoff = 1
        asked = None
        while True:
            taken = yield Atomic(lock_addr, AmoOp.SWAP, 1)
            asked = taken.submit_cycle if asked is None else asked
            if taken.result == 0:
                break
            for _ in range(rng.randrange(backoff)):
                yield None
            backoff = min(backoff * 2, backoff_limit)
        yield from critical_section(counter_addr)
        released = yield Store(lock_addr, 0, wait=True)
        if log is not None:
            log.add(port, asked, taken.done_cycle, taken.done_cycle, released.done_cycle)


def test_and_test_and_set_lock(lock_addr, counter_addr, increments, port=0, log=None):
    for _ in range(increments):
        asked = None
        while True:
            seen = yield Load(lock_addr, wait=True)
            asked = seen.submit_cycle if asked is None else asked
            if seen.result != 0:
                continue
            taken = yield Atomic(lock_addr, AmoOp.SWAP, 1)
            if taken.result == 0:
                break
        yield from critical_section(counter_addr)
        released = yield Store(lock_addr, 0, wait=True)
        if log is not None:
            log.add(port, asked, taken.done_cycle, taken.done_cycle, released.done_cycle)


def lr_sc_lock(lock_addr, counter_addr, increments, port=0, log=None):
    for _ in range(increments):
        asked = None
        while True:
            reserved = yield LoadReserved(lock_addr)
            asked = reserved.submit_cycle if asked is None else asked
            if reserved.result != 0:
                continue
            stored = yield StoreConditional(lock_addr, 1)
            if stored.result:
                break
        yield from critical_section(counter_addr)
        released = yield Store(lock_addr, 0, wait=True)
        if log is not None:
            log.add(port, asked, stored.done_cycle, stored.done_cycle, released.done_cycle)


def ticket_lock(next_addr, serving_addr, counter_addr, increments, port=0, log=None):
    for _ in range(increments):
        ticket = yield Atomic(next_addr, AmoOp.ADD, 1)
        while True:
            serving = yield Load(serving_addr, wait=True)
            if serving.result == ticket.result:
                break
        yield from critical_section(counter_addr)
        released = yield Store(serving_addr, ticket.result + 1, wait=True)
        if log is not None:
            log.add(port, ticket.submit_cycle, ticket.done_cycle, serving.done_cycle, released.done_cycle)


def array_lock(next_addr, slots_addr, slots, counter_addr, increments, port=0, log=None):
    # one flag per line, slot 0 starts free (the caller stores 1 there first)
    for _ in range(increments):
        ticket = yield Atomic(next_addr, AmoOp.ADD, 1)
        mine = slots_addr + (ticket.result % slots) * LINE_BYTES
        while True:
            flag = yield Load(mine, wait=True)
            if flag.result:
                break
        yield Store(mine, 0, wait=True)
        yield from critical_section(counter_addr)
        following = slots_addr + ((ticket.result + 1) % slots) * LINE_BYTES
        released = yield Store(following, 1, wait=True)
        if log is not None:
            log.add(port, ticket.submit_cycle, ticket.done_cycle, flag.done_cycle, released.done_cycle)


def sense_reversing_barrier(count_addr, sense_addr, participants, rounds, work_addr, port, log=None):
    local_sense = 0
    for round_index in range(rounds):
        arrived_at = yield Store(work_addr + port * 8, round_index + 1, wait=True)
        yield Fence()
        local_sense ^= 1
        arrived = yield Atomic(count_addr, AmoOp.ADD, 1)
        if arrived.result == participants - 1:
            yield Store(count_addr, 0, wait=True)
            yield Fence()
            sense = yield Store(sense_addr, local_sense, wait=True)
        else:
            while True:
                sense = yield Load(sense_addr, wait=True)
                if sense.result == local_sense:
                    break
        if log is not None:
            log.append((port, round_index, arrived_at.submit_cycle, sense.done_cycle))
        for other in range(participants):
            seen = yield Load(work_addr + other * 8, wait=True)
            if seen.result < round_index + 1:
                raise AssertionError(f"barrier round {round_index}: port {other} not arrived")
