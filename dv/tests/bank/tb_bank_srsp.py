from collections import Counter

import cocotb

from tb.bank_adapter import RD_REQ, SRSP, WR_REQ
from tb.bank_env import prepare
from tb.bank_pkg import PKG
from tb.protocol import WORDS_PER_LINE, ReqOp, SrspMsg, SrspOp, pack_beat
from tb_bank_directed import fill_set_owned, started, wait_snoop

RS, RU = ReqOp.READ_SHARED, ReqOp.READ_UNIQUE
DATA_OPS = (SrspOp.SNP_DATA, SrspOp.WB_DATA)
VICTIM_BASE = PKG.VictimIdBase
PHASE_ACK = 4
LIMIT = 3000

# no line of any test holds these words, so a grant or memory write that carries one shows stray data
JUNK = [0xDEAD_BEEF_0000_0000 | (index << 8) | index for index in range(WORDS_PER_LINE)]


def flits(opcode, msg_id, words=JUNK):
    if opcode in DATA_OPS:
        return [SrspMsg(opcode, msg_id, beat, 1, 0, 0, pack_beat(words, beat)) for beat in (0, 1)]
    return [SrspMsg(opcode, msg_id)]


class Strays:
    """Messages that the bank must drop, each with one protocol-error report naming its port."""

    def __init__(self, env):
        self.env = env
        self.adapter = env.adapter
        self.first_report = len(env.adapter.err_reports)
        self.expected = Counter()
        self.offers = []
        self.takes = []
        self.adapter.monitors.append(self._watch)

    def _watch(self, cycle):
        offered = self.adapter.written["ing_bank_srsp_valid_i"]
        if not offered:
            return
        taken = offered & self.adapter._read("bank_ing_srsp_ready_o")
        packed = self.adapter.written["ing_bank_srsp_i"]
        for port in range(self.adapter.ports):
            if (offered >> port) & 1:
                msg = SRSP.unpack((packed >> (port * SRSP.width)) & ((1 << SRSP.width) - 1))
                flit = (cycle, port, SrspOp(msg.opcode), msg.id, msg.beat)
                self.offers.append(flit)
                if (taken >> port) & 1:
                    self.takes.append(flit)

    def send(self, port, opcode, msg_id, words=JUNK):
        self.adapter.links[port].srsp.extend(flits(opcode, msg_id, words))
        self.expected[port] += 1

    def expect(self, port, count=1):
        self.expected[port] += count

    def taken_at(self, port, opcode, msg_id, beat=0):
        return [cycle for cycle, taker, op, taken_id, taken_beat in self.takes
                if (taker, op, taken_id, taken_beat) == (port, opcode, msg_id, beat)]

    def offered_at(self, port, opcode, msg_id, beat=0):
        return {cycle for cycle, offerer, op, offered_id, offered_beat in self.offers
                if (offerer, op, offered_id, offered_beat) == (port, opcode, msg_id, beat)}

    def reports(self):
        return [report for _, report in self.adapter.err_reports[self.first_report:]]

    def pending(self):
        return (any(link.srsp and "srsp" not in link.paused for link in self.adapter.links)
                or any(self.adapter.srsp_queues))

    async def settle(self, what="stray messages"):
        """Every message taken and every report out, then a quiet spell in which no extra report may come."""
        env = self.env
        await env.wait_for(lambda: not self.pending(), LIMIT, f"{what} taken")
        total = sum(self.expected.values())
        await env.wait_for(lambda: len(self.reports()) >= total, 200, f"{total} protocol-error reports for {what}")
        await env.cycles(30)
        self.check(what)

    def check(self, what):
        reports = self.reports()
        kinds = Counter(report.kind for report in reports)
        assert kinds == Counter({PKG.ErrProtocol: len(reports)}), f"{what}: report kinds {dict(kinds)}"
        lines = {report.line for report in reports}
        assert lines <= {0}, f"{what}: reports carry lines {sorted(lines)}, an srsp report has none"
        ports = Counter(report.word for report in reports)
        assert ports == self.expected, f"{what}: reports by port {dict(ports)}, expected {dict(self.expected)}"


def idle_ids(adapter):
    """Ids of the bank's tracker range, victim range and unused range, and two of other banks."""
    own = adapter.bank << PKG.EntryW
    entries = sorted({0, 1, min(43, adapter.trackers - 1), adapter.trackers - 1})
    victims = sorted({VICTIM_BASE, VICTIM_BASE + adapter.victims - 1})
    unused = [entry for entry in (adapter.trackers, VICTIM_BASE - 1, VICTIM_BASE + adapter.victims, 63)
              if adapter.trackers <= entry < VICTIM_BASE or VICTIM_BASE + adapter.victims <= entry < 64]
    others = [((adapter.bank ^ 1) << PKG.EntryW) | 0, ((adapter.bank ^ 3) << PKG.EntryW) | VICTIM_BASE]
    return [own | entry for entry in entries + victims + sorted(set(unused))] + others


async def dirty_sets(env, port, sets):
    """Every way of each set holds a line dirty in the L2 with no L1 holder."""
    lines = []
    for set_index in sets:
        for _ in range(env.adapter.ways):
            line = env.fresh_line(set_index)
            await env.access(port, RU, line)
            env.agents[port].store(line)
            await env.release(line)
            lines.append(line)
    return lines


@cocotb.test()
async def srsp_idle_ids(dut):
    """Every opcode from every port but 0, with ids that name nothing waiting, is dropped and reported."""
    env = await started(dut, srsp_rate=1.0)
    strays = Strays(env)
    ports = range(1, env.adapter.ports)
    for msg_id in idle_ids(env.adapter):
        for opcode in SrspOp:
            for port in ports:
                strays.send(port, opcode, msg_id)
            await strays.settle(f"{opcode.name} id {msg_id:#04x}")

    # the named entries and victim entries are used again, and no line may show the stray data
    sets = range(2)
    lines = await dirty_sets(env, 1, sets)
    misses = [env.agents[port].issue(RS, env.fresh_line(set_index))
              for port, set_index in zip(ports, sets)]
    await env.run(*misses)
    for index, line in enumerate(lines):
        await env.access(1 + index % (env.adapter.ports - 1), RS, line)
    for line in lines + [miss.line for miss in misses]:
        await env.release(line)
    strays.check("idle ids")
    await env.finish()


@cocotb.test()
async def srsp_stray_data(dut):
    """Stray data for a live fill, WriteBack or victim entry is written nowhere."""
    env = await started(dut, srsp_rate=1.0)
    adapter = env.adapter
    own = adapter.bank << PKG.EntryW
    strays = Strays(env)

    # a miss whose memory read is held, so that its entry waits in Fill
    adapter.mem_rd_ready.hold = True
    read = env.agents[1].issue(RS, env.fresh_line(0))
    await env.wait_for(lambda: adapter._read("bank_mem_rd_valid_o"), 500, "memory read offered")
    entry = RD_REQ.unpack(adapter._read("bank_mem_rd_o")).entry
    for opcode in SrspOp:
        strays.send(2 + opcode % 2, opcode, own | entry)
    await strays.settle("messages to a waiting fill")
    assert read.finished is None and not adapter.memory.reads_open, "the fill did not wait for memory"
    adapter.mem_rd_ready.hold = False
    await env.run(read)

    # a WriteBack answered with WriteBackGo whose data is still at the L1
    line = env.fresh_line(1)
    await prepare(env, line, {1: "M"}, helper=3)
    link = adapter.links[1]
    link.paused.add("srsp")
    writeback = env.agents[1].writeback(line)
    await env.run(writeback)
    assert writeback.answer.name == "WRITE_BACK_GO", f"WriteBack answered {writeback.answer.name}"
    writeback_id = link.srsp[0].id
    for port in (2, 3):
        strays.send(port, SrspOp.WB_DATA, writeback_id)
    strays.send(2, SrspOp.SNP_DATA, writeback_id)
    strays.send(3, SrspOp.COMP_ACK, writeback_id)
    await strays.settle("messages to a WriteBack that waits for its data")
    link.paused.discard("srsp")
    await env.access(2, RS, line)

    # a dirty victim without holders whose memory write is held, refilled by a later miss
    touched = [read.line, line]
    touched += await dirty_sets(env, 1, [2])
    adapter.mem_wr_ready.hold = True
    miss = env.agents[1].issue(RS, env.fresh_line(2))
    await env.wait_for(lambda: adapter._read("bank_mem_wr_valid_o"), 500, "victim write offered")
    evicted = WR_REQ.unpack(adapter._read("bank_mem_wr_o")).line
    for victim in range(adapter.victims):
        strays.send(2, SrspOp.SNP_DATA, own | (VICTIM_BASE + victim))
        strays.send(3, SrspOp.WB_DATA, own | (VICTIM_BASE + victim))
    await strays.settle("data for a victim entry in flight")
    await env.run(miss)
    refill = env.agents[3].issue(RS, evicted)
    await env.cycles(60)
    assert not adapter.memory.write_log, "the victim write left before the refill"
    adapter.mem_wr_ready.hold = False
    await env.run(refill)
    touched.append(miss.line)

    # a back-invalidation that waits on port 1, with strays from the other ports before and after its answer
    owned = await fill_set_owned(env, 1, 3)
    env.agents[1].hold_snoops = True
    miss = env.agents[2].issue(RS, env.fresh_line(3))
    snoop = await wait_snoop(env, 1, owned)
    assert snoop.id & 63 >= VICTIM_BASE, f"back-invalidation of a dirty line sent id {snoop.id:#04x}"
    strays.send(3, SrspOp.SNP_DATA, snoop.id)
    strays.send(2, SrspOp.SNP_ACK, snoop.id)
    await strays.settle("answers from ports the back-invalidation does not wait on")
    adapter.mem_wr_ready.hold = True
    env.agents[1].release_snoops()
    await env.wait_for(lambda: strays.taken_at(1, SrspOp.SNP_DATA, snoop.id, 1), 500, "answer of port 1")
    strays.send(3, SrspOp.SNP_DATA, snoop.id)
    strays.send(2, SrspOp.SNP_DATA, snoop.id)
    await strays.settle("answers after the back-invalidation was answered")
    refill = env.agents[3].issue(RS, snoop.line)
    await env.cycles(60)
    adapter.mem_wr_ready.hold = False
    await env.run(miss, refill)

    touched += [miss.line] + owned

    # a clean victim held in S by two ports is back-invalidated with the entry id, which takes no data
    shared = []
    for _ in range(adapter.ways):
        shared_line = env.fresh_line(0)
        await env.access(1, RS, shared_line)
        await env.access(2, RS, shared_line)
        shared.append(shared_line)
    env.agents[1].hold_snoops = True
    adapter.mem_rd_ready.hold = True
    miss = env.agents[3].issue(RS, env.fresh_line(0))
    snoop = await wait_snoop(env, 1, shared)
    assert snoop.id & 63 < VICTIM_BASE, f"back-invalidation of a clean shared line sent id {snoop.id:#04x}"
    strays.send(1, SrspOp.SNP_DATA, snoop.id)
    await strays.settle("data for a back-invalidation sent with the entry id")
    env.agents[1].release_snoops()
    await env.cycles(20)
    adapter.mem_rd_ready.hold = False
    await env.run(miss)
    touched += shared + [miss.line]

    for done in touched:
        await env.release(done)
    strays.check("stray data")
    await env.finish()


class Duplicator:
    """Puts copies of a port's next message of one opcode right behind it on the link."""

    def __init__(self, env, port, opcode, copies):
        self.link = env.adapter.links[port]
        self.opcode = opcode
        self.copies = copies
        self.original = None
        env.adapter.hooks.append(self.step)

    def step(self, cycle):
        if self.original is not None:
            return
        size = 2 if self.opcode in DATA_OPS else 1
        queued = list(self.link.srsp)
        for index in range(len(queued) - size + 1):
            if queued[index].opcode == self.opcode and queued[index].beat == 0:
                message = queued[index:index + size]
                self.original = message[0]
                self.link.srsp.clear()
                self.link.srsp.extend(queued[:index + size] + message * self.copies + queued[index + size:])
                return


@cocotb.test()
async def srsp_duplicates(dut):
    """A message repeated right behind the one that was awaited is dropped and reported, two beats once."""
    env = await started(dut, srsp_rate=1.0)
    strays = Strays(env)
    cases = []

    def repeat(port, opcode, copies):
        cases.append((port, Duplicator(env, port, opcode, copies), copies))
        strays.expect(port, copies)

    # CompAck of a grant to port 1
    first_line = env.fresh_line(0)
    repeat(1, SrspOp.COMP_ACK, 2)
    await env.access(1, RS, first_line)

    # SnpAck of a sharer and SnpData of an owner
    await env.access(2, RS, first_line)
    repeat(2, SrspOp.SNP_ACK, 2)
    await env.access(3, RU, first_line)
    env.agents[3].store(first_line)
    repeat(3, SrspOp.SNP_DATA, 1)
    await env.access(1, RS, first_line)

    # WbData of a WriteBack
    line = env.fresh_line(1)
    await prepare(env, line, {2: "M"}, helper=3)
    repeat(2, SrspOp.WB_DATA, 1)
    await env.run(env.agents[2].writeback(line))
    await strays.settle("repeated messages")
    await env.access(3, RS, line)

    for port, copy, copies in cases:
        assert copy.original is not None, f"no {copy.opcode.name} of port {port} was repeated"
        beats = 2 if copy.opcode in DATA_OPS else 1
        # the copies follow the awaited message back to back, the first inside the bank's event latency
        taken = strays.taken_at(port, copy.opcode, copy.original.id)
        assert len(taken) > copies, f"{copy.opcode.name} of port {port} taken at {taken}"
        spacing = [later - earlier for earlier, later in zip(taken, taken[1:1 + copies])]
        assert spacing == [beats] * copies, f"{copy.opcode.name} of port {port}: copies not back to back ({taken})"
    for done in (first_line, line):
        await env.release(done)
    strays.check("repeated messages")
    await env.finish()


async def hold_then_send(env, port, arrange):
    """Lets the port's queued srsp flits go, in the order that arrange gives them."""
    link = env.adapter.links[port]
    flits = list(link.srsp)
    link.srsp.clear()
    link.srsp.extend(arrange(flits))
    link.paused.discard("srsp")
    return flits


@cocotb.test()
async def srsp_between_beats(dut):
    """Flits of a port between the two beats of its data message, which the L1 must not send."""
    env = await started(dut, srsp_rate=1.0)
    adapter = env.adapter
    strays = Strays(env)

    # WbData beat 0 twice, then beat 1: the repeated beat is dropped and the message completes
    line = env.fresh_line(1)
    await prepare(env, line, {2: "M"}, helper=3)
    adapter.links[2].paused.add("srsp")
    await env.run(env.agents[2].writeback(line))
    flits = await hold_then_send(env, 2, lambda flits: [flits[0], flits[0], flits[1]])
    strays.expect(2)
    await strays.settle("a repeated first beat of WbData")
    beats = strays.taken_at(2, SrspOp.WB_DATA, flits[0].id) + strays.taken_at(2, SrspOp.WB_DATA, flits[0].id, 1)
    assert len(beats) == 3 and beats[1] < beats[2], f"WbData beats taken at {beats}"
    await env.access(3, RS, line)
    await env.release(line)

    # SnpData beat 0, a SnpAck for the same snoop, then beat 1: the SnpAck is dropped
    line = env.fresh_line(2)
    await prepare(env, line, {3: "M"}, helper=0)
    adapter.links[3].paused.add("srsp")
    read = env.agents[1].issue(RS, line)
    await env.wait_for(lambda: len(adapter.links[3].srsp) == 2, 500, "SnpData of port 3 queued")
    flits = await hold_then_send(env, 3, lambda flits: [flits[0], SrspMsg(SrspOp.SNP_ACK, flits[0].id), flits[1]])
    strays.expect(3)
    await env.run(read)
    await strays.settle("a SnpAck between the beats of SnpData")
    assert strays.taken_at(3, SrspOp.SNP_ACK, flits[0].id), "the SnpAck between the beats was not sent"
    await env.release(line)

    # WbData beat 0, the CompAck that the port owes another grant, then beat 1: all three are taken
    granted = env.fresh_line(0)
    line = env.fresh_line(1)
    await prepare(env, line, {2: "M"}, helper=3)
    agent = env.agents[2]
    agent.hold_acks = True
    await env.access(2, RS, granted)
    ack = agent.acks.popleft()[1]
    agent.hold_acks = False
    adapter.links[2].paused.add("srsp")
    await env.run(agent.writeback(line))
    flits = await hold_then_send(env, 2, lambda flits: [flits[0], ack, flits[1]])
    await strays.settle("a CompAck between the beats of WbData")
    assert strays.taken_at(2, SrspOp.COMP_ACK, ack.id), "the CompAck between the beats was not sent"
    await env.access(3, RU, granted)
    await env.access(1, RS, line)
    for done in (granted, line):
        await env.release(done)
    strays.check("flits between beats")
    await env.finish()


@cocotb.test()
async def srsp_races(dut):
    """Strays in the cycle an expectation is set or cleared, and in the cycle an entry is freed."""
    env = await started(dut, srsp_rate=1.0)
    adapter = env.adapter
    own = adapter.bank << PKG.EntryW
    strays = Strays(env)
    tracker = dut.u_tracker

    # two sharers answer in one cycle, and a port that was not snooped answers in the same cycle
    line = env.fresh_line(0)
    await env.access(1, RS, line)
    await env.access(2, RS, line)
    for port in (1, 2):
        adapter.links[port].paused.add("srsp")
    read = env.agents[0].issue(RU, line)
    await env.wait_for(lambda: all(adapter.links[port].srsp for port in (1, 2)), 500, "both SnpAcks queued")
    snoop_id = adapter.links[1].srsp[0].id
    strays.send(3, SrspOp.SNP_ACK, snoop_id)
    for port in (1, 2):
        adapter.links[port].paused.discard("srsp")
    await env.run(read)
    await strays.settle("a third answer beside two awaited ones")
    same = [set(strays.taken_at(port, SrspOp.SNP_ACK, snoop_id)) for port in (1, 2, 3)]
    assert same[0] & same[1] & same[2], f"the three answers were not taken in one cycle: {same}"

    # WbData of the owner and of another port meet in one cycle
    env.agents[0].store(line)
    link = adapter.links[0]
    link.paused.add("srsp")
    writeback = env.agents[0].writeback(line)
    await env.run(writeback)
    writeback_id = link.srsp[0].id
    strays.send(3, SrspOp.WB_DATA, writeback_id)
    link.paused.discard("srsp")
    await strays.settle("WbData from another port beside the awaited one")
    together = strays.offered_at(0, SrspOp.WB_DATA, writeback_id) & strays.offered_at(3, SrspOp.WB_DATA, writeback_id)
    assert together, "the two WbData messages were never offered in one cycle"
    await env.access(1, RS, line)
    await env.release(line)

    # a CompAck every cycle from before the grant's decision until after it: one is taken as the acknowledgment
    agent = env.agents[1]
    line = env.fresh_line(0)
    await env.access(3, RS, line)
    await env.release(line)
    await env.cycles(20)
    entry = 0
    ack_id = own | entry
    phases = []
    grant_beats = []
    adapter.monitors.append(lambda cycle: phases.append((cycle, (int(tracker.phase_q.value) >> (3 * entry)) & 7)))
    adapter.message_listeners.append(
        lambda channel, msg: grant_beats.append(env.cycle) if channel == "dat" and msg.id == ack_id else None)
    agent.hold_acks = True
    burst = 30
    for _ in range(burst):
        adapter.links[1].srsp.append(SrspMsg(SrspOp.COMP_ACK, ack_id))
    request = agent.issue(RS, line)
    await env.run(request)
    assert request.grant_id == ack_id, f"the grant used id {request.grant_id:#04x}, not {ack_id:#04x}"
    await env.wait_for(lambda: not strays.pending(), LIMIT, "CompAck burst taken")
    agent.acks.clear()
    agent.hold_acks = False
    strays.expect(1, burst - 1)
    await strays.settle("a CompAck burst across the grant's decision")
    set_cycle = next(cycle for cycle, phase in phases if phase == PHASE_ACK) - 1
    taken = strays.taken_at(1, SrspOp.COMP_ACK, ack_id)
    assert set_cycle in taken and set_cycle + 1 in taken, (
        f"no CompAck in the cycle the grant was decided ({set_cycle}) and the next: {taken}")
    # the entry is released by a CompAck taken only after the grant's last beat has left
    in_ack = [cycle for cycle, phase in phases if phase == PHASE_ACK]
    assert len(grant_beats) == 2 and grant_beats[1] > set_cycle + 1, f"grant beats left at {grant_beats}"
    assert in_ack[-1] >= grant_beats[1] + 2, (
        f"entry {entry} left Ack in cycle {in_ack[-1] + 1}, its grant's last beat left in {grant_beats[1]}")
    await env.release(line)

    # a CompAck with beat 1 set is taken, because beat has no meaning on a one-flit message
    line = env.fresh_line(1)
    acker = env.agents[2]
    acker.hold_acks = True
    await env.access(2, RS, line)
    ack = acker.acks.popleft()[1]
    acker.hold_acks = False
    adapter.links[2].srsp.append(SrspMsg(SrspOp.COMP_ACK, ack.id, 1))
    await env.access(3, RU, line)
    env.agents[3].store(line)
    await env.release(line)

    # data for an entry in the cycle in which it is freed, while misses reuse the entries
    freed_strays = []

    def stray_at_free(cycle):
        freed = int(tracker.freed.value)
        if not freed or len(freed_strays) >= 6 or adapter.srsp_queues[2] or adapter.links[2].srsp:
            return
        if not adapter.links[2].credits["srsp"]:
            return
        free_entry = (freed & -freed).bit_length() - 1
        strays.send(2, SrspOp.WB_DATA, own | free_entry)
        freed_strays.append((cycle, own | free_entry))

    adapter.hooks.append(stray_at_free)
    lines = [env.fresh_line(index % adapter.sets) for index in range(16)]
    for start in range(0, len(lines), 4):
        group = lines[start:start + 4]
        await env.run(*[env.agents[index % 2].issue(RU, group_line) for index, group_line in enumerate(group)])
        for index, group_line in enumerate(group):
            env.agents[index % 2].store(group_line)
        for group_line in group:
            await env.release(group_line)
    adapter.hooks.remove(stray_at_free)
    await strays.settle("data for an entry in the cycle it is freed")
    at_free = [cycle for cycle, msg_id in freed_strays if cycle in strays.taken_at(2, SrspOp.WB_DATA, msg_id)]
    assert at_free, f"no stray was taken in the cycle its entry was freed: {freed_strays}"
    for checked in lines:
        await env.access(3, RS, checked)
        await env.release(checked)
    strays.check("races")
    await env.finish()
