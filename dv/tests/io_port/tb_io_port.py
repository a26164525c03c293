import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotbext.axi import AxiBurstType, AxiLockType, AxiResp

from io_env import FIXED, INCR, INIT_CYCLES, SLVERR, WRAP, IoEnv
from io_model import STATUS_OK, bank_of

WRAP_BEATS = (2, 4, 8, 16)


def legal_burst(rng, burst):
    size = rng.randrange(5)
    step = 1 << size
    if burst == WRAP:
        beats = rng.choice(WRAP_BEATS)
        total = beats * step
        page = rng.randrange(16) << 12
        addr = page + rng.randrange(0x1000 // step) * step
        return addr, beats, size
    beats = rng.randint(1, 16) if burst == FIXED else rng.choice((1, 2, 3, 5, 8, 16, 37, 64, 256))
    page = rng.randrange(16) << 12
    span = beats * step if burst == INCR else step
    if span > 0x1000:
        beats = 0x1000 // step
        span = 0x1000
    offset = rng.randrange(0x1000 - span + 1)
    return page + offset, beats, size


@cocotb.test()
async def bursts_every_type(dut):
    env = IoEnv(dut, 101, latency=(2, 30))
    await env.start()
    written = []
    for round_index in range(60):
        burst = (FIXED, INCR, WRAP)[round_index % 3]
        addr, beats, size = legal_burst(env.rng, burst)
        strobe = ("random", "all", "none")[round_index % 7 % 3]
        env.write_burst(round_index % 4, addr, beats, size, burst, strobe=strobe)
        written.append((addr, beats, size, burst))
        if round_index % 8 == 7:
            await env.drain()
    # wrapping bursts that leave their first line and come back to it
    for awid, (addr, beats, size) in enumerate(((0xC120, 16, 4), (0xC1B8, 16, 3), (0xD070, 8, 4))):
        env.write_burst(awid, addr, beats, size, WRAP)
        written.append((addr, beats, size, WRAP))
    await env.drain()
    env.compare_memory()
    for index, (addr, beats, size, burst) in enumerate(written):
        env.read_burst(index % 5, addr, beats, size, burst)
        if index % 6 == 5:
            await env.drain()
    await env.drain()
    env.check()
    assert env.b_seen == len(written), env.b_seen
    dut._log.info(f"bank model {env.model.stats}, stimulus {dict(env.stats)}")
    for case in ("line_revisits", "fixed_multi", "empty_beats", "full_lines", "partial_lines"):
        assert env.stats[case] > 0, f"no {case} in the stimulus"


@cocotb.test()
async def backpressure_every_channel(dut):
    env = IoEnv(dut, 102, latency=(1, 60), pop_rate=0.5, commit_rate=0.5, ready_rate=0.6)
    await env.start()
    env.pause_all(0.4)
    regions = [0x10000 * (k + 1) for k in range(4)]
    for round_index in range(40):
        awid = round_index % 4
        base = regions[awid] + ((round_index * 0x140) & 0xFFF)
        burst = (INCR, WRAP, FIXED)[round_index % 3]
        _, beats, size = legal_burst(env.rng, burst)
        if burst == WRAP:
            base -= base % (beats << size)
        elif burst == INCR:
            beats = min(beats, (0x1000 - (base & 0xFFF)) >> size)
        env.write_burst(awid, base, max(beats, 1), size, burst)
    await env.drain()
    env.compare_memory()
    for round_index in range(40):
        base = regions[round_index % 4] + ((round_index * 0x140) & 0xFFF)
        base -= base % 64
        env.read_burst(round_index % 3, base, min(12, (0x1000 - (base & 0xFFF)) // 16), 4, INCR)
    await env.drain()
    env.check()
    assert env.model.stats["commits"] > 0
    held = {name: env.held[name] for name in ("aw", "w", "b", "ar", "r")}
    held.update({name: env.model.stats[name] for name in ("pops_held", "commits_held")})
    assert all(held.values()), f"a channel was never held: {held}"


@cocotb.test()
async def per_id_write_order(dut):
    env = IoEnv(dut, 103, latency=(1, 80))
    await env.start()
    lines = [0x20000 + 64 * k for k in range(48)]
    for k, line_addr in enumerate(lines):
        env.write_burst(7, line_addr, 4, 4, INCR, strobe="all")
        env.write_burst(9, 0x30000 + 64 * k, 2, 3, INCR)
    await env.drain()
    env.check()
    assert len(env.model.commits) == 96
    # readies came back out of order, so the port held commits back
    assert env.model.stats["ready_ahead"] > 10, env.model.stats


@cocotb.test()
async def same_line_write_waits(dut):
    env = IoEnv(dut, 104, latency=(40, 40))
    await env.start()
    for k in range(6):
        line_addr = 0x40000 + 64 * (k % 2)
        env.write_burst(k % 3, line_addr + 8 * k, 1, 3, INCR, strobe="all")
        env.write_burst((k + 1) % 3, line_addr, 4, 4, INCR)
    await env.drain()
    env.compare_memory()
    env.check()
    assert env.waits >= 4, f"a younger write to a line waited {env.waits} times"


@cocotb.test()
async def read_error_and_poison(dut):
    env = IoEnv(dut, 105, latency=(3, 20))
    await env.start()
    error_line = 0x50040 >> 6
    poison_line = 0x50100 >> 6
    env.model.read_errors.add(error_line)
    env.model.poison[poison_line] = 0b0010_0100
    env.read_burst(1, 0x50000, 16, 4, INCR)
    env.read_burst(2, 0x50100, 16, 2, INCR)
    env.read_burst(3, 0x50108, 1, 3, INCR)
    env.read_burst(3, 0x50100, 8, 3, WRAP)
    await env.drain()
    env.check()
    assert env.r_beats == 16 + 16 + 1 + 8
    assert env.r_errors > 0 and env.r_errors < env.r_beats, env.r_errors
    # a partial write clears the poison of whole words it writes and keeps the rest
    env.write_burst(4, 0x50110, 1, 3, INCR, strobe="all")
    env.write_burst(4, 0x50128, 1, 2, INCR, strobe="all")
    await env.drain()
    assert env.model.poison[poison_line] == 0b0010_0000, bin(env.model.poison[poison_line])
    env.read_burst(5, 0x50100, 4, 4, INCR)
    await env.drain()
    env.check()


@cocotb.test()
async def failed_fill_answers_slverr(dut):
    env = IoEnv(dut, 106, latency=(3, 20))
    await env.start()
    env.model.fill_fail.add(0x60040 >> 6)
    failed = env.write_burst(2, 0x60000, 16, 4, INCR)
    partial = env.write_burst(2, 0x60040, 1, 2, INCR, strobe="all")
    full = env.write_burst(3, 0x60040, 4, 4, INCR, strobe="all")
    await env.drain()
    env.compare_memory()
    env.check()
    assert failed.resp == SLVERR and partial.resp == SLVERR
    assert full.resp != SLVERR
    assert any(status != STATUS_OK for _, _, status in env.model.commits)


@cocotb.test()
async def exclusive_and_class(dut):
    env = IoEnv(dut, 107)
    await env.start(raw=False)
    master = env.master
    for page in range(4):
        addr = 0x70000 + (page << 12)
        payload = bytes((page * 17 + k) & 0xFF for k in range(64))
        written = await master.write(addr, payload, awid=page, lock=AxiLockType.EXCLUSIVE, user=page)
        assert written.resp == AxiResp.OKAY, written.resp
        read = await master.read(addr, 64, arid=page, lock=AxiLockType.EXCLUSIVE, user=page)
        assert read.resp == AxiResp.OKAY, read.resp
        assert read.data == payload
    env.check()
    assert env.model.stats["writes"] == 4 and env.model.stats["reads"] == 4
    for page in range(4):
        line = (0x70000 + (page << 12)) >> 6
        assert env.model.classes.get(line) == page, f"page {page} class {env.model.classes.get(line)}"


async def stream(env, write, ids, lines, base):
    master = env.master
    tasks = []
    per_id = lines // len(ids)
    for index, awid in enumerate(ids):
        addr = base + index * per_id * 64
        if write:
            payload = bytes((addr + k) & 0xFF for k in range(per_id * 64))
            tasks.append(cocotb.start_soon(master.write(addr, payload, awid=awid, user=(addr >> 12) & 3)))
        else:
            tasks.append(cocotb.start_soon(master.read(addr, per_id * 64, arid=awid, user=(addr >> 12) & 3)))
    return tasks


async def measure(env, write_ids, read_ids, lines=256, middle=False):
    dut = env.dut
    counts = {"w": 0, "r": 0}
    first = {}
    last = {}
    cycles = {"w": [], "r": []}
    running = True

    async def count():
        while running:
            await FallingEdge(dut.clk_i)
            for name in ("w", "r"):
                handshake = getattr(dut, f"s_axi_{name}valid_{'i' if name == 'w' else 'o'}").value and getattr(
                    dut, f"s_axi_{name}ready_{'o' if name == 'w' else 'i'}"
                ).value
                if handshake:
                    counts[name] += 1
                    cycles[name].append(env.cycle)
                    first.setdefault(name, env.cycle)
                    last[name] = env.cycle

    counter = cocotb.start_soon(count())
    tasks = []
    if write_ids:
        tasks += await stream(env, True, write_ids, lines, 0x100000)
    if read_ids:
        tasks += await stream(env, False, read_ids, lines, 0x200000)
    for task in tasks:
        await task
    running = False
    await ClockCycles(dut.clk_i, 2)
    counter.cancel()
    if middle:
        # the middle 80% of the beats, leaving out the start and the drain
        rates = {}
        for name, seen in cycles.items():
            if seen:
                low = len(seen) // 10
                high = len(seen) - low - 1
                rates[name] = (high - low) / (seen[high] - seen[low])
        return rates
    return {name: counts[name] / (last[name] - first[name] + 1) for name in counts if name in first}


@cocotb.test()
async def throughput(dut):
    env = IoEnv(dut, 108, latency=(20, 20))
    await env.start(raw=False)
    env.model.pop_rate = 1.0
    results = {}
    results["write one id"] = (await measure(env, [0], []))["w"]
    results["read one id"] = (await measure(env, [], [0]))["r"]
    both = await measure(env, [1], [2])
    results["write with reads, one id each"] = both["w"]
    results["read with writes, one id each"] = both["r"]
    several = await measure(env, [0, 1, 2, 3], [4, 5, 6, 7])
    results["write with reads, four ids each"] = several["w"]
    results["read with writes, four ids each"] = several["r"]
    for name, rate in results.items():
        dut._log.info(f"throughput {name}: {rate:.3f} beats a cycle")
    env.check()
    for name, rate in results.items():
        assert rate >= 0.95, f"{name}: {rate:.3f} beats a cycle"


@cocotb.test()
async def reset_under_traffic(dut):
    env = IoEnv(dut, 109, latency=(5, 40))
    await env.start()
    for k in range(24):
        env.write_burst(k % 4, 0x80000 + 0x100 * k, 16, 4, INCR)
        env.read_burst(k % 3, 0x90000 + 0x100 * k, 16, 4, INCR)
    await ClockCycles(dut.clk_i, 150)
    assert env.model.stats["commits"] > 0 and env.r_beats > 0, "reset came before any traffic"
    assert env.outstanding > 0, "traffic finished before the reset"

    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.init_done_i.value = 0
    for channel in (env.aw, env.w, env.ar, env.b, env.r):
        channel.clear()
    env.clear_bookkeeping()
    await ClockCycles(dut.clk_i, 7)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    # bursts wait on AW, W and AR through initialisation
    env.ref.lines = {line: bytearray(data) for line, data in env.model.memory.lines.items()}
    env.write_burst(5, 0xA0000, 4, 4, INCR, strobe="all")
    env.read_burst(6, 0xB0000, 4, 4, INCR)
    await ClockCycles(dut.clk_i, INIT_CYCLES)
    await FallingEdge(dut.clk_i)
    dut.init_done_i.value = 1
    await Timer(500, unit="ps")
    seen = {
        name: bool(getattr(dut, f"s_axi_{name}valid_i").value and getattr(dut, f"s_axi_{name}ready_o").value)
        for name in ("aw", "ar")
    }
    assert seen == {"aw": True, "ar": True}, f"first cycle after initialisation: {seen}"
    # the first W beat follows its address a cycle later
    await FallingEdge(dut.clk_i)
    assert dut.s_axi_wvalid_i.value and dut.s_axi_wready_o.value, "W not taken in the second cycle"
    await env.drain()
    env.compare_memory()
    env.check()


@cocotb.test()
async def random_mixed_traffic(dut):
    env = IoEnv(dut, 110, latency=(1, 50), pop_rate=0.7, commit_rate=0.7, ready_rate=0.8)
    await env.start()
    env.pause_all(0.2)
    regions = (0x100000, 0x180000)
    previous = []
    for phase in range(4):
        base = regions[phase % 2]
        current = []
        for index in range(60):
            burst = env.rng.choice((INCR, INCR, WRAP, FIXED))
            addr, beats, size = legal_burst(env.rng, burst)
            addr = base + (addr & 0xFFFF)
            env.write_burst(env.rng.randrange(8), addr, beats, size, burst)
            current.append((addr, beats, size, burst))
            if previous:
                read_addr, read_beats, read_size, read_burst = env.rng.choice(previous)
                env.read_burst(env.rng.randrange(8), read_addr, read_beats, read_size, read_burst)
        await env.drain()
        env.compare_memory()
        previous = current
    env.check()
    dut._log.info(f"bank model {env.model.stats}, stimulus {dict(env.stats)}")


# acceptance of writes by the banks


@cocotb.test()
async def write_held_until_accepted(dut):
    env = IoEnv(dut, 111, latency=(2, 30))
    model = env.model
    model.accept_late = (0.3, (30, 150))
    await env.start()

    def next_write_line():
        index = model.stats["writes"]
        if index < len(env.records) and env.records[index].last_beat < env.w_accepted:
            return env.records[index].line
        return None

    model.next_write_line = next_write_line
    # mostly lines of bank 0, so that each write meets the one before it there
    lines = [line for line in range(0x4000, 0x4400) if bank_of(line) == 0][:48]
    others = [line for line in range(0x4400, 0x4800) if bank_of(line) == 2][:16]
    for index, line in enumerate(lines):
        env.write_burst(index % 4, line << 6, 4, 4, INCR, strobe="all" if index % 3 else "random")
        if index % 3 == 0:
            env.write_burst(4 + index % 2, others[index // 3] << 6, 2, 4, INCR)
    await env.drain(limit=60_000)
    env.compare_memory()
    env.check()
    dut._log.info(f"bank model {model.stats}")
    assert model.stats["accepted"] == model.stats["writes"] == len(env.records), model.stats
    assert model.stats["late_accepts"] >= 10, model.stats
    assert model.stats["held"] >= 200, f"writes were held for only {model.stats['held']} cycles"


# completion order across ids


@cocotb.test()
async def slow_id_does_not_block(dut):
    env = IoEnv(dut, 112, latency=(8, 12))
    model = env.model
    await env.start()
    # id 1 meets a partial write's fill and a line modified in an L1, both slow
    slow_base = 0xC0000
    for line in range(slow_base >> 6, (slow_base >> 6) + 2):
        model.line_latency[line] = 300
    slow_write = env.write_burst(1, slow_base, 4, 4, INCR)
    slow_read = env.read_burst(1, slow_base + 64, 4, 4, INCR)
    follow_write = env.write_burst(1, 0xC1000, 4, 4, INCR, strobe="all")
    fast_writes = [env.write_burst(2 + k % 2, 0xD0000 + 64 * k, 4, 4, INCR, strobe="all") for k in range(8)]
    fast_reads = [env.read_burst(2 + k % 2, 0xE0000 + 64 * k, 8, 3, INCR) for k in range(8)]
    await env.drain()
    env.compare_memory()
    env.check()
    b_ahead = env.b_order.index(slow_write)
    r_ahead = env.r_order.index(slow_read)
    dut._log.info(f"B ahead of the slow write {b_ahead}, last R ahead of the slow read {r_ahead}")
    assert all(env.b_order.index(burst) < b_ahead for burst in fast_writes), [b.id for b in env.b_order]
    assert all(env.r_order.index(read) < r_ahead for read in fast_reads), [r.id for r in env.r_order]
    assert env.b_order.index(follow_write) > b_ahead


@cocotb.test()
async def random_multi_id(dut):
    env = IoEnv(dut, 113, latency=(2, 40), pop_rate=0.8, commit_rate=0.8, ready_rate=0.9)
    model = env.model
    await env.start()
    env.pause_all(0.15)
    regions = (0x200000, 0x280000)
    previous = []

    def slow_down(addr):
        if env.rng.random() < 0.15:
            model.line_latency[addr >> 6] = env.rng.randint(150, 300)

    for phase in range(3):
        base = regions[phase % 2]
        current = []
        for _ in range(50):
            burst = env.rng.choice((INCR, INCR, WRAP, FIXED))
            addr, beats, size = legal_burst(env.rng, burst)
            addr = base + (addr & 0xFFFF)
            slow_down(addr)
            # a failed fill that is reported long before an older slow line of its id commits
            if env.rng.random() < 0.1 and not env.open_records.get(addr >> 6):
                model.fill_fail.add(addr >> 6)
            env.write_burst(env.rng.randrange(8), addr, beats, size, burst)
            current.append((addr, beats, size, burst))
            if previous:
                read_addr, read_beats, read_size, read_burst = env.rng.choice(previous)
                slow_down(read_addr)
                env.read_burst(env.rng.randrange(8), read_addr, read_beats, read_size, read_burst)
        await env.drain(limit=20_000)
        env.compare_memory()
        previous = current
    env.check()
    overtakes = {"b": env.overtakes(env.b_order), "r": env.overtakes(env.r_order)}
    dut._log.info(f"overtakes {overtakes}, interleaved R beats {env.stats['r_interleaved']}")
    assert overtakes["b"] > 10 and overtakes["r"] > 10, overtakes
    assert env.stats["r_interleaved"] > 0, "no R beat came between the beats of another id's burst"
    failed = sum(burst.resp == SLVERR for burst in env.b_order)
    assert 0 < failed < len(env.b_order), f"{failed} of {len(env.b_order)} write bursts failed"


@cocotb.test()
async def chain_meets_issue(dut):
    # the next line of an id is recorded in the cycle in which the id's previous
    # line starts its commit read, or is taken for return
    env = IoEnv(dut, 115, latency=(8, 8))
    await env.start()
    seen = {"write": 0, "read": 0}

    async def watch():
        while True:
            await FallingEdge(dut.clk_i)
            for half in ("write", "read"):
                chain = getattr(dut, f"u_{half}").u_id_chain
                if chain.record_i.value and chain.tail_released.value:
                    seen[half] += 1

    cocotb.start_soon(watch())
    for gap in range(40):
        base = 0xF0000 + 0x100 * gap
        env.write_burst(3, base, 4, 4, INCR, strobe="all")
        env.read_burst(3, base + 0x8000, 4, 4, INCR)
        await ClockCycles(dut.clk_i, gap)
        env.write_burst(3, base + 64, 4, 4, INCR, strobe="all")
        env.read_burst(3, base + 0x8040, 4, 4, INCR)
        await env.drain()
    env.compare_memory()
    env.check()
    dut._log.info(f"lines recorded as their id's previous line left: {seen}")
    assert seen["write"] > 0 and seen["read"] > 0, seen


@cocotb.test()
async def b_queue_full(dut):
    # BREADY held low while more one-line bursts finish than B responses can wait
    env = IoEnv(dut, 118, latency=(4, 12))
    await env.start()
    env.b.pause = True
    bursts = [env.write_burst(k % 4, 0x110000 + 64 * k, 4, 4, INCR, strobe="all") for k in range(20)]
    await ClockCycles(dut.clk_i, 600)
    committed = env.model.stats["commits"]
    assert committed == 16, f"{committed} lines committed while BREADY was low, 16 expected"
    env.b.pause = False
    await env.drain()
    env.compare_memory()
    env.check()
    assert env.b_seen == len(bursts), env.b_seen


async def read_misses(dut, seed, latency, floor, middle=False):
    env = IoEnv(dut, seed, latency=latency)
    await env.start(raw=False)
    env.model.pop_rate = 1.0
    results = {}
    results["one id"] = (await measure(env, [], [0], middle=middle))["r"]
    results["four ids"] = (await measure(env, [], [4, 5, 6, 7], middle=middle))["r"]
    for name, rate in results.items():
        dut._log.info(f"throughput read misses, latency {latency}, {name}: {rate:.3f} beats a cycle")
    env.check()
    for name, rate in results.items():
        assert rate >= floor, f"{name}: {rate:.3f} beats a cycle"
    return env


@cocotb.test()
async def read_miss_throughput(dut):
    # every line answers as a miss does at the top level, 165 cycles after its pop
    env = await read_misses(dut, 114, (165, 165), 0.95)
    assert env.model.stats["reads_in_flight"] > 32, env.model.stats


@cocotb.test()
async def read_miss_jitter_throughput(dut):
    # miss latencies spread over 40 cycles, as memory gives them at the top level;
    # the middle 80% of the beats leaves out the start, where no line is ahead yet
    env = await read_misses(dut, 117, (150, 190), 1.0, middle=True)
    # more lines in flight than the slowest miss needs at one line every four cycles
    assert env.model.stats["reads_in_flight"] > 56, env.model.stats


@cocotb.test()
async def read_txn_busy_in_bank(dut):
    # the lowest free read tag carries a txn that a slow line of the same bank still holds
    env = IoEnv(dut, 116, latency=(280, 320))
    await env.start()
    skipped = 0

    async def watch():
        nonlocal skipped
        while True:
            await FallingEdge(dut.clk_i)
            if dut.u_read.request.value:
                free = int(dut.u_read.free_q.value)
                lowest = (free & -free).bit_length() - 1
                skipped += int(dut.u_read.free_tag.value) != lowest

    cocotb.start_soon(watch())
    lines = env.rng.sample(range(0x3000, 0x3400), 56)
    for index, line in enumerate(lines):
        env.read_burst(index % 6, line << 6, 4, 4, INCR)
    await env.drain()
    env.check()
    dut._log.info(f"requests that passed over a free tag whose txn was busy in their bank: {skipped}")
    assert env.r_beats == 4 * len(lines)
    assert skipped > 0, "every request took the lowest free tag"
