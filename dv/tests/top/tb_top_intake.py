import random
from collections import Counter

import cocotb

from tb.l1_model import Atomic, Fence, L1Config, Load, Store
from tb.protocol import (
    LINE_BYTES,
    NUM_BANKS,
    NUM_PORTS,
    WORD_MASK,
    AmoOp,
    ReqOp,
    Status,
    addr_of,
    initial_word,
)
from tb.reference import CheckFailure
from tb.top_env import CLOCK_PS, TopEnv
from tb.traffic import ValueSource
from tb_top_stress import partial_burst
from top_common import finish, snooped
from use_case5_common import (
    ALL_WAYS,
    BY_ADDRESS,
    BY_SET_WAY,
    CLEAN,
    CLEAN_INVALIDATE,
    FAST_MEMORY,
    INVALIDATE,
    IRQ_ENABLE,
    IRQ_ENABLE_RESET,
    IRQ_MAINT_DONE,
    NAMES,
    PORT_MASK,
    TARGETS,
    WAYS,
    Maintenance,
    figure,
    keep_snoops,
    line_at,
    make_dirty,
    write_masks,
)

CYCLE_LIMIT = 120_000
BANK_REPLAY_BEHIND_MAINT = 0x0434
BANK_STRIDE = 0x40


class PortWatch:
    """Per-cycle view of the coherent ports: requests sent, req credits and requests left waiting for one."""

    def __init__(self, env, settle=4, held=True):
        self.env = env
        self.settle = settle
        self.sent = []
        self.last_credit = [0] * NUM_PORTS
        self.held = Counter()
        self.all_held = 0
        self.conditions = {}
        self.joint = Counter()
        for port, link in enumerate(env.ports):
            link.credit_hooks.append(lambda channel, port=port: self._credit(port, channel))
        previous = env.packed.on_req

        def on_req(port, message, cycle):
            if previous is not None:
                previous(port, message, cycle)
            self.sent.append((cycle, port, message.opcode, message.line))

        env.packed.on_req = on_req
        if held:
            env.cycle_hooks.append(self._cycle)

    def _credit(self, port, channel):
        if channel == "req":
            self.last_credit[port] = self.env.cycle

    def port_held(self, port):
        # no credit for some cycles with a request waiting, so the bank has not popped the port's queue head
        link = self.env.ports[port]
        return bool(link.req) and link.credits["req"] == 0 and self.env.cycle - self.last_credit[port] >= self.settle

    def _cycle(self, cycle):
        held = [port for port in range(NUM_PORTS) if self.port_held(port)]
        for port in held:
            self.held[port] += 1
        if len(held) < NUM_PORTS:
            return
        self.all_held += 1
        met = tuple(name for name, condition in self.conditions.items() if condition())
        self.joint[met] += 1

    def requests(self, line, start, end=None):
        return [entry for entry in self.sent if entry[3] == line and entry[0] >= start and (end is None or entry[0] <= end)]


class DoneWatch:
    """Cycles in which irq_o rises, which marks the end of an operation while no error is raised."""

    def __init__(self, env):
        self.env = env
        self.irq = env.dut.irq_o
        self.level = 0
        self.rises = []
        env.cycle_hooks.append(self._cycle)

    def _cycle(self, cycle):
        level = int(self.irq.value)
        if level and not self.level:
            self.rises.append(cycle)
        self.level = level

    def after(self, cycle):
        return next((rise for rise in self.rises if rise >= cycle), None)


async def start_intake_env(dut, seed, l1_config=None, dma=False):
    env = TopEnv(dut, l1_config or L1Config(), FAST_MEMORY, seed=seed)
    if dma:
        env.enable_dma()
    env.watch_memory()
    await env.start()
    await env.wait_started()
    keep_snoops(env)
    return env


async def wait_ops(env, ops, limit, text):
    if not await env.wait_for(lambda: all(op.done for op in ops), limit):
        env.dut._log.error(env.pending_summary())
        raise CheckFailure(f"{text}: {sum(not op.done for op in ops)} of {len(ops)} operations not done after {limit} cycles")


# every source of one pipe backed up on one set


SET_BANK = 2
SET_INDEX = 77
SET_LINES = [line_at(SET_BANK, SET_INDEX, 0x900 + tag) for tag in range(40)]
PORT_OPERATIONS = 240
MIN_ALL_HELD = 100


def set_traffic(port, lines, operations, state, seed):
    rng = random.Random(seed * 61 + port)
    values = ValueSource(port)
    for _ in range(operations):
        addr = addr_of(rng.choice(lines)) + 8 * rng.randrange(8)
        yield Load(addr) if rng.random() < 0.65 else Store(addr, values.next())
    state["running"] -= 1
    yield Fence()


async def set_dma(env, lines, state, rng, kinds):
    dma = env.dma
    items = []
    while state["running"]:
        if dma.outstanding() >= 8:
            await env.cycles(2)
            continue
        line = rng.choice(lines)
        ident = rng.randrange(8)
        choice = rng.randrange(4)
        if choice == 0:
            start, length, size, strobes = partial_burst(rng, line)
            items.append(dma.start_write(start, length, ident, size=size, strobes=strobes))
        elif choice == 1:
            payload = rng.getrandbits(8 * LINE_BYTES).to_bytes(LINE_BYTES, "little")
            items += dma.write_line_data(addr_of(line), payload, ident)
        elif choice == 2:
            start, length, size, _ = partial_burst(rng, line)
            items.append(dma.start_read(start, length, ident, size=size))
        else:
            items.append(dma.start_read(addr_of(line), LINE_BYTES // 16, ident))
        kinds[("write partial", "write full", "read partial", "read full")[choice]] += 1
        await env.cycles(rng.randrange(1, 6))
    await dma.wait_all(items)


async def set_maintenance(env, maint, lines, state, rng, kinds, busy):
    # clean and clean-and-invalidate keep every expected value, so they may meet the stores
    while state["running"]:
        operation = rng.choice((CLEAN, CLEAN_INVALIDATE))
        target = rng.choice((BY_ADDRESS, BY_SET_WAY))
        before = sum(env.line_writes[line] for line in lines)
        busy[0] = True
        await maint.start(operation, target, rng.choice(lines), rng.randrange(WAYS))
        await maint.wait(poll=8)
        busy[0] = False
        kinds[(operation, target)] += 1
        kinds["writes"] += sum(env.line_writes[line] for line in lines) - before
        await env.cycles(rng.randrange(0, 40))


@cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_PS, timeout_unit="ps")
async def intake_every_source_one_set(dut):
    # 32 misses an L1, so that a port can use all 16 req credits on one queue
    env = await start_intake_env(dut, seed=331, l1_config=L1Config(sets=64, ways=4, misses=32, writebacks=8, max_ops=64), dma=True)
    rng = random.Random(331)
    maint = Maintenance(env)
    watch = PortWatch(env)
    state = {"running": NUM_PORTS}
    busy = [False]
    dma_kinds = Counter()
    maint_kinds = Counter()
    snoops_before = env.packed.snoops
    srsp_before = env.packed.srsp_sent
    watch.conditions = {"i/o": lambda: env.dma.outstanding() > 0, "maintenance": lambda: busy[0]}

    # eight ports, the I/O slave and the control port on one set of one pipe
    for port in range(NUM_PORTS):
        env.l1s[port].run(set_traffic(port, SET_LINES, PORT_OPERATIONS, state, seed=331))
    dma_task = cocotb.start_soon(set_dma(env, SET_LINES, state, rng, dma_kinds))
    maint_task = cocotb.start_soon(set_maintenance(env, maint, SET_LINES, state, rng, maint_kinds, busy))
    start = env.cycle
    limit = CYCLE_LIMIT - 20_000
    done = await env.wait_for(lambda: all(l1.program is None for l1 in env.l1s), limit)
    if not done:
        env.dut._log.error(env.pending_summary())
        raise CheckFailure(f"port programs not finished after {limit} cycles")
    traffic_cycles = env.cycle - start
    await dma_task
    await maint_task
    await env.wait_idle()
    snoops = env.packed.snoops - snoops_before
    answers = env.packed.srsp_sent - srsp_before
    data_answers = sum(l1.stats.counts.get("snp_data_sent", 0) for l1 in env.l1s)

    # every line read back, each grant checked against the model
    for index, line in enumerate(SET_LINES):
        await env.execute(index % NUM_PORTS, Load(addr_of(line) + 8 * (index % 8)))

    both = watch.joint[("i/o", "maintenance")]
    operations = ", ".join(f"{NAMES[operation]} {TARGETS[target]} {maint_kinds[(operation, target)]}"
                           for operation in (CLEAN, CLEAN_INVALIDATE) for target in (BY_ADDRESS, BY_SET_WAY))
    figure(dut, f"every source on one set = {traffic_cycles} cycles, {env.reference.completed} requests, all eight ports "
           f"held {watch.all_held} cycles ({both} of them with I/O bursts open and a line operation busy), "
           f"held cycles by port {[watch.held[port] for port in range(NUM_PORTS)]}, "
           f"{snoops} snoops ({data_answers} answered with data), {answers} srsp flits, "
           f"I/O {dict(dma_kinds)}, operations {operations}, "
           f"{maint_kinds['writes']} memory writes during operations")
    assert watch.all_held >= MIN_ALL_HELD, f"all eight ports held together for {watch.all_held} cycles, {MIN_ALL_HELD} needed"
    assert both > 0, f"no cycle held every port while I/O bursts were open and a line operation busy ({dict(watch.joint)})"
    assert all(dma_kinds[kind] for kind in ("write partial", "write full", "read partial", "read full")), f"I/O {dict(dma_kinds)}"
    assert all(maint_kinds[(operation, target)] for operation in (CLEAN, CLEAN_INVALIDATE) for target in (BY_ADDRESS, BY_SET_WAY)), (
        f"operations {dict(maint_kinds)}")
    assert snoops > 0 and data_answers > 0, f"{snoops} snoops, {data_answers} of them answered with data"
    await finish(env)


# line operations racing requests to their line and set


WINDOW = range(-5, 9)
# a trial takes a few hundred cycles, so this limit ends a stopped trial long before the completion bound
RACE_LIMIT = 5_000
STATES = ("dirty", "modified", "shared")
TARGET_WAY = 5
RACE_KINDS = ("load", "store", "atomic")


def race_op(kind, addr, value):
    if kind == "load":
        return Load(addr)
    if kind == "store":
        return Store(addr, value)
    return Atomic(addr, AmoOp.ADD, value & 0xFFFF, wait=False)


class LineRace:
    def __init__(self, env, watch, done):
        self.env = env
        self.maint = Maintenance(env)
        self.watch = watch
        self.done = done
        self.values = [ValueSource(port) for port in range(NUM_PORTS)]
        self.cases = Counter()
        self.failures = []

    async def prepare(self, line, state):
        env = self.env
        if state == "dirty":
            await make_dirty(env, line, self.values[0].next(), word=7)
        elif state == "modified":
            await env.execute(0, Store(addr_of(line) + 56, self.values[0].next()))
        else:
            await env.execute(0, Load(addr_of(line)))
            await env.execute(1, Load(addr_of(line)))

    def racers(self, line, neighbour, offset, line_kinds, neighbour_kinds):
        ops = []
        for port in range(NUM_PORTS):
            addr = addr_of(line) + 8 * (port % 7)
            ops.append((port, race_op(line_kinds[(port + offset) % len(line_kinds)], addr, self.values[port].next())))
            if port:
                addr = addr_of(neighbour) + 8 * (port % 8)
                ops.append((port, race_op(neighbour_kinds[(port + offset + 1) % len(neighbour_kinds)], addr, self.values[port].next())))
        return ops

    async def run(self, operation, target, line, neighbour, state, offset, line_kinds=RACE_KINDS):
        env = self.env
        await self.prepare(line, state)
        writes = env.line_writes[line]
        await self.maint.aim(target, line, TARGET_WAY)
        racing = self.racers(line, neighbour, offset, line_kinds, RACE_KINDS)

        def submit():
            for port, op in racing:
                env.l1s[port].submit(op)

        if offset < 0:
            submit()
            await env.cycles(-offset)
        command = await self.maint.start(operation, target, line, aim=False)
        in_flight = sum(1 for _, _, request_line in env.reference.outstanding.values() if request_line == line)
        if offset >= 0:
            await env.cycles(offset)
            submit()
        await self.maint.wait(poll=4)
        await wait_ops(env, [op for _, op in racing], RACE_LIMIT, f"{NAMES[operation]} with racers at {offset}")
        finished = self.done.after(command)
        during = len(self.watch.requests(line, command, finished))

        # the operation writes a dirty line once, and a clean line only if a racer dirtied it first
        name = f"{NAMES[operation]} {TARGETS[target]} of a {state} line {line:#x} with racers at {offset}"
        written = env.line_writes[line] - writes
        allowed = (0,) if operation == INVALIDATE else (1,) if state != "shared" else (0, 1)
        if written not in allowed:
            self.failures.append(f"{name}: {written} memory writes")
        if finished is None:
            self.failures.append(f"{name}: irq_o did not rise")
        key = (operation, target)
        self.cases[key + ("trials",)] += 1
        self.cases[key + ("in flight",)] += in_flight > 0
        self.cases[key + ("during",)] += during > 0
        self.cases[key + ("snooped",)] += any(snooped(l1, line, since=command) for l1 in env.l1s)
        return in_flight, during


async def race_trials(dut, seed, operations, line_kinds, confined=True):
    env = await start_intake_env(dut, seed=seed)
    await env.write_register(IRQ_ENABLE, IRQ_ENABLE_RESET | IRQ_MAINT_DONE)
    done = DoneWatch(env)
    race = LineRace(env, PortWatch(env, held=False), done)

    # port 0 sets up every line in the target way, so that an operation by set and way finds it
    if confined:
        await write_masks(env, {port: 1 << TARGET_WAY if port == 0 else ALL_WAYS & ~(1 << TARGET_WAY) for port in range(NUM_PORTS)})

    # the bank turns with the offset, so that every bank meets every state
    for index, (operation, target) in enumerate(operations):
        for position, offset in enumerate(WINDOW):
            bank = position % NUM_BANKS
            set_index = 16 + 20 * index + position
            line = line_at(bank, set_index, 0xA00 + operation)
            neighbour = line_at(bank, set_index, 0xB00 + operation)
            state = "shared" if operation == INVALIDATE else STATES[position // NUM_BANKS % len(STATES)]
            await race.run(operation, target, line, neighbour, state, offset, line_kinds)

    replays = [await env.read_register(BANK_REPLAY_BEHIND_MAINT + BANK_STRIDE * bank) for bank in range(NUM_BANKS)]
    shown = ", ".join(
        f"{NAMES[operation]} {TARGETS[target]} {race.cases[(operation, target, 'in flight')]}/"
        f"{race.cases[(operation, target, 'during')]}/{race.cases[(operation, target, 'snooped')]} of "
        f"{race.cases[(operation, target, 'trials')]}"
        for operation, target in operations
    )
    figure(dut, f"line operation races (requests in flight at the command/sent while busy/snooped) = {shown}, "
           f"replays behind a line operation by bank {replays}")
    assert not race.failures, f"{len(race.failures)} trials broke the operation table: {'; '.join(race.failures[:6])}"
    for operation, target in operations:
        trials = race.cases[(operation, target, "trials")]
        for kind in ("in flight", "during"):
            assert race.cases[(operation, target, kind)] > 0, f"no {NAMES[operation]} {TARGETS[target]} had a request {kind}"
        assert trials == len(WINDOW)
    await finish(env)


@cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_PS, timeout_unit="ps")
async def clean_races_every_port(dut):
    await race_trials(dut, 341, ((CLEAN, BY_ADDRESS), (CLEAN_INVALIDATE, BY_ADDRESS), (CLEAN_INVALIDATE, BY_SET_WAY)), RACE_KINDS)


@cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_PS, timeout_unit="ps")
async def invalidate_races_loads(dut):
    # an invalidate discards dirty data, so only loads race it on a clean line
    await race_trials(dut, 342, ((INVALIDATE, BY_ADDRESS), (INVALIDATE, BY_SET_WAY)), ("load",))


@cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_PS, timeout_unit="ps")
async def clean_races_open_ways(dut):
    await race_trials(dut, 343, ((CLEAN, BY_ADDRESS), (CLEAN_INVALIDATE, BY_ADDRESS)), RACE_KINDS, confined=False)


@cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_PS, timeout_unit="ps")
async def invalidate_races_open_ways(dut):
    await race_trials(dut, 344, ((INVALIDATE, BY_ADDRESS),), ("load",), confined=False)


# atomics from every port while a snoop of their line waits for its answer


CAUSES = ("atomic", "load", "clean", "back-invalidation")
HOLDS = (8, 48)
AMO_HIGH_WORD = 4


class HeldSnoop:
    def __init__(self, env, watch):
        self.env = env
        self.watch = watch
        self.maint = Maintenance(env)
        self.values = ValueSource(0)
        self.met = Counter()
        self.trials = Counter()

    async def run(self, cause, bank, set_index, hold):
        env = self.env
        owner = env.l1s[0]
        line = line_at(bank, set_index, 0xC00)
        other = line_at(bank, set_index, 0xC01)
        base = addr_of(line)
        stored = self.values.next()
        await env.execute(0, Store(base + 8, stored))
        assert owner.state_of(line) == "M"

        # the owner's snoop answer is held while every port sends atomics
        env.ports[0].paused.add("srsp")
        since = env.cycle
        trigger = []
        if cause == "atomic":
            trigger.append(Atomic(base + 8 * 2, AmoOp.ADD, 3, wait=False))
            env.l1s[1].submit(trigger[0])
        elif cause == "load":
            trigger.append(Load(base + 8 * 3))
            env.l1s[1].submit(trigger[0])
        elif cause == "clean":
            await self.maint.start(CLEAN, BY_ADDRESS, line)
        else:
            trigger.append(Load(addr_of(other)))
            owner.submit(trigger[0])
        if not await env.wait_for(lambda: snooped(owner, line, since=since), 500):
            env.ports[0].paused.discard("srsp")
            raise CheckFailure(f"{cause}: no snoop of line {line:#x} reached the owner")
        arrived = env.cycle

        atomics = []
        expected_low = initial_word(base)
        expected_high = initial_word(base + 8 * AMO_HIGH_WORD) >> 32
        for port in range(NUM_PORTS):
            operand = (port + 1) << 40 | set_index << 8 | hold
            atomics.append((port, Atomic(base, AmoOp.ADD, operand, wait=False)))
            expected_low = (expected_low + operand) & WORD_MASK
            operand = (port + 1) << 20 | hold
            atomics.append((port, Atomic(base + 8 * AMO_HIGH_WORD + 4, AmoOp.ADD, operand, size64=False, wait=False)))
            expected_high = (expected_high + operand) & 0xFFFF_FFFF
        for port, op in atomics:
            env.l1s[port].submit(op)
        await env.cycles(hold)
        released = env.cycle
        env.ports[0].paused.discard("srsp")

        ops = [op for _, op in atomics] + trigger
        await wait_ops(env, ops, 5_000, f"atomics behind a held {cause} snoop")
        if cause == "clean":
            await self.maint.wait(poll=4)
        name = f"atomics behind a held {cause} snoop of line {line:#x}, held {hold} cycles"
        assert all(op.status == Status.OK for _, op in atomics), f"{name}: an atomic was not performed"

        # the two words must hold the exact sums, and the owner's store must survive
        check = [Load(base), Load(base + 8), Load(base + 8 * AMO_HIGH_WORD)]
        for op in check:
            await env.execute(7, op)
        low, kept, high = (op.result for op in check)
        assert low == expected_low, f"{name}: word 0 is {low:#x}, the sum of the fetch-and-adds gives {expected_low:#x}"
        assert high >> 32 == expected_high, f"{name}: upper half of word {AMO_HIGH_WORD} is {high >> 32:#x}, expected {expected_high:#x}"
        assert kept == stored, f"{name}: the owner's store {stored:#x} became {kept:#x}"

        # an L1 keeps one request a line open, so the port that sent the trigger sends its atomics later
        senders = {entry[1] for entry in self.watch.requests(line, arrived, released) if entry[2] == ReqOp.ATOMIC}
        expected = set(range(NUM_PORTS)) - ({1} if cause in ("atomic", "load") else set())
        self.trials[cause] += 1
        self.met[cause] += senders >= expected
        await env.wait_idle()


@cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_PS, timeout_unit="ps")
async def atomics_meet_held_snoop(dut):
    env = await start_intake_env(dut, seed=351)
    held = HeldSnoop(env, PortWatch(env, held=False))

    # one way for port 0, so that its load of another line of the set back-invalidates its own line
    await env.write_register(PORT_MASK, 1 << TARGET_WAY)
    set_index = 300
    for bank in range(NUM_BANKS):
        for cause in CAUSES:
            for hold in HOLDS:
                await held.run(cause, bank, set_index, hold)
                set_index += 1

    figure(dut, f"atomics behind a held snoop = " + ", ".join(f"{cause} {held.met[cause]} of {held.trials[cause]}" for cause in CAUSES))
    for cause in CAUSES:
        assert held.met[cause] == held.trials[cause] == NUM_BANKS * len(HOLDS), (
            f"{cause}: every free port sent an atomic while the snoop was held in {held.met[cause]} of {held.trials[cause]} trials")
    await finish(env)
