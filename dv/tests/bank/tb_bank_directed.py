import itertools

import cocotb

from tb.bank_env import needs, prepare, started
from tb.bank_pkg import PKG
from tb.protocol import DatOp, ReqOp, RspOp, SnpOp, Status

RS, RU, UP, WB, EV = (ReqOp.READ_SHARED, ReqOp.READ_UNIQUE, ReqOp.UPGRADE, ReqOp.WRITE_BACK, ReqOp.EVICT)


def store_if_owner(env, port, line):
    if env.agents[port].state.get(line) in ("E", "M"):
        env.agents[port].store(line)


async def release_all(env, *lines):
    for line in lines:
        await env.release(line)


@cocotb.test()
async def directory_table(dut):
    env = await started(dut)
    p, q, r = 0, 1, 2

    # request, set-up states, expected snoops, expected answer, memory read, final states
    cases = [
        (RS, "miss", {}, {}, DatOp.GRANT_E, True, {p: "E"}),
        (RS, "l2", {}, {}, DatOp.GRANT_E, False, {p: "E"}),
        (RS, "l2", {q: "S", r: "S"}, {}, DatOp.GRANT_S, False, {p: "S", q: "S", r: "S"}),
        (RS, "l2", {q: "E"}, {q: SnpOp.DOWN}, DatOp.GRANT_S, False, {p: "S", q: "S"}),
        (RS, "l2", {q: "M"}, {q: SnpOp.DOWN}, DatOp.GRANT_S, False, {p: "S", q: "S"}),
        (RU, "miss", {}, {}, DatOp.GRANT_M, True, {p: "M"}),
        (RU, "l2", {}, {}, DatOp.GRANT_M, False, {p: "M"}),
        (RU, "l2", {q: "S", r: "S"}, {q: SnpOp.INV, r: SnpOp.INV}, DatOp.GRANT_M, False, {p: "M"}),
        (RU, "l2", {q: "E"}, {q: SnpOp.FWD}, DatOp.GRANT_M, False, {p: "M"}),
        (RU, "l2", {q: "M"}, {q: SnpOp.FWD}, DatOp.GRANT_M, False, {p: "M"}),
        (UP, "l2", {p: "S", q: "S"}, {q: SnpOp.INV}, RspOp.GRANT_M_NO_DATA, False, {p: "M"}),
        (UP, "l2", {p: "S"}, {}, RspOp.GRANT_M_NO_DATA, False, {p: "M"}),
        (EV, "l2", {p: "E"}, {}, RspOp.EVICT_ACK, False, {}),
        (EV, "l2", {p: "S", q: "S"}, {}, RspOp.EVICT_ACK, False, {q: "S"}),
        (WB, "l2", {p: "M"}, {}, RspOp.WRITE_BACK_GO, False, {}),
    ]
    for index, (op, where, states, snoops, answer, reads, final) in enumerate(cases):
        line = env.fresh_line(index % env.adapter.sets)
        if where == "l2":
            await env.access(3, RS, line)
            await env.release(line)
        await prepare(env, line, states, helper=3)
        start = env.cycle
        request = await env.access(p, op, line)
        seen = dict(env.snoops_since(start, line))
        where_text = f"{op.name} with {states or 'no holder'} ({where})"
        assert seen == snoops, f"{where_text}: snoops {seen}, expected {snoops}"
        assert request.answer == answer, f"{where_text}: answered {request.answer}, expected {answer.name}"
        assert request.status == Status.OK, f"{where_text}: status {request.status}"
        assert bool(env.memory_reads_since(start, line)) == reads, f"{where_text}: memory read mismatch"
        held = {agent.port: agent.state[line] for agent in env.agents if line in agent.state}
        assert held == final, f"{where_text}: final states {held}, expected {final}"
        store_if_owner(env, p, line)
        await env.release(line)

        # a later read proves the directory and the data
        await env.access(3, RS, line)
        await env.release(line)
    await env.finish()


@cocotb.test()
async def atomic_unsupported(dut):
    env = await started(dut)
    line = env.fresh_line(1)
    await env.access(0, RU, line)
    value = env.agents[0].store(line)
    start = env.cycle
    # a misaligned word is refused without a snoop
    request = env.agents[1].issue(ReqOp.ATOMIC, line, offset=3, amo_op=1, operand=5)
    await env.run(request)
    assert request.answer == RspOp.ATOMIC_RESULT and request.status == Status.UNSUPPORTED, (
        f"Atomic answered {request.answer} status {request.status}")
    assert env.agents[0].state.get(line) == "M" and not env.snoops_since(start, line), "Atomic had an effect"
    assert env.agents[0].data[line][0] == value
    await env.release(line)
    await env.access(1, RS, line)
    await env.finish()


PAIR_OPS = [RS, RU, UP, WB, EV]


def pair_states(op_a, op_b):
    need_a, need_b = needs(op_a), needs(op_b)
    if "SE" in (need_a, need_b):
        other = need_b if need_a == "SE" else need_a
        pick = {"I": "E", "S": "S"}.get(other)
        if pick is None:
            return None
        need_a = pick if need_a == "SE" else need_a
        need_b = pick if need_b == "SE" else need_b
        if need_a == need_b == "E":
            need_a = need_b = "S"
    if need_a in ("E", "M") and need_b != "I" or need_b in ("E", "M") and need_a != "I":
        return None
    return {0: need_a, 1: need_b}


@cocotb.test()
async def same_line_pairs(dut):
    """Back-to-back same-line requests from two ports in every feasible pair of request types."""
    env = await started(dut, ready_rate=1.0, srsp_rate=1.0)
    count = 0
    for (op_a, op_b), distance in itertools.product(itertools.product(PAIR_OPS, repeat=2), range(5)):
        states = pair_states(op_a, op_b)
        if states is None or distance > 2 and {op_a, op_b} - {RS, RU, UP}:
            continue
        line = env.fresh_line(count % env.adapter.sets)
        count += 1
        if count % 2:
            await env.access(3, RS, line)
            await env.release(line)
        await prepare(env, line, {port: state for port, state in states.items() if state != "I"}, helper=3)
        first = env.agents[0].issue(op_a, line)
        if distance:
            await env.cycles(distance)
        second = env.agents[1].issue(op_b, line)
        await env.run(first, second)
        for port in (0, 1):
            store_if_owner(env, port, line)
        await env.release(line)
        await env.access(2, RS, line)
        await env.release(line)
    assert count >= 20
    await env.finish()


@cocotb.test()
async def ack_cycle(dut):
    """A same-line request lands around the cycle in which the holder's acknowledgment arrives."""
    env = await started(dut, ready_rate=1.0, srsp_rate=1.0, egress_delay=(0, 0))
    for offset in range(-6, 9):
        for op in (RS, RU):
            line = env.fresh_line(offset % env.adapter.sets)
            await env.access(2, RS, line)
            await env.release(line)
            env.agents[0].hold_acks = True
            grant = await env.access(0, RS, line)
            assert grant.answer == DatOp.GRANT_E
            if offset < 0:
                second = env.agents[1].issue(op, line)
                await env.cycles(-offset)
                env.agents[0].release_acks()
            else:
                env.agents[0].release_acks()
                if offset:
                    await env.cycles(offset)
                second = env.agents[1].issue(op, line)
            await env.run(second, limit=2000)
            third = env.agents[2].issue(RS, line)
            await env.run(third, limit=2000)
            store_if_owner(env, 1, line)
            await env.release(line)
    await env.finish()


@cocotb.test()
async def same_set_distance(dut):
    """Same-set different-line operations at distances of 0 to 4 cycles keep both directory rows."""
    env = await started(dut, ready_rate=1.0, srsp_rate=1.0, egress_delay=(0, 0))
    count = 0
    for distance, op_x, op_y in itertools.product(range(5), (RS, RU), (RS, RU)):
        set_index = count % env.adapter.sets
        count += 1
        line_x, line_y = env.fresh_line(set_index), env.fresh_line(set_index)
        for line in (line_x, line_y):
            await env.access(2, RS, line)
            await env.release(line)
        first = env.agents[0].issue(op_x, line_x)
        if distance:
            await env.cycles(distance)
        second = env.agents[1].issue(op_y, line_y)
        await env.run(first, second)

        # each new holder writes, then another port must see both values
        store_if_owner(env, 0, line_x)
        store_if_owner(env, 1, line_y)
        start = env.cycle
        await env.access(2, RS, line_x)
        await env.access(3, RS, line_y)
        assert (0, SnpOp.DOWN) in env.snoops_since(start, line_x), (
            f"distance {distance}: port 0 lost ownership of {line_x:#x}")
        assert (1, SnpOp.DOWN) in env.snoops_since(start, line_y), (
            f"distance {distance}: port 1 lost ownership of {line_y:#x}")
        await release_all(env, line_x, line_y)
    await env.finish()


async def fill_set_owned(env, port, set_index):
    """The port owns, dirty, every way of one set."""
    lines = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
    for line in lines:
        await env.access(port, RU, line)
        env.agents[port].store(line)
    return lines


async def wait_snoop(env, port, lines, limit=3000):
    agent = env.agents[port]
    await env.wait_for(lambda: any(snoop.line in lines for _, snoop in agent.snoops), limit,
                       f"back-invalidation snoop at port {port}")
    return next(snoop for _, snoop in agent.snoops if snoop.line in lines)


@cocotb.test()
async def back_invalidation_waits(dut):
    """A request to a modified line being back-invalidated waits for the snoop answer."""
    env = await started(dut)
    for op in (RS, RU):
        set_index = 1 if op == RS else 2
        owned = await fill_set_owned(env, 0, set_index)
        env.agents[0].hold_snoops = True
        miss = env.agents[1].issue(RS, env.fresh_line(set_index))
        snoop = await wait_snoop(env, 0, owned)
        assert snoop.opcode == SnpOp.INV, f"back-invalidation sent {snoop.opcode.name}"
        assert snoop.id >> 6 == env.adapter.bank
        waiting = env.agents[2].issue(op, snoop.line)
        await env.cycles(60)
        assert waiting.finished is None, "request to the victim line finished before the back-invalidation"
        env.agents[0].release_snoops()
        await env.run(miss, waiting)
        store_if_owner(env, 2, snoop.line)
        for line in owned + [miss.line]:
            await env.release(line)
    await env.finish()


@cocotb.test()
async def back_invalidation_sharers(dut):
    """Back-invalidation of a line shared by two ports and dirty in the L2, with an Upgrade waiting."""
    env = await started(dut)
    set_index = 3
    lines = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
    for line in lines:
        await env.access(0, RU, line)
        env.agents[0].store(line)
        await env.release(line)
        await env.access(0, RS, line)
        await env.access(1, RS, line)
    env.agents[0].hold_snoops = True
    env.agents[1].hold_snoops = True
    miss = env.agents[2].issue(RS, env.fresh_line(set_index))
    snoop = await wait_snoop(env, 0, lines)
    upgrade = env.agents[1].issue(UP, snoop.line)
    await env.cycles(40)
    env.agents[0].release_snoops()
    env.agents[1].release_snoops()
    await env.run(miss, upgrade)
    assert upgrade.answer == DatOp.GRANT_M, f"Upgrade after losing S answered {upgrade.answer}"
    store_if_owner(env, 1, snoop.line)
    for line in lines + [miss.line]:
        await env.release(line)
    await env.access(3, RS, snoop.line)
    await env.finish()


@cocotb.test()
async def upgrade_race(dut):
    """An Upgrade ordered after another port's ReadUnique becomes GrantM with data."""
    env = await started(dut, ready_rate=1.0, srsp_rate=1.0)
    lost = 0
    for distance, rival in itertools.product(range(-2, 4), (RU, UP)):
        line = env.fresh_line(distance % env.adapter.sets)
        await prepare(env, line, {0: "S", 1: "S"}, helper=3)
        if distance > 0:
            first = env.agents[1].issue(rival, line)
            await env.cycles(distance)
            second = env.agents[0].issue(UP, line)
        else:
            second = env.agents[0].issue(UP, line)
            if distance:
                await env.cycles(-distance)
            first = env.agents[1].issue(rival, line)
        await env.run(first, second)
        for request in (first, second):
            if request.op == UP and request.answer == DatOp.GRANT_M:
                lost += 1
        for port in (0, 1):
            store_if_owner(env, port, line)
        await env.release(line)
        await env.access(2, RS, line)
        await env.release(line)
    assert lost, "no Upgrade lost its race"

    # the Upgrade reaches the bank only after the rival owns the line
    line = env.fresh_line(1)
    await prepare(env, line, {0: "S", 1: "S"}, helper=3)
    env.adapter.request_gate[0].hold = True
    upgrade = env.agents[0].issue(UP, line)
    await env.run(env.agents[1].issue(RU, line))
    env.agents[1].store(line)
    start = env.cycle
    env.adapter.request_gate[0].hold = False
    await env.run(upgrade)
    assert upgrade.answer == DatOp.GRANT_M, f"late Upgrade answered {upgrade.answer}"
    assert (1, SnpOp.FWD) in env.snoops_since(start, line), "the owner was not snooped with SnpFwd"
    await env.release(line)
    await env.finish()


@cocotb.test()
async def snoop_meets_writeback(dut):
    """A snoop crosses the holder's WriteBack; the data reaches the requester exactly once."""
    env = await started(dut)
    for distance, op in itertools.product(range(-3, 4), (RS, RU)):
        line = env.fresh_line(distance % env.adapter.sets)
        await prepare(env, line, {0: "M"}, helper=3)
        if distance >= 0:
            writeback = env.agents[0].writeback(line)
            await env.cycles(distance)
            read = env.agents[1].issue(op, line)
        else:
            read = env.agents[1].issue(op, line)
            await env.cycles(-distance)
            writeback = env.agents[0].writeback(line)
        await env.run(writeback, read)
        store_if_owner(env, 1, line)
        await env.release(line)
        await env.access(2, RS, line)
        await env.release(line)
    await env.finish()


@cocotb.test()
async def writeback_ack_after_snoop(dut):
    """WriteBackAck is held until the snoop that needs the data has been answered, with snp stalled."""
    env = await started(dut)
    for op in (RU, RS):
        line = env.fresh_line(0)
        await prepare(env, line, {0: "M"}, helper=3)
        env.adapter.snp_ready[0].hold = True
        read = env.agents[1].issue(op, line)
        await env.cycles(30)
        writeback = env.agents[0].writeback(line)
        await env.cycles(80)
        assert writeback.finished is None, "WriteBack answered while its snoop was still in the bank"
        env.adapter.snp_ready[0].hold = False
        await env.run(read, writeback)
        assert writeback.answer == RspOp.WRITE_BACK_ACK, f"crossing WriteBack answered {writeback.answer.name}"
        store_if_owner(env, 1, line)
        await env.release(line)

    # the same with a back-invalidation
    owned = await fill_set_owned(env, 0, 1)
    env.adapter.snp_ready[0].hold = True
    miss = env.agents[1].issue(RS, env.fresh_line(1))
    await env.cycles(60)
    writebacks = [env.agents[0].writeback(line) for line in owned]
    await env.cycles(80)
    env.adapter.snp_ready[0].hold = False
    await env.run(miss, *writebacks)
    await env.release(miss.line)
    await env.finish()


@cocotb.test()
async def forward_meets_evict(dut):
    """SnpFwd crossing an Evict: the holder answers without data and the grant carries the L2 copy."""
    env = await started(dut)
    for distance in range(-3, 4):
        line = env.fresh_line(distance % env.adapter.sets)
        await env.access(0, RU, line)
        env.agents[0].store(line)
        await env.release(line)
        await env.access(0, RS, line)
        assert env.agents[0].state[line] == "E"
        if distance >= 0:
            evict = env.agents[0].evict(line)
            await env.cycles(distance)
            read = env.agents[1].issue(RU, line)
        else:
            read = env.agents[1].issue(RU, line)
            await env.cycles(-distance)
            evict = env.agents[0].evict(line)
        await env.run(evict, read)
        assert read.answer == DatOp.GRANT_M
        store_if_owner(env, 1, line)
        await env.release(line)
    await env.finish()


@cocotb.test()
async def writeback_crossing(dut):
    """Two ports with one WriteBack each and crossing ReadUniques all complete."""
    env = await started(dut)
    for distance in range(0, 4):
        line_x = env.fresh_line(0)
        line_y = env.fresh_line(1)
        await prepare(env, line_x, {0: "M"}, helper=3)
        await prepare(env, line_y, {1: "M"}, helper=3)
        writeback_x = env.agents[0].writeback(line_x)
        writeback_y = env.agents[1].writeback(line_y)
        if distance:
            await env.cycles(distance)
        read_y = env.agents[0].issue(RU, line_y)
        read_x = env.agents[1].issue(RU, line_x)
        await env.run(writeback_x, writeback_y, read_x, read_y)
        store_if_owner(env, 1, line_x)
        store_if_owner(env, 0, line_y)
        await release_all(env, line_x, line_y)
    await env.finish()


async def make_l2_dirty(env, line, port=0):
    await env.access(port, RU, line)
    env.agents[port].store(line)
    await env.release(line)


@cocotb.test()
async def victim_refill_and_evict(dut):
    """A victim refilled and evicted again while W is held keeps one copy of its line."""
    env = await started(dut)
    set_index = 2
    line_x = env.fresh_line(set_index)
    await make_l2_dirty(env, line_x)
    env.adapter.mem_wdat_ready.hold = True

    # evict x, refill it, write it, evict it again
    others = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
    await env.run(*[env.agents[1].issue(RS, line) for line in others])
    await env.release(others[0])
    await make_l2_dirty(env, line_x, port=2)
    more = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
    misses = [env.agents[3].issue(RS, line) for line in more]
    await env.cycles(100)
    late = env.agents[1].issue(RS, line_x)
    await env.cycles(100)
    env.adapter.mem_wdat_ready.hold = False
    await env.run(*misses, late)
    assert env.adapter.events_of("victim_hit"), "no miss refilled from the victim buffer"
    for line in [line_x] + others + more:
        await env.release(line)
    await env.access(0, RS, line_x)
    await env.finish()


@cocotb.test()
async def victim_hit_after_write(dut):
    """A miss sent after the memory write of its victim entry refills from the entry."""
    env = await started(dut, write_latency=(400, 400))
    memory = env.memory
    clean_and_invalidate = 14
    requests = []
    accept_write = memory.accept_write

    def on_write(cycle, line, tag):
        requests.append((cycle, line, line in memory.writes_open.values()))
        accept_write(cycle, line, tag)

    memory.accept_write = on_write
    for set_index, how in ((1, "eviction"), (2, "clean-and-invalidate")):
        line_x = env.fresh_line(set_index)
        await make_l2_dirty(env, line_x)
        fillers = []
        if how == "eviction":
            fillers = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
            misses = [env.agents[1].issue(RS, line) for line in fillers]
        else:
            env.adapter.maint.issue(clean_and_invalidate, line=line_x)
        await env.wait_for(lambda: any(entry[1] == line_x for entry in requests), 2000,
                           f"write request of the {how} victim")
        sent = [entry[0] for entry in requests if entry[1] == line_x][0]
        await env.cycles(4)
        hits = env.adapter.events_of("victim_hit")
        start = env.cycle
        load = await env.access(2, RS, line_x)
        assert sent < start, f"{how}: the write request was not seen before the load"
        assert line_x in memory.writes_open.values(), f"{how}: the write was answered before the grant"
        assert load.finished - start < 100, f"{how}: the load took {load.finished - start} cycles"
        assert not env.memory_reads_since(start, line_x), f"{how}: the load read memory"
        assert env.adapter.events_of("victim_hit") == hits + 1, f"{how}: no victim hit counted"

        # written back and evicted again while the first write is open, the line is written second
        if how == "eviction":
            await env.run(*misses)
            await env.release(line_x)
            await make_l2_dirty(env, line_x, port=2)
            others = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
            await env.run(*[env.agents[3].issue(RS, line) for line in others])
            await env.wait_for(lambda: len([entry for entry in requests if entry[1] == line_x]) == 2, 2000,
                               "write request of the second eviction")
            second = [entry for entry in requests if entry[1] == line_x][1]
            assert second[2], "the second write did not meet the open first write"
            fillers += others
        await env.wait_for(env.adapter.maint.idle, 5000, f"{how} completion")
        await env.release(line_x)
        await release_all(env, *fillers)
        await env.drain()

        # memory ends with the newest data, which a miss after the second eviction returns
        assert memory.line(line_x)[0] == env.check.value(line_x)[0], f"{how}: memory does not hold the newest data"
        start = env.cycle
        await env.access(0, RS, line_x)
        missed = bool(env.memory_reads_since(start, line_x))
        assert missed == (how == "eviction"), f"{how}: the last read {'missed' if missed else 'hit'}"
        await env.release(line_x)
    await env.finish()


@cocotb.test()
async def memory_order_behind_victim(dut):
    """A miss on a line whose victim write is still queued reads memory only after the write."""
    env = await started(dut)
    for hold in ("aw", "w"):
        set_index = 1
        line_x = env.fresh_line(set_index)
        await make_l2_dirty(env, line_x)
        gate = env.adapter.mem_wr_ready if hold == "aw" else env.adapter.mem_wdat_ready
        gate.hold = True
        fillers = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
        await env.run(*[env.agents[1].issue(RS, line) for line in fillers])
        read = env.agents[2].issue(RS, line_x)
        await env.cycles(150)
        gate.hold = False
        await env.run(read)
        for line in fillers + [line_x]:
            await env.release(line)
    await env.finish()


@cocotb.test()
async def double_bit_dirty_victim(dut):
    """A double-bit error on a dirty victim reaches memory as WUSER poison and is logged."""
    env = await started(dut)
    set_index = 0
    line_x = env.fresh_line(set_index)
    await env.access(0, RU, line_x)
    words = env.agents[0].store(line_x)
    await env.cycles(20)
    word = 5
    env.adapter.inject = {"enable": 1, "double_bit": 1, "word": word}
    await env.release(line_x)
    fillers = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
    await env.run(*[env.agents[1].issue(RS, line) for line in fillers])
    await env.drain()

    writes = [entry for entry in env.memory.write_log if entry[1] == line_x]
    assert writes, "dirty victim never written to memory"
    _, _, _, written, poison = writes[-1]
    assert poison == 1 << word, f"victim written with poison {poison:#04x}, expected word {word}"
    assert all(written[index] == words[index] for index in range(8) if index != word)
    kinds = [report.kind for _, report in env.adapter.err_reports if report.line == line_x]
    assert PKG.ErrEccUncorrected in kinds, f"no uncorrectable error logged for {line_x:#x}: {kinds}"

    # the poisoned word comes back poisoned, and survives a store and a WriteBack
    env.check.write(line_x, words, poison=1 << word)
    for line in fillers:
        await env.release(line)
    await env.access(2, RU, line_x)
    env.agents[2].store(line_x)
    await env.release(line_x)
    fillers = [env.fresh_line(set_index) for _ in range(env.adapter.ways)]
    await env.run(*[env.agents[1].issue(RS, line) for line in fillers])
    await env.drain()
    writes = [entry for entry in env.memory.write_log if entry[1] == line_x]
    assert writes[-1][4] == 1 << word, f"rewritten line lost its poison: {writes[-1][4]:#04x}"
    for line in fillers:
        await env.release(line)
    await env.finish()


def corrected(env):
    return sum(count for (name, _), count in env.adapter.event_totals.items() if name == "ecc_corrected")


@cocotb.test()
async def single_bit_corrected(dut):
    """A single-bit error is corrected on the read, counted once and written back corrected."""
    env = await started(dut)
    line = env.fresh_line(1)
    await env.access(0, RU, line)
    env.agents[0].store(line)
    await env.cycles(20)
    env.adapter.inject = {"enable": 1, "double_bit": 0, "word": 2}
    await env.release(line)
    await env.cycles(20)

    await env.access(1, RS, line)
    await env.release(line)
    await env.cycles(20)
    assert corrected(env) == 1, f"{corrected(env)} corrections counted for one single-bit error"
    await env.access(2, RS, line)
    await env.release(line)
    await env.cycles(20)
    assert corrected(env) == 1, "the corrected line was not written back"
    await env.finish()


@cocotb.test()
async def memory_read_error(dut):
    """A read error gives a bus-error grant and no allocation; the memory interface logs it, not the bank."""
    env = await started(dut)
    line = env.fresh_line(0)
    env.memory.read_errors.add(line)
    failed = await env.access(0, RS, line)
    assert failed.status == Status.BUS_ERROR, f"read error answered {failed.status}"
    assert line not in env.agents[0].state
    await env.cycles(50)
    logged = [report.line for _, report in env.adapter.err_reports if report.kind == PKG.ErrMemRead]
    assert not logged, f"bank logged read errors {logged}, which the memory interface already logs"

    # the line was not allocated, so the next request reads memory again
    env.memory.read_errors.clear()
    start = env.cycle
    await env.access(0, RS, line)
    assert env.memory_reads_since(start, line), "failed line was allocated"
    await env.release(line)
    await env.finish()


@cocotb.test()
async def memory_write_error(dut):
    """A write error on a dirty victim completes the write; the memory interface logs it, not the bank."""
    env = await started(dut)
    line = env.fresh_line(0)
    await make_l2_dirty(env, line)
    env.memory.write_errors.add(line)
    fillers = [env.fresh_line(0) for _ in range(env.adapter.ways)]
    await env.run(*[env.agents[1].issue(RS, filler) for filler in fillers])
    await env.drain()
    written = [entry for entry in env.memory.write_log if entry[1] == line]
    assert written, f"dirty victim {line:#x} was never written"
    logged = [report.line for _, report in env.adapter.err_reports if report.kind == PKG.ErrMemWrite]
    assert not logged, f"bank logged write errors {logged}, which the memory interface already logs"
    for filler in fillers:
        await env.release(filler)

    # memory kept the old value, so the line is forgotten by the checker
    env.check.latest.pop(line, None)
    env.check.history.pop(line, None)
    env.memory.write_log[:] = [entry for entry in env.memory.write_log if entry[1] != line]
    await env.finish()


@cocotb.test()
async def resource_limits(dut):
    """Tracker full and every way of a set busy are retried, never dropped."""
    env = await started(dut, read_latency=(150, 250))
    trackers = env.adapter.trackers

    # more misses than trackers
    lines = [env.fresh_line(index % env.adapter.sets) for index in range(trackers + 6)]
    requests = [env.agents[index % env.adapter.ports].issue(RS, line) for index, line in enumerate(lines)]
    await env.run(*requests)
    assert env.replays(PKG.ReplayNoTracker), "tracker never full"
    for line in lines:
        await env.release(line)

    # more misses to one set than it has ways
    lines = [env.fresh_line(3) for _ in range(env.adapter.ways + 2)]
    requests = [env.agents[index % env.adapter.ports].issue(RU, line) for index, line in enumerate(lines)]
    await env.run(*requests)
    assert env.replays(PKG.ReplayWaysBusy), "never found every way busy"
    for line in lines:
        await env.release(line)
    await env.finish()


@cocotb.test()
async def prefetch_without_tracker(dut):
    """A prefetch that finds only the demand reserve of trackers free is dropped, never replayed."""
    env = await started(dut, read_latency=(400, 400))
    adapter = env.adapter
    reserve = min(PKG.PrefetchReserve, adapter.trackers - 1)

    # demand misses hold every tracker but the reserve while memory answers
    lines = [env.fresh_line(index % adapter.sets) for index in range(adapter.trackers - reserve)]
    requests = [env.agents[index % adapter.ports].issue(RS, line) for index, line in enumerate(lines)]
    await env.wait_for(lambda: all(env.memory_reads_since(0, line) for line in lines), 1000, "every demand miss allocated")

    line = env.fresh_line(1)
    queue = adapter.req_queues[adapter.ports + 1][(line >> 2) & 1]
    start = env.cycle
    replays = env.replays(PKG.ReplayNoTracker)
    adapter.enqueue_prefetch(line, 0)
    await env.wait_for(lambda: not queue, 200, "the prefetch taken from its queue")
    await env.cycles(8)
    assert all(request.finished is None for request in requests), "a demand miss ended before the prefetch was decided"
    await env.run(*requests)
    await env.cycles(200)
    assert env.replays(PKG.ReplayNoTracker) == replays, "the prefetch was replayed for want of a tracker"
    assert not env.memory_reads_since(start, line), "the prefetch read memory once the trackers were free"

    # with every tracker free the same prefetch fills the line
    start = env.cycle
    adapter.enqueue_prefetch(line, 0)
    await env.wait_for(lambda: env.memory_reads_since(start, line), 1000, "the prefetch with every tracker free")
    await env.cycles(500)
    await release_all(env, *lines)
    await env.finish()


@cocotb.test()
async def subbank_full(dut):
    """Hits to one data sub-bank with both dat lanes stalled fill its queue."""
    env = await started(dut)
    sets = [index * PKG.NumSubbanks for index in range(4)]
    lines = [env.fresh_line(set_index) for set_index in sets for _ in range(4)]
    for line in lines:
        await env.access(0, RS, line)
        await env.release(line)

    for ready in env.adapter.dat_ready:
        ready.hold = True
    requests = [env.agents[index % env.adapter.ports].issue(RS, line) for index, line in enumerate(lines)]
    await env.cycles(300)
    for ready in env.adapter.dat_ready:
        ready.hold = False
    await env.run(*requests)
    assert env.replays(PKG.ReplaySubbankFull), "sub-bank queue never full"
    for line in lines:
        await env.release(line)
    await env.finish()


@cocotb.test()
async def way_partition(dut):
    """Misses of a port confined to one way never evict a line of another port's way."""
    env = await started(dut)
    set_index = 2
    env.adapter.set_port_mask(0, 0b01)
    env.adapter.set_port_mask(1, 0b10)
    kept = env.fresh_line(set_index)
    await env.access(1, RS, kept)
    await env.release(kept)

    for _ in range(6):
        line = env.fresh_line(set_index)
        await env.access(0, RU, line)
        env.agents[0].store(line)
        await env.release(line)
    start = env.cycle
    await env.access(1, RS, kept)
    assert not env.memory_reads_since(start, kept), "port 0 evicted a line of port 1's way"
    await env.release(kept)

    # a mask change applies to later allocations only
    env.adapter.set_port_mask(0, 0b11)
    for _ in range(4):
        line = env.fresh_line(set_index)
        await env.access(0, RS, line)
        await env.release(line)
    await env.finish()


@cocotb.test()
async def response_ids(dut):
    """Only GrantMNoData and WriteBackGo carry an id on rsp; the others carry zero."""
    env = await started(dut)
    line = env.fresh_line(0)
    await prepare(env, line, {0: "S", 1: "S"}, helper=3)
    await env.run(env.agents[0].upgrade(line))
    env.agents[0].store(line)
    await env.run(env.agents[0].writeback(line))
    await env.access(1, RS, line)
    await env.run(env.agents[1].evict(line))
    stale = env.fresh_line(1)
    await prepare(env, stale, {2: "M"}, helper=3)
    writeback = env.agents[2].writeback(stale)
    await env.run(writeback, env.agents[3].issue(RU, stale))
    await env.release(stale)
    await env.finish()
    wrong = [(msg.opcode.name, msg.id) for _, _, msg in env.adapter.responses
             if msg.opcode not in (RspOp.GRANT_M_NO_DATA, RspOp.WRITE_BACK_GO) and msg.id]
    assert not wrong, f"rsp messages with a non-zero id: {wrong[:6]}"


@cocotb.test()
async def protocol_error_dropped(dut):
    """A completion acknowledgment for an idle transaction is logged and dropped."""
    env = await started(dut)
    from tb.protocol import SrspMsg, SrspOp
    env.adapter.links[0].srsp.append(SrspMsg(SrspOp.COMP_ACK, (env.adapter.bank << 6) | 1))
    await env.cycles(50)
    kinds = [report.kind for _, report in env.adapter.err_reports]
    assert PKG.ErrProtocol in kinds, f"stray CompAck not logged: {kinds}"
    line = env.fresh_line(0)
    await env.access(1, RU, line)
    await env.release(line)
    await env.finish()


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-traffic, then requests presented during the initialisation walk."""
    env = await started(dut)
    lines = [env.fresh_line(index % env.adapter.sets) for index in range(12)]
    for index, line in enumerate(lines):
        env.agents[index % env.adapter.ports].issue(RU if index % 2 else RS, line)
    await env.cycles(40)

    # the ports and the memory reset with the bank
    await env.reset()
    lines = [env.fresh_line(index % env.adapter.sets) for index in range(8)]
    requests = [env.agents[index % env.adapter.ports].issue(RS, line) for index, line in enumerate(lines)]
    await env.wait_for(lambda: env.adapter.init_done, 2000, "bank_init_done_o after reset")
    await env.run(*requests)
    for line in lines:
        await env.release(line)
    await env.finish()
