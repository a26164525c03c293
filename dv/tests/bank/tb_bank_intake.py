import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb.protocol import AmoOp
from tb_bank_far_atomic import expect_atomic, issue_atomic, started

PIPE = 0
LINES_PER_PORT = 4


class SlotWatch:
    """Cycles in which every operand slot of a pipe is held while an atomic waits at an ingress head."""

    def __init__(self, dut, pipe):
        self.intake = dut.g_pipe[pipe].u_arb.u_intake
        self.slots = len(self.intake.amo_busy_q)
        self.full_cycles = 0
        self.waiting_ports = set()
        self.running = True
        cocotb.start_soon(self.watch())

    async def watch(self):
        while self.running:
            await RisingEdge(self.intake.clk_i)
            await ReadOnly()
            busy = int(self.intake.amo_busy_q.value)
            waiting = int(self.intake.amo_waiting.value)
            if busy == (1 << self.slots) - 1 and waiting:
                self.full_cycles += 1
                self.waiting_ports.update(port for port in range(len(self.intake.amo_waiting))
                                          if (waiting >> port) & 1)


@cocotb.test()
async def atomic_slots_full(dut):
    """Atomics from every port to one pipe fill its operand slots, and the next ones wait at the ingress."""
    env = await started(dut, ready_rate=1.0, srsp_rate=1.0, read_latency=(120, 160))
    watch = SlotWatch(dut, PIPE)
    rng = random.Random(21)
    sets = [index for index in range(env.adapter.sets) if index & 1 == PIPE]

    # misses on distinct lines hold every tracker, so the atomics behind them replay with their slots
    issued = []
    for index in range(LINES_PER_PORT):
        for port in range(env.adapter.ports):
            line = env.fresh_line(sets[(port + index) % len(sets)])
            offset = 8 * rng.randrange(8)
            op = rng.choice([AmoOp.ADD, AmoOp.XOR, AmoOp.SWAP, AmoOp.MAXU])
            operand = rng.getrandbits(64)
            issued.append((issue_atomic(env, port, line, offset, op, operand), offset, op, operand))
    await env.run(*[request for request, *_ in issued])
    watch.running = False

    for request, offset, op, operand in issued:
        expect_atomic(env, request, offset, op, operand, 0, True)
    dut._log.info(f"pipe {PIPE}: {watch.full_cycles} cycles with every operand slot held and an atomic "
                  f"waiting, ports {sorted(watch.waiting_ports)}")
    assert watch.full_cycles >= 10, f"only {watch.full_cycles} cycles with every slot held and an atomic waiting"
    assert len(watch.waiting_ports) >= 2, f"atomics of ports {sorted(watch.waiting_ports)} waited for a slot"
    await env.finish()
