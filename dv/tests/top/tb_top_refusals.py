import random
from collections import Counter, defaultdict
from dataclasses import dataclass

import cocotb

from tb.l1_model import Atomic, L1Config, Load, Store
from tb.protocol import NUM_BANKS, NUM_PORTS, AmoOp, ReqOp, RspOp, Status, addr_of, bank_of, line_of, pipe_of
from tb.traffic import ValueSource
from top_common import finish, start_env
from use_case5_common import ERR_ADDR_HI, ERR_ADDR_LO, ERR_INFO, FAST_MEMORY, IRQ_STATUS, SETS, line_at

CNT_PROTOCOL_ERR = 0x00B0
KIND_PROTOCOL = 4
UNKNOWN_OPS = range(10, 16)
# well past the chapter's 9 cycles from the req transfer to the count
SETTLE = 24
ANSWER_LIMIT = 2_000


@dataclass
class Answer:
    cycle: int
    port: int
    op: object
    status: Status

    @property
    def bank(self):
        return bank_of(line_of(self.op.addr))

    @property
    def pipe(self):
        return pipe_of(line_of(self.op.addr))


class PinLog:
    """Cycles of the Atomic req transfers and of their RspAtomicResult answers, by L1 operation."""

    def __init__(self, env):
        self.sent = {}
        self.answers = []
        self.answered = {}
        forward_req = env.packed.on_req
        forward_rsp = env.packed.on_rsp

        def on_req(port, message, cycle):
            forward_req(port, message, cycle)
            if message.opcode == ReqOp.ATOMIC:
                self.sent[id(env.l1s[port].by_txn[message.txn].op)] = cycle

        # called before the L1 takes the answer, so its transaction still names the operation
        def on_rsp(port, message, cycle):
            if forward_rsp is not None:
                forward_rsp(port, message, cycle)
            miss = env.l1s[port].by_txn.get(message.txn)
            if message.opcode == RspOp.ATOMIC_RESULT and miss is not None:
                answer = Answer(cycle, port, miss.op, Status(message.status))
                self.answers.append(answer)
                self.answered[id(miss.op)] = answer

        env.packed.on_req = on_req
        env.packed.on_rsp = on_rsp


class Launcher:
    """Hands each operation to its port's L1 in a given cycle, so that the req transfers keep their spacing."""

    def __init__(self, env):
        self.env = env
        self.due = []
        env.cycle_hooks.append(self)

    def at(self, cycle, port, op):
        self.due.append((cycle, port, op))

    def __call__(self, cycle):
        if not self.due:
            return
        ready = [item for item in self.due if item[0] <= cycle]
        for item in ready:
            self.env.l1s[item[1]].submit(item[2])
            self.due.remove(item)


async def read_log(env):
    low = await env.read_register(ERR_ADDR_LO)
    return {
        "count": await env.read_register(CNT_PROTOCOL_ERR),
        "irq": await env.read_register(IRQ_STATUS),
        "info": await env.read_register(ERR_INFO),
        "addr": await env.read_register(ERR_ADDR_HI) << 32 | low,
        "irq_o": int(env.dut.irq_o.value),
    }


async def clear_capture(env):
    await env.write_register(ERR_INFO, 1)
    await env.write_register(IRQ_STATUS, 1 << KIND_PROTOCOL)


def log_problems(log, refused):
    """Differences between the status, interrupt and capture and a log of protocol errors from refused, (port, op) pairs."""
    problems = []
    info = log["info"]
    if log["irq"] != 1 << KIND_PROTOCOL:
        problems.append(f"IRQ_STATUS {log['irq']:#x}, expected {1 << KIND_PROTOCOL:#x}")
    if not log["irq_o"]:
        problems.append("irq_o low")
    if not info & 1 or (info >> 4) & 7 != KIND_PROTOCOL:
        problems.append(f"ERR_INFO {info:#010x}, expected a valid capture of kind {KIND_PROTOCOL}")
        return problems
    port = (info >> 16) & 7
    bank = (info >> 8) & 3
    lines = {line_of(op.addr) for sender, op in refused if sender == port}
    if log["addr"] not in {addr_of(line) for line in lines}:
        problems.append(f"ERR_INFO {info:#010x} names port {port}, and ERR_ADDR {log['addr']:#x} is no line it was refused")
    elif bank != bank_of(line_of(log["addr"])):
        problems.append(f"ERR_INFO {info:#010x} names bank {bank}, the captured line {line_of(log['addr']):#x} is in bank "
                        f"{bank_of(line_of(log['addr']))}")
    return problems


def answer_problems(refused):
    wrong = [(port, op) for port, op in refused if not op.done or op.status != Status.UNSUPPORTED or op.result]
    return [f"port {port} Atomic {op.addr:#x} op {op.amo_op} size64 {int(op.size64)} answered "
            f"{op.status.name if op.done else 'never'} with data {op.result:#x}" for port, op in wrong[:8]]


def fail_on(dut, problems, total, what):
    for problem in problems:
        dut._log.error(problem)
    shown = "; ".join(problems[:8])
    assert not problems, f"{len(problems)} problems over {total} {what}: {shown}"


# two refusals in one bank, one per lookup pipe

PAIRS = ((1, 2), (3, 4), (5, 6), (7, 1), (2, 5), (6, 3))
OFFSETS = (0, 1, 2)
# byte offset of the word and size, none aligned to its size
MISALIGNED = ((4, True), (1, False), (6, True), (2, False), (3, True), (3, False), (7, True), (1, True))


@cocotb.test()
async def refused_pairs_same_cycle(dut):
    env = await start_env(dut, memory_config=FAST_MEMORY, seed=41)
    pins = PinLog(env)
    launcher = Launcher(env)
    problems = []
    deltas = defaultdict(Counter)
    # Requests sent in one cycle whose answers leave at most a cycle apart were decided in the two
    # pipes in the same cycle or the next, which is where a held pipe report can be lost.
    met = Counter()
    gaps = defaultdict(Counter)
    trials = 0

    for bank in range(NUM_BANKS):
        for pair, ports in enumerate(PAIRS):
            for offset in OFFSETS:
                trial = trials
                trials += 1
                shift, size64 = MISALIGNED[trial % len(MISALIGNED)]
                amo_op = AmoOp(trial % len(AmoOp))
                set_pair = 2 * (trial % (SETS // 2))
                pipes = (pair & 1, 1 - (pair & 1))
                lines = [line_at(bank, set_pair + pipe, 0x500 + trial) for pipe in pipes]
                ops = [Atomic(addr_of(line) + shift, amo_op, 0x1000 + trial, size64=size64) for line in lines]
                name = f"bank {bank} ports {ports[0]} and {ports[1]} {offset} cycles apart"

                await clear_capture(env)
                before = await env.read_register(CNT_PROTOCOL_ERR)
                start = env.cycle + 2
                launcher.at(start, ports[0], ops[0])
                launcher.at(start + offset, ports[1], ops[1])
                answered = await env.wait_for(lambda: all(op.done for op in ops), ANSWER_LIMIT)
                await env.cycles(SETTLE)
                log = await read_log(env)
                refused = list(zip(ports, ops))

                # stimulus as planned
                sent = [pins.sent.get(id(op)) for op in ops]
                if None in sent or sent[1] - sent[0] != offset:
                    problems.append(f"{name}: req transfers in cycles {sent}")
                if not answered:
                    problems.append(f"{name}: not answered within {ANSWER_LIMIT} cycles")
                    fail_on(dut, problems, trials, "pairs")

                grown = (log["count"] - before) & 0xFFFF_FFFF
                deltas[(bank, offset)][grown] += 1
                if grown != 2:
                    problems.append(f"{name}: CNT_PROTOCOL_ERR grew by {grown}, expected 2")
                problems += [f"{name}: {text}" for text in answer_problems(refused) + log_problems(log, refused)]
                gap = abs(pins.answered[id(ops[1])].cycle - pins.answered[id(ops[0])].cycle)
                gaps[offset][gap] += 1
                if offset == 0 and gap <= 1:
                    met[bank] += 1

    for (bank, offset), counts in sorted(deltas.items()):
        shown = ", ".join(f"{count} pairs by {grown}" for grown, count in sorted(counts.items()))
        dut._log.info(f"bank {bank}, {offset} cycles apart: CNT_PROTOCOL_ERR grew {shown}")
    for offset, counts in sorted(gaps.items()):
        shown = ", ".join(f"{count} pairs {gap} cycles apart" for gap, count in sorted(counts.items()))
        dut._log.info(f"sent {offset} cycles apart, answered {shown}")

    # the case occurred
    for bank in range(NUM_BANKS):
        if not met[bank]:
            problems.append(f"bank {bank}: no pair sent in one cycle was answered within a cycle")
    fail_on(dut, problems, trials, "pairs")
    await finish(env)


# refusals from every port at full rate, beside loads and stores

REFUSALS_PER_PORT = 96
POOL = [line_at(bank, 64 + 2 * index + pipe, 0x610) for bank in range(NUM_BANKS) for index in range(4) for pipe in (0, 1)]
POOL_SHARE = 0.25
# at most 15 requests open per L1, the number of req protocol-error reports that a port queues
BURST_L1 = L1Config(sets=4, ways=2, misses=15, writebacks=4, evict_rate=0.02)


def refusal(rng, line):
    size64 = rng.random() < 0.5
    size = 8 if size64 else 4
    word = addr_of(line) + size * rng.randrange(64 // size)
    operand, compare = rng.getrandbits(64), rng.getrandbits(64)
    if rng.random() < 0.5:
        return Atomic(word + rng.randrange(1, size), rng.choice(list(AmoOp)), operand, compare, size64, wait=False)
    return Atomic(word, rng.choice(UNKNOWN_OPS), operand, compare, size64, wait=False)


def burst(port, rng, refused, traffic):
    values = ValueSource(port)
    for _ in range(REFUSALS_PER_PORT):
        if rng.random() < POOL_SHARE:
            line = rng.choice(POOL)
        else:
            line = line_at(rng.randrange(NUM_BANKS), rng.randrange(SETS), 0x700 + rng.randrange(64))
        op = refusal(rng, line)
        refused.append((port, op))
        yield op
        for _ in range(rng.randrange(3)):
            addr = addr_of(rng.choice(POOL)) + 8 * rng.randrange(8)
            op = Load(addr) if rng.random() < 0.6 else Store(addr, values.next())
            traffic.append(op)
            yield op


def meetings(answers):
    """Refusals of one bank from its two pipes, answered to two ports at most a cycle apart, by bank and gap."""
    found = Counter()
    ordered = sorted((answer for answer in answers if answer.status == Status.UNSUPPORTED), key=lambda answer: answer.cycle)
    for index, first in enumerate(ordered):
        for second in ordered[index + 1:]:
            if second.cycle - first.cycle > 1:
                break
            if first.port != second.port and first.bank == second.bank and first.pipe != second.pipe:
                found[(first.bank, second.cycle - first.cycle)] += 1
    return found


@cocotb.test()
async def refused_burst_all_ports(dut):
    seed = 43
    env = await start_env(dut, l1_config=BURST_L1, memory_config=FAST_MEMORY, seed=seed)
    pins = PinLog(env)
    rng = random.Random(seed)
    problems = []
    start = await read_log(env)
    if start["count"] or start["irq"] or start["info"] & 1:
        problems.append(f"error log not clear after reset: {start}")

    refused = []
    traffic = []
    first_cycle = env.cycle
    for port in range(NUM_PORTS):
        env.l1s[port].run(burst(port, random.Random(rng.getrandbits(32)), refused, traffic))
    await env.wait_idle(40_000)
    last_cycle = max((answer.cycle for answer in pins.answers), default=env.cycle)
    await env.cycles(SETTLE)
    log = await read_log(env)

    total = len(refused)
    found = meetings(pins.answers)
    dut._log.info(
        f"{total} refusals from {NUM_PORTS} ports over {last_cycle - first_cycle} cycles with {len(traffic)} loads and stores, "
        f"CNT_PROTOCOL_ERR {log['count']}, ERR_INFO {log['info']:#010x}, ERR_ADDR {log['addr']:#x}"
    )
    for bank in range(NUM_BANKS):
        dut._log.info(f"bank {bank}: refusals of its two pipes answered in one cycle {found[(bank, 0)]}, "
                      f"a cycle apart {found[(bank, 1)]}")
    if log["count"] != total:
        problems.append(f"CNT_PROTOCOL_ERR {log['count']} after {total} refused Atomics")
    problems += answer_problems(refused) + log_problems(log, refused)
    undone = [op for op in traffic if not op.done or op.status != Status.OK]
    if undone:
        problems.append(f"{len(undone)} of {len(traffic)} loads and stores not completed with StatusOk")

    # every pool line read back through the scoreboard
    try:
        for index, line in enumerate(POOL):
            await env.execute(index % NUM_PORTS, Load(addr_of(line) + 8 * (index % 8)))
        await finish(env)
    except AssertionError as failure:
        problems.append(f"loads after the burst: {failure}")

    # the case occurred
    for bank in range(NUM_BANKS):
        if not found[(bank, 0)] + found[(bank, 1)]:
            problems.append(f"bank {bank}: no refusals of its two pipes answered within a cycle of each other")
    fail_on(dut, problems, total, "refused Atomics")
