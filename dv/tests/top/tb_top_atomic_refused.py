import cocotb

from tb.l1_model import Atomic, Load, Store
from tb.protocol import AmoOp, Status, addr_of, bank_of, initial_word, line_in_bank
from tb_top_errors import CNT_ECC_UNCORRECTED, ERR_ADDR_LO, ERR_INFO, IRQ_STATUS, KIND_ECC_UNCORRECTED, inject
from tb_top_maint import run_flush
from top_common import finish, start_env

ERR_ADDR_HI = 0x0090
BANK = 2
BAD_WORD = 5
OTHER_WORD = 1


async def clear_errors(env):
    await env.cycles(20)
    await env.write_register(ERR_INFO, 1)
    await env.write_register(IRQ_STATUS, 0xFF)
    await env.write_register(CNT_ECC_UNCORRECTED, 0)


async def release(env, port, line):
    l1 = env.l1s[port]
    assert l1.evict(line), f"l1[{port}] does not hold line {line:#x}"
    assert await env.wait_for(lambda: line not in l1.writebacks, 2_000), f"line {line:#x} not released by l1[{port}]"
    await env.wait_idle()


async def place_error(env, line, dirty):
    # the double-bit error goes in with the bank's next slot write: the WriteBack of a dirty line,
    # or the fill of a clean one
    base = addr_of(line)
    bad = base + 8 * BAD_WORD
    arm = 1 | 1 << 1 | BAD_WORD << 4
    if dirty:
        await env.execute(0, Store(base + 8 * OTHER_WORD, 0xD1_0001))
        await env.execute(0, Store(bad, 0xD1_0005))
        await env.wait_idle()
        await env.write_register(inject(bank_of(line)), arm)
    else:
        await env.write_register(inject(bank_of(line)), arm)
        env.reference.expect_poison(line, 1 << BAD_WORD)
        await env.execute(0, Load(base))
    await release(env, 0, line)
    env.reference.expected_poison.discard(bad)
    env.reference.poison.add(bad)

    # a grant read must find the word poisoned, which shows the error is in the array
    seen = await env.execute(2, Load(bad))
    assert seen.status == Status.OK and seen.poisoned, f"line {line:#x}: injected word read back without poison"
    await release(env, 2, line)
    await clear_errors(env)


async def refused_atomic(env, line):
    bad = addr_of(line) + 8 * BAD_WORD
    writes = env.line_writes[line]
    result = await env.execute(1, Atomic(bad, AmoOp.ADD, 1))
    assert result.status == Status.POISONED, f"line {line:#x}: atomic on a poisoned word answered {result.status.name}"
    assert result.result == 0, f"line {line:#x}: refused atomic returned {result.result:#x}"
    await env.wait_idle()
    await env.cycles(20)

    # one uncorrectable report and count, with the line and word
    counted = await env.read_register(CNT_ECC_UNCORRECTED)
    info = await env.read_register(ERR_INFO)
    captured = await env.read_register(ERR_ADDR_HI) << 32 | await env.read_register(ERR_ADDR_LO)
    irq = await env.read_register(IRQ_STATUS)
    assert counted == 1, f"line {line:#x}: {counted} uncorrectable errors counted for one refused atomic"
    assert info & 1 and (info >> 4) & 7 == KIND_ECC_UNCORRECTED, f"line {line:#x}: ERR_INFO {info:#x}"
    assert (info >> 8) & 3 == bank_of(line) and (info >> 16) & 7 == BAD_WORD, f"line {line:#x}: ERR_INFO {info:#x}"
    assert captured == addr_of(line), f"line {line:#x}: captured address {captured:#x}"
    assert irq >> KIND_ECC_UNCORRECTED & 1, f"line {line:#x}: IRQ_STATUS {irq:#x}"
    assert env.line_writes[line] == writes, f"line {line:#x} written to memory by a refused atomic"

    # data and poison unchanged, checked by the reference model on the grant
    seen = await env.execute(3, Load(bad))
    assert seen.poisoned, f"line {line:#x}: word lost its poison after the refused atomic"
    await release(env, 3, line)
    await clear_errors(env)


@cocotb.test()
async def atomic_refused_state_top(dut):
    env = await start_env(dut, seed=137)
    env.watch_memory()
    clean = line_in_bank(0x6_1000, BANK)
    dirty = line_in_bank(0x6_1001, BANK)
    await place_error(env, clean, dirty=False)
    await place_error(env, dirty, dirty=True)
    assert not env.line_writes[clean] and not env.line_writes[dirty], "a line was written before the flush"

    for line in (clean, dirty):
        await refused_atomic(env, line)

    # the flush writes the dirty line once, poison and all, and leaves memory's copy of the clean one
    await run_flush(env)
    await env.wait_idle()
    problems = []
    if env.line_writes[clean]:
        problems.append(f"the clean line {clean:#x} was written {env.line_writes[clean]} times by the flush")
    if env.line_writes[dirty] != 1:
        problems.append(f"the dirty line {dirty:#x} was written {env.line_writes[dirty]} times by the flush, not once")
    for line in (clean, dirty):
        bad = addr_of(line) + 8 * BAD_WORD
        if (bad in env.memory.poison) != (line == dirty):
            problems.append(f"memory poison of line {line:#x} word {BAD_WORD} is {bad in env.memory.poison}")
    # the data of a word written with poison is undefined
    unknown = {addr_of(dirty) + 8 * BAD_WORD}
    if env.memory.read(addr_of(clean) + 8 * BAD_WORD) != initial_word(addr_of(clean) + 8 * BAD_WORD):
        problems.append(f"memory's copy of the clean line {clean:#x} word {BAD_WORD} changed")
    wrong = [word for word in env.reference.maint_image_differences(env.memory, (clean, dirty)) if word not in unknown]
    if wrong:
        problems.append(f"{len(wrong)} memory words differ from the model's image, first at {wrong[0]:#x}")
    held = [(l1.index, line) for l1 in env.l1s for line, _ in l1.lines()]
    if held:
        problems.append(f"{len(held)} lines still in the L1 models after the flush, first {held[0]}")
    assert not problems, "; ".join(problems)
    await finish(env)
