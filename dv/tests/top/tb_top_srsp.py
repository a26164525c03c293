import random

import cocotb

from tb.l1_model import L1Config, Load, Store
from tb.protocol import (
    BEATS_PER_LINE,
    L2_SRSP_CREDITS,
    NUM_BANKS,
    NUM_PORTS,
    NUM_TRACKERS,
    VICTIM_ID_BASE,
    WORDS_PER_LINE,
    SrspMsg,
    SrspOp,
    addr_of,
    bank_of,
    line_of,
    pack_beat,
)
from tb.top_env import TopEnv
from top_common import finish, reads_issued, snooped, start_env
from use_case5_common import (
    CLEAN_INVALIDATE,
    ERR_ADDR_HI,
    ERR_ADDR_LO,
    ERR_INFO,
    FAST_MEMORY,
    IRQ_STATUS,
    WHOLE_CACHE,
    Maintenance,
    check_flushed,
    line_at,
    probe_all,
    start_background,
    stop_programs,
    write_masks,
)

CNT_PROTOCOL_ERR = 0x00B0
KIND_PROTOCOL = 4
IDS_PER_BANK = 64
DATA_OPCODES = (SrspOp.SNP_DATA, SrspOp.WB_DATA)
NAMES = {SrspOp.SNP_ACK: "SrspSnpAck", SrspOp.SNP_DATA: "SrspSnpData", SrspOp.COMP_ACK: "SrspCompAck", SrspOp.WB_DATA: "SrspWbData"}
# cycles allowed for a report to reach the error log, and then for a second one to show
REPORT_LIMIT = 200
SETTLE = 24


def message_id(bank, entry):
    return bank << 6 | entry


def stray_flits(opcode, msg_id):
    if opcode not in DATA_OPCODES:
        return [SrspMsg(opcode, msg_id)]
    words = [0xBAD0_0000_0000_0000 | msg_id << 16 | opcode << 8 | index for index in range(WORDS_PER_LINE)]
    return [SrspMsg(opcode, msg_id, beat, dirty=1, data=pack_beat(words, beat)) for beat in range(BEATS_PER_LINE)]


def describe(opcode, port, msg_id):
    return f"{NAMES[opcode]} id {msg_id:#04x} (bank {msg_id >> 6}, entry {msg_id & 63}) from port {port}"


async def error_log(env):
    return {
        "count": await env.read_register(CNT_PROTOCOL_ERR),
        "irq": await env.read_register(IRQ_STATUS),
        "info": await env.read_register(ERR_INFO),
        "addr": await env.read_register(ERR_ADDR_LO) | await env.read_register(ERR_ADDR_HI) << 32,
        "irq_o": int(env.dut.irq_o.value),
    }


def report_problems(log, count, port):
    """Differences between the error log and one protocol error of the port, counted count times."""
    problems = []
    info = log["info"]
    if log["count"] != count:
        problems.append(f"CNT_PROTOCOL_ERR {log['count']}, expected {count}")
    if log["irq"] != 1 << KIND_PROTOCOL:
        problems.append(f"IRQ_STATUS {log['irq']:#x}, expected {1 << KIND_PROTOCOL:#x}")
    if not log["irq_o"]:
        problems.append("irq_o low")
    if not info & 1 or (info >> 4) & 7 != KIND_PROTOCOL or (info >> 16) & 7 != port:
        problems.append(f"ERR_INFO {info:#010x}, expected valid, kind {KIND_PROTOCOL} and port {port} in bits 18:16")
    if log["addr"]:
        problems.append(f"ERR_ADDR {log['addr']:#x}, expected 0")
    return problems


async def wait_count(env, count, limit=REPORT_LIMIT, poll=8):
    start = env.cycle
    while await env.read_register(CNT_PROTOCOL_ERR) < count and env.cycle - start < limit:
        await env.cycles(poll)


async def clear_error_log(env):
    await env.write_register(ERR_INFO, 1)
    await env.write_register(IRQ_STATUS, 1 << KIND_PROTOCOL)
    await env.write_register(CNT_PROTOCOL_ERR, 0)
    await env.cycles(4)
    log = await error_log(env)
    if log["count"] or log["irq"] or log["info"] & 1 or log["irq_o"]:
        return [f"error log not cleared: CNT_PROTOCOL_ERR {log['count']}, IRQ_STATUS {log['irq']:#x}, ERR_INFO {log['info']:#x}"]
    return []


def traffic_seen(env):
    return (env.packed.rsp_messages, env.packed.dat_beats, env.packed.snoops, reads_issued(env), sum(model.write_bursts for model in env.axi))


def fail_on(dut, problems, total, what):
    for problem in problems:
        dut._log.error(problem)
    shown = "; ".join(problems[:8])
    assert not problems, f"{len(problems)} problems over {total} {what}: {shown}"


# idle ids, one message at a time


def idle_sweep():
    messages = [
        (SrspOp.WB_DATA, 5, 0xEB),
        (SrspOp.COMP_ACK, 4, 0x6F),
        (SrspOp.SNP_ACK, 7, 0xF5),
        (SrspOp.SNP_ACK, 6, 0xB0),
    ]
    index = 0
    for kind, opcode in enumerate((SrspOp.COMP_ACK, SrspOp.SNP_ACK, SrspOp.SNP_DATA, SrspOp.WB_DATA)):
        for bank in range(NUM_BANKS):
            middle = 1 + (11 * bank + 5 * kind) % (NUM_TRACKERS - 2)
            victim = VICTIM_ID_BASE + 1 + (3 * bank + 5 * kind) % (IDS_PER_BANK - VICTIM_ID_BASE - 2)
            for entry in (0, middle, NUM_TRACKERS - 1, VICTIM_ID_BASE, victim, IDS_PER_BANK - 1):
                messages.append((opcode, 1 + index % (NUM_PORTS - 1), message_id(bank, entry)))
                index += 1
    return messages


@cocotb.test()
async def srsp_idle_ids_reported(dut):
    env = await start_env(dut)
    messages = idle_sweep()
    problems = []
    for opcode, port, msg_id in messages:
        name = describe(opcode, port, msg_id)
        link = env.ports[port]
        before = traffic_seen(env)
        link.srsp.extend(stray_flits(opcode, msg_id))

        returned = await env.wait_for(lambda: not link.srsp and link.credits["srsp"] == L2_SRSP_CREDITS, REPORT_LIMIT)
        if not returned:
            problems.append(f"{name}: {link.credits['srsp']} of {L2_SRSP_CREDITS} srsp credits back, {len(link.srsp)} flits unsent")
        await wait_count(env, 1)
        await env.cycles(SETTLE)
        found = report_problems(await error_log(env), 1, port)
        if traffic_seen(env) != before:
            found.append("answered on rsp, dat or snp, or memory accessed")
        problems += [f"{name}: {text}" for text in found]
        problems += [f"{name}: {text}" for text in await clear_error_log(env)]


    # the block still serves every bank afterwards
    try:
        for bank in range(NUM_BANKS):
            await env.execute(bank + 1, Load(addr_of(line_at(bank, 40, 0x21))))
        await finish(env)
    except AssertionError as failure:
        problems.append(f"loads after the sweep: {failure}")
    fail_on(dut, problems, len(messages), "idle-id messages")


# an acknowledgment with the id of a live grant of another port

HOLD = 200


@cocotb.test()
async def srsp_ack_from_other_port(dut):
    env = await start_env(dut)
    grants = []
    forward = env.packed.on_dat

    def dat_seen(port, message, cycle):
        forward(port, message, cycle)
        if message.beat == 1:
            grants.append((port, message.id))

    env.packed.on_dat = dat_seen

    problems = []
    trials = ((2, 5, 3, Load), (6, 1, 4, Store))
    for trial, (owner, sender, reader, kind) in enumerate(trials):
        addr = addr_of(line_at(trial + 1, 77, 0x31))
        line = line_of(addr)
        name = f"trial {trial}"

        # owner's CompAck held in its port
        env.ports[owner].paused.add("srsp")
        op = Load(addr) if kind is Load else Store(addr, 0x5150 + trial)
        await env.execute(owner, op)
        grant_id = next(msg_id for port, msg_id in reversed(grants) if port == owner)
        held = [message for message in env.ports[owner].srsp if message.opcode == SrspOp.COMP_ACK]
        assert [message.id for message in held] == [grant_id], f"{name}: port {owner} holds {held}, grant id {grant_id:#x}"
        assert bank_of(line) == grant_id >> 6

        # the sender acknowledges the owner's grant
        name = f"{describe(SrspOp.COMP_ACK, sender, grant_id)} while port {owner} holds its own"
        env.ports[sender].srsp.extend(stray_flits(SrspOp.COMP_ACK, grant_id))
        await wait_count(env, 1)
        await env.cycles(SETTLE)
        problems += [f"{name}: {text}" for text in report_problems(await error_log(env), 1, sender)]
        if env.ports[sender].credits["srsp"] != L2_SRSP_CREDITS:
            problems.append(f"{name}: srsp credit of port {sender} not returned")

        # a reader of the line must wait for the owner's acknowledgment
        since = env.cycle
        read = Load(addr)
        env.l1s[reader].submit(read)
        await env.cycles(HOLD)
        overtaken = snooped(env.l1s[owner], line, since=since)
        if overtaken:
            problems.append(f"{name}: port {owner} snooped for line {line:#x} by the load of port {reader} while its CompAck was held")
        if read.done:
            problems.append(f"{name}: load of port {reader} answered while port {owner} held its CompAck")

        # the owner's own acknowledgment completes the grant
        env.ports[owner].paused.discard("srsp")
        if not await env.wait_for(lambda: read.done, 4_000):
            env.dut._log.error(env.pending_summary())
            problems.append(f"{name}: load of port {reader} not answered after port {owner} sent its CompAck")
            break
        await env.wait_idle()
        log = await error_log(env)
        if log["count"] != 1:
            problems.append(f"{name}: CNT_PROTOCOL_ERR {log['count']} after port {owner} sent its CompAck, expected 1")
        problems += [f"{name}: {text}" for text in await clear_error_log(env)]

    fail_on(dut, problems, len(trials), "trials")
    await finish(env)


# stray data under traffic

STRAY_BANK = 1
STRAY_PORT = 7
TRAFFIC_PORTS = range(NUM_PORTS - 1)
TRAFFIC_MASK = 0x000F
STRAY_SETS = (3, 4, 9, 10)
STRAY_TAGS = range(1, 11)
# a stray message waits up to this long for an answer with its id to be pending at a traffic port
STRAY_GAP = 32
STRAY_WAIT = 160
SEND_LIMIT = 60_000
MIN_MET = 24


class StraySender:
    """Sends WbData and SnpData with every id of one bank from a port without traffic, one message per
    cycle hook, preferably while a traffic port holds an answer with the same id."""

    def __init__(self, env, bank, port):
        self.env = env
        self.port = env.ports[port]
        self.messages = [(opcode, message_id(bank, entry)) for entry in range(IDS_PER_BANK) for opcode in DATA_OPCODES]
        self.bank = bank
        self.next_cycle = env.cycle
        self.sends = []

    @property
    def done(self):
        return len(self.sends) == len(self.messages)

    def pending(self, msg_id):
        for port in TRAFFIC_PORTS:
            for message in self.env.ports[port].srsp:
                if message.id == msg_id:
                    return message.opcode
        return None

    def __call__(self, cycle):
        if self.done or cycle < self.next_cycle:
            return
        opcode, msg_id = self.messages[len(self.sends)]
        met = self.pending(msg_id)
        if met is None and cycle < self.next_cycle + STRAY_WAIT:
            return
        in_flight = sum(1 for _, _, line in self.env.reference.outstanding.values() if bank_of(line) == self.bank)
        self.port.srsp.extend(stray_flits(opcode, msg_id))
        self.sends.append((cycle, opcode, msg_id, in_flight, met))
        self.next_cycle = cycle + STRAY_GAP


def pause_answers(env, seed):
    # spells of about ten cycles, so that answers wait in their ports
    rng = random.Random(seed)

    def hook(cycle):
        for port in TRAFFIC_PORTS:
            if rng.random() < 0.1:
                env.ports[port].paused ^= {"srsp"}

    return hook


@cocotb.test()
async def srsp_stray_data_under_traffic(dut):
    seed = 37
    small = L1Config(sets=4, ways=2, misses=8, writebacks=2, evict_rate=0.02)
    configs = [small] * (NUM_PORTS - 1) + [L1Config()]
    env = TopEnv(dut, configs, FAST_MEMORY, seed=seed)
    await env.start()
    await env.wait_started()
    await write_masks(env, {port: TRAFFIC_MASK for port in TRAFFIC_PORTS})
    lines = [line_at(STRAY_BANK, set_index, tag) for set_index in STRAY_SETS for tag in STRAY_TAGS]

    pause = pause_answers(env, seed)
    env.cycle_hooks.append(pause)
    stop = start_background(env, lines, seed, ports=TRAFFIC_PORTS, read_fraction=0.5)
    await env.cycles(500)
    sender = StraySender(env, STRAY_BANK, STRAY_PORT)
    env.cycle_hooks.append(sender)
    await env.wait_for(lambda: sender.done, SEND_LIMIT)
    env.cycle_hooks.remove(sender)
    env.cycle_hooks.remove(pause)
    for port in TRAFFIC_PORTS:
        env.ports[port].paused.discard("srsp")
    await env.cycles(REPORT_LIMIT)
    counted = await env.read_register(CNT_PROTOCOL_ERR)

    # the stray messages met live transactions
    sends = sender.sends
    met = [send for send in sends if send[4] is not None]
    kinds = sorted({NAMES[send[4]] for send in met})
    victims = sum(1 for send in met if send[2] & 63 >= VICTIM_ID_BASE)
    idle = [send for send in sends if not send[3]]
    dut._log.info(
        f"{len(sends)} stray messages from port {STRAY_PORT}, {len(met)} sent while a traffic port held an answer "
        f"with the same id ({', '.join(kinds)}; {victims} in the victim range), CNT_PROTOCOL_ERR {counted}"
    )
    snooped_or_granted = env.packed.dat_beats_by_port[STRAY_PORT] + len(env.l1s[STRAY_PORT].snoop_log)

    problems = []
    if not sender.done:
        problems.append(f"{len(sends)} of {len(sender.messages)} stray messages sent in {SEND_LIMIT} cycles")
    try:
        await stop_programs(env, stop, TRAFFIC_PORTS)
        await write_masks(env, {port: 0xFFFF for port in TRAFFIC_PORTS})
        await probe_all(env, lines)
        await Maintenance(env).run(CLEAN_INVALIDATE, WHOLE_CACHE)
        await env.wait_idle()
        check_flushed(env, lines)
    except AssertionError as failure:
        problems.append(f"data: {failure}")
    if counted != len(sends):
        problems.append(f"CNT_PROTOCOL_ERR {counted} after {len(sends)} stray messages")
    log = await error_log(env)
    if not log["info"] & 1 or (log["info"] >> 4) & 7 != KIND_PROTOCOL or (log["info"] >> 16) & 7 != STRAY_PORT or log["addr"]:
        problems.append(f"first capture ERR_INFO {log['info']:#x} with address {log['addr']:#x}, expected kind 4 from port {STRAY_PORT}")


    # the case occurred
    if snooped_or_granted:
        problems.append(f"port {STRAY_PORT} was snooped or granted during the stray messages")
    if idle:
        problems.append(f"{len(idle)} stray messages sent with no request of bank {STRAY_BANK} open, first at cycle {idle[0][0]}")
    if len(met) < MIN_MET or not victims or not {"SrspSnpData", "SrspWbData"} <= set(kinds):
        problems.append(f"{len(met)} stray messages met a pending answer with their id ({', '.join(kinds)}), {victims} in the victim range")
    fail_on(dut, problems, len(sends), "stray messages")
    await finish(env)
