import cocotb

from tb.l1_model import Atomic, Fence
from tb.protocol import NUM_BANKS, NUM_PORTS, AmoOp, addr_of, bank_of, line_in_bank
from top_common import finish, start_env

BANK_ATOMIC_FORWARDS = 0x0438
BANK_STRIDE = 0x40
ROUNDS = 8


async def read_forwards(env):
    return [await env.read_register(BANK_ATOMIC_FORWARDS + BANK_STRIDE * bank) for bank in range(NUM_BANKS)]


def hammer(addr, port, count):
    # atomics sent without waiting for their results, so that they reach the bank back to back
    for index in range(count):
        yield Atomic(addr, AmoOp.ADD, port * 0x100 + index + 1, wait=False)
    yield Fence()


def spread(lines, port):
    for index, line in enumerate(lines):
        yield Atomic(addr_of(line), AmoOp.XOR, port << 8 | index, wait=False)
    yield Fence()


async def run_programs(env, programs, limit=40_000):
    for port, program in programs.items():
        env.l1s[port].run(program)
    assert await env.wait_for(lambda: all(env.l1s[port].program is None for port in programs), limit), (
        "atomic programs not finished")
    await env.wait_idle()


@cocotb.test()
async def atomic_forwards_counted(dut):
    env = await start_env(dut, seed=95)
    target = 2
    assert await read_forwards(env) == [0] * NUM_BANKS, "forward counters not zero after reset"

    # no atomic follows another on its row and beat: one port alternates the two halves of a line,
    # waiting for each result, and another sends atomics to sixteen different lines of one bank
    halves = addr_of(line_in_bank(0x9_1000, target))
    for index in range(ROUNDS):
        result = await env.execute(0, Atomic(halves + 32 * (index % 2), AmoOp.ADD, index + 1))
        assert result.status.name == "OK", result.status
    lines = [line_in_bank(0x9_2000 + index, target) for index in range(16)]
    await run_programs(env, {1: spread(lines, 1)})
    quiet = await read_forwards(env)

    # every port sends eight fetch-and-adds to one word; each atomic after the first of the line
    # finds the row written by the one before it in the same atomic unit
    line = line_in_bank(0x9_3000, target)
    await run_programs(env, {port: hammer(addr_of(line) + 8, port, ROUNDS) for port in range(NUM_PORTS)})
    counted = await read_forwards(env)
    performed = NUM_PORTS * ROUNDS
    expected = [0] * NUM_BANKS
    expected[bank_of(line)] = performed - 1

    text = (f"figure: forwarded atomics = {counted[target]} of {performed} on one word, {quiet} per bank "
            f"with no atomic behind another on its row [make test]")
    dut._log.info(text)
    print(text, flush=True)
    assert quiet == [0] * NUM_BANKS, f"forwards counted where none was possible: {quiet}"
    assert counted == expected, f"forward counters {counted}, expected {expected} from {performed} atomics on one word"
    await finish(env)
