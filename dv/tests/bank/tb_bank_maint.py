import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tb.bank_env import prepare, started
from tb.bank_pkg import PKG
from tb.protocol import ReqOp, SnpOp

RS, RU = ReqOp.READ_SHARED, ReqOp.READ_UNIQUE

CLEAN, INVALIDATE, CLEAN_INVAL = 12, 13, 14
NAMES = {CLEAN: "clean", INVALIDATE: "invalidate", CLEAN_INVAL: "clean-and-invalidate"}
HELPER = 3
LIMIT = 5000
TRIALS = 20

# trk_phase_e of the bank package, which the package reader does not parse
PHASE_CHAINED = 1


async def maintain(env, opcode, line=None, set_index=None, ways=None):
    """Run one operation by address, or one per way of a set, until the bank has gone quiet."""
    lanes = env.adapter.maint
    if line is not None:
        lanes.issue(opcode, line=line)
    else:
        for way in ways:
            lanes.issue(opcode, set_index=set_index, way=way)
    await env.wait_for(lanes.idle, LIMIT, f"{NAMES[opcode]} completion")


def set_of(env, line):
    return (line >> 2) & (env.adapter.sets - 1)


def memory_value(env, line):
    return env.memory.line(line)


def expected_after(opcode, states, l2_dirty):
    """Snoops, a memory write and final L1 states, as the maintenance table gives them."""
    owners = [port for port, state in states.items() if state in ("E", "M")]
    dirty = l2_dirty or any(state == "M" for state in states.values())
    if opcode == CLEAN:
        snoops = {port: SnpOp.DOWN for port in owners}
        final = {port: "S" for port in states}
        writes = dirty
    else:
        snoops = {port: SnpOp.INV for port in states}
        final = {}
        writes = dirty and opcode == CLEAN_INVAL
    return snoops, writes, final


async def setup_line(env, line, where):
    """A line in the L2 held as named: M or E in port 1, S in ports 1 and 2, clean or dirty with no holder."""
    if where == "M":
        await prepare(env, line, {1: "M"}, helper=HELPER)
        return {1: "M"}, False
    if where == "E":
        await prepare(env, line, {1: "E"}, helper=HELPER)
        return {1: "E"}, False
    if where == "S":
        await prepare(env, line, {1: "S", 2: "S"}, helper=HELPER)
        return {1: "S", 2: "S"}, False
    if where == "clean":
        await env.access(HELPER, RS, line)
        await env.release(line)
        return {}, False
    await env.access(HELPER, RU, line)
    env.agents[HELPER].store(line)
    await env.release(line)
    return {}, True


async def empty_set(env, set_index):
    """Clean-and-invalidate every way of a set, so that only the next line of the set is valid."""
    await maintain(env, CLEAN_INVAL, set_index=set_index, ways=range(env.adapter.ways))


async def check_line(env, opcode, line, where, by_way):
    states, l2_dirty = await setup_line(env, line, where)
    before = list(memory_value(env, line)[0])
    start = env.cycle
    writes_before = len(env.memory.write_log)
    if by_way:
        await maintain(env, opcode, set_index=set_of(env, line), ways=range(env.adapter.ways))
    else:
        await maintain(env, opcode, line=line)
    text = f"{NAMES[opcode]} {'by set and way' if by_way else 'by address'} of a line {where}"
    snoops, writes, final = expected_after(opcode, states, l2_dirty)

    seen = dict(env.snoops_since(start, line))
    assert seen == snoops, f"{text}: snoops {seen}, expected {snoops}"
    written = [entry for entry in env.memory.write_log[writes_before:] if entry[1] == line]
    assert bool(written) == writes, f"{text}: {len(written)} memory writes, expected {int(writes)}"
    held = {agent.port: agent.state[line] for agent in env.agents if line in agent.state}
    assert held == final, f"{text}: final states {held}, expected {final}"

    # memory holds the latest value after a write, and its old value after an invalidate
    words = memory_value(env, line)[0]
    if opcode == INVALIDATE:
        assert words == before, f"{text}: memory changed"
        env.check.write(line, words)
    else:
        assert words == env.check.value(line)[0], f"{text}: memory does not hold the latest value"

    # a later read misses exactly when the line was dropped
    await env.release(line)
    probe = env.cycle
    await env.access(HELPER, RS, line)
    missed = bool(env.memory_reads_since(probe, line))
    assert missed == (opcode != CLEAN), f"{text}: later read {'missed' if missed else 'hit'}"
    await env.release(line)


@cocotb.test()
async def maint_by_address(dut):
    env = await started(dut)
    for opcode in (CLEAN, INVALIDATE, CLEAN_INVAL):
        for index, where in enumerate(("M", "E", "S", "clean", "dirty")):
            await check_line(env, opcode, env.fresh_line(index % env.adapter.sets), where, by_way=False)
    await env.finish()


@cocotb.test()
async def maint_by_set_way(dut):
    env = await started(dut)
    for opcode in (CLEAN, INVALIDATE, CLEAN_INVAL):
        for index, where in enumerate(("M", "E", "S", "clean", "dirty")):
            set_index = index % env.adapter.sets
            await empty_set(env, set_index)
            await check_line(env, opcode, env.fresh_line(set_index), where, by_way=True)
    await env.finish()


@cocotb.test()
async def maint_invalid_way_and_miss(dut):
    """Operations on an invalid way or an absent line do nothing and complete."""
    env = await started(dut)
    for opcode in (CLEAN, INVALIDATE, CLEAN_INVAL):
        for set_index in range(env.adapter.sets):
            await empty_set(env, set_index)
            start = env.cycle
            writes_before = len(env.memory.write_log)
            await maintain(env, opcode, set_index=set_index, ways=range(env.adapter.ways))
            await maintain(env, opcode, line=env.fresh_line(set_index))
            assert not any(entry[0] >= start and entry[1] == "snp" for agent in env.agents for entry in agent.log), (
                f"{NAMES[opcode]} of an empty set snooped")
            assert len(env.memory.write_log) == writes_before, f"{NAMES[opcode]} of an empty set wrote memory"
    results = env.adapter.maint.results
    assert results and not any(retried for *_, retried in results[-4:]), "operations were not decided"
    await env.finish()


@cocotb.test()
async def maint_active_transaction(dut):
    """An operation behind a miss in flight waits for it and then applies to the line."""
    env = await started(dut, read_latency=(150, 150))
    for opcode in (CLEAN, INVALIDATE, CLEAN_INVAL):
        for by_way in (False, True):
            set_index = 1
            await empty_set(env, set_index)
            line = env.fresh_line(set_index)
            request = env.agents[1].issue(RU, line)
            await env.cycles(30)
            assert request.finished is None, "the miss finished before the operation was sent"
            start = env.cycle
            if by_way:
                # the miss has taken a way but its fill has not arrived, so that way counts as invalid
                await maintain(env, opcode, set_index=set_index, ways=range(env.adapter.ways))
                assert request.finished is None, "the operation by set and way waited for the miss"
                await env.run(request)
                assert env.agents[1].state.get(line) == "M", "the operation touched a way being filled"
            else:
                lanes = env.adapter.maint
                lanes.issue(opcode, line=line)
                await env.run(request)
                await env.wait_for(lanes.idle, LIMIT, "operation behind a miss")
                granted = request.finished
                snoops = [entry for entry in env.agents[1].log if entry[1] == "snp" and entry[3] == line
                          and entry[0] >= start]
                assert snoops and snoops[0][0] > granted, "the operation did not wait for the miss"
                expected = SnpOp.DOWN if opcode == CLEAN else SnpOp.INV
                assert snoops[0][2] == expected, f"{NAMES[opcode]} sent {snoops[0][2]}"
                if opcode == INVALIDATE:
                    env.check.write(line, memory_value(env, line)[0])
            await env.release(line)
    await env.finish()


@cocotb.test()
async def maint_victim_buffer(dut):
    """A line whose dirty copy is only in the victim buffer completes after its write is answered."""
    env = await started(dut, write_latency=(200, 200))
    answered = {}
    memory = env.memory
    original = memory.next_write_done

    def next_write_done(cycle):
        done = original(cycle)
        if done is not None:
            answered.setdefault(cycle, []).append(done[0])
        return done

    memory.next_write_done = next_write_done
    occurred = 0
    for opcode in (CLEAN, INVALIDATE, CLEAN_INVAL):
        set_index = 2
        await empty_set(env, set_index)
        await env.cycles(400)
        line = env.fresh_line(set_index)
        await env.access(HELPER, RU, line)
        env.agents[HELPER].store(line)
        await env.release(line)

        # fill every way of the set, so that the dirty line becomes a victim
        others = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
        for other in others:
            await env.access(0, RS, other)
        writes = [entry for entry in memory.write_log if entry[1] == line]
        assert writes, "the dirty line was not evicted"
        start = env.cycle
        before = len(answered)
        await maintain(env, opcode, line=line)
        done = env.cycle
        open_write = memory.writes_open and line in memory.writes_open.values()
        assert not open_write, f"{NAMES[opcode]} completed with the victim write of {line:#x} unanswered"
        if any(start <= cycle <= done for cycle in answered):
            occurred += 1
        assert len(answered) >= before
        assert memory_value(env, line)[0] == env.check.value(line)[0], "the victim data did not reach memory"
        for other in others:
            await env.release(other)
    assert occurred, "no operation waited for a victim write"
    await env.finish()


@cocotb.test()
async def maint_meets_traffic(dut):
    """Operations by address interleaved with reads and writes of the same lines."""
    env = await started(dut)
    lines = [env.fresh_line(index % env.adapter.sets) for index in range(6)]
    lanes = env.adapter.maint
    for round_index in range(12):
        requests = []
        for port, line in enumerate(lines[:4]):
            agent = env.agents[port]
            if line in agent.busy:
                continue
            state = agent.state.get(line)
            if state in ("E", "M"):
                agent.store(line)
                requests.append(agent.drop(line))
            elif state is None:
                requests.append(agent.issue(RU if round_index % 2 else RS, line))
        opcode = (CLEAN, CLEAN_INVAL, CLEAN)[round_index % 3]
        for line in lines:
            lanes.issue(opcode, line=line)
        await env.run(*requests)
        await env.wait_for(lanes.idle, LIMIT, "operations under traffic")
        for line in lines:
            await env.release(line)
    await env.finish()


@cocotb.test()
async def maint_write_error(dut):
    """A clean whose memory write is answered with an error still completes."""
    env = await started(dut)
    line = env.fresh_line(3)
    await env.access(HELPER, RU, line)
    env.agents[HELPER].store(line)
    await env.release(line)
    env.memory.write_errors.add(line)
    before = list(memory_value(env, line)[0])
    writes_before = len(env.memory.write_log)
    await maintain(env, CLEAN, line=line)
    written = [entry for entry in env.memory.write_log[writes_before:] if entry[1] == line]
    assert written, "the clean wrote nothing"
    assert memory_value(env, line)[0] == before, "a failed write changed memory"
    env.memory.write_errors.discard(line)

    # the line stays valid and clean in the L2, so the data survives in the cache
    probe = env.cycle
    await env.access(HELPER, RS, line)
    assert not env.memory_reads_since(probe, line), "the clean dropped the line"
    await env.release(line)
    await env.finish()


async def watch_turns(dut, pipe, counts):
    """Issues of the pipe while the other source waits. A line operation waits at the head of
    the pipe's maintenance queue, and a new request as the arbiter's choice."""
    unit = dut._id(f"g_pipe[{pipe}]", extended=False)._id("u_pipe", extended=False)
    while True:
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        operation_waits = int(unit.maint_head_valid.value)
        request_waits = int(unit.arb_pipe_valid_i.value)
        if int(unit.pipe_arb_take_o.value) and operation_waits:
            counts["passed"] += 1
        if int(unit.maint_pop.value) and request_waits:
            counts["taken"] += 1


@cocotb.test()
async def maint_alternates_with_requests(dut):
    """Line operations and new requests offered to one pipe together are issued in turn."""
    env = await started(dut)
    lanes = env.adapter.maint
    pipe = 0
    counts = {"passed": 0, "taken": 0}
    cocotb.start_soon(watch_turns(dut, pipe, counts))
    sets = [index for index in range(env.adapter.sets) if index & 1 == pipe]
    owned = {port: [env.fresh_line(sets[(port + index) % len(sets)]) for index in range(2)]
             for port in range(env.adapter.ports)}
    spare = [env.fresh_line(sets[index % len(sets)]) for index in range(4)]
    targets = [line for lines in owned.values() for line in lines] + spare
    for round_index in range(16):
        requests = []
        for port, lines in owned.items():
            agent = env.agents[port]
            for line in lines:
                if line in agent.busy:
                    continue
                state = agent.state.get(line)
                if state in ("E", "M"):
                    agent.store(line)
                    requests.append(agent.drop(line))
                elif state is None:
                    requests.append(agent.issue(RU if (round_index + port) % 2 else RS, line))
        for index, line in enumerate(targets):
            lanes.issue(CLEAN if (round_index + index) % 2 else CLEAN_INVAL, line=line)
        await env.run(*requests)
        await env.wait_for(lanes.idle, LIMIT, "operations alternating with requests")
    for line in targets:
        await env.release(line)

    # both kinds must have been issued while the other kind was waiting at the same pipe
    passed = counts["passed"]
    taken = counts["taken"]
    dut._log.info(f"pipe {pipe}: {passed} requests issued past a waiting operation, "
                  f"{taken} operations issued past a waiting request")
    assert passed >= 16, f"only {passed} requests were issued while an operation waited"
    assert taken >= 16, f"only {taken} operations were issued while a request waited"
    await env.finish()


@cocotb.test()
async def way_masks_rewritten_under_traffic(dut):
    """Port masks apply to the allocations decided after a rewrite, also one made while misses are open."""
    env = await started(dut, read_latency=(60, 80))
    adapter = env.adapter
    set_index = 2
    mover, keeper = 0, 1
    adapter.set_port_mask(mover, 0b01)
    adapter.set_port_mask(keeper, 0b10)

    async def kept(line):
        probe = env.cycle
        await env.access(keeper, RS, line)
        await env.release(line)
        return not env.memory_reads_since(probe, line)

    # the keeper's line stays while the other port misses in its own way
    held = env.fresh_line(set_index)
    await env.access(keeper, RS, held)
    await env.release(held)
    for _ in range(4):
        line = env.fresh_line(set_index)
        await env.access(mover, RU, line)
        env.agents[mover].store(line)
        await env.release(line)
    assert await kept(held), "a miss confined to way 0 evicted the line in way 1"

    # the masks are swapped while misses of the moving port are open
    lines = [env.fresh_line(set_index) for _ in range(6)]
    requests = [env.agents[mover].issue(RS, line) for line in lines]
    await env.cycles(20)
    open_at_swap = sum(1 for request in requests if request.finished is None)
    adapter.set_port_mask(mover, 0b10)
    adapter.set_port_mask(keeper, 0b01)
    swapped = env.cycle
    await env.run(*requests)
    for line in lines:
        await env.release(line)
    decided_after = sum(1 for request in requests if request.finished > swapped + 4)
    dut._log.info(f"{open_at_swap} misses open at the rewrite, {decided_after} finished after it")
    assert open_at_swap >= 2 and decided_after >= 2, "the rewrite did not meet open misses"
    assert not await kept(held), "misses after the rewrite did not allocate in way 1"

    # the keeper's new way holds its line against the moving port
    held = env.fresh_line(set_index)
    await env.access(keeper, RS, held)
    await env.release(held)
    for _ in range(4):
        line = env.fresh_line(set_index)
        await env.access(mover, RS, line)
        await env.release(line)
    assert await kept(held), "after the rewrite a miss of the moving port evicted the keeper's way"
    await env.finish()


@cocotb.test()
async def invalidate_meets_confined_misses(dut):
    """Requests of every port chained behind an invalidate of a line in the only way open to port 0."""
    env = await started(dut)
    adapter = env.adapter
    lanes = adapter.maint
    confined = adapter.ways - 1
    all_ways = (1 << adapter.ways) - 1
    adapter.set_port_mask(0, 1 << confined)
    for port in range(1, adapter.ports):
        adapter.set_port_mask(port, all_ways & ~(1 << confined))

    async def after_snoop(port, line, requests, busy):
        while env.agents[port].state.get(line) is not None:
            await env.cycles(1)
        busy[port] = int(dut.bank_maint_busy_o.value)
        requests[port] = env.agents[port].issue(RS, line)

    # port 0 refetches the line it lost to the snoop, and the other ports follow at a growing distance
    first_behind = 0
    for offset in range(TRIALS):
        line = env.fresh_line(1)
        await env.access(0, RS, line)
        await env.access(1, RS, line)
        holders = {port for port, agent in enumerate(env.agents) if line in agent.state}
        assert holders == {0, 1}, f"{line:#x} held by {holders}"
        start = env.cycle
        lanes.issue(INVALIDATE, line=line)
        requests, busy = {}, {}
        tasks = [cocotb.start_soon(after_snoop(port, line, requests, busy)) for port in (0, 1)]
        await env.cycles(offset)
        for port in range(2, adapter.ports):
            requests[port] = env.agents[port].issue(RS, line)
        for task in tasks:
            await task
        await env.run(*requests.values(), limit=LIMIT)
        await env.wait_for(lanes.idle, LIMIT, "invalidate completion")

        # port 0 is sent first while the operation holds the line, and misses into its only way
        confined_request = requests[0]
        sent_first = all(confined_request.issued < request.issued for port, request in requests.items() if port)
        if busy[0] and sent_first and env.memory_reads_since(confined_request.issued, line):
            first_behind += 1
        assert env.memory_reads_since(start, line), f"offset {offset}: the invalidated line was not read again"
        await env.release(line)
    dut._log.info(f"{first_behind} of {TRIALS} trials had port 0 first behind the operation")
    assert first_behind >= 2, f"port 0 was first behind the operation in {first_behind} trials"
    await env.finish()


@cocotb.test()
async def back_invalidate_meets_confined_miss(dut):
    """A read of a line from the port confined to its way, sent while a miss of another line of the
    set back-invalidates it from that way. In every other trial a port free to use any way reads the
    line just ahead, so that the confined read can chain behind its refill."""
    env = await started(dut)
    adapter = env.adapter
    tracker = dut.u_tracker
    confined = adapter.ways - 1
    reader, owner, misser, companion = 0, 1, 2, 3
    for port in (reader, owner, misser):
        adapter.set_port_mask(port, 1 << confined)
    trackers = adapter.trackers
    line_bits = len(tracker.trk_vline_o) // trackers
    phase_bits = len(tracker.phase_q) // trackers

    def field(value, index, bits):
        return (value >> (index * bits)) & ((1 << bits) - 1)

    # replays while the victim lock of the line is held, and chained entries of the confined read
    state = {"trial": None, "line": None, "locked": False, "request": None}
    locked_replays = [0]
    chained_trials = set()

    def watch(name, index):
        if name == "replay" and index == PKG.ReplayWaysBusy and state["locked"]:
            locked_replays[0] += 1

    async def sample():
        while True:
            await env.cycles(1)
            line = state["line"]
            if line is None:
                continue
            locks = int(tracker.trk_vlock_o.value)
            victims = int(tracker.trk_vline_o.value)
            state["locked"] = any((locks >> entry) & 1 and field(victims, entry, line_bits) == line
                                  for entry in range(trackers))
            request = state["request"]
            if request is None or request.finished is not None:
                continue
            phases = int(tracker.phase_q.value)
            lines = int(tracker.line_q.value)
            sources = int(tracker.src_q.value)
            if any(field(phases, entry, phase_bits) == PHASE_CHAINED and field(lines, entry, line_bits) == line
                   and field(sources, entry, PKG.SrcW) == reader for entry in range(trackers)):
                chained_trials.add(state["trial"])

    adapter.event_listeners.append(watch)
    sampler = cocotb.start_soon(sample())
    met, met_and_chained = 0, 0
    for trial in range(2 * TRIALS):
        offset = trial // 2
        held = env.fresh_line(1)
        await env.access(owner, RU, held)
        env.agents[owner].store(held)
        new = env.fresh_line(1)
        state.update(trial=trial, line=held)
        replays_before = locked_replays[0]

        # the miss takes the confined way and back-invalidates the line, whose reads follow
        start = env.cycle
        requests = [env.agents[misser].issue(RU, new)]
        await env.cycles(offset)
        if trial % 2:
            requests.append(env.agents[companion].issue(RS, held))
            await env.cycles(1)
        state["request"] = env.agents[reader].issue(RS, held)
        requests.append(state["request"])
        await env.run(*requests, limit=LIMIT)

        snooped = (owner, SnpOp.INV) in env.snoops_since(start, held)
        assert snooped, f"trial {trial}: the miss did not back-invalidate"
        # with the companion in flight a replay under the lock may be either read's
        if locked_replays[0] > replays_before:
            if trial % 2:
                met_and_chained += trial in chained_trials
            else:
                met += 1
        state.update(trial=None, line=None, locked=False, request=None)
        await env.release(held)
        await env.release(new)
    sampler.cancel()
    adapter.event_listeners.remove(watch)

    dut._log.info(f"{met} of {TRIALS} lone confined reads met the back-invalidation in flight, and "
                  f"{met_and_chained} of {TRIALS} behind a companion met it and were then chained")
    assert met >= 4, f"only {met} lone confined reads met the back-invalidation in flight"
    assert met_and_chained >= 2, f"only {met_and_chained} confined reads met the lock and were then chained"
    await env.finish()
