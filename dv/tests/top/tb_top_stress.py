import logging
import random
from collections import Counter, defaultdict
from dataclasses import dataclass, field

import cocotb

from tb.axi_memory import MemoryConfig
from tb.io_master import DATA_BYTES, INCR, PAGE_BYTES, beat_lanes, lane_mask
from tb.l1_model import Atomic, Fence, L1Config, Load, LoadReserved, Store, StoreConditional
from tb.protocol import LINE_BYTES, NUM_BANKS, NUM_PORTS, AmoOp, ReqOp, Status, addr_of, bank_of, line_of
from tb.reference import CheckFailure
from tb.top_env import CLOCK_PS, TopEnv
from tb.traffic import ValueSource
from tb_top_errors import (
    CNT_ECC_CORRECTED,
    CNT_MEM_READ_ERR,
    CNT_MEM_WRITE_ERR,
    KIND_ECC_UNCORRECTED,
    KIND_MEM_READ,
    KIND_MEM_WRITE,
    KIND_WAY_MASK,
    inject,
)
from top_common import finish
from use_case5_common import (
    ALL_WAYS,
    BY_ADDRESS,
    BY_SET_WAY,
    CLEAN,
    CLEAN_INVALIDATE,
    FLUSH,
    INVALIDATE,
    IO_MASK,
    IRQ_MAINT_DONE,
    IRQ_STATUS,
    KIND_MAINT,
    MAINT_CMD,
    MAINT_SET_WAY,
    NAMES,
    PORT_MASK,
    WAYS,
    WHOLE_CACHE,
    Maintenance,
    check_flushed,
    figure,
    line_at,
    probe_misses,
    set_of,
)

CNT_PROTOCOL_ERR = 0x00B0
PF_CTRL = 0x0200
PF_ISSUED = 0x0210
KIND_PROTOCOL = 4
IO_CLASSES = 4


# address ranges, each with its own sets so that an invalidate can never lose a written value


class Layout:
    def __init__(self):
        # hot lines in two sets of every bank, and 20 lines in one set of banks 0 and 2, more than its ways
        self.hot = [line_at(bank, 300 + index, 0x40 + tag) for bank in range(NUM_BANKS) for index in range(2) for tag in range(3)]
        self.crowd = [line_at(bank, 302, 0x50 + tag) for bank in (0, 2) for tag in range(20)]
        # atomics only where the I/O slave never goes, because the model places an atomic from the data the L1s see
        self.atomic = [line_at(bank, 310 + index, 0x60) for bank in range(NUM_BANKS) for index in range(2)]
        # read by the ports and the I/O slave, never written, so that they may be invalidated
        self.quiet_sets = [(bank, 400 + index) for bank in range(NUM_BANKS) for index in range(2)]
        self.quiet = [line_at(bank, set_index, 0x70 + tag) for bank, set_index in self.quiet_sets for tag in range(3)]
        # loaded by the ports alone, for memory read errors, and more than a set holds, so that they are read again
        self.faulty = [line_at(bank, 320, 0x80 + tag) for bank in (1, 3) for tag in range(20)]
        # 1,024 lines in sets 0 to 255 of every bank, for streams and multi-line bursts
        self.cold_base = 0x100 << 12
        self.cold = list(range(self.cold_base, self.cold_base + 1024))
        self.shared = self.hot + self.crowd
        self.written = self.shared + self.atomic + self.cold
        self.every = self.written + self.quiet + self.faulty
        self.written_sets = sorted({(bank_of(line), set_of(line)) for line in self.shared + self.atomic})

    def pick(self, env, rng, lines):
        # often a line that an L1 holds modified, so that the I/O slave and the operations meet its owner
        if rng.random() < 0.4:
            modified = [line for line in lines if any(l1.state_of(line) == "M" for l1 in env.l1s)]
            if modified:
                return rng.choice(modified)
        return rng.choice(lines)


@dataclass
class Mix:
    seed: int
    operations: int
    weights: dict
    memory: MemoryConfig
    l1: L1Config
    dma_bursts: int
    dma_window: int
    dma_writes: float
    dma_partial: float
    maintenance_gap: tuple
    flush_at: tuple
    mask_gap: tuple
    read_errors: int = 4
    write_errors: int = 2
    ecc_injections: int = 4
    unsupported_atomics: int = 4
    credit_pause: float = 0.0
    limit: int = 400_000
    victim_meetings: int = 0


@dataclass
class Tally:
    issued: Counter = field(default_factory=Counter)
    ops: list = field(default_factory=list)

    def add(self, kind, op):
        self.issued[kind] += 1
        self.ops.append((kind, op))
        return op

    def completed(self):
        done = Counter()
        for kind, op in self.ops:
            if op.done:
                done[kind] += 1
        return done


# port programs


def atomic_op(rng, line, values, unsupported=False):
    base = addr_of(line) + 8 * rng.randrange(4)
    size64 = rng.random() < 0.5
    amo_op = rng.choice(list(AmoOp))
    if unsupported:
        # a misaligned word, or an operation code above 9
        if rng.random() < 0.5:
            return Atomic(base + (4 if size64 else 2), amo_op, 1, size64=size64)
        return Atomic(base, rng.randrange(10, 16), 1, size64=size64)
    addr = base if size64 else base + 4 * rng.randrange(2)
    bits = 64 if size64 else 32
    operand = rng.choice((rng.randrange(1, 16), rng.getrandbits(bits), values.next() & ((1 << bits) - 1)))
    compare = rng.getrandbits(bits) if rng.random() < 0.5 else 0
    return Atomic(addr, amo_op, operand, compare, size64=size64, wait=rng.random() < 0.5)


def core_program(port, layout, mix, tally, unsupported_at):
    rng = random.Random(mix.seed * 1009 + port)
    values = ValueSource(port)
    kinds = list(mix.weights)
    weights = [mix.weights[kind] for kind in kinds]
    stride = rng.choice((1, 1, 2, 3))
    cursor = rng.randrange(len(layout.cold))
    for count in range(mix.operations):
        if count in unsupported_at:
            yield tally.add("atomic_unsupported", atomic_op(rng, rng.choice(layout.atomic), values, unsupported=True))
            continue
        kind = rng.choices(kinds, weights)[0]
        word = 8 * rng.randrange(8)
        if kind == "idle":
            yield None
        elif kind == "hot":
            addr = addr_of(rng.choice(layout.hot if rng.random() < 0.7 else layout.crowd)) + word
            choice = rng.random()
            if choice < 0.5:
                yield tally.add("load", Load(addr))
            elif choice < 0.85:
                yield tally.add("store", Store(addr, values.next()))
            else:
                reserved = yield tally.add("load_reserved", LoadReserved(addr))
                yield tally.add("store_conditional", StoreConditional(addr, reserved.result + 1))
        elif kind == "atomic":
            line = rng.choice(layout.atomic)
            choice = rng.random()
            if choice < 0.6:
                yield tally.add("atomic", atomic_op(rng, line, values))
            elif choice < 0.8:
                yield tally.add("load", Load(addr_of(line) + word))
            else:
                yield tally.add("store", Store(addr_of(line) + word, values.next()))
        elif kind == "cold":
            # a stride stream that the prefetcher can follow, restarted now and then
            if rng.random() < 0.02:
                cursor = rng.randrange(len(layout.cold))
                stride = rng.choice((1, 2, 3))
            cursor = (cursor + stride) % len(layout.cold)
            addr = addr_of(layout.cold[cursor]) + word
            yield tally.add("load", Load(addr)) if rng.random() < 0.75 else tally.add("store", Store(addr, values.next()))
        elif kind == "quiet":
            yield tally.add("load", Load(addr_of(rng.choice(layout.quiet)) + word))
        elif kind == "faulty":
            yield tally.add("load", Load(addr_of(rng.choice(layout.faulty)) + word))
    yield Fence()


# the I/O slave


def partial_burst(rng, line):
    """A narrow or unaligned burst inside one line, with its strobes."""
    size = rng.randint(0, 4)
    width = 1 << size
    start = addr_of(line) + rng.randrange(LINE_BYTES)
    aligned = start & ~(width - 1)
    room = (addr_of(line) + LINE_BYTES - aligned) // width
    length = rng.randint(1, min(room, 8))
    lanes = beat_lanes(start, length, size, INCR)
    strobes = [rng.getrandbits(DATA_BYTES) & lane_mask(low, high) for _, low, high in lanes]
    return start, length, size, strobes


class DmaTraffic:
    def __init__(self, env, layout, mix, rng):
        self.env = env
        self.dma = env.dma
        self.layout = layout
        self.mix = mix
        self.rng = rng
        self.kinds = Counter()
        self.items = []
        self.modified_meetings = 0
        self.intervals = []

    def held_modified(self, lines):
        return sum(1 for line in lines if any(l1.state_of(line) == "M" for l1 in self.env.l1s))

    async def run(self, stop):
        rng = self.rng
        layout = self.layout
        dma = self.dma
        for _ in range(self.mix.dma_bursts):
            if stop[0]:
                break
            while dma.outstanding() >= self.mix.dma_window:
                await self.env.cycles(4)
            if rng.random() < 0.3:
                await self.env.cycles(rng.randrange(1, 60))
            ident = rng.randrange(8)
            io_class = rng.randrange(IO_CLASSES)
            cold = rng.random() < 0.4
            if rng.random() < self.mix.dma_writes:
                if rng.random() < self.mix.dma_partial:
                    line = rng.choice(layout.cold) if cold else layout.pick(self.env, rng, layout.shared)
                    addr, length, size, strobes = partial_burst(rng, line)
                    kind = "io_write_partial"
                    lines = [line]
                    self.modified_meetings += self.held_modified(lines)
                    item = dma.start_write(addr, length, ident, size=size, strobes=strobes, io_class=io_class)
                else:
                    count = rng.randint(1, 8) if cold else 1
                    first = rng.randrange(len(layout.cold) - count) if cold else 0
                    lines = layout.cold[first:first + count] if cold else [layout.pick(self.env, rng, layout.shared)]
                    kind = "io_write_full"
                    self.modified_meetings += self.held_modified(lines)
                    payload = rng.getrandbits(8 * LINE_BYTES * len(lines)).to_bytes(LINE_BYTES * len(lines), "little")
                    items = dma.write_line_data(addr_of(lines[0]), payload, ident, io_class=io_class)
                    item = items[-1]
                    self.items += items[:-1]
            else:
                choice = rng.random()
                if choice < 0.4:
                    line = rng.choice(layout.cold if cold else layout.shared + layout.quiet)
                    addr, length, size, _ = partial_burst(rng, line)
                    kind = "io_read_partial"
                    lines = [line]
                    item = dma.start_read(addr, length, ident, size=size, io_class=io_class)
                else:
                    count = rng.randint(1, 8) if cold else 1
                    first = rng.randrange(len(layout.cold) - count) if cold else 0
                    lines = layout.cold[first:first + count] if cold else [rng.choice(layout.shared + layout.quiet)]
                    # bursts stop at 4 KiB boundaries
                    while line_of(addr_of(lines[0]) // PAGE_BYTES * PAGE_BYTES + PAGE_BYTES) <= lines[-1]:
                        lines = lines[:-1]
                    kind = "io_read_full"
                    item = dma.start_read(addr_of(lines[0]), len(lines) * LINE_BYTES // DATA_BYTES, ident, io_class=io_class)
            self.kinds[kind] += 1
            self.items.append(item)
            self.intervals.append((kind, lines, item))
        await self.dma.wait_all(self.items, self.mix.limit)

    def completed(self):
        done = Counter()
        for kind, _, item in self.intervals:
            if item.done:
                done[kind] += 1
        return done


# maintenance, way masks and injected errors over APB


@dataclass
class Operation:
    operation: int
    target: int
    line: int = None
    bank: int = None
    set_index: int = None
    way: int = 0
    start: int = 0
    end: int = None


class Control:
    def __init__(self, env, layout, mix, rng):
        self.env = env
        self.layout = layout
        self.mix = mix
        self.rng = rng
        self.maint = Maintenance(env)
        self.operations = []
        self.refused = 0
        self.masks = {("port", port): ALL_WAYS for port in range(NUM_PORTS)}
        self.masks.update({("io", io_class): ALL_WAYS for io_class in range(IO_CLASSES)})
        self.rewrites = 0
        self.zero_masks = 0
        self.read_errors = []
        self.write_errors = []
        self.ecc_injections = 0

    def choose(self, operation, target):
        # invalidates only where nothing is ever written, since they discard dirty data
        rng = self.rng
        layout = self.layout
        if target == BY_ADDRESS:
            allowed = layout.quiet + layout.faulty if operation == INVALIDATE else layout.written
            # often the line of a request in flight, so that the two meet
            busy = sorted({line for _, _, line in self.env.reference.outstanding.values()} & set(allowed))
            if busy and rng.random() < 0.5:
                return Operation(operation, target, line=rng.choice(busy))
            if operation == INVALIDATE:
                return Operation(operation, target, line=rng.choice(allowed))
            lines = layout.cold if rng.random() < 0.2 else layout.shared + layout.atomic
            return Operation(operation, target, line=layout.pick(self.env, rng, lines))
        bank, set_index = rng.choice(layout.quiet_sets if operation == INVALIDATE else layout.written_sets)
        return Operation(operation, target, bank=bank, set_index=set_index, way=rng.randrange(WAYS))

    async def start(self, operation):
        env = self.env
        if operation.target == BY_ADDRESS:
            await self.maint.aim(BY_ADDRESS, operation.line)
        elif operation.target == BY_SET_WAY:
            await env.write_register(MAINT_SET_WAY, operation.way | operation.set_index << 8 | operation.bank << 24)
        operation.start = await self.maint.start(operation.operation, operation.target, aim=False)
        self.operations.append(operation)

    async def refuse(self):
        # an invalidate written while a flush is busy is refused, so the dirty lines it names are kept
        env = self.env
        await env.write_register(MAINT_CMD, INVALIDATE | BY_ADDRESS << 4)
        command = await env.read_register(MAINT_CMD)
        if command != FLUSH:
            raise CheckFailure(f"MAINT_CMD reads {command:#x} after a command written during a flush")
        self.refused += 1

    async def maintenance(self, stop):
        # every kind and target once in a random order, then random ones, and the whole-cache operations at set times
        rng = self.rng
        shapes = [(operation, target) for operation in (CLEAN, INVALIDATE, CLEAN_INVALIDATE) for target in (BY_ADDRESS, BY_SET_WAY)]
        rng.shuffle(shapes)
        whole = list(self.mix.flush_at)
        begin = self.env.cycle
        while not stop[0]:
            await self.env.cycles(rng.randrange(*self.mix.maintenance_gap))
            if stop[0]:
                break
            if whole and self.env.cycle - begin >= whole[0]:
                whole.pop(0)
                operation = Operation(CLEAN_INVALIDATE if not self.refused else CLEAN, WHOLE_CACHE)
            else:
                shape = shapes.pop() if shapes else (rng.choice((CLEAN, INVALIDATE, CLEAN_INVALIDATE)), rng.choice((BY_ADDRESS, BY_SET_WAY)))
                operation = self.choose(*shape)
            await self.start(operation)
            if operation.target == WHOLE_CACHE and operation.operation == CLEAN_INVALIDATE and self.refused < 2:
                await self.refuse()
            await self.maint.wait(limit=self.mix.limit)
            operation.end = self.env.cycle

    async def rewrite_masks(self, stop):
        env = self.env
        rng = self.rng
        while not stop[0]:
            await env.cycles(rng.randrange(*self.mix.mask_gap))
            key = rng.choice(list(self.masks))
            offset = PORT_MASK + 4 * key[1] if key[0] == "port" else IO_MASK + 4 * key[1]
            if rng.random() < 0.1:
                await env.write_register(offset, 0)
                self.zero_masks += 1
            else:
                mask = rng.choice((ALL_WAYS, rng.getrandbits(WAYS) or 1, 0xF << 4 * rng.randrange(4), 1 << rng.randrange(WAYS)))
                await env.write_register(offset, mask)
                self.masks[key] = mask
                self.rewrites += 1
            seen = await env.read_register(offset)
            if seen != self.masks[key]:
                raise CheckFailure(f"way mask at {offset:#x} reads {seen:#x}, expected {self.masks[key]:#x}")

    async def inject_errors(self, stop):
        env = self.env
        rng = self.rng
        mix = self.mix
        plan = ["read"] * mix.read_errors + ["write"] * mix.write_errors + ["ecc"] * mix.ecc_injections
        rng.shuffle(plan)
        for kind in plan:
            await env.cycles(rng.randrange(200, 1_500))
            if stop[0]:
                break
            # one injection a line at a time, so that the ones left over can be counted
            if kind == "read":
                line = rng.choice([line for line in self.layout.faulty if line not in self.read_errors])
                env.axi[bank_of(line) >> 1].inject_read_error(line)
                self.read_errors.append(line)
            elif kind == "write":
                line = rng.choice([line for line in self.layout.crowd if line not in self.write_errors])
                env.axi[bank_of(line) >> 1].inject_write_error(line)
                self.write_errors.append(line)
            else:
                await env.write_register(inject(rng.randrange(NUM_BANKS)), 1 | rng.randrange(8) << 4)
                self.ecc_injections += 1

    def consumed(self):
        # an injection left in the memory model's table met no access
        reads = sum(1 for line in set(self.read_errors) if line not in self.env.axi[bank_of(line) >> 1].read_errors)
        writes = sum(1 for line in set(self.write_errors) if line not in self.env.axi[bank_of(line) >> 1].write_errors)
        for model in self.env.axi:
            model.read_errors.clear()
            model.write_errors.clear()
        return reads, writes


# meetings of a maintenance operation with requests to its line or set


class Requests:
    def __init__(self, env):
        self.cycles = defaultdict(list)
        forward = env.packed.on_req

        def sent(port, message, cycle):
            forward(port, message, cycle)
            self.cycles[message.line].append(cycle)

        env.packed.on_req = sent

    def during(self, line, start, end):
        return sum(1 for cycle in self.cycles.get(line, ()) if start <= cycle <= end)


def meetings(operations, requests, dma, layout):
    found = Counter()
    by_set = defaultdict(list)
    for line in layout.every:
        by_set[(bank_of(line), set_of(line))].append(line)
    for operation in operations:
        if operation.end is None:
            continue
        if operation.target == BY_ADDRESS:
            lines = [operation.line]
        elif operation.target == BY_SET_WAY:
            lines = by_set[(operation.bank, operation.set_index)]
        else:
            found["whole cache"] += sum(len([cycle for cycle in cycles if operation.start <= cycle <= operation.end])
                                        for cycles in requests.cycles.values())
            continue
        key = "by address" if operation.target == BY_ADDRESS else "by set and way"
        found[key] += sum(requests.during(line, operation.start, operation.end) for line in lines)
        for _, burst_lines, item in dma.intervals:
            if set(burst_lines) & set(lines) and item.submit_cycle <= operation.end and item.done_cycle >= operation.start:
                found[key] += 1
                found[f"{key} from the I/O slave"] += 1
    return found


class VictimWrites:
    """Requests sent for a line while a memory write of that line is between its AW and its B."""

    def __init__(self, env, control):
        self.env = env
        self.control = control
        self.meetings = Counter()
        self.waiting = set()
        self.refetched = 0
        forward = env.packed.on_req

        def sent(port, message, cycle):
            forward(port, message, cycle)
            opcode = ReqOp(message.opcode)
            if opcode in (ReqOp.WRITE_BACK, ReqOp.EVICT):
                return
            line = message.line
            if any(line in model.writes_open for model in env.axi):
                operation = self.control.operations[-1] if self.control.operations else None
                during = operation is not None and operation.end is None
                self.meetings[(opcode.name, "during an operation" if during else "under traffic")] += 1
                self.waiting.add(line)

        env.packed.on_req = sent

    def access(self, kind, line, cycle):
        # a line met while its write was open and then read from memory did not refill from its victim entry
        if line in self.waiting:
            if kind == "read":
                self.refetched += 1
            self.waiting.discard(line)


# the case


async def stress(dut, mix):
    env = TopEnv(dut, mix.l1, mix.memory, seed=mix.seed)
    env.enable_dma()
    env.watch_memory()
    await env.start()
    await env.wait_started()
    env.dma.backpressure(0.2)
    logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
    rng = random.Random(mix.seed)
    layout = Layout()
    tally = Tally()
    requests = Requests(env)
    control = Control(env, layout, mix, rng)
    dma = DmaTraffic(env, layout, mix, random.Random(mix.seed + 1))
    victims = VictimWrites(env, control)
    env.watch_memory(victims.access)
    if mix.credit_pause:
        pause = random.Random(mix.seed + 2)

        def hold_senders(cycle):
            for port in env.ports:
                for channel in ("req", "srsp"):
                    if pause.random() < mix.credit_pause:
                        port.paused.add(channel)
                    else:
                        port.paused.discard(channel)

        env.cycle_hooks.append(hold_senders)
    await env.write_register(PF_CTRL, 1)

    # unsupported atomics at fixed places of a few ports
    unsupported = defaultdict(set)
    for index in range(mix.unsupported_atomics):
        unsupported[index % NUM_PORTS].add(rng.randrange(mix.operations))
    for port in range(NUM_PORTS):
        env.l1s[port].run(core_program(port, layout, mix, tally, unsupported[port]))
    stop = [False]
    tasks = [
        cocotb.start_soon(control.maintenance(stop)),
        cocotb.start_soon(control.rewrite_masks(stop)),
        cocotb.start_soon(control.inject_errors(stop)),
        cocotb.start_soon(dma.run(stop)),
    ]
    start = env.cycle
    if not await env.wait_for(lambda: all(l1.program is None for l1 in env.l1s), mix.limit):
        dut._log.error(env.pending_summary())
        raise CheckFailure(f"port programs not finished after {mix.limit} cycles")
    traffic_cycles = env.cycle - start
    stop[0] = True
    for task in tasks:
        await task
    await env.wait_idle()
    env.check()

    # quiet: masks back to all ways, prefetcher off, leftover error injections dropped
    for (source, index), mask in control.masks.items():
        if mask != ALL_WAYS:
            await env.write_register((PORT_MASK if source == "port" else IO_MASK) + 4 * index, ALL_WAYS)
    await env.write_register(PF_CTRL, 0)
    await env.wait_idle()
    read_errors, write_errors = control.consumed()

    # final flush, then memory equals the model and no line is valid anywhere
    await control.maint.run(CLEAN_INVALIDATE, WHOLE_CACHE, limit=mix.limit)
    await env.wait_idle()
    check_flushed(env, layout.every)
    await probe_misses(env, layout.every)

    # error reports against the injections
    counted = {name: await env.read_register(offset) for name, offset in (
        ("read", CNT_MEM_READ_ERR), ("write", CNT_MEM_WRITE_ERR), ("protocol", CNT_PROTOCOL_ERR), ("corrected", CNT_ECC_CORRECTED))}
    pending = await env.read_register(IRQ_STATUS)
    issued_unsupported = tally.issued["atomic_unsupported"]
    assert counted["read"] == read_errors, f"{read_errors} failed line reads counted as {counted['read']}"
    assert counted["write"] == write_errors, f"{write_errors} failed line writes counted as {counted['write']}"
    assert counted["protocol"] == issued_unsupported, f"{issued_unsupported} unsupported atomics counted as {counted['protocol']}"
    for kind, occurred in ((KIND_MEM_READ, read_errors), (KIND_MEM_WRITE, write_errors), (KIND_PROTOCOL, issued_unsupported),
                           (KIND_WAY_MASK, control.zero_masks), (KIND_MAINT, control.refused)):
        assert bool(pending >> kind & 1) == bool(occurred), f"IRQ_STATUS {pending:#x}: kind {kind} after {occurred} errors"
    assert not pending & IRQ_MAINT_DONE, f"IRQ_STATUS {pending:#x} still has maintenance done after it was cleared"
    assert not pending >> KIND_ECC_UNCORRECTED & 1, f"IRQ_STATUS {pending:#x} reports an uncorrectable error"
    unsupported_answers = sum(1 for kind, op in tally.ops if kind == "atomic_unsupported" and op.status == Status.UNSUPPORTED)
    assert unsupported_answers == issued_unsupported, f"{unsupported_answers} of {issued_unsupported} unsupported atomics refused"
    pf_issued = await env.read_register(PF_ISSUED)

    # the mix occurred
    completed = tally.completed()
    for kind in ("load", "store", "load_reserved", "store_conditional", "atomic", "atomic_unsupported"):
        assert tally.issued[kind] > 0, f"no {kind} issued"
        assert completed[kind] == tally.issued[kind], f"{kind}: {completed[kind]} of {tally.issued[kind]} completed"
    successes = sum(1 for kind, op in tally.ops if kind == "store_conditional" and op.result)
    assert 0 < successes < tally.issued["store_conditional"], f"{successes} of {tally.issued['store_conditional']} SCs succeeded"
    io_done = dma.completed()
    for kind in ("io_write_full", "io_write_partial", "io_read_full", "io_read_partial"):
        assert dma.kinds[kind] > 0 and io_done[kind] == dma.kinds[kind], f"{kind}: {io_done[kind]} of {dma.kinds[kind]}"
    assert dma.modified_meetings > 0, "no I/O write to a line held modified in an L1"
    shapes = Counter((NAMES[operation.operation], operation.target) for operation in control.operations if operation.end is not None)
    for operation in (CLEAN, INVALIDATE, CLEAN_INVALIDATE):
        for target in (BY_ADDRESS, BY_SET_WAY):
            assert shapes[(NAMES[operation], target)], f"no {NAMES[operation]} with target {target} completed"
    assert any(operation.target == WHOLE_CACHE for operation in control.operations), "no whole-cache operation under traffic"
    met = meetings(control.operations, requests, dma, layout)
    assert met["by address"] > 0 and met["by set and way"] > 0 and met["whole cache"] > 0, f"meetings {dict(met)}"
    assert control.rewrites > 0 and control.zero_masks > 0 and control.refused > 0
    assert read_errors > 0 and write_errors > 0, f"{read_errors} read and {write_errors} write errors met an access"
    assert pf_issued > 0, "the prefetcher issued nothing"
    met_victims = sum(victims.meetings.values())
    if mix.victim_meetings:
        assert met_victims >= mix.victim_meetings, f"{met_victims} requests met a line with its write open"
        for opcode in (ReqOp.READ_SHARED.name, ReqOp.READ_UNIQUE.name):
            for when in ("under traffic", "during an operation"):
                assert victims.meetings[(opcode, when)], f"no {opcode} met a line with its write open {when}"

    figure(dut, f"stress seed {mix.seed} = {traffic_cycles} cycles of traffic, {env.reference.checks} checked reads, "
           f"ops {dict(tally.issued)}, {successes} SC successes, I/O {dict(dma.kinds)}, "
           f"{dma.modified_meetings} I/O writes to modified lines, maintenance {dict(shapes)}, meetings {dict(met)}, "
           f"{control.rewrites} mask rewrites, {control.zero_masks} refused masks, {control.refused} refused commands, "
           f"errors {read_errors} read, {write_errors} write, {control.ecc_injections} ECC injections "
           f"({counted['corrected']} corrected), {pf_issued} prefetches, {met_victims} requests to lines with a "
           f"write open {dict(victims.meetings)}, {victims.refetched} of those lines read again from memory")
    await finish(env)


# cases

CYCLE_LIMIT = 600_000

MIXES = {
    "stress_mixed": Mix(
        seed=301,
        operations=4_000,
        weights={"hot": 30, "atomic": 8, "cold": 35, "quiet": 8, "faulty": 4, "idle": 15},
        memory=MemoryConfig(read_latency=40, read_jitter=160, write_latency=10, write_jitter=80, ar_ready=0.8, aw_ready=0.8, w_ready=0.8),
        l1=L1Config(sets=4, ways=2, credit_delay=4, evict_rate=0.005),
        dma_bursts=1_000,
        dma_window=8,
        dma_writes=0.5,
        dma_partial=0.5,
        maintenance_gap=(50, 600),
        flush_at=(4_000, 30_000),
        mask_gap=(150, 600),
    ),
    "stress_hot_lines": Mix(
        seed=302,
        operations=2_200,
        weights={"hot": 50, "atomic": 15, "cold": 15, "quiet": 6, "faulty": 4, "idle": 10},
        memory=MemoryConfig(read_latency=20, read_jitter=300, write_latency=5, write_jitter=200, ar_ready=0.5, aw_ready=0.5, w_ready=0.6),
        l1=L1Config(sets=2, ways=2, misses=4, writebacks=2, rsp_credits=2, dat_credits=3, snp_credits=1, credit_delay=12, evict_rate=0.01),
        dma_bursts=600,
        dma_window=12,
        dma_writes=0.7,
        dma_partial=0.7,
        maintenance_gap=(20, 300),
        flush_at=(2_000, 20_000),
        mask_gap=(80, 300),
        credit_pause=0.1,
    ),
    "stress_streams": Mix(
        seed=303,
        operations=3_000,
        weights={"hot": 15, "atomic": 4, "cold": 60, "quiet": 5, "faulty": 4, "idle": 12},
        memory=MemoryConfig(read_latency=150, read_jitter=16, write_latency=20, write_jitter=8, ar_ready=0.9, aw_ready=0.9, w_ready=0.9),
        l1=L1Config(sets=8, ways=2, misses=8, credit_delay=2, evict_rate=0.002),
        dma_bursts=800,
        dma_window=16,
        dma_writes=0.5,
        dma_partial=0.3,
        maintenance_gap=(30, 300),
        flush_at=(5_000, 14_000),
        mask_gap=(200, 800),
    ),
    # memory answers every write 400 cycles after its data, so requests and operations find victims in flight
    "stress_slow_writes": Mix(
        seed=304,
        operations=2_500,
        weights={"hot": 35, "atomic": 8, "cold": 30, "quiet": 6, "faulty": 3, "idle": 18},
        memory=MemoryConfig(read_latency=60, read_jitter=60, write_latency=400, write_jitter=0, ar_ready=0.9, aw_ready=0.9, w_ready=0.9),
        l1=L1Config(sets=4, ways=2, credit_delay=3, evict_rate=0.01),
        dma_bursts=500,
        dma_window=8,
        dma_writes=0.6,
        dma_partial=0.5,
        maintenance_gap=(20, 200),
        flush_at=(3_000, 16_000),
        mask_gap=(100, 400),
        victim_meetings=50,
    ),
}


@cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_PS, timeout_unit="ps")
async def stress_mixed(dut):
    await stress(dut, MIXES["stress_mixed"])


@cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_PS, timeout_unit="ps")
async def stress_streams(dut):
    await stress(dut, MIXES["stress_streams"])


@cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_PS, timeout_unit="ps")
async def stress_hot_lines(dut):
    await stress(dut, MIXES["stress_hot_lines"])


# last, because a failed RTL assertion ends the simulation and with it every later case
@cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_PS, timeout_unit="ps")
async def stress_slow_writes(dut):
    await stress(dut, MIXES["stress_slow_writes"])
