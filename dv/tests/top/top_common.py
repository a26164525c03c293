from tb.axi_memory import MemoryConfig
from tb.l1_model import L1Config, Load
from tb.protocol import LINE_BYTES, line_of
from tb.top_env import TopEnv


async def start_env(dut, l1_config=None, memory_config=None, seed=1):
    env = TopEnv(dut, l1_config or L1Config(), memory_config or MemoryConfig(), seed=seed)
    await env.start()
    await env.wait_started()
    return env


def reads_issued(env):
    return sum(model.read_bursts for model in env.axi)


async def finish(env, limit=20_000):
    await env.wait_idle(limit)
    env.check()


# lines this far apart share a bank and a set, and differ only in the tag
SET_STRIDE = 4096 * LINE_BYTES
WAYS = 16
PORT_MASK = 0x0040


def conflicting(addr, index):
    return addr + index * SET_STRIDE


def snooped(l1, line, opcode=None, since=0):
    return [entry for entry in l1.snoop_log if entry[2] == line and entry[0] >= since and (opcode is None or entry[1] == opcode)]


def written(env, line):
    return sum(model.lines_written.get(line, 0) for model in env.axi)


async def confine(env, ports, mask=1):
    # one allowed way makes every miss in a set evict the line that another confined port put there
    for port in ports:
        await env.write_register(PORT_MASK + 4 * port, mask)


async def evict_from_l2(env, port, addr, first=1):
    line = line_of(addr)
    before = written(env, line)
    await fill_set(env, port, addr, first, WAYS, stop=lambda: written(env, line) > before)
    await env.wait_idle()
    assert written(env, line) > before, f"line {line:#x} was not written to memory by {WAYS} conflicting misses"


async def fill_set(env, port, addr, first, count, stop=None):
    for index in range(first, first + count):
        await env.execute(port, Load(conflicting(addr, index)))
        if stop is not None and stop():
            return index
    return None
