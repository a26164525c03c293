from collections import Counter

import cocotb

from tb.axi_memory import MemoryConfig
from tb.l1_model import Fence, L1Config, Load, Store
from tb.protocol import LINE_BYTES, NUM_PORTS, bank_of, line_of, pipe_of
from tb.top_env import TopEnv
from tb.traffic import ValueSource, shared_traffic
from top_common import finish, reads_issued, start_env

MAINT_CMD = 0x0300
MAINT_ADDR_LO = 0x0304
MAINT_STATUS = 0x0310
MAINT_BUSY = 1 << 0
MAINT_WRITE_ERROR = 1 << 1
IRQ_STATUS = 0x0080
IRQ_ENABLE = 0x0084
IRQ_ENABLE_RESET = 0x7E
IRQ_MAINT_DONE = 1 << 8
ERR_INFO = 0x0088
ERR_ADDR_LO = 0x008C
CNT_MEM_WRITE_ERR = 0x00AC
KIND_MEM_WRITE = 3
KIND_MAINT = 6
FLUSH = 0x23
CLEAN_BY_ADDR = 0x01
CAPACITY_LINES = (2 << 20) // LINE_BYTES
SETS = 512
FILL_BASE = 0x8000_0000
TRAFFIC_BASE = 0x1000_0000
TRAFFIC_LINES = 512
FILL_L1 = L1Config(sets=64, ways=2, misses=24, writebacks=8, rsp_credits=8, dat_credits=15, snp_credits=8)

# A walk issues one operation per lookup pipe and cycle, so a clean flush takes at least the 32,768
# ways over eight pipes. A dirty line leaves over one of the two memory masters at one 32-byte beat a
# cycle each, which is one line a cycle for the block. Each bound allows a quarter more for snoops,
# re-entries and returned operations.
PIPES = 8
CLEAN_FLUSH_BOUND = CAPACITY_LINES // PIPES * 5 // 4
DIRTY_FLUSH_BOUND = CAPACITY_LINES * 5 // 4

# In a clean flush each pipe issues the 4,096 ways of its sets one a cycle. A line that an L1 still
# holds is snooped, and its resume and wake re-enter ahead of the walk, so the gaps between a lane's
# issues may add two cycles per such line of the lane and 32 cycles besides.
LANE_OPERATIONS = CAPACITY_LINES // PIPES
HELD_LINE_SLOTS = 2
ISSUE_GAP_SLACK = 32


def lane_of(line):
    return bank_of(line) * 2 + pipe_of(line)


class LaneIssues:
    """Line operations issued by each lookup pipe. The bank registers the result of every issued
    operation exactly five cycles after its issue, so the result cycles are the issue cycles moved
    by five."""

    def __init__(self, env):
        self.valid = env.dut.bank_maint_rsp_valid
        self.retry = env.dut.bank_maint_retry
        self.cycles = [[] for _ in range(PIPES)]
        self.retries = [0] * PIPES

    def sample(self, cycle):
        valid = int(self.valid.value)
        if not valid:
            return
        retry = int(self.retry.value)
        for lane in range(PIPES):
            if (valid >> lane) & 1:
                self.cycles[lane].append(cycle)
                self.retries[lane] += (retry >> lane) & 1


async def run_flush(env, limit=400_000):
    """Start a flush and return its length in cycles, from the write to busy falling."""
    await env.write_register(MAINT_CMD, FLUSH)
    start = env.cycle
    while True:
        status = await env.read_register(MAINT_STATUS)
        if not status & MAINT_BUSY:
            break
        assert env.cycle - start < limit, f"flush not complete after {limit} cycles"
        await env.cycles(200)
    cycles = env.cycle - start
    irq = await env.read_register(IRQ_STATUS)
    assert irq & IRQ_MAINT_DONE, f"IRQ_STATUS {irq:#x} has no maintenance-done bit"
    await env.write_register(IRQ_STATUS, IRQ_MAINT_DONE)
    return cycles


async def timed_command(env, command, limit):
    """Start a command with the completion interrupt enabled, and return the cycles until irq_o rises."""
    await env.write_register(IRQ_ENABLE, IRQ_ENABLE_RESET | IRQ_MAINT_DONE)
    assert int(env.dut.irq_o.value) == 0, "irq_o high before the command"
    await env.write_register(MAINT_CMD, command)
    start = env.cycle
    assert await env.wait_for(lambda: int(env.dut.irq_o.value) == 1, limit), (
        f"command {command:#x} not complete after {limit} cycles")
    cycles = env.cycle - start
    status = await env.read_register(MAINT_STATUS)
    assert not status & MAINT_BUSY, f"interrupt with MAINT_STATUS {status:#x} still busy"
    irq = await env.read_register(IRQ_STATUS)
    assert irq == IRQ_MAINT_DONE, f"IRQ_STATUS {irq:#x}, expected only the maintenance-done bit"
    await env.write_register(IRQ_STATUS, IRQ_MAINT_DONE)
    await env.cycles(4)
    assert int(env.dut.irq_o.value) == 0, "irq_o stays high after the status was cleared"
    return cycles


def check_memory_image(env, skip=()):
    """Every word written by a port is in memory with its latest value."""
    wrong = [addr for addr, value in env.reference.memory.items()
             if env.memory.read(addr) != value and line_of(addr) not in skip]
    assert not wrong, f"{len(wrong)} words differ from the model's image, first at {wrong[0]:#x}"


def check_l1s_empty(env, lines):
    held = [(l1.index, line) for l1 in env.l1s for line in lines if l1.lookup(line) is not None]
    assert not held, f"lines still held in an L1 after the flush: {held[:4]}"


async def check_lines_missing(env, lines):
    """Each line read again from one port is fetched from memory, so none was left valid."""
    for line in lines:
        before = reads_issued(env)
        await env.execute(0, Load(line * LINE_BYTES))
        assert reads_issued(env) == before + 1, f"line {line:#x} was still valid in the L2 after the flush"
    await env.wait_idle()


@cocotb.test()
async def flush_after_traffic(dut):
    env = await start_env(dut, seed=41)
    for port, l1 in enumerate(env.l1s):
        l1.run(shared_traffic(port, TRAFFIC_BASE, TRAFFIC_LINES, 400, read_fraction=0.6, seed=41))
    await env.wait_for(lambda: all(l1.program is None for l1 in env.l1s), 200_000)
    await env.wait_idle()
    lines = sorted({line_of(addr) for addr in env.reference.memory})
    assert lines, "the traffic stored nothing"
    cycles = await run_flush(env)
    dut._log.info(f"flush after traffic: {cycles} cycles")
    await env.wait_idle()
    check_memory_image(env)
    check_l1s_empty(env, range(TRAFFIC_BASE // LINE_BYTES, TRAFFIC_BASE // LINE_BYTES + TRAFFIC_LINES))
    await check_lines_missing(env, lines[:64])
    await finish(env)


@cocotb.test()
async def flush_refused_while_busy(dut):
    env = await start_env(dut, seed=43)
    values = ValueSource(0)
    for index in range(64):
        await env.execute(0, Store(TRAFFIC_BASE + index * LINE_BYTES, values.next()))
    await env.write_register(MAINT_CMD, FLUSH)
    assert (await env.read_register(MAINT_STATUS)) & MAINT_BUSY, "the flush is not busy"
    await env.write_register(MAINT_CMD, CLEAN_BY_ADDR)
    # the refusal reaches IRQ_STATUS two cycles after the access phase
    await env.cycles(4)
    irq = await env.read_register(IRQ_STATUS)
    assert irq & (1 << KIND_MAINT), f"a command during a flush was not refused (IRQ_STATUS {irq:#x})"
    info = await env.read_register(ERR_INFO)
    assert info & 1 and (info >> 4) & 7 == KIND_MAINT, f"ERR_INFO {info:#x} does not hold the refusal"
    assert await env.read_register(ERR_ADDR_LO) == MAINT_CMD, "the refusal did not capture the MAINT_CMD offset"
    assert await env.read_register(MAINT_CMD) == FLUSH, "the refused command replaced the flush"
    while (await env.read_register(MAINT_STATUS)) & MAINT_BUSY:
        await env.cycles(100)
    await env.wait_idle()
    check_memory_image(env)
    await finish(env)


@cocotb.test()
async def maint_done_interrupt(dut):
    """A clean by address ends with busy clear, the done bit in IRQ_STATUS and irq_o when enabled."""
    env = await start_env(dut, seed=47)
    addr = TRAFFIC_BASE + 0x40 * LINE_BYTES
    await env.execute(3, Store(addr, 0x5A5A))
    written = sum(model.write_bursts for model in env.axi)
    await env.write_register(MAINT_ADDR_LO, addr)
    cycles = await timed_command(env, CLEAN_BY_ADDR, 5_000)
    dut._log.info(f"clean by address: {cycles} cycles")
    assert sum(model.write_bursts for model in env.axi) == written + 1, "the clean did not write the dirty line"
    check_memory_image(env)
    await finish(env)


@cocotb.test()
async def flush_write_error_completes(dut):
    """A write error during a flush is logged and flagged, and the flush still completes."""
    env = await start_env(dut, seed=49)
    values = ValueSource(1)
    lines = [line_of(TRAFFIC_BASE) + index for index in range(32)]
    for line in lines:
        await env.execute(line % NUM_PORTS, Store(line * LINE_BYTES, values.next()))
    await env.wait_idle()
    failed = lines[5]
    for model in env.axi:
        model.inject_write_error(failed)
    await env.write_register(MAINT_CMD, FLUSH)
    start = env.cycle
    while (await env.read_register(MAINT_STATUS)) & MAINT_BUSY:
        assert env.cycle - start < 50_000, "flush with a write error not complete"
        await env.cycles(50)
    assert sum(model.errors_injected for model in env.axi) == 1, "the write error was not injected"
    status = await env.read_register(MAINT_STATUS)
    assert status & MAINT_WRITE_ERROR, f"MAINT_STATUS {status:#x} lacks the write-error bit"
    irq = await env.read_register(IRQ_STATUS)
    assert irq & (1 << KIND_MEM_WRITE) and irq & IRQ_MAINT_DONE, f"IRQ_STATUS {irq:#x}"
    info = await env.read_register(ERR_INFO)
    assert info & 1 and (info >> 4) & 7 == KIND_MEM_WRITE, f"ERR_INFO {info:#x} does not hold the write error"
    assert await env.read_register(ERR_ADDR_LO) == (failed * LINE_BYTES) & 0xFFFF_FFFF
    assert await env.read_register(CNT_MEM_WRITE_ERR) == 1
    await env.wait_idle()
    check_memory_image(env, skip={failed})

    # the next command clears the write-error bit
    await env.write_register(IRQ_STATUS, 0x1FF)
    await env.write_register(MAINT_ADDR_LO, lines[0] * LINE_BYTES)
    await timed_command(env, CLEAN_BY_ADDR, 5_000)
    assert not (await env.read_register(MAINT_STATUS)) & MAINT_WRITE_ERROR, "write-error bit not cleared"
    await finish(env)


def fill_program(port, store):
    values = ValueSource(port)
    share = CAPACITY_LINES // NUM_PORTS
    base = FILL_BASE + port * share * LINE_BYTES
    for index in range(share):
        addr = base + index * LINE_BYTES
        yield Store(addr, values.next()) if store else Load(addr)
    yield Fence()


async def fill(env, store):
    # 2 MiB of consecutive lines give each set of each bank exactly sixteen lines
    for port, l1 in enumerate(env.l1s):
        l1.run(fill_program(port, store))
    await env.wait_for(lambda: all(l1.program is None for l1 in env.l1s), 400_000)
    await env.wait_idle()


def stale_lines(env, lines):
    """Lines whose value in the model differs from memory, which a flush must write."""
    return [line for line in lines if env.memory.line_words(line) != env.reference.line_value(line)]


@cocotb.test()
async def flush_time_full_cache(dut):
    env = TopEnv(dut, FILL_L1, MemoryConfig(read_latency=150, read_jitter=0), seed=45)
    writes = []
    reads = Counter()

    def access(kind, line, cycle):
        if kind == "write":
            writes.append((line, cycle))
        else:
            reads[line] += 1

    env.watch_memory(access)
    await env.start()
    await env.wait_started()
    first = line_of(FILL_BASE)
    lines = range(first, first + CAPACITY_LINES)

    await fill(env, store=True)
    evicted = [line for line, _ in writes]
    refetched = [line for line in lines if reads[line] > 1]
    dirty = stale_lines(env, lines)
    sets = Counter((bank_of(line), (line >> 2) & (SETS - 1)) for line in evicted)
    dut._log.info(f"dirty fill: {len(dirty)} lines dirty at the flush command, {len(evicted)} lines written during the "
                  f"fill in {len(sets)} bank sets, {len(refetched)} lines read twice, first written "
                  f"{[f'{line:#x}@{cycle}' for line, cycle in writes[:8]]}, most in one set {sets.most_common(3)}")

    del writes[:]
    dirty_cycles = await timed_command(env, FLUSH, 400_000)
    await env.wait_idle()
    flushed = Counter(line for line, _ in writes)
    check_memory_image(env)
    assert len(dirty) >= CAPACITY_LINES * 9 // 10, f"only {len(dirty)} lines were dirty after the fill"
    twice = [line for line, count in flushed.items() if count > 1]
    missed = sorted(set(dirty) - set(flushed))
    extra = sorted(set(flushed) - set(dirty))
    assert not (twice or missed or extra), (
        f"the flush wrote {sum(flushed.values())} lines for {len(dirty)} dirty in the model: {len(missed)} dirty lines "
        f"not written, {len(extra)} clean lines written, {len(twice)} written twice")

    await fill(env, store=False)
    written = sum(model.write_bursts for model in env.axi)
    held = Counter(lane_of(line) for l1 in env.l1s for line, _ in l1.lines())
    issues = LaneIssues(env)
    env.cycle_hooks.append(issues.sample)
    clean_cycles = await timed_command(env, FLUSH, 400_000)
    env.cycle_hooks.remove(issues.sample)
    assert sum(model.write_bursts for model in env.axi) == written, "the flush of a clean cache wrote memory"
    await env.wait_idle()
    check_memory_image(env)

    text = f"figure: flush of a full cache, lines written = {len(flushed)}, dirty in the model = {len(dirty)} [make test]"
    dut._log.info(text)
    print(text, flush=True)
    for name, cycles, bound in (("every line dirty", dirty_cycles, DIRTY_FLUSH_BOUND),
                                ("every line clean", clean_cycles, CLEAN_FLUSH_BOUND)):
        text = f"figure: flush of a full cache, {name} = {cycles} cycles (bound {bound}) [make test]"
        dut._log.info(text)
        print(text, flush=True)
    assert dirty_cycles <= DIRTY_FLUSH_BOUND, f"dirty flush took {dirty_cycles} cycles, bound {DIRTY_FLUSH_BOUND}"
    assert clean_cycles <= CLEAN_FLUSH_BOUND, f"clean flush took {clean_cycles} cycles, bound {CLEAN_FLUSH_BOUND}"

    # one operation a cycle on every lane of the clean flush
    for lane, cycles in enumerate(issues.cycles):
        decided = len(cycles) - issues.retries[lane]
        span = cycles[-1] - cycles[0] + 1 if cycles else 0
        gaps = span - len(cycles)
        allowed = HELD_LINE_SLOTS * held[lane] + ISSUE_GAP_SLACK
        text = (f"figure: clean flush, lane {lane} issued {len(cycles)} operations ({issues.retries[lane]} returned) "
                f"in {span} cycles, {gaps} cycles without one, {held[lane]} lines held in an L1 "
                f"(allowed {allowed}) [make test]")
        dut._log.info(text)
        print(text, flush=True)
        assert decided == LANE_OPERATIONS, f"lane {lane} decided {decided} operations, expected {LANE_OPERATIONS}"
        assert gaps <= allowed, f"lane {lane} went {gaps} cycles without an operation in {span}, allowed {allowed}"
    await finish(env, limit=40_000)


# last, because a failed RTL assertion ends the simulation and with it every later case
def quarter_program(port, first_sets):
    # the lines of sets 0 to first_sets - 1 in the port's share, which fill those sets of every bank
    values = ValueSource(port)
    share = CAPACITY_LINES // NUM_PORTS
    base = line_of(FILL_BASE) + port * share
    for line in range(base, base + share):
        if (line >> 2) & (SETS - 1) < first_sets:
            yield Store(line * LINE_BYTES, values.next())
    yield Fence()


@cocotb.test()
async def fill_evicts_nothing(dut):
    # every set receives exactly sixteen new lines, each port streaming its own share, so no miss may evict
    env = TopEnv(dut, FILL_L1, MemoryConfig(read_latency=150, read_jitter=0), seed=46)
    writes = []
    env.watch_memory(lambda kind, line, cycle: writes.append((line, cycle)) if kind == "write" else None)
    await env.start()
    await env.wait_started()
    sets = 128
    for port, l1 in enumerate(env.l1s):
        l1.run(quarter_program(port, sets))
    assert await env.wait_for(lambda: all(l1.program is None for l1 in env.l1s), 400_000), "fill not finished"
    await env.wait_idle()
    reads = sum(env.line_reads.values())
    text = f"figure: fill of {sets} sets of every bank with 16 lines each = {reads} lines read, {len(writes)} written [make test]"
    dut._log.info(text)
    print(text, flush=True)
    assert reads == sets * 4 * 16, f"{reads} memory reads for {sets * 4 * 16} new lines"
    shown = ", ".join(f"{line:#x} (bank {bank_of(line)} set {(line >> 2) & (SETS - 1)}) at {cycle}" for line, cycle in writes[:4])
    assert not writes, f"{len(writes)} lines evicted from sets that never held more than sixteen lines, first {shown}"
    await finish(env)
