import cocotb

from tb.bank_adapter import pipe_of
from tb.bank_env import started
from tb.bank_pkg import PKG
from tb.protocol import ReqOp

RS, RU = ReqOp.READ_SHARED, ReqOp.READ_UNIQUE

CLEAN_INVAL = 14
HELPER = 3
READER = 1
LIMIT = 5000

# a maintenance result and a miss or replay event are seen this many cycles apart when the two
# operations leave P3 in consecutive cycles
NEXT_DECISION = 2
BEHIND_MAINT = PKG.ReplayBehindMaint

# the install pass of a WriteBack re-enters the pipe a few cycles after its data is taken
INSTALL_SETTLE = 20


def watch_decisions(env):
    """Misses by pipe, and replays behind a line operation, which carry no pipe, as pipe None."""
    decisions = []

    def seen(name, index):
        if name == "miss":
            decisions.append((env.cycle, index))
        elif name == "replay" and index == BEHIND_MAINT:
            decisions.append((env.cycle, None))

    env.adapter.event_listeners.append(seen)
    return decisions


async def dirty_without_holder(env, line):
    await env.access(HELPER, RU, line)
    env.agents[HELPER].store(line)
    await env.release(line)


async def empty_set(env, set_index):
    lanes = env.adapter.maint
    for way in range(env.adapter.ways):
        lanes.issue(CLEAN_INVAL, set_index=set_index, way=way)
    await env.wait_for(lanes.idle, LIMIT, "set emptied")


async def operation_meets_read(env, by_way, lead, decisions):
    """One clean-and-invalidate of a dirty line and a ReadShared of it, the read sent lead cycles
    before the operation (negative lead: after). Returns the cycles between the two decisions."""
    lanes = env.adapter.maint
    set_index = 1
    if by_way:
        await empty_set(env, set_index)
    line = env.fresh_line(set_index)
    await dirty_without_holder(env, line)
    await env.cycles(20)

    pipe = pipe_of(line)
    results_before = len(lanes.results)
    decisions_before = len(decisions)
    writes_before = len(env.memory.write_log)
    request = None
    if lead > 0:
        request = env.agents[READER].issue(RS, line)
        await env.cycles(lead)
    if by_way:
        # the line took the lowest free way of the emptied set
        lanes.issue(CLEAN_INVAL, set_index=set_index, way=0)
    else:
        lanes.issue(CLEAN_INVAL, line=line)
    if lead <= 0:
        await env.cycles(-lead)
        request = env.agents[READER].issue(RS, line)
    await env.run(request)
    await env.wait_for(lanes.idle, LIMIT, "operation completion")

    # the operation of the line, decided without a retry
    decided = [cycle for cycle, result_pipe, op, retried in lanes.results[results_before:]
               if result_pipe == pipe and not retried and op.line == line]
    read_decisions = [cycle for cycle, index in decisions[decisions_before:] if index in (pipe, None)]
    written = [entry for entry in env.memory.write_log[writes_before:] if entry[1] == line]
    assert written, f"the dirty line {line:#x} was not written"
    assert request.words == env.check.value(line)[0], f"the read of {line:#x} returned old data"
    await env.release(line)
    if not decided or not read_decisions:
        return None
    return read_decisions[0] - decided[0]


async def operation_meets_load(dut, by_way):
    env = await started(dut)
    decisions = watch_decisions(env)
    gaps = []
    for lead in range(-2, 9):
        gaps.append(await operation_meets_read(env, by_way, lead, decisions))
    dut._log.info(f"decision gaps by lead: {gaps}")
    assert NEXT_DECISION in gaps, "no read reached P3 in the cycle after the operation"
    await env.finish()


@cocotb.test()
async def line_operation_meets_load(dut):
    """A clean-and-invalidate by address moves the dirty line to a victim entry, and a read of
    the line one stage behind it must refill from that entry."""
    await operation_meets_load(dut, by_way=False)


@cocotb.test()
async def way_operation_meets_load(dut):
    """The same with the operation by set and way."""
    await operation_meets_load(dut, by_way=True)


@cocotb.test()
async def set_fill_evicts_nothing(dut):
    """Read-unique misses to as many new lines of an empty set as the way mask allows, sent from
    every port in rounds a few cycles apart, fill the set without an eviction."""
    env = await started(dut)
    ports, ways = env.adapter.ports, env.adapter.ways
    every = (1 << ways) - 1
    quarter = max(1, ways // 4)
    most_open = 0
    trial = 0
    for mask in (every, every ^ ((1 << quarter) - 1), every >> quarter):
        for port in range(ports):
            env.adapter.set_port_mask(port, mask)
        for stagger in range(4):
            set_index = trial % env.adapter.sets
            if trial >= env.adapter.sets:
                await empty_set(env, set_index)
            trial += 1
            lines = [env.fresh_line(set_index) for _ in range(bin(mask).count("1"))]
            start = env.cycle
            writes_before = len(env.memory.write_log)
            requests = []
            for index, line in enumerate(lines):
                requests.append(env.agents[index % ports].issue(RU, line))
                if index % ports == ports - 1:
                    await env.cycles(stagger)
            while not all(request.finished is not None for request in requests):
                most_open = max(most_open, sum(request.finished is None for request in requests))
                await env.cycles(1)
            await env.run(*requests)

            text = f"mask {mask:#x} stagger {stagger}"
            snooped = [(port, line) for line in lines for port, _ in env.snoops_since(start, line)]
            assert not snooped, f"{text}: filling the set snooped {snooped}"
            written = [entry[1] for entry in env.memory.write_log[writes_before:]]
            assert not written, f"{text}: filling the set wrote {[hex(line) for line in written]}"
            reads = {entry[1] for entry in env.memory.read_log if entry[0] >= start}
            assert reads == set(lines), f"{text}: not every line was read from memory"
            for line in lines:
                await env.release(line)
    for port in range(ports):
        env.adapter.set_port_mask(port, every)

    # every fill of a round was in flight at once
    assert most_open >= min(ports, ways), f"at most {most_open} fills were in flight together"
    await env.finish()


@cocotb.test()
async def writeback_ahead_keeps_free_way(dut):
    """A WriteBack that hits at P3 while a miss to its set is at P2 leaves the set's last free way
    to the miss, which evicts nothing. Needs at least three ways. The pair waits for the install pass
    of the last filler's WriteBack, because that re-entry takes the issue slot ahead of any request
    and the intake's extra cycle had placed it between the two."""
    env = await started(dut)
    ways = env.adapter.ways
    owner, filler_port, reader = 0, 1, 2
    gaps = []
    for trial, lead in enumerate(range(-1, 4)):
        set_index = 2 * trial + 1
        owned = env.fresh_line(set_index)
        await env.access(owner, RU, owned)
        env.agents[owner].store(owned)

        # every way but one holds a line, all dirty, so that an eviction writes memory
        fillers = [env.fresh_line(set_index) for _ in range(ways - 2)]
        await env.run(*[env.agents[filler_port].issue(RU, line) for line in fillers])
        for line in fillers:
            env.agents[filler_port].store(line)
            await env.release(line)
        await env.drain()
        await env.cycles(INSTALL_SETTLE)

        decisions = []

        def seen(name, index):
            if name in ("writeback", "miss"):
                decisions.append((env.cycle, name, index))

        env.adapter.event_listeners.append(seen)
        start = env.cycle
        writes_before = len(env.memory.write_log)
        new = env.fresh_line(set_index)
        if lead >= 0:
            writeback = env.agents[owner].writeback(owned)
            await env.cycles(lead)
            miss = env.agents[reader].issue(RU, new)
        else:
            miss = env.agents[reader].issue(RU, new)
            await env.cycles(-lead)
            writeback = env.agents[owner].writeback(owned)
        await env.run(writeback, miss)
        await env.drain()
        env.adapter.event_listeners.remove(seen)

        text = f"lead {lead}"
        written = [hex(entry[1]) for entry in env.memory.write_log[writes_before:]]
        assert not written, f"{text}: the miss to a set with a free way wrote {written}"
        snooped = [(port, line) for line in fillers for port, _ in env.snoops_since(start, line)]
        assert not snooped, f"{text}: the miss snooped {snooped}"
        pipe = pipe_of(new)
        writebacks = [cycle for cycle, name, index in decisions if name == "writeback" and index == pipe]
        misses = [cycle for cycle, name, index in decisions if name == "miss" and index == pipe]
        assert writebacks and misses, f"{text}: decisions seen {decisions}"
        gaps.append(misses[0] - writebacks[0])

        # every line of the set still hits
        reads_before = len(env.memory.read_log)
        for line in fillers + [owned, new]:
            await env.access(reader, RS, line)
        assert len(env.memory.read_log) == reads_before, f"{text}: a line of the set was no longer held"
        for line in fillers + [owned, new]:
            await env.release(line)
    dut._log.info(f"miss decided this many cycles after the WriteBack, by lead: {gaps}")
    assert 1 in gaps, "no miss reached P3 in the cycle after the WriteBack"
    await env.finish()
