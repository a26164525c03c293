from collections import Counter

import cocotb

from tb.l1_model import Load, Store
from tb.protocol import NUM_PORTS, addr_of, bank_of, line_of
from tb.traffic import ValueSource
from top_common import finish
from use_case5_common import (
    ALL_WAYS,
    BUSY,
    BY_ADDRESS,
    BY_SET_WAY,
    CLEAN,
    CLEAN_INVALIDATE,
    ERR_ADDR_HI,
    ERR_ADDR_LO,
    ERR_INFO,
    FLUSH,
    INVALIDATE,
    IRQ_ENABLE,
    IRQ_ENABLE_RESET,
    IRQ_MAINT_DONE,
    IRQ_STATUS,
    KIND_MAINT,
    KIND_MEMORY_WRITE,
    MAINT_ADDR_HI,
    MAINT_ADDR_LO,
    MAINT_CMD,
    MAINT_STATUS,
    SETS,
    STATUS,
    WHOLE_CACHE,
    WRITE_ERROR,
    check_flushed,
    check_image,
    figure,
    hold_writes,
    line_at,
    make_dirty,
    probe_all,
    probe_misses,
    start_background,
    start_maint_env,
    stop_programs,
)


# whole-cache flush


FLUSH_BASE = 0x2000_0000
FLUSH_LINES = 1024


@cocotb.test()
async def flush_under_traffic(dut):
    env, maint = await start_maint_env(dut, seed=51)
    lines = list(range(line_of(FLUSH_BASE), line_of(FLUSH_BASE) + FLUSH_LINES))

    stop = start_background(env, lines, seed=51, read_fraction=0.4)
    # three flushes, each after a different stretch of traffic
    results = []
    for gap in (3_000, 1_500, 2_200):
        await env.cycles(gap)
        completed = env.reference.completed
        written = sum(env.line_writes.values())
        cycles = await maint.run(CLEAN_INVALIDATE, WHOLE_CACHE)
        during = env.reference.completed - completed
        flushed = sum(env.line_writes.values()) - written
        assert during > 0 and flushed > 0, f"{during} requests and {flushed} memory writes during the flush"
        results.append(f"{cycles} cycles with {during} requests and {flushed} lines written")
    figure(dut, f"flush under traffic = {'; '.join(results)}")

    # traffic goes on, then every line is read back
    await env.cycles(1_000)
    await stop_programs(env, stop, range(NUM_PORTS))
    await probe_all(env, lines)
    await finish(env)


@cocotb.test()
async def flush_after_traffic_empties_cache(dut):
    env, maint = await start_maint_env(dut, seed=52)
    lines = list(range(line_of(FLUSH_BASE), line_of(FLUSH_BASE) + FLUSH_LINES))

    stop = start_background(env, lines, seed=52, read_fraction=0.5)
    await env.cycles(4_000)
    await stop_programs(env, stop, range(NUM_PORTS))
    modified = sum(1 for l1 in env.l1s for _, entry in l1.lines() if entry.state == "M")
    stale = len(env.reference.maint_image_differences(env.memory, lines))
    assert modified and stale, f"{modified} lines modified in the L1s and {stale} stale words in memory before the flush"

    written = sum(env.line_writes.values())
    cycles = await maint.run(CLEAN_INVALIDATE, WHOLE_CACHE)
    flushed = sum(env.line_writes.values()) - written
    await env.wait_idle()
    check_flushed(env, lines)

    await probe_misses(env, lines)
    figure(dut, f"flush after traffic = {cycles} cycles, {flushed} lines written, {modified} of them modified in an L1")
    await finish(env)


@cocotb.test()
async def flush_miss_behind_victim_write(dut):
    env, maint = await start_maint_env(dut, seed=54)
    values = ValueSource(0)
    lines = [line_at(bank, set_index, 0x140) for bank in range(4) for set_index in range(8)]
    for line in lines:
        await make_dirty(env, line, values.next())
    await env.wait_idle()
    reads, writes = Counter(env.line_reads), Counter(env.line_writes)

    # the flush's writes are held while other ports read the lines
    held = [hold_writes(env, lines[0]), hold_writes(env, lines[-1])]
    await maint.start(CLEAN_INVALIDATE, WHOLE_CACHE)
    await env.cycles(200)
    loads = []
    for index, line in enumerate(lines):
        loads.append(Load(addr_of(line)))
        env.l1s[1 + index % 4].submit(loads[-1])
    await env.cycles(600)
    early = [line for line in lines if env.line_reads[line] > reads[line] and env.line_writes[line] == writes[line]]
    busy = await maint.busy()
    for model, saved in held:
        model.config = saved
    await maint.wait()
    assert await env.wait_for(lambda: all(load.done for load in loads), 5_000), "loads not complete after the flush"
    await env.wait_idle()
    assert busy, "the flush completed while its memory writes were held"
    assert not early, f"{len(early)} lines read from memory ahead of the flush's write, first {early[0]:#x}"
    check_image(env, lines)
    await finish(env)


# completion, interrupt, refusal and write error at the control port


class IrqWatch:
    def __init__(self, env):
        self.env = env
        self.level = 0
        self.edges = []
        env.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        level = int(self.env.dut.irq_o.value)
        if level != self.level:
            self.edges.append((cycle, level))
            self.level = level

    async def expect(self, level, within=4):
        return await self.env.wait_for(lambda: self.level == level, within)


@cocotb.test()
async def maintenance_status_and_interrupt(dut):
    env, maint = await start_maint_env(dut, seed=53, started=False)
    irq = IrqWatch(env)

    # a command written during the initialisation walk is held until the banks are ready
    await maint.start(CLEAN, BY_ADDRESS, line_at(1, 17, 0x123))
    assert not (await env.read_register(STATUS)) & 1, "the banks finished initialisation before the first command"
    assert await maint.busy(), "busy not set after a command written during initialisation"
    await env.wait_started()
    await maint.wait(clear=False)
    assert await env.read_register(IRQ_ENABLE) == IRQ_ENABLE_RESET
    assert irq.level == 0, "irq_o raised for maintenance done while its enable is clear"

    # the enable and the clearing write move irq_o
    await env.write_register(IRQ_ENABLE, IRQ_ENABLE_RESET | IRQ_MAINT_DONE)
    assert await irq.expect(1), "irq_o not raised once maintenance done was enabled"
    await env.write_register(IRQ_STATUS, IRQ_MAINT_DONE)
    assert await irq.expect(0), "irq_o not lowered once maintenance done was cleared"

    # busy from the starting write until the interrupt
    samples = []
    start = await maint.start(CLEAN, BY_ADDRESS, line_at(2, 40, 0x124))
    while True:
        begin = env.cycle
        busy = await maint.busy()
        samples.append((begin, env.cycle, busy))
        if not busy:
            break
        assert env.cycle - start < 5_000, "clean of an absent line still busy after 5,000 cycles"
    assert samples[0][2], "busy not seen in the read after the starting write"
    assert await irq.expect(1, 8), "irq_o not raised at completion"
    rise = irq.edges[-1][0]
    late = [sample for sample in samples if sample[2] and sample[0] > rise]
    early = [sample for sample in samples if not sample[2] and sample[1] < rise - 2]
    assert not late and not early, f"busy and irq_o disagree: irq_o rose at {rise}, reads {samples}"
    figure(dut, f"clean of an absent line = {rise - start} cycles from the command to irq_o")
    await env.write_register(IRQ_STATUS, IRQ_MAINT_DONE)
    assert await irq.expect(0)

    # an operation field of zero only updates the register
    await env.write_register(MAINT_CMD, BY_SET_WAY << 4)
    await env.cycles(200)
    assert not await maint.busy(), "a command with no operation started one"
    assert not (await env.read_register(IRQ_STATUS)) & IRQ_MAINT_DONE, "a command with no operation completed one"
    assert await env.read_register(MAINT_CMD) == BY_SET_WAY << 4

    # a command written during a flush is refused, logged and has no effect
    values = ValueSource(0)
    dirty = [line_at(bank, SETS - 1 - index, 0x130) for bank in range(4) for index in range(16)]
    target = dirty[0]
    for line in dirty:
        await env.execute(0, Store(addr_of(line), values.next()))
    await env.write_register(MAINT_ADDR_LO, addr_of(target) & 0xFFFF_FFC0)
    await env.write_register(MAINT_ADDR_HI, addr_of(target) >> 32)
    await env.write_register(MAINT_CMD, FLUSH)
    await env.write_register(MAINT_CMD, INVALIDATE | BY_ADDRESS << 4)
    refused = await env.wait_for(lambda: irq.level == 1, 8)
    status = await env.read_register(MAINT_STATUS)
    info = await env.read_register(ERR_INFO)
    low = await env.read_register(ERR_ADDR_LO)
    high = await env.read_register(ERR_ADDR_HI)
    command = await env.read_register(MAINT_CMD)
    pending = await env.read_register(IRQ_STATUS)
    assert status & BUSY, "the flush was no longer busy when the second command was written"
    assert pending & 1 << KIND_MAINT and refused, f"refusal not logged (IRQ_STATUS {pending:#x}, irq_o {irq.level})"
    assert info & 1 and info >> 4 & 7 == KIND_MAINT, f"ERR_INFO {info:#x} does not hold a maintenance refusal"
    assert (low, high) == (MAINT_CMD, 0), f"captured address {high:#x}:{low:#x}, expected the offset of MAINT_CMD"
    assert command == FLUSH, f"MAINT_CMD reads {command:#x} while the flush is busy"
    await maint.wait()
    await env.cycles(300)
    assert not (await env.read_register(IRQ_STATUS)) & IRQ_MAINT_DONE, "the refused command ran after the flush"
    await env.wait_idle()
    check_image(env, dirty)
    await env.execute(1, Load(addr_of(target)))
    await env.write_register(ERR_INFO, 1)
    await env.write_register(IRQ_STATUS, 1 << KIND_MAINT)
    assert await irq.expect(0), "irq_o still high after the refusal was cleared"

    # a memory write error during an operation
    line = line_at(3, 99, 0x131)
    await env.execute(0, Store(addr_of(line), values.next()))
    env.axi[bank_of(line) >> 1].inject_write_error(line)
    await maint.run(CLEAN, BY_ADDRESS, line)
    status = await env.read_register(MAINT_STATUS)
    pending = await env.read_register(IRQ_STATUS)
    info = await env.read_register(ERR_INFO)
    low = await env.read_register(ERR_ADDR_LO)
    high = await env.read_register(ERR_ADDR_HI)
    assert status == WRITE_ERROR, f"MAINT_STATUS {status:#x} after a clean whose write failed"
    assert pending & 1 << KIND_MEMORY_WRITE, f"write error not logged (IRQ_STATUS {pending:#x})"
    assert info & 1 and info >> 4 & 7 == KIND_MEMORY_WRITE, f"ERR_INFO {info:#x}"
    assert high << 32 | low == addr_of(line), f"captured address {high:#x}:{low:#x}, expected {addr_of(line):#x}"
    await maint.run(CLEAN, BY_ADDRESS, line)
    status = await env.read_register(MAINT_STATUS)
    assert status == 0, f"the next starting write left MAINT_STATUS at {status:#x}"
    await env.write_register(ERR_INFO, 1)
    await env.write_register(IRQ_STATUS, ALL_WAYS)
    await finish(env)
