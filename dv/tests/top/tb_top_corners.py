import cocotb

from tb.l1_model import L1Config, Load, Store
from tb.protocol import LINE_BYTES, SnpOp, line_of
from top_common import WAYS, confine, fill_set, finish, snooped, start_env

# request offsets in cycles, tried in this order by the crossing tests
SWEEP = [-3, -2, -1, 0, 1, 2, 3] + list(range(-12, -3)) + list(range(4, 24))

@cocotb.test()
async def upgrade_loses_race(dut):
    env = await start_env(dut)
    for trial, offset in enumerate([0, 0, 1, 2, 3, 0, 1, 0]):
        addr = 0x50_0000 + trial * LINE_BYTES
        await env.execute(0, Load(addr))
        await env.execute(1, Load(addr))
        env.l1s[0].submit(Store(addr, 0x100 + trial))
        await env.cycles(offset)
        env.l1s[1].submit(Store(addr + 8, 0x200 + trial))
        await env.wait_idle()
    lost = sum(env.l1s[port].stats.counts.get("upgrade_with_data", 0) for port in (0, 1))
    won = sum(env.l1s[port].stats.counts.get("grant_m_no_data", 0) for port in (0, 1))
    dut._log.info(f"upgrades won {won}, lost and granted with data {lost}")
    assert lost > 0, "no upgrade lost its race"
    await finish(env)


@cocotb.test()
async def snoop_meets_writeback(dut):
    env = await start_env(dut)
    for trial, offset in enumerate(range(-3, 4)):
        for opcode in ("load", "store"):
            addr = 0x60_0000 + (trial * 2 + (opcode == "store")) * LINE_BYTES
            line = line_of(addr)
            await env.execute(0, Store(addr, 0x300 + trial))
            request = Load(addr) if opcode == "load" else Store(addr + 8, 0x400 + trial)
            if offset < 0:
                env.l1s[1].submit(request)
                await env.cycles(-offset)
                env.l1s[0].evict(line)
            else:
                env.l1s[0].evict(line)
                await env.cycles(offset)
                env.l1s[1].submit(request)
            await env.wait_idle()
    stale = env.l1s[0].stats.counts.get("write_back_ack", 0)
    dut._log.info(f"writebacks taken {env.l1s[0].stats.counts.get('write_back_go', 0)}, stale {stale}")
    assert stale > 0, "no snoop met a writeback in flight"
    await finish(env)


@cocotb.test()
async def forward_meets_evict(dut):
    env = await start_env(dut)
    crossings = 0
    trials = 0
    # the offsets are swept until a SnpFwd has found its holder already evicted
    for trial, offset in enumerate(SWEEP):
        addr = 0x70_0000 + trial * LINE_BYTES
        line = line_of(addr)
        await env.execute(0, Load(addr))
        assert env.l1s[0].state_of(line) == "E"
        start = env.cycle
        if offset < 0:
            env.l1s[1].submit(Store(addr, 0x500 + trial))
            await env.cycles(-offset)
            env.l1s[0].evict(line)
        else:
            env.l1s[0].evict(line)
            await env.cycles(offset)
            env.l1s[1].submit(Store(addr, 0x500 + trial))
        await env.wait_idle()
        trials += 1
        crossings += sum(1 for entry in snooped(env.l1s[0], line, SnpOp.FWD, start) if entry[3] == "I")
        if crossings >= 2:
            break
    dut._log.info(f"SnpFwd found the holder already evicted {crossings} times in {trials} trials")
    assert crossings > 0, f"no SnpFwd met an Evict in flight in {trials} trials"
    await finish(env)


@cocotb.test()
async def back_invalidation_while_request_waits(dut):
    env = await start_env(dut)
    for trial, opcode in enumerate(("load", "store")):
        addr = 0x80_0000 + trial * LINE_BYTES
        line = line_of(addr)
        await env.execute(0, Store(addr, 0x600 + trial))

        # hold the owner's answers so that the back-invalidation stays in flight
        env.ports[0].paused.add("srsp")
        start = env.cycle
        hit = await fill_set(env, 1, addr, 1, WAYS + 4, stop=lambda: bool(snooped(env.l1s[0], line, SnpOp.INV, start)))
        assert hit is not None, "the modified line was never chosen as a victim"
        waiting = Load(addr) if opcode == "load" else Store(addr + 8, 0x700 + trial)
        env.l1s[2].submit(waiting)
        await env.cycles(60)
        assert not waiting.done, "request completed while the back-invalidation was unanswered"
        env.ports[0].paused.discard("srsp")
        await env.wait_idle()
        assert waiting.done
        if opcode == "load":
            assert waiting.result == 0x600 + trial, hex(waiting.result)
        assert env.l1s[0].state_of(line) == "I"
    await finish(env)


@cocotb.test()
async def writeback_crossing(dut):
    tiny = L1Config(sets=1, ways=1, misses=1, writebacks=1)
    env = await start_env(dut, l1_config=[tiny, tiny] + [L1Config()] * 6)
    crossings = 0
    trials = 0
    # each store evicts the line that the other port is about to ask for; the offsets are
    # swept until a snoop has reached a port whose WriteBack of that line is in flight
    for trial, offset in enumerate([0, 0, 1, 2, 3, 5] + [offset for offset in SWEEP if offset >= 0]):
        first = 0x90_0000 + trial * 2 * LINE_BYTES
        second = first + LINE_BYTES
        await env.execute(0, Store(first, 0x800 + trial))
        await env.execute(1, Store(second, 0x900 + trial))
        start = env.cycle
        env.l1s[0].submit(Store(second + 8, 0xA00 + trial))
        await env.cycles(offset)
        env.l1s[1].submit(Store(first + 8, 0xB00 + trial))
        await env.wait_idle()
        trials += 1
        crossings += sum(1 for entry in snooped(env.l1s[0], line_of(first), since=start) if entry[4])
        crossings += sum(1 for entry in snooped(env.l1s[1], line_of(second), since=start) if entry[4])
        if crossings >= 2:
            break
    dut._log.info(f"a snoop met a WriteBack in flight {crossings} times in {trials} trials")
    assert crossings > 0, f"no snoop met a WriteBack in flight in {trials} trials"
    await finish(env)


@cocotb.test()
async def victim_refill_and_evict(dut):
    env = await start_env(dut)
    addr = 0xA0_0000
    line = line_of(addr)

    def hold_writes(held):
        for model in env.axi:
            model.config.w_ready = 0.0 if held else 1.0

    # dirty in the L2 only
    await confine(env, range(4))
    await env.execute(0, Store(addr, 0xC01))
    env.l1s[0].evict(line)
    await env.wait_idle()

    # first eviction to a victim entry that cannot drain
    hold_writes(True)
    await fill_set(env, 1, addr, 1, WAYS + 4, stop=lambda: any(line in model.writes_open for model in env.axi))
    assert any(line in model.writes_open for model in env.axi), "the dirty line was never evicted"

    # a miss may refill from the waiting entry, or wait for its write
    refill = Store(addr + 8, 0xC02)
    env.l1s[2].submit(refill)
    for _ in range(1_000):
        await env.cycles(1)
        if refill.done:
            break
    refilled = refill.done
    dut._log.info("miss refilled from the waiting victim entry" if refilled else "miss waited for the victim write")
    if not refilled:
        hold_writes(False)
        while not refill.done:
            await env.cycles(10)
        hold_writes(True)

    # written and evicted again while the first write, or a second one, waits
    env.l1s[2].evict(line)
    await env.cycles(50)
    await fill_set(env, 1, addr, WAYS + 5, WAYS + 4)
    await env.cycles(200)
    hold_writes(False)
    await env.wait_idle()
    seen = await env.execute(3, Load(addr + 8))
    assert seen.result == 0xC02, hex(seen.result)
    await finish(env)
