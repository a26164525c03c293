import cocotb
from cocotb.triggers import RisingEdge

from tb.l1_model import Atomic, Load, Store
from tb.protocol import AmoOp, Status, line_of
from tb.traffic import lr_sc_counter
from top_common import finish, reads_issued, start_env

INIT_WALK_CYCLES = 256


@cocotb.test()
async def smoke(dut):
    env = await start_env(dut)
    addr = 0x12340
    line = line_of(addr)
    l1 = env.l1s

    # read miss from memory, then a local hit
    before = reads_issued(env)
    first = await env.execute(0, Load(addr))
    assert l1[0].state_of(line) == "E", l1[0].state_of(line)
    assert reads_issued(env) == before + 1
    hit = await env.execute(0, Load(addr + 8))
    assert hit.done_cycle - hit.submit_cycle <= 1
    assert first.result == env.reference.value(addr)

    # second reader downgrades the owner
    await env.execute(1, Load(addr))
    assert (l1[0].state_of(line), l1[1].state_of(line)) == ("S", "S")

    # upgrade from S, then a ReadUnique that takes the line from the M owner
    await env.execute(1, Store(addr, 0xABCD_0001))
    assert (l1[0].state_of(line), l1[1].state_of(line)) == ("I", "M")
    await env.execute(0, Store(addr + 16, 0xABCD_0002))
    assert (l1[0].state_of(line), l1[1].state_of(line)) == ("M", "I")
    assert l1[0].word(addr) == 0xABCD_0001

    # writeback, then a hit in the L2 with no memory read
    assert l1[0].evict(line)
    await env.wait_idle()
    before = reads_issued(env)
    seen = await env.execute(2, Load(addr + 16))
    assert seen.result == 0xABCD_0002
    assert reads_issued(env) == before
    assert l1[2].state_of(line) == "E"

    # clean eviction and a read after it
    assert l1[2].evict(line)
    await env.wait_idle()
    seen = await env.execute(3, Load(addr))
    assert seen.result == 0xABCD_0001
    await finish(env)


@cocotb.test()
async def three_processor_sequence(dut):
    env = await start_env(dut)
    addr = 0x2_0000
    line = line_of(addr)
    p1, p2, p3 = 1, 2, 3
    l1 = env.l1s

    def states():
        return tuple(l1[port].state_of(line) for port in (p1, p2, p3))

    def counts():
        return {
            "reads": reads_issued(env),
            "p1_data": l1[p1].stats.counts.get("snp_data_sent", 0),
            "p3_data": l1[p3].stats.counts.get("snp_data_sent", 0),
            "snoops": sum(l1[port].stats.counts.get(name, 0) for port in (p1, p2, p3) for name in ("snp_inv", "snp_down", "snp_fwd")),
        }

    def changes(before):
        after = counts()
        return {name: after[name] - before[name] for name in after}

    # P1 reads u: exclusive, from memory
    before = counts()
    await env.execute(p1, Load(addr))
    assert states() == ("E", "I", "I"), states()
    assert changes(before)["reads"] == 1

    # P3 reads u: both shared, from the L2 after a clean downgrade of P1
    before = counts()
    await env.execute(p3, Load(addr))
    delta = changes(before)
    assert states() == ("S", "I", "S"), states()
    assert delta["reads"] == 0 and delta["p1_data"] == 0 and delta["snoops"] == 1, delta

    # P3 writes u: upgrade, P1 invalidated
    before = counts()
    await env.execute(p3, Store(addr, 7))
    delta = changes(before)
    assert states() == ("I", "I", "M"), states()
    assert l1[p3].stats.counts.get("grant_m_no_data", 0) == 1
    assert delta["reads"] == 0 and delta["snoops"] == 1, delta

    # P1 reads u: supplied by P3's cache
    before = counts()
    seen = await env.execute(p1, Load(addr))
    delta = changes(before)
    assert seen.result == 7
    assert states() == ("S", "I", "S"), states()
    assert delta["reads"] == 0 and delta["p3_data"] == 1, delta

    # P2 reads u: from the L2, no snoop
    before = counts()
    seen = await env.execute(p2, Load(addr))
    delta = changes(before)
    assert seen.result == 7
    assert states() == ("S", "S", "S"), states()
    assert delta["reads"] == 0 and delta["snoops"] == 0, delta
    await finish(env)


@cocotb.test()
async def first_access_after_reset(dut):
    env = await start_env(dut)
    addr = 0x3_0040
    await env.execute(0, Store(addr, 0x5555))
    await env.wait_idle()

    # the block comes back empty, so the store above is lost unless written back
    await env.reset(10)
    released = env.cycle
    for port in range(8):
        env.l1s[port].submit(Load(addr + 8 * port))
    first_credit = None
    for _ in range(INIT_WALK_CYCLES * 4):
        await RisingEdge(dut.clk_i)
        if env.l1s[0].started:
            first_credit = env.cycle
            break
    assert first_credit is not None, "no req credit after reset"
    assert first_credit - released >= INIT_WALK_CYCLES, f"credit {first_credit - released} cycles after reset"
    await env.wait_idle()
    for port in range(8):
        sent = [latency for latency in env.latencies if latency[0] == port]
        assert sent, f"port {port} request not answered"
    await finish(env)


@cocotb.test()
async def io_port_held_during_initialisation(dut):
    env = await start_env(dut)
    await env.reset(10)
    for cycle in range(INIT_WALK_CYCLES):
        await RisingEdge(dut.clk_i)
        ready = [int(getattr(dut, f"s_io_axi_{name}ready").value) for name in ("aw", "w", "ar")]
        assert ready == [0, 0, 0], f"I/O slave ready (aw, w, ar) = {ready} {cycle} cycles after reset"
    await env.wait_started()
    await finish(env)


@cocotb.test()
async def atomic_result(dut):
    env = await start_env(dut)
    addr = 0x5_0000
    line = line_of(addr)
    await env.execute(0, Store(addr, 41))

    # the atomic takes the owner's dirty data and leaves the line with no holder
    result = await env.execute(1, Atomic(addr, AmoOp.ADD, 1))
    assert (result.status, result.result) == (Status.OK, 41), (result.status, result.result)
    assert [l1.state_of(line) for l1 in env.l1s] == ["I"] * 8
    seen = await env.execute(2, Load(addr))
    assert seen.result == 42 and env.l1s[2].state_of(line) == "E", (seen.result, env.l1s[2].state_of(line))

    # 32-bit compare-and-swap on the upper half, failing and then succeeding
    failed = await env.execute(3, Atomic(addr + 4, AmoOp.CAS, 0xAAAA, compare=1, size64=False))
    assert (failed.status, failed.result) == (Status.OK, 0), (failed.status, failed.result)
    swapped = await env.execute(3, Atomic(addr + 4, AmoOp.CAS, 0xAAAA, compare=0, size64=False))
    assert (swapped.status, swapped.result) == (Status.OK, 0), (swapped.status, swapped.result)

    # a misaligned atomic has no effect
    refused = await env.execute(4, Atomic(addr + 4, AmoOp.ADD, 1))
    assert (refused.status, refused.result) == (Status.UNSUPPORTED, 0), (refused.status, refused.result)
    seen = await env.execute(5, Load(addr))
    assert seen.result == 0x0000_AAAA_0000_002A, hex(seen.result)
    await finish(env)


@cocotb.test()
async def lr_sc_counter_exact(dut):
    env = await start_env(dut)
    counter = 0x6_0000
    await env.execute(0, Store(counter, 0))
    await env.wait_idle()
    for l1 in env.l1s:
        l1.run(lr_sc_counter(counter, 10))
    await finish(env, limit=60_000)
    seen = await env.execute(0, Load(counter))
    assert seen.result == 80, seen.result
    for l1 in env.l1s:
        assert l1.stats.counts.get("store", 0) >= 10
