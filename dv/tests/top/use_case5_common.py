import random
from collections import Counter, deque
from dataclasses import replace

from tb.axi_memory import MemoryConfig
from tb.l1_model import Fence, L1Config, Load, Store
from tb.protocol import NUM_PORTS, addr_of, bank_of
from tb.reference import CheckFailure
from tb.top_env import TopEnv
from tb.traffic import ValueSource

STATUS = 0x0010
PORT_MASK = 0x0040
IO_MASK = 0x0060
IRQ_STATUS = 0x0080
IRQ_ENABLE = 0x0084
ERR_INFO = 0x0088
ERR_ADDR_LO = 0x008C
ERR_ADDR_HI = 0x0090
MAINT_CMD = 0x0300
MAINT_ADDR_LO = 0x0304
MAINT_ADDR_HI = 0x0308
MAINT_SET_WAY = 0x030C
MAINT_STATUS = 0x0310

CLEAN = 1
INVALIDATE = 2
CLEAN_INVALIDATE = 3
BY_ADDRESS = 0
BY_SET_WAY = 1
WHOLE_CACHE = 2
FLUSH = CLEAN_INVALIDATE | WHOLE_CACHE << 4
NAMES = {CLEAN: "clean", INVALIDATE: "invalidate", CLEAN_INVALIDATE: "clean-and-invalidate"}
TARGETS = {BY_ADDRESS: "by address", BY_SET_WAY: "by set and way"}

BUSY = 1 << 0
WRITE_ERROR = 1 << 1
IRQ_MAINT_DONE = 1 << 8
KIND_MEMORY_WRITE = 3
KIND_MAINT = 6
IRQ_ENABLE_RESET = 0x7E

SETS = 512
WAYS = 16
ALL_WAYS = (1 << WAYS) - 1
FAST_MEMORY = MemoryConfig(read_latency=40, read_jitter=8, write_latency=20, write_jitter=8)


def line_at(bank, set_index, tag):
    # set from line-address bits 10:2, bank completed through bits 1:0, tag from bit 12 up
    low = set_index << 2
    return tag << 12 | low | (bank_of(low) ^ bank)


def set_of(line):
    return (line >> 2) & (SETS - 1)


def figure(dut, text):
    line = f"figure: {text} [make test]"
    dut._log.info(line)
    print(line, flush=True)


async def start_maint_env(dut, seed, on_access=None, io_class=None, started=True):
    env = TopEnv(dut, L1Config(), FAST_MEMORY, seed=seed)
    if io_class is not None:
        env.enable_dma(io_class=io_class)
    env.watch_memory(on_access)
    await env.start()
    if started:
        await env.wait_started()
    return env, Maintenance(env)


def keep_snoops(env, count=200_000):
    for l1 in env.l1s:
        l1.snoop_log = deque(maxlen=count)


async def write_masks(env, masks, base=PORT_MASK):
    for index, mask in masks.items():
        await env.write_register(base + 4 * index, mask)


async def make_dirty(env, line, value, port=0, word=0):
    # the line ends dirty in the L2 with no L1 holder
    owner = env.l1s[port]
    await env.execute(port, Store(addr_of(line) + 8 * word, value))
    assert owner.state_of(line) == "M"
    assert owner.evict(line)
    assert await env.wait_for(lambda: line not in owner.writebacks, 2_000), f"WriteBack of line {line:#x} not answered"


class Maintenance:
    def __init__(self, env):
        self.env = env
        self.completed = 0

    async def aim(self, target, line=0, way=0):
        env = self.env
        if target == BY_ADDRESS:
            addr = addr_of(line)
            await env.write_register(MAINT_ADDR_LO, addr & 0xFFFF_FFC0)
            await env.write_register(MAINT_ADDR_HI, addr >> 32)
        elif target == BY_SET_WAY:
            await env.write_register(MAINT_SET_WAY, way | set_of(line) << 8 | bank_of(line) << 24)

    async def start(self, operation, target=BY_ADDRESS, line=0, way=0, aim=True):
        if aim:
            await self.aim(target, line, way)
        await self.env.write_register(MAINT_CMD, operation | target << 4)
        return self.env.cycle

    async def busy(self):
        return bool(await self.env.read_register(MAINT_STATUS) & BUSY)

    async def wait(self, limit=60_000, poll=16, clear=True):
        env = self.env
        start = env.cycle
        while await self.busy():
            if env.cycle - start > limit:
                env.dut._log.error(env.pending_summary())
                raise CheckFailure(f"maintenance operation still busy after {limit} cycles")
            await env.cycles(poll)
        irq = await env.read_register(IRQ_STATUS)
        assert irq & IRQ_MAINT_DONE, f"busy cleared without the maintenance-done bit (IRQ_STATUS {irq:#x})"
        if clear:
            await env.write_register(IRQ_STATUS, IRQ_MAINT_DONE)
        self.completed += 1
        return env.cycle - start

    async def run(self, operation, target=BY_ADDRESS, line=0, way=0, limit=60_000):
        start = await self.start(operation, target, line, way)
        await self.wait(limit)
        return self.env.cycle - start


def background(port, lines, stop, seed, read_fraction=0.7, idle=0.0):
    rng = random.Random(seed * 131 + port)
    values = ValueSource(port)
    while not stop[0]:
        if idle and rng.random() < idle:
            yield None
            continue
        addr = addr_of(rng.choice(lines)) + 8 * rng.randrange(8)
        yield Load(addr) if rng.random() < read_fraction else Store(addr, values.next())
    yield Fence()


def probe(lines):
    for line in lines:
        yield Load(addr_of(line))
    yield Fence()


async def run_programs(env, programs, limit=200_000):
    for port, program in programs.items():
        env.l1s[port].run(program)
    done = await env.wait_for(lambda: all(env.l1s[port].program is None for port in programs), limit)
    if not done:
        env.dut._log.error(env.pending_summary())
        raise CheckFailure(f"port programs not finished after {limit} cycles")
    await env.wait_idle()


def start_background(env, lines, seed, ports=range(NUM_PORTS), **options):
    stop = [False]
    for port in ports:
        env.l1s[port].run(background(port, lines, stop, seed, **options))
    return stop


async def probe_all(env, lines):
    await run_programs(env, {port: probe(lines[port::NUM_PORTS]) for port in range(NUM_PORTS)})


async def probe_misses(env, lines):
    # after a flush every line must be read from memory again, and memory must not be written
    reads = Counter(env.line_reads)
    written = sum(env.line_writes.values())
    await probe_all(env, lines)
    valid = [line for line in lines if env.line_reads[line] == reads[line]]
    assert not valid, f"{len(valid)} lines still valid in the L2 after the flush, first {valid[0]:#x}"
    assert sum(env.line_writes.values()) == written, "reading a flushed cache wrote memory"


async def stop_programs(env, stop, ports):
    stop[0] = True
    await env.wait_for(lambda: all(env.l1s[port].program is None for port in ports), 40_000)
    await env.wait_idle()


def hold_writes(env, line, address=True):
    model = env.axi[bank_of(line) >> 1]
    saved = model.config
    model.config = replace(saved, w_ready=0.0, aw_ready=0.0 if address else saved.aw_ready)
    return model, saved


def check_image(env, lines):
    wrong = env.reference.maint_image_differences(env.memory, lines)
    assert not wrong, f"{len(wrong)} memory words differ from the model's image, first at {wrong[0]:#x}"


def check_flushed(env, lines):
    check_image(env, lines)
    held = [(l1.index, line) for l1 in env.l1s for line, _ in l1.lines()]
    assert not held, f"{len(held)} lines still valid in the L1 models after the flush, first {held[0]}"
