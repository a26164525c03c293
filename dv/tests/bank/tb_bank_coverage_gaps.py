import random

import cocotb
from tb_bank_far_atomic import AT, issue_atomic, read_back, settle_chain, started

from tb.protocol import AmoOp


@cocotb.test()
async def atomic_spaced_chains(dut):
    """Same-line atomics from different ports presented 2 to 5 cycles apart."""
    env = await started(dut, ready_rate=1.0, srsp_rate=1.0)
    ports = env.adapter.ports
    rng = random.Random(17)
    gaps = {}
    for round_index in range(16):
        distance = 2 + round_index % 4
        line = env.fresh_line(round_index % env.adapter.sets)
        offset = 8 * (round_index % 8)
        start = env.check.value(line)[0][offset >> 3]
        first_pop = len(env.adapter.popped)

        batch = []
        for port in range(ports):
            op = rng.choice([AmoOp.ADD, AmoOp.XOR, AmoOp.SWAP, AmoOp.MAXU, AmoOp.CAS])
            operand = rng.getrandbits(64)
            compare = rng.choice([operand, start])
            batch.append((issue_atomic(env, port, line, offset, op, operand, compare), op, operand, compare))
            await env.cycles(distance)
        await env.run(*[request for request, *_ in batch])
        settle_chain(env, line, offset, start, batch)

        pops = [cycle for cycle, _, msg in env.adapter.popped[first_pop:]
                if msg.addr >> 6 == line and msg.opcode == AT]
        assert len(pops) == ports, f"{len(pops)} of {ports} atomics popped"
        for first, second in zip(pops, pops[1:]):
            gaps[second - first] = gaps.get(second - first, 0) + 1
        await read_back(env, round_index % ports, line)

    for distance in (3, 4):
        seen = gaps.get(distance, 0)
        assert seen >= 2, f"same-line atomics popped {distance} cycles apart only {seen} times"
    await env.finish()
