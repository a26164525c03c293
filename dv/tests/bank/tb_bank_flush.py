from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from tb.bank_adapter import MAINT_OP, PIPES, MaintLanes, Sometimes
from tb.bank_env import BankEnv, prepare
from tb.protocol import ReqOp

RS, RU = ReqOp.READ_SHARED, ReqOp.READ_UNIQUE
CLEAN_INVAL = 14
KIND_WAKE = 1
KIND_BITS = 3
BATCH = 8
SUBBANKS = 8


class WalkLanes(MaintLanes):
    """The engine's lanes of one bank: a walk over the sets of each pipe, way by way, at most eight
    operations per pipe in flight or waiting, and a returned operation offered again first once
    eight cycles have passed without another return."""

    DEPTH = 8
    BACKOFF = 8

    def __init__(self, adapter):
        super().__init__(adapter)
        self.walk = [deque() for _ in range(PIPES)]
        self.retry = [deque() for _ in range(PIPES)]
        self.count = [0] * PIPES
        self.backoff = [0] * PIPES
        self.offer = [None] * PIPES
        self.offer_retry = [False] * PIPES

    def start_walk(self, opcode):
        sets, ways = self.adapter.sets, self.adapter.ways
        for pipe in range(PIPES):
            for index in range(sets // 2 * ways):
                set_index = (index // ways) * 2 + pipe
                self.walk[pipe].append({"opcode": opcode, "by_way": 1, "line": set_index << 2, "way": index % ways})
        self.idle_cycles = 0
        self.drained = False

    def _quiet(self):
        return not any(self.walk) and not any(self.count) and self.idle_cycles >= self.IDLE_CYCLES

    def drive(self):
        valid = 0
        ops = 0
        for pipe in range(PIPES):
            self.offer_retry[pipe] = bool(self.retry[pipe]) and self.backoff[pipe] == 0
            self.offer[pipe] = None
            if self.offer_retry[pipe]:
                self.offer[pipe] = self.retry[pipe][0]
            elif self.walk[pipe] and self.count[pipe] < self.DEPTH:
                self.offer[pipe] = self.walk[pipe][0]
            if self.offer[pipe] is not None:
                valid |= 1 << pipe
                ops |= MAINT_OP.pack(self.offer[pipe]) << (pipe * MAINT_OP.width)
        self.adapter._write("maint_bank_valid_i", valid)
        self.adapter._write("maint_bank_op_i", ops)
        self.drain_now = not self.drained and self._quiet()
        self.adapter._write("maint_bank_drain_i", int(self.drain_now))

    def sample(self, cycle):
        adapter = self.adapter
        taken = adapter._read("bank_maint_take_o")
        results = adapter._read("bank_maint_rsp_valid_o")
        retries = adapter._read("bank_maint_retry_o")
        returned = adapter._read("bank_maint_rsp_op_o") if results else 0
        for pipe in range(PIPES):
            if (taken >> pipe) & 1:
                if self.offer[pipe] is None:
                    adapter.error(f"maintenance take on pipe {pipe} without an operation offered")
                elif self.offer_retry[pipe]:
                    self.retry[pipe].popleft()
                else:
                    self.walk[pipe].popleft()
                    self.count[pipe] += 1
            retried = False
            if (results >> pipe) & 1:
                op = MAINT_OP.unpack((returned >> (pipe * MAINT_OP.width)) & ((1 << MAINT_OP.width) - 1))
                retried = bool((retries >> pipe) & 1)
                self.results.append((cycle, pipe, op, retried))
                if retried:
                    self.retries += 1
                    self.retry[pipe].append(vars(op))
                elif self.count[pipe]:
                    self.count[pipe] -= 1
                else:
                    adapter.error(f"maintenance result on pipe {pipe} with nothing in flight")
            if retried:
                self.backoff[pipe] = self.BACKOFF
            elif self.backoff[pipe]:
                self.backoff[pipe] -= 1
        self._note_busy(taken, any(self.count))


def child(handle, *names):
    for name in names:
        handle = handle._id(name, extended=False)
    return handle


async def watch_woken_operations(dut, counts):
    """Woken line operations that P3 decides, and those decided in a cycle in which their sub-bank
    returns a credit."""
    pipes = [child(dut, f"g_pipe[{pipe}]", "u_pipe") for pipe in range(PIPES)]
    decides = [child(pipe, "u_p3", "g_decide[0]", "u_decide") for pipe in pipes]
    finishes = [child(decide, "u_maint", "finish") for decide in decides]
    # the kind is the first field of the operation
    shift = len(decides[0].op_i) - KIND_BITS
    while True:
        await FallingEdge(dut.clk_i)
        for pipe, decide, finish in zip(pipes, decides, finishes):
            if not (int(pipe.p3_valid_q.value) and int(decide.maint_op.value)):
                continue
            if int(decide.op_i.value) >> shift != KIND_WAKE or not int(finish.value):
                continue
            counts["woken"] += 1
            if (int(pipe.data_pipe_credit_i.value) >> int(pipe.p3_subbank.value)) & 1:
                counts["met"] += 1


async def fill_dirty(env, held_every):
    """Every way of every set dirty, and every held_every-th line kept modified in an L1."""
    adapter = env.adapter
    lines = [env.fresh_line(set_index) for _ in range(adapter.ways) for set_index in range(adapter.sets)]
    held = []
    for start in range(0, len(lines), BATCH * adapter.ports):
        batch = lines[start:start + BATCH * adapter.ports]
        requests = [env.agents[index % adapter.ports].issue(RU, line) for index, line in enumerate(batch)]
        await env.run(*requests)
        drops = []
        for index, line in enumerate(batch):
            agent = env.agents[index % adapter.ports]
            agent.store(line)
            if (start + index) % held_every == 0:
                held.append(line)
            else:
                drops.append(agent.drop(line))
        await env.run(*drops)
    await env.drain()
    return lines, held


@cocotb.test()
async def flush_dirty_bank(dut):
    """A walk over a bank whose every line is dirty writes each line once and completes."""
    env = BankEnv(dut, seed=3, name="flush_dirty_bank", write_latency=(12, 28), ready_rate=1.0)
    adapter = env.adapter
    lanes = adapter.maint = WalkLanes(adapter)
    await env.start()
    counts = {"woken": 0, "met": 0}
    cocotb.start_soon(watch_woken_operations(dut, counts))
    lines, held = await fill_dirty(env, held_every=16)
    assert not env.memory.write_log, "the fill wrote memory"

    # one memory master serves two banks, so a bank gets about every other write beat
    adapter.mem_wdat_ready = Sometimes(adapter.rng, 0.5)
    start = env.cycle
    lanes.start_walk(CLEAN_INVAL)
    await env.wait_for(lanes.idle, 40 * len(lines), "flush of a dirty bank")
    cycles = env.cycle - start
    dut._log.info(f"flush of {len(lines)} dirty lines: {cycles} cycles, {lanes.retries} operations returned, "
                  f"{counts['woken']} woken, {counts['met']} of them with a returning credit")

    written = {}
    for entry in env.memory.write_log:
        written[entry[1]] = written.get(entry[1], 0) + 1
    assert set(written) == set(lines), f"{len(set(lines) - set(written))} dirty lines were not written"
    assert all(count == 1 for count in written.values()), "a line was written twice"
    held_now = [line for agent in env.agents for line in agent.state]
    assert not held_now, f"{len(held_now)} lines still held in an L1"
    assert counts["woken"] >= len(held), f"{counts['woken']} woken operations for {len(held)} held lines"
    await env.finish()


@cocotb.test()
async def woken_operation_meets_credit(dut):
    """A clean-and-invalidate of a line modified in an L1 is woken after its snoop, and completes also when its
    P3 decision meets a credit returned by its sub-bank for a read ahead of it."""
    env = BankEnv(dut, seed=5, name="woken_operation_meets_credit")
    await env.start()
    adapter = env.adapter
    lanes = adapter.maint
    counts = {"woken": 0, "met": 0}
    cocotb.start_soon(watch_woken_operations(dut, counts))

    # hits on other sets of the same sub-bank return credits every other cycle around the wake
    for delay in range(10, 24):
        set_index = (delay * 2) % SUBBANKS
        target = env.fresh_line(set_index)
        others = [env.fresh_line(set_index + SUBBANKS * index) for index in (1, 2, 3) for _ in range(2)]
        for other in others:
            await env.access(2, RS, other)
            await env.release(other)
        await prepare(env, target, {1: "M"}, helper=3)
        lanes.issue(CLEAN_INVAL, line=target)
        await env.cycles(delay)
        reads = [env.agents[(0, 2, 3)[index % 3]].issue(RS, other) for index, other in enumerate(others)]
        await env.run(*reads)
        for other in others:
            await env.release(other)
        await env.wait_for(lanes.idle, 2000, f"clean-and-invalidate with reads {delay} cycles later")
        assert target not in env.agents[1].state, "the line stayed in the L1"
        assert any(entry[1] == target for entry in env.memory.write_log), "the modified line was not written"

    dut._log.info(f"{counts['woken']} woken operations, {counts['met']} met a returning credit")
    assert counts["met"] >= 1, "no woken operation was decided in a cycle with a credit of its sub-bank"
    await env.finish()
