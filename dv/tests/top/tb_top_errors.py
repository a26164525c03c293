import cocotb

from tb.axi_memory import RESP_DECERR, RESP_SLVERR
from tb.l1_model import Load, Store
from tb.protocol import LINE_BYTES, Status, bank_of, line_of
from top_common import PORT_MASK, confine, evict_from_l2, finish, start_env

IRQ_STATUS = 0x0080
IRQ_ENABLE = 0x0084
ERR_INFO = 0x0088
ERR_ADDR_LO = 0x008C
CNT_ECC_CORRECTED = 0x00A0
CNT_ECC_UNCORRECTED = 0x00A4
CNT_MEM_READ_ERR = 0x00A8
CNT_MEM_WRITE_ERR = 0x00AC
KIND_ECC_CORRECTED = 0
KIND_ECC_UNCORRECTED = 1
KIND_MEM_READ = 2
KIND_MEM_WRITE = 3
KIND_WAY_MASK = 5


def inject(bank):
    return 0x00C0 + 4 * bank


def stream_loads(port, count=200):
    for index in range(count):
        yield Load(0x1_0000_0000 + (port * count + index) * LINE_BYTES)


async def expect_interrupt(env, kind):
    status = await env.read_register(IRQ_STATUS)
    enable = await env.read_register(IRQ_ENABLE)
    level = int(env.dut.irq_o.value)
    assert status >> kind & 1, f"IRQ_STATUS {status:#x} lacks error kind {kind}"
    assert level == 1, f"irq_o low with IRQ_STATUS {status:#x} and IRQ_ENABLE {enable:#x}"


async def arm_injection(env, addr, word, double):
    await env.write_register(inject(bank_of(line_of(addr))), 1 | (int(double) << 1) | (word << 4))


@cocotb.test()
async def poison_returned_by_l1(dut):
    env = await start_env(dut)
    await confine(env, range(4))
    addr = 0xB0_0000
    line = line_of(addr)
    env.poison_word(addr + 3 * 8)

    # poisoned word arrives with GrantM, the L1 writes another word and writes the line back
    await env.execute(0, Store(addr, 0xD01))
    assert env.l1s[0].lookup(line).poison == 1 << 3
    env.l1s[0].evict(line)
    await env.wait_idle()

    seen = await env.execute(1, Load(addr + 3 * 8))
    assert seen.poisoned, "poison lost on the way back from the L1"
    seen = await env.execute(1, Load(addr))
    assert seen.result == 0xD01 and not seen.poisoned

    # evicted from the L2, memory keeps the poison of word 3 only
    env.l1s[1].evict(line)
    await env.wait_idle()
    await evict_from_l2(env, 2, addr)
    assert addr + 3 * 8 in env.memory.poison, "WUSER poison missing"
    assert addr not in env.memory.poison
    assert env.memory.read(addr) == 0xD01
    await finish(env)


@cocotb.test()
async def memory_read_error(dut):
    env = await start_env(dut)
    for trial, resp in enumerate((RESP_SLVERR, RESP_DECERR)):
        addr = 0xC0_0000 + trial * LINE_BYTES
        line = line_of(addr)
        for model in env.axi:
            model.inject_read_error(line, resp)
        failed = await env.execute(0, Load(addr))
        assert failed.status == Status.BUS_ERROR, failed.status
        assert env.l1s[0].state_of(line) == "I"

        # the line was not allocated, so the next access reads memory again
        before = sum(model.read_bursts for model in env.axi)
        seen = await env.execute(1, Load(addr))
        assert seen.status == Status.OK
        assert sum(model.read_bursts for model in env.axi) == before + 1
    await env.cycles(20)
    await expect_interrupt(env, KIND_MEM_READ)
    info = await env.read_register(ERR_INFO)
    assert info & 1 and (info >> 4) & 7 == KIND_MEM_READ, hex(info)
    assert await env.read_register(ERR_ADDR_LO) == 0xC0_0000
    await finish(env)


@cocotb.test()
async def memory_write_error(dut):
    env = await start_env(dut)
    await confine(env, range(4))
    addr = 0xD0_0000
    line = line_of(addr)
    await env.execute(0, Store(addr, 0xE01))
    env.l1s[0].evict(line)
    await env.wait_idle()
    for model in env.axi:
        model.inject_write_error(line)
    await evict_from_l2(env, 1, addr)
    assert sum(model.errors_injected for model in env.axi) == 1
    await env.cycles(20)
    await expect_interrupt(env, KIND_MEM_WRITE)
    await env.write_register(IRQ_STATUS, 1 << KIND_MEM_WRITE)
    await env.cycles(4)
    assert int(dut.irq_o.value) == 0, "interrupt stays high after the status was cleared"

    # traffic continues after the error
    seen = await env.execute(2, Load(addr))
    assert seen.status == Status.OK
    await finish(env)


@cocotb.test()
async def memory_error_counts(dut):
    env = await start_env(dut)
    await confine(env, range(4))
    addr = 0xC8_0000
    line = line_of(addr)
    for model in env.axi:
        model.inject_read_error(line)
    failed = await env.execute(0, Load(addr))
    assert failed.status == Status.BUS_ERROR
    await env.execute(0, Store(addr + LINE_BYTES, 0xE02))
    env.l1s[0].evict(line + 1)
    await env.wait_idle()
    for model in env.axi:
        model.inject_write_error(line + 1)
    await evict_from_l2(env, 1, addr + LINE_BYTES)
    reads = await env.read_register(CNT_MEM_READ_ERR)
    writes = await env.read_register(CNT_MEM_WRITE_ERR)
    assert (reads, writes) == (1, 1), f"one failed line read and one failed write counted as {reads} and {writes}"
    await finish(env)


@cocotb.test()
async def double_bit_dirty_victim(dut):
    env = await start_env(dut)
    await confine(env, range(4))
    addr = 0xE0_0000
    line = line_of(addr)
    word = 5
    await env.execute(0, Store(addr, 0xF01))
    await env.execute(0, Store(addr + word * 8, 0xF05))
    await env.wait_idle()

    # the writeback is the bank's next data-array write
    await arm_injection(env, addr, word, double=True)
    env.reference.expect_poison(line, 1 << word)
    env.l1s[0].evict(line)
    await env.wait_idle()
    await evict_from_l2(env, 1, addr)
    assert addr + word * 8 in env.memory.poison, "dirty victim written without WUSER poison"
    assert env.memory.read(addr) == 0xF01
    assert await env.read_register(CNT_ECC_UNCORRECTED) >= 1
    await expect_interrupt(env, KIND_ECC_UNCORRECTED)

    # read back poisoned, and the poison survives a store and a writeback
    seen = await env.execute(2, Load(addr + word * 8))
    assert seen.poisoned, "poisoned word returned as good data"
    await env.execute(2, Store(addr + 8, 0xF11))
    env.l1s[2].evict(line)
    await env.wait_idle()
    seen = await env.execute(3, Load(addr + word * 8))
    assert seen.poisoned
    seen = await env.execute(3, Load(addr + 8))
    assert seen.result == 0xF11 and not seen.poisoned
    await finish(env)


@cocotb.test()
async def single_bit_corrected(dut):
    env = await start_env(dut)
    addr = 0xF0_0000
    line = line_of(addr)
    word = 2
    await env.execute(0, Store(addr + word * 8, 0x1234_5678))
    await env.wait_idle()
    before = await env.read_register(CNT_ECC_CORRECTED)
    await arm_injection(env, addr, word, double=False)
    env.l1s[0].evict(line)
    await env.wait_idle()

    # first read corrects and rewrites the line, the second finds it clean
    seen = await env.execute(1, Load(addr + word * 8))
    assert seen.result == 0x1234_5678 and not seen.poisoned
    await env.wait_idle()
    first = await env.read_register(CNT_ECC_CORRECTED)
    assert first == before + 1, f"corrected count {before} -> {first}"
    assert await env.read_register(IRQ_STATUS) >> KIND_ECC_CORRECTED & 1
    env.l1s[1].evict(line)
    await env.wait_idle()
    seen = await env.execute(2, Load(addr + word * 8))
    assert seen.result == 0x1234_5678
    await env.wait_idle()
    assert await env.read_register(CNT_ECC_CORRECTED) == first, "line was not rewritten corrected"
    await finish(env)


@cocotb.test()
async def zero_way_mask_refused(dut):
    env = await start_env(dut)
    for port, l1 in enumerate(env.l1s):
        l1.run(stream_loads(port))
    await env.cycles(200)
    await env.write_register(PORT_MASK, 0)
    assert await env.read_register(PORT_MASK) == 0xFFFF, "all-zero way mask was taken"
    await finish(env)
    await expect_interrupt(env, KIND_WAY_MASK)
    info = await env.read_register(ERR_INFO)
    assert (info >> 4) & 7 == KIND_WAY_MASK, hex(info)
    assert await env.read_register(ERR_ADDR_LO) == PORT_MASK
