import random

import cocotb

from tb.axi_memory import MemoryConfig
from tb.l1_model import Atomic, Fence, L1Config, Load
from tb.protocol import L2_REQ_CREDITS, NUM_PORTS, AmoOp, ReqOp, Status, addr_of, bank_of, line_of, pipe_of
from tb.reference import COMPLETION_BOUND
from tb.top_env import TopEnv
from top_common import finish

BANK = 1
PIPE = 1
BACKLOG_PORTS = range(7)
PROBE_PORT = 7
PROBES = 24
WARM_CYCLES = 2_500
LOAD_LINES = 64
ATOMIC_LINES = 4
ATOMIC_EVERY = 4
IO_LINES = 16
IO_READS_OPEN = 12

# a queue head is issued after at most 18 requests of each of the ten sources and 8 replayed ones
REQUEST_ENTRIES = L2_REQ_CREDITS
INTAKE_ENTRIES = 2
REPLAY_SLOTS = 8
SOURCES = NUM_PORTS + 2
BOUND = SOURCES * (REQUEST_ENTRIES + INTAKE_ENTRIES) + REPLAY_SLOTS
ATOMICS_BEFORE = NUM_PORTS - 1

# An older request still in an ingress entry when the probe is accepted is seen entering the intake
# by the credit it returns. Those already in an intake FIFO return nothing, so the ingress entries of
# the backlog ports are the most that can be seen.
SEEN_AT_MOST = len(BACKLOG_PORTS) * REQUEST_ENTRIES
BUILT_UP = BOUND // 2

# credit samples at least this far after a request's own cycle fall after its acceptance, whether the
# credit leaves in the cycle of the pop or one later
AFTER_ACCEPT = 3


def pipe_lines(start):
    line = start
    while True:
        if bank_of(line) == BANK and pipe_of(line) == PIPE:
            yield line
        line += 1


def take(lines, count):
    return [next(lines) for _ in range(count)]


def backlog(port, loads, atomics, state):
    # every load misses in the L1, whose one set is smaller than the lines cycled through
    count = 0
    while state["running"]:
        for line in loads:
            if not state["running"]:
                break
            count += 1
            if count % ATOMIC_EVERY == 0:
                target = atomics[(count // ATOMIC_EVERY) % len(atomics)]
                yield Atomic(addr_of(target), AmoOp.ADD, (port + 1) << 24 | count, wait=False)
            yield Load(addr_of(line))
    yield Fence()


def prober(hot, fresh, probes, state, rng):
    # each probe is followed by two loads in the same queue, and the pop of the second shows the
    # cycle in which the probe left the intake
    for index in range(PROBES):
        probe = Atomic(addr_of(hot), AmoOp.ADD, index + 1, wait=False)
        probes.append(probe)
        yield probe
        yield Load(addr_of(next(fresh)))
        yield Load(addr_of(next(fresh)))
        yield Fence()
        for _ in range(rng.randrange(20, 120)):
            yield None
    state["running"] = False
    yield Fence()


async def dma_reads(env, lines, ident, state):
    # one single-line read open per id keeps the I/O port's queue toward the pipe occupied
    rng = random.Random(ident)
    while state["running"]:
        await env.dma.read(addr_of(rng.choice(lines)), 4, ident=ident)


class PipeLog:
    """Request and credit cycles of every port, in the order of its one queue toward the pipe."""

    def __init__(self, env):
        self.sent = [[] for _ in range(NUM_PORTS)]
        self.credits = [[] for _ in range(NUM_PORTS)]
        self.elsewhere = []
        self.initial = [0] * NUM_PORTS
        packed = env.packed
        requested = packed.on_req
        read_credit = packed.read_req_credit

        def on_req(port, message, cycle):
            requested(port, message, cycle)
            line = line_of(message.addr)
            if bank_of(line) != BANK or pipe_of(line) != PIPE:
                self.elsewhere.append((cycle, port, line))
            self.sent[port].append((cycle, message.opcode))

        def credit():
            value = read_credit()
            if value:
                for port in range(NUM_PORTS):
                    if value >> port & 1:
                        if self.initial[port] < L2_REQ_CREDITS:
                            self.initial[port] += 1
                        else:
                            self.credits[port].append(env.cycle)
            return value

        packed.on_req = on_req
        packed.read_req_credit = credit


def measure(log, index):
    """Counts at the pipe around the probe that is request index of the probe port."""
    accepted = log.sent[PROBE_PORT][index][0]
    entered = log.credits[PROBE_PORT][index]
    left = log.credits[PROBE_PORT][index + 2]
    older = 0
    older_after_entry = 0
    younger_after_entry = {}
    atomics_in_wait = 0
    for port in BACKLOG_PORTS:
        younger = 0
        for (sent, opcode), popped in zip(log.sent[port], log.credits[port]):
            if popped >= left:
                break
            if sent <= accepted and popped >= accepted + AFTER_ACCEPT:
                older += 1
                older_after_entry += popped > entered
            if sent > accepted and entered < popped:
                younger += 1
            if opcode == ReqOp.ATOMIC and accepted + AFTER_ACCEPT < popped < entered:
                atomics_in_wait += 1
        younger_after_entry[port] = younger
    return {
        "accepted": accepted,
        "entered": entered,
        "left": left,
        "older": older,
        "older_after_entry": older_after_entry,
        "younger_after_entry": younger_after_entry,
        "atomics_in_wait": atomics_in_wait,
    }


@cocotb.test()
async def atomic_backlog_fairness(dut):
    # the backlog L1s have one set of 36 ways, so 64 lines cycled through always miss, and 23 misses
    # keep sixteen requests waiting in the ingress behind those in the pipe
    backlog_l1 = L1Config(sets=1, ways=36, misses=23, writebacks=8, max_ops=64)
    probe_l1 = L1Config(sets=512, ways=4)
    memory = MemoryConfig(read_latency=40, read_jitter=8, write_latency=20, write_jitter=8)
    env = TopEnv(dut, [backlog_l1] * len(BACKLOG_PORTS) + [probe_l1], memory, seed=131)
    env.enable_dma()
    log = PipeLog(env)
    await env.start()
    await env.wait_started()

    # private lines of one pipe for every source, so no request waits for a snoop
    lines = pipe_lines(0x2_0000)
    loads = [take(lines, LOAD_LINES) for _ in BACKLOG_PORTS]
    atomics = [take(lines, ATOMIC_LINES) for _ in BACKLOG_PORTS]
    io_lines = take(lines, IO_LINES)
    hot = next(lines)
    state = {"running": True}
    probes = []

    # every backlog port and the I/O slave keep the pipe busy before the first probe
    for port in BACKLOG_PORTS:
        env.l1s[port].run(backlog(port, loads[port], atomics[port], state))
    readers = [cocotb.start_soon(dma_reads(env, io_lines, ident, state)) for ident in range(IO_READS_OPEN)]
    await env.cycles(WARM_CYCLES)
    env.l1s[PROBE_PORT].run(prober(hot, lines, probes, state, random.Random(17)))

    limit = PROBES * 4_000
    done = await env.wait_for(lambda: all(l1.program is None for l1 in env.l1s), limit)
    assert done, f"programs not finished after {limit} cycles"
    for reader in readers:
        await reader
    await env.wait_idle()

    assert not log.elsewhere, f"{len(log.elsewhere)} requests went to another pipe, first {log.elsewhere[0]}"
    for port in range(NUM_PORTS):
        assert len(log.credits[port]) == len(log.sent[port]), (
            f"port {port} sent {len(log.sent[port])} requests to the pipe and got {len(log.credits[port])} credits back")
    assert all(op.status == Status.OK for op in probes), "a probe fetch-and-add was not performed"
    latency = max(op.done_cycle - op.submit_cycle for op in probes)

    # the probe port sends a probe and two loads per round
    indices = [index for index, (_, opcode) in enumerate(log.sent[PROBE_PORT]) if opcode == ReqOp.ATOMIC]
    assert len(indices) == PROBES, f"{len(indices)} probe requests seen, {PROBES} sent"
    counts = [measure(log, index) for index in indices]
    most = max(counts, key=lambda count: count["older"])
    waits = max(count["left"] - count["entered"] for count in counts)
    overtaking = max(max(count["younger_after_entry"].values()) for count in counts)
    text = (f"figure: {len(counts)} probe fetch-and-adds, at most {most['older']} older requests taken by the pipe "
            f"after one was accepted ({most['older_after_entry']} after it entered the intake), bound {BOUND}, "
            f"at most {SEEN_AT_MOST} visible; at most {max(count['atomics_in_wait'] for count in counts)} atomics of "
            f"other ports took a slot while a probe waited, at most {overtaking} younger requests of one port entered "
            f"the intake behind one; longest intake wait {waits} cycles, longest probe {latency} cycles [make test]")
    dut._log.info(text)
    print(text, flush=True)

    for count in counts:
        assert count["older"] <= BOUND, (
            f"{count['older']} older requests were taken ahead of the probe accepted at cycle {count['accepted']}, "
            f"more than the {BOUND} that the queues can hold")
        assert count["atomics_in_wait"] <= ATOMICS_BEFORE, (
            f"{count['atomics_in_wait']} atomics of other ports took a slot while the probe accepted at cycle "
            f"{count['accepted']} waited at its head, at most {ATOMICS_BEFORE} allowed")
        # younger requests may fill an intake FIFO behind the probe but may not leave it ahead of the probe
        for port, younger in count["younger_after_entry"].items():
            assert younger <= INTAKE_ENTRIES, (
                f"{younger} requests of port {port} younger than the probe accepted at cycle {count['accepted']} "
                f"entered the intake between the probe's entry at {count['entered']} and its issue before "
                f"{count['left']}, so some were issued ahead of it")
    assert most["older"] >= BUILT_UP, (
        f"at most {most['older']} older requests were taken ahead of a probe, the backlog did not reach "
        f"half the bound ({BUILT_UP})")
    assert latency <= COMPLETION_BOUND, f"a probe fetch-and-add took {latency} cycles, bound {COMPLETION_BOUND}"
    await finish(env)
