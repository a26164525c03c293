import random
from dataclasses import replace

from tb.axi_memory import MemoryConfig
from tb.l1_model import Fence, Load, Store
from tb.protocol import addr_of, bank_of
from tb.reference import CheckFailure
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

    async def wait(self, limit=60_000, poll=16, clear=True):
        env = self.env
        start = env.cycle
        while (await env.read_register(MAINT_STATUS)) & BUSY:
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
