import itertools
import random

import cocotb

from tb.l1_model import Atomic, Fence, L1Config, Load
from tb.protocol import WORD_MASK, AmoOp, ReqOp, RspOp, Status, addr_of, bank_of, initial_word, line_of, pipe_of
from tb.reference import COMPLETION_BOUND
from top_common import finish, start_env

BANK = 1
PIPE = 1
LINES_PER_PHASE = 16
PHASES = 3
ROUNDS = 40
BACKLOG_PORTS = range(7)
PROBE_PORT = 7
OPERAND_SLOTS = 8
MIN_PROBES = 40

# A request at the head of its queue is issued after at most the requests older than it at its pipe:
# 18 from each of the ten sources (sixteen request entries and two intake entries) and 8 replayed. The
# probe's fetch-and-add is the only request of its port, so at most this many requests sent after it can
# take their place before it in its word's order.
ISSUED_AHEAD = 10 * (16 + 2) + 8


def pipe_lines(count, start):
    lines = []
    sets = set()
    line = start
    while len(lines) < count:
        set_index = (line >> 2) & 0x1FF
        if bank_of(line) == BANK and pipe_of(line) == PIPE and set_index not in sets:
            lines.append(line)
            sets.add(set_index)
        line += 1
    return lines


def backlog_op(line, hot, port, round_index, sequence):
    # the hot line takes only 64-bit fetch-and-adds on word 0, so their old values give the word's order
    base = addr_of(line)
    count = next(sequence)
    unique = (port + 1) << 24 | count
    if hot:
        return Atomic(base, AmoOp.ADD, unique, wait=False)
    word = (port + round_index) % 8
    addr = base + 8 * word
    if word == 0:
        return Atomic(addr, AmoOp.ADD, unique, wait=False)
    if word == 1:
        return Atomic(addr, AmoOp.SWAP, unique << 20 | 0xA5, wait=False)
    if word == 2:
        return Atomic(addr, AmoOp.XOR, (unique * 0x9E3779B97F4A7C15) & WORD_MASK, wait=False)
    if word == 3:
        half = 4 * (round_index % 2)
        return Atomic(addr + half, AmoOp.ADD, unique & 0xFFFF_FFFF, size64=False, wait=False)
    if word == 4:
        return Atomic(addr, AmoOp.MAXU, count << 8 | port, wait=False)
    if word == 5:
        return Atomic(addr, AmoOp.MIN, -(count << 8 | port) & WORD_MASK, wait=False)
    if word == 6:
        return Atomic(addr, AmoOp.OR, 1 << ((count * 7 + port) % 64), wait=False)
    return Atomic(addr, AmoOp.CAS, unique << 8 | 0x3C, compare=initial_word(addr), wait=False)


def backlog(port, phases, state):
    sequence = itertools.count(1)
    for phase, lines in enumerate(phases):
        if port == 0:
            state["phase"] = phase
        for round_index in range(ROUNDS):
            for index, line in enumerate(lines):
                yield backlog_op(line, index == 0, port, round_index, sequence)
    state["running"] -= 1
    yield Fence()


def prober(phases, state, probes, seed):
    rng = random.Random(seed)
    count = 0
    while state["running"]:
        lines = phases[state["phase"]]
        count += 1
        op = Atomic(addr_of(lines[0]), AmoOp.ADD, (PROBE_PORT + 1) << 24 | count, wait=True)
        probes.append(op)
        yield op
        yield Load(addr_of(rng.choice(lines)) + 8 * rng.randrange(8), wait=True)
    yield Fence()


class AtomicLog:
    """Send and answer cycles of every atomic, and the atomics of other ports open at the pipe."""

    def __init__(self, env):
        self.open = {}
        self.done = []
        self.others_open = 0
        self.probe = None
        self.probe_waits = []
        sent = env.packed.on_req
        answered = env.packed.on_rsp

        def on_req(port, message, cycle):
            if sent is not None:
                sent(port, message, cycle)
            self._sent(port, message, cycle)

        def on_rsp(port, message, cycle):
            if answered is not None:
                answered(port, message, cycle)
            self._answered(port, message, cycle)

        env.packed.on_req = on_req
        env.packed.on_rsp = on_rsp

    def _sent(self, port, message, cycle):
        if message.opcode != ReqOp.ATOMIC or bank_of(message.line) != BANK or pipe_of(message.line) != PIPE:
            return
        self.open[(port, message.txn)] = (cycle, message)
        if port == PROBE_PORT:
            self.probe = {"sent": cycle, "open_at_send": self.others_open, "most_open": self.others_open}
        else:
            self.others_open += 1
            if self.probe is not None:
                self.probe["most_open"] = max(self.probe["most_open"], self.others_open)

    def _answered(self, port, message, cycle):
        if message.opcode != RspOp.ATOMIC_RESULT:
            return
        entry = self.open.pop((port, message.txn), None)
        if entry is None:
            return
        sent, request = entry
        self.done.append((port, request, sent, cycle, message.data, message.status))
        if port == PROBE_PORT:
            self.probe["answered"] = cycle
            self.probe_waits.append(self.probe)
            self.probe = None
        else:
            self.others_open -= 1


def word_order(records, initial):
    # 64-bit fetch-and-adds of positive operands summing below 2^64 are ordered by their old values
    ordered = sorted(records, key=lambda record: (record[4] - initial) & WORD_MASK)
    value = initial
    for port, request, _, answered, old, _ in ordered:
        assert old == value, (f"fetch-and-add of port {port} answered at cycle {answered} returned {old:#x}, "
                              f"but the word's order gives {value:#x}")
        value = (value + request.operand) & WORD_MASK
    return ordered


@cocotb.test()
async def atomic_backlog_fairness(dut):
    # one atomic per line and port is open at a time, so sixteen lines use every req credit
    backlog_l1 = L1Config(misses=LINES_PER_PHASE)
    env = await start_env(dut, [backlog_l1] * len(BACKLOG_PORTS) + [L1Config()], seed=131)
    phases = [pipe_lines(LINES_PER_PHASE, 0x2_0000 + 0x1000 * phase) for phase in range(PHASES)]
    assert all(bank_of(line) == BANK and pipe_of(line) == PIPE for lines in phases for line in lines)
    log = AtomicLog(env)
    state = {"phase": 0, "running": len(BACKLOG_PORTS)}
    probes = []

    # ports 0 to 6 keep sixteen atomics each open at one pipe while port 7 probes
    for port in BACKLOG_PORTS:
        env.l1s[port].run(backlog(port, phases, state))
    env.l1s[PROBE_PORT].run(prober(phases, state, probes, seed=17))
    limit = PHASES * ROUNDS * LINES_PER_PHASE * len(BACKLOG_PORTS) * 20
    done = await env.wait_for(lambda: all(env.l1s[port].program is None for port in range(PROBE_PORT + 1)), limit)
    assert done, f"atomic programs not finished after {limit} cycles"
    await env.wait_idle()

    assert all(op.status == Status.OK for op in probes), "a probe fetch-and-add was not performed"
    waits = log.probe_waits
    assert len(waits) == len(probes), f"{len(probes)} probes sent, {len(waits)} seen answered at the pipe"
    crowded = [wait for wait in waits if wait["open_at_send"] > OPERAND_SLOTS]

    # the L1 models return credits at once and memory answers within 166 cycles, so the completion
    # bound of the specification applies, and the backlog must outlast it for a starved probe to break it
    latency = max(wait["answered"] - wait["sent"] for wait in waits)
    backlog_cycles = max(record[3] for record in log.done if record[0] != PROBE_PORT) - waits[0]["sent"]

    # place every probe in its hot word's order and count the later-sent atomics ahead of it
    overtaken = []
    for lines in phases:
        hot = lines[0]
        records = [record for record in log.done if line_of(record[1].addr) == hot]
        ordered = word_order(records, initial_word(addr_of(hot)))
        for position, (port, _, sent, _, _, _) in enumerate(ordered):
            if port == PROBE_PORT:
                ahead = sum(1 for earlier in ordered[:position] if earlier[2] > sent)
                overtaken.append((ahead, sent))

    most_ahead = max(overtaken)
    text = (f"figure: probe fetch-and-adds = {len(probes)}, {len(crowded)} sent with more than {OPERAND_SLOTS} "
            f"atomics of other ports open at the pipe (at most {max(wait['most_open'] for wait in waits)}), "
            f"longest wait {latency} cycles, at most {most_ahead[0]} later-sent atomics ahead of one, "
            f"backlog {backlog_cycles} cycles [make test]")
    dut._log.info(text)
    print(text, flush=True)
    assert len(crowded) >= MIN_PROBES, (
        f"only {len(crowded)} probes met more than {OPERAND_SLOTS} atomics open at the pipe, {MIN_PROBES} needed")
    assert backlog_cycles > COMPLETION_BOUND, f"the backlog lasted {backlog_cycles} cycles, not past the bound"
    assert len(overtaken) == len(probes), f"{len(overtaken)} of {len(probes)} probes found in their word's order"
    assert most_ahead[0] <= ISSUED_AHEAD, (
        f"the probe sent at cycle {most_ahead[1]} was ordered behind {most_ahead[0]} fetch-and-adds sent after it, "
        f"more than the {ISSUED_AHEAD} requests that may be issued ahead of a queue head")
    assert latency <= COMPLETION_BOUND, f"a probe fetch-and-add took {latency} cycles, bound {COMPLETION_BOUND}"
    await finish(env)
