import random

import cocotb
from cocotbext.axi import AxiResp

from tb.axi_memory import MemoryConfig
from tb.l1_model import Fence, L1Config, Load, Store
from tb.protocol import LINE_BYTES, SnpOp, bank_of, line_of
from tb.top_env import TopEnv
from tb.traffic import ValueSource

BUFFER = 0x60_0000
BUFFER_LINES = 16
FLAG = 0x61_0008
ACKS = 0x62_0000
POLLERS = (0, 1, 2, 3)
DMA_ID = 11
ACK_ID = 12
ROUNDS = 6
CYCLE_LIMIT = 150_000


async def start_dma_env(dut, seed, l1_config=None, memory_config=None):
    env = TopEnv(dut, l1_config or L1Config(), memory_config or MemoryConfig(), seed=seed)
    env.enable_dma()
    await env.start()
    await env.wait_started()
    return env


def buffer_words(round_number):
    return [(round_number << 48) | (index * 0x1_0001) for index in range(BUFFER_LINES * 8)]


def buffer_bytes(round_number):
    return b"".join(word.to_bytes(8, "little") for word in buffer_words(round_number))


def buffer_addrs():
    # the buffer lines are spread so that they fall in every bank, and the flag in yet another line
    return [BUFFER + index * 8 for index in range(BUFFER_LINES * 8)]


def poller(port, rounds, record):
    """Polls the flag; once it shows a new round, reads the whole buffer and acknowledges."""
    seen = 0
    while seen < rounds:
        flag = yield Load(FLAG, wait=True)
        record["polls"].append((flag.done_cycle, flag.result))
        if flag.result <= seen:
            continue
        round_number = flag.result
        expected = buffer_words(round_number)
        for index, addr in enumerate(buffer_addrs()):
            word = yield Load(addr, wait=True)
            if word.result != expected[index]:
                record["stale"].append((port, round_number, addr, word.result, expected[index]))
        record["rounds"] += 1
        seen = round_number
        yield Store(ACKS + port * LINE_BYTES, round_number, wait=True)
    yield Fence()


def background(port, operations, seed):
    # loads of the buffer keep shared copies that every DMA write must invalidate
    rng = random.Random(seed * 17 + port)
    values = ValueSource(port)
    private = 0x63_0000 + port * 0x1000
    for _ in range(operations):
        if rng.random() < 0.3:
            yield Load(rng.choice(buffer_addrs()))
        elif rng.random() < 0.5:
            yield Store(private + 8 * rng.randrange(64), values.next())
        else:
            yield Load(private + 8 * rng.randrange(64))
    yield Fence()


@cocotb.test()
async def use_case4_flag_after_buffer(dut):
    env = await start_dma_env(dut, 81, L1Config(credit_delay=4))
    dma = env.dma
    dma.backpressure(0.2)
    assert len({bank_of(line_of(addr)) for addr in buffer_addrs()}) == 4

    # the flag and the acknowledgments start at zero
    await env.execute(7, Store(FLAG, 0))
    for port in POLLERS:
        await env.execute(port, Store(ACKS + port * LINE_BYTES, 0))

    record = {"polls": [], "rounds": 0, "stale": []}
    for port in POLLERS:
        env.l1s[port].run(poller(port, ROUNDS, record))
    for port in range(len(POLLERS), 8):
        env.l1s[port].run(background(port, 2000, 81))
    windows = []

    for round_number in range(1, ROUNDS + 1):
        # the buffer, then the flag, on one ID and without waiting for B in between
        writes = dma.write_line_data(BUFFER, buffer_bytes(round_number), ident=DMA_ID)
        flag = dma.start_word_write(FLAG, round_number, ident=DMA_ID)
        await dma.wait_all([*writes, flag], 20_000)
        windows.append((writes[0].submit_cycle, flag.done_cycle, round_number - 1))
        assert all(item.resp == [AxiResp.OKAY] for item in [*writes, flag]), [item.resp for item in [*writes, flag]]

        # the DMA reads the acknowledgments, which sit modified in the pollers' L1s
        acknowledged = False
        for _ in range(400):
            acks = await dma.read(ACKS, 4 * len(POLLERS), ident=ACK_ID)
            if all(acks.word(ACKS + port * LINE_BYTES) == round_number for port in POLLERS):
                acknowledged = True
                break
            await env.cycles(50)
        assert acknowledged, f"round {round_number} not acknowledged by every poller"
        if env.reference.errors:
            env.check()

    assert not record["stale"], f"a poller saw the flag before the buffer: {record['stale'][:4]}"
    assert record["rounds"] == ROUNDS * len(POLLERS), record["rounds"]
    # the pollers read the old flag while the buffer and the flag were being written
    raced = sum(1 for start, end, old in windows for cycle, value in record["polls"] if start <= cycle <= end and value == old)
    assert raced >= ROUNDS, f"only {raced} polls fell inside the DMA writes"
    dut._log.info(f"{len(record['polls'])} polls, {raced} of them during the DMA writes")
    await env.wait_idle(CYCLE_LIMIT)
    env.check()
    assert env.reference._io.settled > 0, "no DMA write was seen before its B response"


@cocotb.test()
async def use_case4_read_modified_lines(dut):
    env = await start_dma_env(dut, 82)
    dma = env.dma
    base = 0x64_0000
    lines = [base + index * LINE_BYTES for index in range(16)]

    # each line modified in one L1, then read by the DMA
    for index, addr in enumerate(lines):
        port = index % 8
        await env.execute(port, Store(addr + 8 * (index % 8), 0xA000 + index))
        assert env.l1s[port].state_of(line_of(addr)) == "M"
    since = env.cycle
    for index, addr in enumerate(lines):
        item = await dma.read(addr, 4, ident=index % 3)
        assert item.word(addr + 8 * (index % 8)) == 0xA000 + index, f"line {addr:#x} read stale data"
    for index, addr in enumerate(lines):
        port = index % 8
        downgrades = [entry for entry in env.l1s[port].snoop_log if entry[0] >= since and entry[2] == line_of(addr)]
        assert downgrades and downgrades[0][1] == SnpOp.DOWN and downgrades[0][3] == "M", downgrades

    # the same while the owners keep writing their lines
    values = [ValueSource(port) for port in range(8)]

    def writer(port):
        for _ in range(300):
            yield Store(lines[port] + 8 * (port % 8), values[port].next())
            yield Store(lines[port + 8] + 8 * ((port + 3) % 8), values[port].next())

    for port in range(8):
        env.l1s[port].run(writer(port))
    rng = random.Random(82)
    items = []
    while any(l1.program is not None for l1 in env.l1s):
        items.append(dma.start_read(rng.choice(lines), 4, ident=rng.randrange(4)))
        await env.cycles(rng.randint(5, 40))
    await dma.wait_all(items)
    await env.wait_idle(CYCLE_LIMIT)
    env.check()


@cocotb.test()
async def io_partial_write_to_modified_line(dut):
    env = await start_dma_env(dut, 83)
    dma = env.dma
    rng = random.Random(83)
    addr = 0x65_0000
    line = line_of(addr)
    owner = 5

    stored = {}
    for word in range(8):
        value = rng.getrandbits(64)
        await env.execute(owner, Store(addr + 8 * word, value))
        stored[word] = value
    assert env.l1s[owner].state_of(line) == "M"

    # strobes that cover part of words 0, 1 and 5, all of word 2, and nothing of the rest
    since = env.cycle
    data = [rng.getrandbits(128) for _ in range(4)]
    strobes = [0xF0F8, 0x00FF, 0x0E00, 0x0000]
    item = await dma.write(addr, 4, ident=2, data=data, strobes=strobes)
    assert item.resp == [AxiResp.OKAY], item.resp
    snoops = [entry for entry in env.l1s[owner].snoop_log if entry[0] >= since and entry[2] == line]
    assert snoops and snoops[0][1] == SnpOp.INV and snoops[0][3] == "M", f"the write did not meet the line modified: {snoops}"
    assert env.l1s[owner].state_of(line) == "I"

    # merged line, computed here from the stores and the strobes
    merged = bytearray(b"".join(stored[word].to_bytes(8, "little") for word in range(8)))
    for beat, (value, strobe) in enumerate(zip(data, strobes)):
        for lane in range(16):
            if strobe >> lane & 1:
                merged[16 * beat + lane] = value >> (8 * lane) & 0xFF
    for word in range(8):
        expected = int.from_bytes(merged[8 * word : 8 * word + 8], "little")
        seen = await env.execute(owner if word % 2 else 6, Load(addr + 8 * word))
        assert seen.result == expected, f"word {word} is {seen.result:#x}, expected {expected:#x}"
    back = await dma.read(addr, 4, ident=2)
    assert bytes(b for beat in back.rdata for b in beat.to_bytes(16, "little")) == bytes(merged)
    await env.wait_idle(CYCLE_LIMIT)
    env.check()


@cocotb.test()
async def io_partial_write_poison(dut):
    # a poisoned word handed back by an L1 keeps its poison through a partial write that skips it
    env = await start_dma_env(dut, 84)
    addr = 0x66_0000
    line = line_of(addr)
    env.poison_word(addr + 6 * 8)
    await env.execute(3, Store(addr, 0x77))
    assert env.l1s[3].lookup(line).poison == 1 << 6
    item = await env.dma.write(addr + 16, 2, ident=1, data=[1, 2], strobes=[0xFFFF, 0x00FF])
    assert item.resp == [AxiResp.OKAY]
    seen = await env.execute(4, Load(addr + 6 * 8))
    assert seen.poisoned, "the partial I/O write lost the poison of a word it did not write"
    seen = await env.execute(4, Load(addr + 4 * 8))
    assert not seen.poisoned
    back = await env.dma.read(addr, 4, ident=1)
    assert [resp.name for resp in back.resp] == ["OKAY", "OKAY", "OKAY", "SLVERR"], back.resp
    await env.wait_idle(CYCLE_LIMIT)
    env.check()
