import random
from collections import Counter

import cocotb

from tb.l1_model import Fence, Load, Store
from tb.protocol import LINE_BYTES, NUM_PORTS, SnpOp, addr_of, bank_of
from tb.traffic import ValueSource
from top_common import finish, snooped
from use_case5_common import (
    ALL_WAYS,
    BY_ADDRESS,
    BY_SET_WAY,
    CLEAN,
    CLEAN_INVALIDATE,
    INVALIDATE,
    IO_MASK,
    NAMES,
    TARGETS,
    WAYS,
    Maintenance,
    background,
    figure,
    hold_writes,
    keep_snoops,
    line_at,
    make_dirty,
    probe_all,
    set_of,
    start_background,
    start_maint_env,
    stop_programs,
    write_masks,
)


# clean, invalidate and clean-and-invalidate of one line under traffic


TARGET_WAY = 5
CASE_TAG = 0x300
STATES = ("modified", "dirty", "shared")


class LineCases:
    """Directed line operations, each on a fresh line of its own set, while ports 2 to 7 run traffic."""

    def __init__(self, env):
        self.env = env
        self.maint = Maintenance(env)
        self.values = ValueSource(0)
        self.cases = Counter()
        self.index = 0

    def fresh_line(self):
        line = line_at(self.index % 4, 16 + self.index, CASE_TAG)
        self.index += 1
        base = addr_of(line)
        assert not any(base + 8 * word in self.env.reference.memory for word in range(8)), f"line {line:#x} not fresh"
        self.env.reference.maint_written([line])
        return line

    async def prepare(self, line, state):
        env = self.env
        owner = env.l1s[0]
        if state == "shared":
            await env.execute(0, Load(addr_of(line)))
            await env.execute(1, Load(addr_of(line)))
            assert owner.state_of(line) == env.l1s[1].state_of(line) == "S"
            return
        if state == "dirty":
            await make_dirty(env, line, self.values.next(), word=self.index % 8)
            return
        await env.execute(0, Store(addr_of(line) + 8 * (self.index % 8), self.values.next()))
        assert owner.state_of(line) == "M"

    async def reader_load(self, line):
        # a port that holds no copy, so that the load reaches the L2
        env = self.env
        for port in (1, 0):
            l1 = env.l1s[port]
            if l1.lookup(line) is None:
                break
        else:
            assert l1.evict(line)
            await env.wait_for(lambda: line not in l1.writebacks, 2_000)
        await env.execute(port, Load(addr_of(line)))

    async def run(self, operation, target, state):
        env = self.env
        reference = env.reference
        line = self.fresh_line()
        await self.prepare(line, state)
        reads, writes = env.line_reads[line], env.line_writes[line]
        since = env.cycle

        await self.maint.run(operation, target, line, TARGET_WAY)
        name = f"{NAMES[operation]} {TARGETS[target]} of a {state} line {line:#x}"

        # snoops from the operation table
        expected = {}
        if state == "modified":
            expected[0] = SnpOp.DOWN if operation == CLEAN else SnpOp.INV
        elif state == "shared" and operation != CLEAN:
            expected = {0: SnpOp.INV, 1: SnpOp.INV}
        for port in range(NUM_PORTS):
            seen = [entry[1] for entry in snooped(env.l1s[port], line, since=since)]
            want = [expected[port]] if port in expected else []
            assert seen == want, f"{name}: port {port} snooped {seen}, expected {want}"

        # memory write and final states
        dirty = state in ("modified", "dirty")
        writes_expected = int(dirty and operation != INVALIDATE)
        assert env.line_writes[line] - writes == writes_expected, (
            f"{name}: {env.line_writes[line] - writes} memory writes, expected {writes_expected}"
        )
        held = {port: env.l1s[port].state_of(line) for port in (0, 1)}
        if operation == CLEAN:
            want = {"modified": {0: "S", 1: "I"}, "dirty": {0: "I", 1: "I"}, "shared": {0: "S", 1: "S"}}[state]
        else:
            want = {0: "I", 1: "I"}
        assert held == want, f"{name}: L1 states {held}, expected {want}"
        if writes_expected:
            reference.maint_written([line])
        elif operation == INVALIDATE and dirty:
            reference.maint_discarded(line, env.cycle)
        assert env.memory.line_words(line) == reference.line_value(line), f"{name}: memory differs from the model"

        # a cleaned line is left clean with no owner, so a second clean neither snoops nor writes
        if operation == CLEAN:
            since, writes = env.cycle, env.line_writes[line]
            await self.maint.run(CLEAN, target, line, TARGET_WAY)
            again = [entry for port in (0, 1) for entry in snooped(env.l1s[port], line, since=since)]
            assert not again and env.line_writes[line] == writes, f"{name}: a second clean snooped {again} or wrote"

        # the line is still valid after a clean and missing after the others
        await self.reader_load(line)
        missed = env.line_reads[line] - reads
        assert missed == int(operation != CLEAN), f"{name}: {missed} memory reads by the next load"
        self.cases[(operation, target, state)] += 1
        return line

    async def run_victim(self, operation, state, address_held):
        """The line's dirty copy sits in the victim buffer with its memory write held."""
        env = self.env
        line = self.fresh_line()
        await self.prepare(line, state)
        writes = env.line_writes[line]
        name = f"{NAMES[operation]} by address of a line in the victim buffer"

        model, saved = hold_writes(env, line, address=address_held)
        other = line + (0x3F0 + self.index << 12)
        await env.execute(0, Load(addr_of(other)))
        if not address_held:
            assert await env.wait_for(lambda: env.line_writes[line] > writes, 2_000), f"{name}: victim write not issued"
        assert line in model.writes_open or env.line_writes[line] == writes, f"{name}: victim write already answered"
        assert env.l1s[0].lookup(line) is None, f"{name}: the line is still held in the L1"

        await self.maint.start(operation, BY_ADDRESS, line)
        await env.cycles(400)
        busy = await self.maint.busy()
        model.config = saved
        await self.maint.wait()
        assert busy, f"{name}: completed before its victim write was answered"
        assert env.line_writes[line] - writes == 1, f"{name}: {env.line_writes[line] - writes} memory writes, expected 1"
        assert env.memory.line_words(line) == env.reference.line_value(line), f"{name}: memory differs from the model"
        env.reference.maint_written([line])

        reads = env.line_reads[line]
        await self.reader_load(line)
        assert env.line_reads[line] - reads == 1, f"{name}: the line was not read from memory"
        self.cases[(operation, "victim")] += 1

    async def run_miss_behind_write(self, operation):
        """A load of the line from another port while the operation's memory write of it is held."""
        env = self.env
        line = self.fresh_line()
        await self.prepare(line, "dirty")
        reads, writes = env.line_reads[line], env.line_writes[line]
        name = f"load during a {NAMES[operation]} whose write of line {line:#x} is held"

        model, saved = hold_writes(env, line)
        await self.maint.start(operation, BY_ADDRESS, line)
        await env.cycles(40)
        load = Load(addr_of(line))
        env.l1s[1].submit(load)
        await env.cycles(300)
        early = env.line_reads[line] - reads
        busy = await self.maint.busy()
        model.config = saved
        await self.maint.wait()
        assert await env.wait_for(lambda: load.done, 5_000), f"{name}: the load did not complete"
        assert busy, f"{name}: completed before its write was answered"
        assert early == 0, f"{name}: the load read memory before the write"
        assert env.line_writes[line] - writes == 1, f"{name}: {env.line_writes[line] - writes} memory writes"
        env.reference.maint_written([line])
        self.cases[(operation, "miss behind write")] += 1


@cocotb.test()
async def line_operations_under_traffic(dut):
    env, _ = await start_maint_env(dut, seed=55)
    cases = LineCases(env)

    # ports 0 and 1 allocate only in the target way, the traffic ports everywhere else
    await write_masks(env, {port: 1 << TARGET_WAY if port < 2 else ALL_WAYS & ~(1 << TARGET_WAY) for port in range(NUM_PORTS)})
    crowd = [line_at(bank, set_index, 0x500) for bank in range(4) for set_index in range(128, 192)]
    crowd += [line_at(index % 4, 16 + index, CASE_TAG + 1 + tag) for index in range(32) for tag in range(4)]
    traffic = range(2, NUM_PORTS)
    stop = start_background(env, crowd, seed=55, ports=traffic, idle=0.3)
    requests = env.reference.completed

    for operation in (CLEAN, INVALIDATE, CLEAN_INVALIDATE):
        for target in (BY_ADDRESS, BY_SET_WAY):
            for state in STATES:
                await cases.run(operation, target, state)
    await cases.run_victim(CLEAN, "dirty", address_held=True)
    await cases.run_victim(INVALIDATE, "dirty", address_held=False)
    await cases.run_victim(CLEAN_INVALIDATE, "modified", address_held=True)
    await cases.run_miss_behind_write(CLEAN)
    await cases.run_miss_behind_write(CLEAN_INVALIDATE)

    # by set and way on a way that no line has taken, in a set that the traffic leaves alone
    cases.index = 48
    line = cases.fresh_line()
    await cases.prepare(line, "dirty")
    reads, writes = env.line_reads[line], env.line_writes[line]
    await cases.maint.run(INVALIDATE, BY_SET_WAY, line, TARGET_WAY + 1)
    await env.execute(1, Load(addr_of(line)))
    assert (env.line_reads[line], env.line_writes[line]) == (reads, writes), "an invalid way's operation moved the line"

    assert all(env.l1s[port].program is not None for port in traffic), "the traffic ended before the last case"
    during = env.reference.completed - requests
    await stop_programs(env, stop, traffic)
    figure(dut, f"line operations under traffic = {sum(cases.cases.values())} cases, {during} requests completed")
    await finish(env)


@cocotb.test()
async def line_operation_meets_load(dut):
    order = []
    env, maint = await start_maint_env(dut, seed=56, on_access=lambda kind, line, cycle: order.append((line, kind)))
    values = ValueSource(0)
    races = Counter()
    failures = []

    # a load of a dirty line with no holder, sent from 8 cycles before to 15 cycles after the command
    await write_masks(env, {0: 1 << TARGET_WAY})
    for operation, target in ((CLEAN_INVALIDATE, BY_ADDRESS), (CLEAN, BY_ADDRESS), (CLEAN_INVALIDATE, BY_SET_WAY)):
        for offset in range(-8, 16):
            line = line_at(offset % 4, 64 + offset, 0x160 + operation + 4 * target)
            await make_dirty(env, line, values.next())
            del order[:]
            await maint.aim(target, line, TARGET_WAY)
            load = Load(addr_of(line))
            if offset < 0:
                env.l1s[1 + offset % 7].submit(load)
                await env.cycles(-offset)
            await maint.start(operation, target, line, aim=False)
            if offset >= 0:
                await env.cycles(offset)
                env.l1s[1 + offset % 7].submit(load)
            errors = len(env.reference.errors)
            await maint.wait()
            assert await env.wait_for(lambda: load.done, 5_000), f"load {offset} cycles after the operation not done"
            await env.cycles(100)
            seen = tuple(kind for item, kind in order if item == line)
            races[(operation, target, seen)] += 1
            if seen not in (("write", "read"), ("write",)) or len(env.reference.errors) > errors:
                failures.append(
                    f"{NAMES[operation]} {TARGETS[target]} with a load {offset} cycles later, memory saw {'-'.join(seen)}"
                )
            env.reference.maint_written([line])
    shown = ", ".join(
        f"{NAMES[operation]} {TARGETS[target]} {'-'.join(seen)} {count}" for (operation, target, seen), count in sorted(races.items())
    )
    figure(dut, f"line operation meets a load = {shown}")
    assert not failures, f"{len(failures)} loads got stale data or met memory out of order: {'; '.join(failures)}"
    await finish(env)


@cocotb.test()
async def line_operation_meets_writeback(dut):
    env, maint = await start_maint_env(dut, seed=58)
    values = ValueSource(0)
    owner = env.l1s[0]
    outcomes = Counter()

    # the owner's WriteBack sent from 6 cycles before to 9 cycles after the command
    for operation in (CLEAN, CLEAN_INVALIDATE):
        for offset in range(-6, 10):
            line = line_at(offset % 4, 96 + offset, 0x180 + operation)
            await env.execute(0, Store(addr_of(line), values.next()))
            reads, writes = env.line_reads[line], env.line_writes[line]
            stale = owner.stats.counts.get("write_back_ack", 0)
            await maint.aim(BY_ADDRESS, line)
            if offset < 0:
                assert owner.evict(line)
                await env.cycles(-offset)
            await maint.start(operation, BY_ADDRESS, line, aim=False)
            if offset >= 0:
                # a snoop that arrived first leaves nothing or an S copy to give back
                await env.cycles(offset)
                owner.evict(line)
            await maint.wait()
            await env.wait_idle()
            name = f"{NAMES[operation]} with a WriteBack {offset} cycles later"
            crossed = owner.stats.counts.get("write_back_ack", 0) > stale
            outcomes[(operation, crossed)] += 1
            assert env.line_writes[line] - writes == 1, f"{name}: {env.line_writes[line] - writes} memory writes"
            assert env.memory.line_words(line) == env.reference.line_value(line), f"{name}: memory differs from the model"
            env.reference.maint_written([line])
            await env.execute(1, Load(addr_of(line)))
            assert env.line_reads[line] - reads == int(operation != CLEAN), f"{name}: wrong validity after the operation"
    for operation in (CLEAN, CLEAN_INVALIDATE):
        assert outcomes[(operation, True)], f"no {NAMES[operation]} met the WriteBack in flight"
    shown = ", ".join(f"{NAMES[operation]} {'stale' if crossed else 'taken'} {count}" for (operation, crossed), count in sorted(outcomes.items()))
    figure(dut, f"line operation meets a WriteBack = {shown}")
    await finish(env)


# random clean and clean-and-invalidate among traffic on the same lines


@cocotb.test()
async def clean_operations_random_traffic(dut):
    env, maint = await start_maint_env(dut, seed=57)
    rng = random.Random(57)
    hot_sets = range(200, 208)
    quiet_sets = range(220, 224)
    hot = [line_at(bank, set_index, tag) for bank in range(4) for set_index in hot_sets for tag in (0x600, 0x601, 0x602)]
    quiet = [line_at(bank, set_index, tag) for bank in range(4) for set_index in quiet_sets for tag in (0x700, 0x701)]

    def program(port, stop):
        # stores only to the hot lines, so that an invalidate of a quiet line or set keeps its value
        stores = background(port, hot, stop, seed=57, read_fraction=0.6)
        local = random.Random(port)
        while not stop[0]:
            yield Load(addr_of(local.choice(quiet))) if local.random() < 0.2 else next(stores)
        yield Fence()

    stop = [False]
    for port in range(NUM_PORTS):
        env.l1s[port].run(program(port, stop))
    await env.cycles(1_000)

    kinds = Counter()
    written = 0
    for _ in range(64):
        choice = rng.randrange(6)
        if choice < 2:
            operation, target, line, way = rng.choice((CLEAN, CLEAN_INVALIDATE)), BY_ADDRESS, rng.choice(hot), 0
        elif choice < 4:
            operation, target, way = rng.choice((CLEAN, CLEAN_INVALIDATE)), BY_SET_WAY, rng.randrange(WAYS)
            line = rng.choice(hot)
        elif choice == 4:
            operation, target, line, way = INVALIDATE, BY_ADDRESS, rng.choice(quiet), 0
        else:
            operation, target, line, way = INVALIDATE, BY_SET_WAY, rng.choice(quiet), rng.randrange(WAYS)
        before = sum(env.line_writes.values())
        await maint.run(operation, target, line, way)
        written += sum(env.line_writes.values()) - before
        kinds[(operation, target)] += 1
    assert all(l1.program is not None for l1 in env.l1s), "the traffic ended before the last operation"
    quiet_reads = sum(env.line_reads[line] for line in quiet)
    await stop_programs(env, stop, range(NUM_PORTS))

    await probe_all(env, hot + quiet)
    assert written > 0, "no operation found a dirty line"
    assert quiet_reads > len(quiet), "no invalidated quiet line was read again from memory"
    figure(dut, f"random line operations under traffic = {maint.completed} operations, {written} memory writes meanwhile")
    await finish(env)


# a port confined to four ways, with the masks rewritten under traffic


async def place(env, lines_by_port):
    for port, lines in lines_by_port.items():
        values = ValueSource(port + 2 * NUM_PORTS)
        for line in lines:
            await env.execute(port, Store(addr_of(line), values.next()))
    await env.wait_idle()


class PartitionWatch:
    """Every memory read is an allocation and every memory write an eviction, because all the lines here are dirty.

    In the P sets only port 0 allocates after set-up and in the Q sets only ports 1 to 7, so a write or
    read of a line placed there by the other partition is an eviction across partitions.
    """

    def __init__(self, env):
        self.env = env
        self.owner = {}
        self.static = set()
        self.allocations = Counter()
        self.evictions = Counter()
        self.armed = False
        env.watch_memory(self.access)

    def access(self, kind, line, cycle):
        if not self.armed or line not in self.owner:
            return
        key = (bank_of(line), set_of(line))
        if line in self.static:
            self.env.reference.error(cycle, "partition", f"{kind} of line {line:#x} placed in set {key} by the other partition")
        elif kind == "read":
            self.allocations[key] += 1
        else:
            self.evictions[key] += 1

    def check_snoops(self, since):
        for port, l1 in enumerate(self.env.l1s):
            for cycle, opcode, line, _, _ in l1.snoop_log:
                if cycle >= since and line in self.static and opcode == SnpOp.INV:
                    self.env.reference.error(cycle, "partition", f"port {port} line {line:#x} back-invalidated")

    def check_resident(self, sets, ways):
        for key in sets:
            resident = self.allocations[key] - self.evictions[key]
            assert resident <= ways, f"set {key} holds {resident} lines of a partition with {ways} ways"


P_MASKS = (0x000F, 0x0007, 0x000C, 0x000F, 0x0003)
Q_MASKS = (0xFFF0, 0xFF00, 0x0FF0, 0xF0F0, 0xFFF0)


@cocotb.test()
async def partition_four_ways_under_rewrites(dut):
    env, _ = await start_maint_env(dut, seed=59)
    watch = PartitionWatch(env)
    keep_snoops(env)
    rng = random.Random(59)
    p_sets = [(bank, 300) for bank in range(4)]
    q_sets = [(bank, 301) for bank in range(4)]
    q_ports = range(1, NUM_PORTS)

    # P sets hold eight lines of Q ports and take eight P lines through four ways; Q sets the reverse
    q_static = {port: [] for port in q_ports}
    p_static, p_churn, q_churn = [], [], []
    for bank, set_index in p_sets:
        for tag in range(8):
            q_static[1 + tag % 7].append(line_at(bank, set_index, 0x800 + tag))
        p_churn += [line_at(bank, set_index, 0x900 + tag) for tag in range(8)]
    for bank, set_index in q_sets:
        p_static += [line_at(bank, set_index, 0x800 + tag) for tag in range(2)]
        q_churn += [line_at(bank, set_index, 0x900 + tag) for tag in range(20)]
    for line in p_static + p_churn:
        watch.owner[line] = "P"
    for line in [line for lines in q_static.values() for line in lines] + q_churn:
        watch.owner[line] = "Q"
    watch.static = set(p_static) | {line for lines in q_static.values() for line in lines}

    await write_masks(env, {0: P_MASKS[0]} | {port: Q_MASKS[0] for port in q_ports})

    # one store at a time, because misses that fill a set together can evict early
    await place(env, {0: p_static, **q_static})
    assert not env.line_writes, "set-up evicted a line"
    watch.armed = True
    since = env.cycle

    def p_program(count, seed):
        local = random.Random(seed)
        values = ValueSource(8 + seed % 8)
        for _ in range(count):
            if local.random() < 0.1:
                addr = addr_of(local.choice(p_static)) + 8 * local.randrange(8)
                yield Load(addr) if local.random() < 0.5 else Store(addr, values.next())
            else:
                yield Store(addr_of(local.choice(p_churn)) + 8 * local.randrange(8), values.next())
        yield Fence()

    def q_program(port, count, seed):
        local = random.Random(seed * 16 + port)
        values = ValueSource(port + 8 * (1 + seed % 3))
        for _ in range(count):
            if local.random() < 0.3:
                addr = addr_of(local.choice(q_static[port])) + 8 * local.randrange(8)
                yield Load(addr) if local.random() < 0.5 else Store(addr, values.next())
            else:
                yield Store(addr_of(local.choice(q_churn)) + 8 * local.randrange(8), values.next())
        yield Fence()

    rewrites = 0
    for phase in range(3):
        env.l1s[0].run(p_program(250, phase))
        for port in q_ports:
            env.l1s[port].run(q_program(port, 120, phase))
        while any(l1.program is not None for l1 in env.l1s):
            await env.cycles(rng.randrange(100, 300))
            rewrites += 1
            await write_masks(env, {0: P_MASKS[rewrites % len(P_MASKS)], rng.choice(q_ports): rng.choice(Q_MASKS)})
        await env.wait_idle()
        watch.check_snoops(since)
        env.check()
        watch.check_resident(p_sets, 4)
        watch.check_resident(q_sets, 12)

    p_evictions = sum(watch.evictions[key] for key in p_sets)
    q_evictions = sum(watch.evictions[key] for key in q_sets)
    allocations = sum(watch.allocations.values())
    assert p_evictions > 0 and q_evictions > 0, f"evictions: {p_evictions} in the P sets, {q_evictions} in the Q sets"
    figure(dut, f"partition = {allocations} allocations checked, {p_evictions} P and {q_evictions} Q evictions, "
           f"{rewrites} mask rewrites under traffic")
    await finish(env)


IO_MASKS = (0x000F, 0x0003, 0x000C, 0x0007)


@cocotb.test()
async def io_class_partition_under_rewrites(dut):
    env, _ = await start_maint_env(dut, seed=60, io_class=1)
    dma = env.dma
    watch = PartitionWatch(env)
    keep_snoops(env)
    rng = random.Random(60)

    # the ports fill their twelve ways of each set with dirty lines, and I/O class 1 writes eight lines through four ways
    port_lines = {port: [] for port in range(NUM_PORTS)}
    io_lines = []
    for bank in range(4):
        for tag in range(12):
            port_lines[tag % NUM_PORTS].append(line_at(bank, 310, 0xA00 + tag))
        io_lines += [line_at(bank, 310, 0xB00 + tag) for tag in range(8)]
    watch.static = {line for lines in port_lines.values() for line in lines}
    watch.owner = {line: "port" for line in watch.static} | {line: "io" for line in io_lines}
    await write_masks(env, dict.fromkeys(range(NUM_PORTS), 0xFFF0))
    await write_masks(env, {1: IO_MASKS[0]}, base=IO_MASK)

    def stores(port, lines, count=1):
        values = ValueSource(port)
        local = random.Random(port)
        for index in range(count * len(lines)):
            line = lines[index] if index < len(lines) else local.choice(lines)
            yield Store(addr_of(line) + 8 * local.randrange(8), values.next())
        yield Fence()

    await place(env, port_lines)
    assert not env.line_writes, "set-up evicted a line"
    watch.armed = True
    since = env.cycle

    # full-line writes of class 1, which never read memory, while the ports store to their own lines
    for port, lines in port_lines.items():
        env.l1s[port].run(stores(port + NUM_PORTS, lines, count=20))
    writes = []
    rewrites = 0
    next_rewrite = env.cycle + rng.randrange(100, 300)
    for index in range(160):
        while dma.outstanding() >= 8:
            await env.cycles(4)
        line = rng.choice(io_lines)
        writes += dma.write_line_data(addr_of(line), rng.getrandbits(8 * LINE_BYTES).to_bytes(LINE_BYTES, "little"), ident=index % 4)
        if env.cycle >= next_rewrite:
            rewrites += 1
            await write_masks(env, {1: IO_MASKS[rewrites % len(IO_MASKS)]}, base=IO_MASK)
            next_rewrite = env.cycle + rng.randrange(100, 300)
    await dma.wait_all(writes)
    await env.wait_for(lambda: all(l1.program is None for l1 in env.l1s), 40_000)
    await env.wait_idle()
    watch.check_snoops(since)

    evictions = sum(env.line_writes[line] for line in io_lines)
    assert evictions > 0, "I/O class 1 never evicted its own lines"

    # the ports read the class's lines back, allocating in their own ways
    watch.armed = False
    await probe_all(env, io_lines)
    figure(dut, f"I/O class partition = {len(writes)} line writes, {evictions} evictions of the class, {rewrites} mask rewrites")
    await finish(env)



@cocotb.test()
async def set_fill_evicts_nothing(dut):
    env, _ = await start_maint_env(dut, seed=62)
    values = ValueSource(0)
    fills = []

    # as many stores to new lines of an empty set as the mask has ways, from all ports at once
    trial = 0
    for mask in (ALL_WAYS, 0xFFF0, 0x0FFF):
        await write_masks(env, dict.fromkeys(range(NUM_PORTS), mask))
        for stagger in range(4):
            bank, set_index = trial % 4, 320 + trial
            trial += 1
            lines = [line_at(bank, set_index, 0xC00 + tag) for tag in range(bin(mask).count("1"))]
            for index, line in enumerate(lines):
                env.l1s[index % NUM_PORTS].submit(Store(addr_of(line), values.next()))
                if index % NUM_PORTS == NUM_PORTS - 1:
                    await env.cycles(stagger)
            await env.wait_idle()
            evicted = [line for line in lines if env.line_writes[line]]
            if evicted:
                fills.append(f"mask {mask:#06x} stagger {stagger}: {len(evicted)} evicted, first {evicted[0]:#x}")
    assert not fills, f"a set filled to its allowed ways evicted a line: {'; '.join(fills)}"
    await finish(env)
