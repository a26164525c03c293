import bisect
import random

import cocotb

from tb.axi_memory import RESP_DECERR, RESP_OKAY, RESP_SLVERR, MemoryConfig
from tb.l1_model import Atomic, L1Config, Load, Store
from tb.protocol import (
    NUM_BANKS,
    NUM_PORTS,
    VICTIM_ID_BASE,
    AmoOp,
    ReqMsg,
    ReqOp,
    RspOp,
    SnpOp,
    SrspMsg,
    SrspOp,
    Status,
    addr_of,
    bank_of,
    line_in_bank,
    line_of,
)
from tb.traffic import shared_traffic
from top_common import PORT_MASK, SET_STRIDE, confine, evict_from_l2, finish, start_env
from use_case5_common import BY_ADDRESS, CLEAN, FAST_MEMORY, Maintenance, line_at

BANK_EVENTS = (
    "lookups",
    "hits",
    "misses",
    "replay_set_alloc",
    "replay_no_tracker",
    "replay_no_victim",
    "replay_ways_busy",
    "replay_subbank_full",
    "replay_victim_drain",
    "snoops",
    "back_invalidates",
    "writebacks",
    "victim_hits",
    "replay_behind_maint",
)
REPLAYS = BANK_EVENTS[3:9] + ("replay_behind_maint",)
# bank counts that may grow by two a cycle, one per lookup pipe
PIPE_EVENTS = tuple(name for name in BANK_EVENTS if name != "snoops")
GRANTS = (RspOp.GRANT_M_NO_DATA, RspOp.WRITE_BACK_GO, RspOp.ATOMIC_RESULT)
SCALAR_COUNTERS = {
    "ecc_corrected": 0x00A0,
    "ecc_uncorrected": 0x00A4,
    "mem_read_err": 0x00A8,
    "mem_write_err": 0x00AC,
    "protocol_err": 0x00B0,
    "pf_issued": 0x0210,
    "pf_dropped": 0x0214,
    "pf_used": 0x0218,
}
PF_CTRL = 0x0200
PF_DISTANCE = 0x0204
PF_THRESHOLD = 0x0208
PF_DISTANCE_RESET = 8
PF_THRESHOLD_RESET = 36
MAINT_CMD = 0x0300
MAINT_ADDR_LO = 0x0304
MAINT_ADDR_HI = 0x0308
MAINT_STATUS = 0x0310
MAINT_CLEAN = 0x01
MAINT_INVALIDATE = 0x02
MAINT_CLEAN_INVALIDATE = 0x03
MAINT_FLUSH = 0x23
WAY_MASK_ALL = 0xFFFF
INJECT_BASE = 0x00C0
SET_LINES = SET_STRIDE // 64
MASTERS = 2


def counter_offsets():
    offsets = dict(SCALAR_COUNTERS)
    for bank in range(NUM_BANKS):
        for index, name in enumerate(BANK_EVENTS):
            offsets[(name, bank)] = 0x0400 + 0x40 * bank + 4 * index
    for port in range(NUM_PORTS):
        offsets[("port_requests", port)] = 0x0500 + 4 * port
    for master in range(MASTERS):
        offsets[("mem_read_beats", master)] = 0x0540 + 8 * master
        offsets[("mem_write_beats", master)] = 0x0544 + 8 * master
    return offsets


OFFSETS = counter_offsets()


def bank_line(bank, index, base=0x4_0000):
    return line_in_bank(base + index, bank)


async def read_counters(env, names=None):
    values = {}
    for name in names or OFFSETS:
        values[name] = await env.read_register(OFFSETS[name])
    return values


async def clear_counters(env, data=0, strobe=-1):
    if env.apb is None:
        await env.read_register(0)
    for offset in OFFSETS.values():
        await env.apb.write(offset, data, strb=strobe)


def set_memory(env, **settings):
    for model in env.axi:
        for name, value in settings.items():
            setattr(model.config, name, value)


class Tally:
    """The testbench's own count of what the counters count, taken at the ports."""

    def __init__(self, env):
        self.env = env
        self.clear()
        requested = env.packed.on_req
        delivered = env.packed.on_dat

        def on_req(port, message, cycle):
            requested(port, message, cycle)
            self._request(port, message, cycle)

        def on_dat(port, message, cycle):
            delivered(port, message, cycle)
            if message.beat == 0:
                self._grant(port, message, cycle)

        env.packed.on_req = on_req
        env.packed.on_dat = on_dat
        env.packed.on_rsp = self._response
        env.packed.on_snp = self._snoop
        env.memory_hooks.append(self._memory)

    def clear(self):
        self.requests = [0] * NUM_PORTS
        self.request_log = []
        self.first_request = {}
        self.txn_lines = {}
        self.snoops = []
        self.grants = {}
        self.refused = [0] * NUM_BANKS
        self.writebacks_taken = [0] * NUM_BANKS
        self.reads = []
        self.read_beats = [0] * MASTERS
        self.write_beats = [0] * MASTERS
        self.failed_reads = [0] * MASTERS
        self.failed_writes = [0] * MASTERS

    def _request(self, port, message, cycle):
        line = line_of(message.addr)
        # a request with an undefined opcode is dropped at the port
        if message.opcode in set(ReqOp):
            self.requests[port] += 1
        self.request_log.append((cycle, port, line, message.opcode))
        self.first_request.setdefault(line, cycle)
        self.txn_lines[(port, message.txn)] = line

    def _response(self, port, message, cycle):
        line = self.txn_lines[(port, message.txn)]
        if message.opcode == RspOp.WRITE_BACK_GO:
            self.writebacks_taken[bank_of(line)] += 1
        if message.opcode == RspOp.ATOMIC_RESULT and message.status == Status.UNSUPPORTED:
            self.refused[bank_of(line)] += 1
        elif message.opcode in GRANTS:
            self._grant(port, message, cycle)

    def _grant(self, port, message, cycle):
        self.grants.setdefault(message.id, []).append((cycle, self.txn_lines[(port, message.txn)]))

    def _snoop(self, port, message, cycle):
        self.snoops.append((cycle, port, message.opcode, message.line, message.id))

    def _memory(self, cycle, sampled):
        if self.env.in_reset:
            return
        for master, (values, model) in enumerate(zip(sampled, self.env.axi)):
            if "ar" in values:
                self.reads.append((cycle, line_of(values["ar"]["addr"])))
            if "w" in values:
                self.write_beats[master] += 1
            if model.drive["rvalid"] and values["rready"]:
                self.read_beats[master] += 1
                beat = model.r_beat
                if beat["last"] and beat["resp"] != RESP_OKAY:
                    self.failed_reads[master] += 1
            if model.drive["bvalid"] and values["bready"] and model.b_out[2] != RESP_OKAY:
                self.failed_writes[master] += 1

    # per bank

    def bank_requests(self, bank, opcodes=None):
        return sum(1 for _, _, line, opcode in self.request_log if bank_of(line) == bank and (opcodes is None or opcode in opcodes))

    def bank_lookups(self, bank):
        # every request with a defined opcode is looked up once, unless refused
        return self.bank_requests(bank, set(ReqOp)) - self.refused[bank]

    def bank_reads(self, bank):
        return sum(1 for _, line in self.reads if bank_of(line) == bank)

    def bank_snoops(self, bank):
        return sum(1 for entry in self.snoops if bank_of(entry[3]) == bank)

    def snoop_operations(self, bank):
        """The snoops of a bank as (line, opcode, ports, back-invalidation), from their messages.

        The messages of one snoop carry the same id, line and opcode and go to distinct L1s. A later snoop
        with the same id, line and opcode comes only after a grant of the line, since its holders must take
        the line again, or after a grant from the same tracker entry, which ends the transaction. A snoop
        whose id names a victim entry is a back-invalidation, and so is a SnpInv whose tracker entry next
        grants a request for another line, the miss that evicted it.
        """
        line_grants = {}
        for grants in self.grants.values():
            for cycle, line in grants:
                line_grants.setdefault(line, []).append(cycle)
        for cycles in line_grants.values():
            cycles.sort()

        def granted(cycles, first, last):
            return bisect.bisect_right(cycles, last) > bisect.bisect_right(cycles, first)

        def cycles_of(ident):
            return [cycle for cycle, _ in self.grants.get(ident, [])]

        operations = []
        current = {}
        for cycle, port, opcode, line, ident in self.snoops:
            if bank_of(line) != bank:
                continue
            key = (ident, line, opcode)
            operation = current.get(key)
            if (operation is None or port in operation[3]
                    or granted(line_grants.get(line, []), operation[0], cycle)
                    or granted(cycles_of(ident), operation[0], cycle)):
                operation = (cycle, line, opcode, set(), ident)
                current[key] = operation
                operations.append(operation)
            operation[3].add(port)

        results = []
        for cycle, line, opcode, ports, ident in operations:
            back = (ident & 0x3F) >= VICTIM_ID_BASE
            grants = self.grants.get(ident, [])
            index = bisect.bisect_right(cycles_of(ident), cycle)
            if opcode == SnpOp.INV and index < len(grants) and grants[index][1] != line:
                back = True
            results.append((line, opcode, ports, back))
        return results

    def back_invalidations(self, bank):
        return sum(1 for *_, back in self.snoop_operations(bank) if back)

    def back_messages(self, bank):
        return sum(len(ports) for _, _, ports, back in self.snoop_operations(bank) if back)

    def read_before_request(self):
        return [line for cycle, line in self.reads if self.first_request.get(line, cycle + 1) > cycle]


class Comparison:
    def __init__(self, log):
        self.log = log
        self.problems = []

    def _note(self, good, text):
        if good:
            self.log.debug(text)
        else:
            self.log.error(text)
            self.problems.append(text)

    def exact(self, name, seen, expected):
        self._note(seen == expected, f"{name}: counted {seen}, expected {expected}")

    def at_least(self, name, seen, low):
        self._note(seen >= low, f"{name}: counted {seen}, expected at least {low}")

    def within(self, name, seen, low, high):
        self._note(low <= seen <= high, f"{name}: counted {seen}, expected {low} to {high}")

    def verdict(self):
        assert not self.problems, f"{len(self.problems)} counter mismatches, first: {self.problems[0]}"


async def give_up(env, port, line):
    l1 = env.l1s[port]
    await env.wait_for(lambda: l1.lookup(line) is None or l1.evict(line), 1_000)
    await env.wait_for(lambda: line not in l1.writebacks, 1_000)


async def counting(dut, **options):
    env = await start_env(dut, **options)
    return env, Tally(env), Comparison(dut._log)


def compare_traffic(check, counts, tally, lookups=None, snoops=True):
    """Exact checks of every counter that the ports show one for one.

    lookups gives the lookups expected per bank where the traffic has more than the ports' requests, and
    snoops=False leaves the snoop counts to the test where some snoops answer no port request.
    """
    for port in range(NUM_PORTS):
        check.exact(f"PORT_REQUESTS({port})", counts[("port_requests", port)], tally.requests[port])
    for master in range(MASTERS):
        check.exact(f"MEM_READ_BEATS({master})", counts[("mem_read_beats", master)], tally.read_beats[master])
        check.exact(f"MEM_WRITE_BEATS({master})", counts[("mem_write_beats", master)], tally.write_beats[master])
    for bank in range(NUM_BANKS):
        check.exact(f"BANK_WRITEBACKS({bank})", counts[("writebacks", bank)], tally.writebacks_taken[bank])

        # every lookup hits or misses, every request is looked up once, and every memory read or
        # victim refill comes from its own missed lookup
        found, hits, misses = (counts[(name, bank)] for name in ("lookups", "hits", "misses"))
        check.exact(f"BANK_HITS({bank}) + BANK_MISSES({bank})", hits + misses, found)
        expected = tally.bank_lookups(bank) if lookups is None else lookups[bank]
        check.exact(f"BANK_LOOKUPS({bank})", found, expected)
        check.at_least(f"BANK_MISSES({bank})", misses, tally.bank_reads(bank) + counts[("victim_hits", bank)])

        # one snoop per line snooped, and one back-invalidation per victim line
        if snoops:
            operations = tally.snoop_operations(bank)
            check.exact(f"BANK_SNOOPS({bank})", counts[("snoops", bank)], len(operations))
            check.exact(f"BANK_BACK_INVALIDATES({bank})", counts[("back_invalidates", bank)], tally.back_invalidations(bank))


def idle_bank_zero(check, counts, bank):
    for name in BANK_EVENTS:
        check.exact(f"{name} of idle bank {bank}", counts[(name, bank)], 0)


@cocotb.test()
async def counters_reset_and_clear(dut):
    env, tally, check = await counting(dut)
    counts = await read_counters(env)
    for name, value in counts.items():
        check.exact(f"{name} after reset", value, 0)

    async def traffic(port):
        for bank in range(NUM_BANKS):
            await env.execute(port, Load(addr_of(bank_line(bank, port))))
            await env.execute(port, Store(addr_of(bank_line(bank, port)), port + 1))
        await env.wait_idle()

    # cleared by any write, whatever its data and strobes
    for port, (data, strobe) in enumerate(((0, 0), (0xFFFF_FFFF, 0xF), (0x5A5A_0001, 0x2))):
        await traffic(port)
        counts = await read_counters(env)
        check.exact(f"PORT_REQUESTS({port}) before the clear", counts[("port_requests", port)], tally.requests[port])
        assert counts[("lookups", 0)] > 0, "no lookup counted in bank 0"
        await clear_counters(env, data, strobe)
        tally.clear()
        counts = await read_counters(env)
        for name, value in counts.items():
            check.exact(f"{name} after a write of {data:#x} with strobes {strobe:#x}", value, 0)

    # a clear under traffic loses at most the events already on their way, so the count after
    # it lies between the requests sent after the write and those of the whole run
    base = addr_of(bank_line(0, 0, base=0x8_0000))
    for port, l1 in enumerate(env.l1s):
        l1.run(shared_traffic(port, base, 64, 200, seed=3))
    await env.cycles(300)
    port = 5
    written = env.cycle
    await env.apb.write(OFFSETS[("port_requests", port)], 0)
    after = env.cycle
    sent_before = tally.requests[port]
    await env.wait_idle()
    later = sum(1 for cycle, source, _, _ in tally.request_log if source == port and cycle > after)
    count = await env.read_register(OFFSETS[("port_requests", port)])
    check.within(f"PORT_REQUESTS({port}) cleared at cycle {written} under traffic", count, later, tally.requests[port] - 1)
    assert sent_before > 0 and later > 0, f"port {port} sent {sent_before} requests before the clear and {later} after"
    check.verdict()
    await finish(env)


@cocotb.test()
async def counters_sequential_exact(dut):
    env, tally, check = await counting(dut)

    # one request at a time, so no replay cause can arise and every missed lookup reads memory
    async def step(port, op):
        await env.execute(port, op)
        await env.wait_idle()

    for bank in range(NUM_BANKS):
        first, second, third = (addr_of(bank_line(bank, index, base=0x1_0000)) for index in (0, 1, 2))
        line = line_of(first)
        await step(0, Load(first))
        await step(1, Load(first))
        await step(1, Store(first, 0x11))
        await step(2, Store(first + 8, 0x22))
        assert env.l1s[2].evict(line)
        await env.wait_idle()
        await step(3, Load(first))
        assert env.l1s[3].evict(line)
        await env.wait_idle()
        await step(4, Atomic(first, AmoOp.ADD, 5))
        await step(5, Load(second))
        await step(5, Atomic(second + 8, AmoOp.OR, 1))
        await step(6, Store(third, 0x33))

    counts = await read_counters(env)
    compare_traffic(check, counts, tally)
    for bank in range(NUM_BANKS):
        check.exact(f"BANK_MISSES({bank})", counts[("misses", bank)], tally.bank_reads(bank))
        # every snoop here has one target and none is a back-invalidation
        check.exact(f"BANK_SNOOPS({bank})", counts[("snoops", bank)], tally.bank_snoops(bank))
        check.exact(f"BANK_BACK_INVALIDATES({bank})", counts[("back_invalidates", bank)], 0)
        check.exact(f"BANK_VICTIM_HITS({bank})", counts[("victim_hits", bank)], 0)
        for name in REPLAYS:
            check.exact(f"{name} of bank {bank}", counts[(name, bank)], 0)
        check.exact(f"snoop messages of bank {bank}", tally.bank_snoops(bank), 4)
    for name in SCALAR_COUNTERS:
        check.exact(name, counts[name], 0)
    check.verdict()
    await finish(env)


@cocotb.test()
async def counters_two_pipes(dut):
    env, tally, check = await counting(dut, l1_config=L1Config(sets=64, ways=2, misses=8))
    bank = 2

    # forty misses to distinct sets of one bank, sent together on both lookup pipes, must all be
    # counted, so two misses of one cycle are never merged
    lines = [bank_line(bank, index, base=0x2_0000) for index in range(40)]
    for index, line in enumerate(lines):
        env.l1s[index % NUM_PORTS].submit(Load(addr_of(line)))
    start = env.cycle
    counts = await read_counters(env, [(name, bank) for name in PIPE_EVENTS])
    middle = env.cycle
    await env.wait_idle()
    later = await read_counters(env, [(name, bank) for name in PIPE_EVENTS])
    for name in PIPE_EVENTS:
        check.within(f"{name} of bank {bank} in {middle - start} cycles", counts[(name, bank)], 0, 2 * (middle - start + 2))
    pipes = {(line >> 2) & 1 for line in lines}
    assert pipes == {0, 1}, "the lines do not cover both lookup pipes"

    # the hits that follow come from the other ports, in the same way
    for index, line in enumerate(lines):
        env.l1s[(index + 1) % NUM_PORTS].submit(Load(addr_of(line)))
    await env.wait_idle()
    counts = await read_counters(env)
    compare_traffic(check, counts, tally)
    check.exact(f"BANK_MISSES({bank})", later[("misses", bank)], len(lines))
    check.exact(f"memory reads of bank {bank}", tally.bank_reads(bank), len(lines))
    check.exact(f"BANK_MISSES({bank}) after the hits", counts[("misses", bank)], len(lines))
    for other in set(range(NUM_BANKS)) - {bank}:
        idle_bank_zero(check, counts, other)
    check.verdict()
    await finish(env)


@cocotb.test()
async def counters_two_per_cycle(dut):
    env, tally, check = await counting(dut, l1_config=L1Config(sets=64, ways=2, misses=8))
    bank = 3
    offset = OFFSETS[("lookups", bank)]

    # lines of every sub-bank of both pipes, in the L2 and in no L1
    lines = [bank_line(bank, index, base=0x3_0000) for index in range(64)]
    for index, line in enumerate(lines):
        env.l1s[index % NUM_PORTS].submit(Load(addr_of(line)))
    await env.wait_idle()
    for index, line in enumerate(lines):
        await give_up(env, index % NUM_PORTS, line)
    await env.wait_idle()

    # the setup phase of every APB read, whose end gives the value read
    setups = []
    psel, penable = dut.s_apb_psel, dut.s_apb_penable

    def watch(cycle):
        if int(psel.value) and not int(penable.value):
            setups.append(cycle)

    env.cycle_hooks.append(watch)
    start = await env.read_register(offset)
    samples = [(setups[-1], start)]

    # 64 hits at once, eight from each port, polled while the pipes decide them
    for index, line in enumerate(lines):
        env.l1s[index % NUM_PORTS].submit(Load(addr_of(line)))
    while samples[-1][1] < start + len(lines) and len(samples) < 80:
        value = await env.read_register(offset)
        samples.append((setups[-1], value))
    env.cycle_hooks.remove(watch)
    await env.wait_idle()

    steps = [(later[0] - earlier[0], later[1] - earlier[1]) for earlier, later in zip(samples, samples[1:])]
    for cycles, grown in steps:
        check.within(f"BANK_LOOKUPS({bank}) over {cycles} cycles", grown, 0, 2 * cycles)
    fastest = max(steps, key=lambda step: step[1] / step[0])
    dut._log.info(f"BANK_LOOKUPS({bank}) grew by {fastest[1]} in {fastest[0]} cycles at most")
    # more lookups than cycles between two reads can only come from both pipes in one cycle
    check.at_least("lookups counted in one window beyond one a cycle", max(grown - cycles for cycles, grown in steps), 1)
    counts = await read_counters(env)
    compare_traffic(check, counts, tally)
    check.verdict()
    await finish(env)


@cocotb.test()
async def counters_replays_and_victims(dut):
    env, tally, check = await counting(dut, l1_config=L1Config(sets=64, ways=2, misses=8, writebacks=8))
    bank = 1
    await confine(env, range(7))

    def conflict(line, index=1):
        return line + index * SET_LINES

    def read_seen(line, since=0):
        return any(cycle >= since and seen == line for cycle, seen in tally.reads)

    # a miss to a set whose only allowed way is held by another miss waits for that way
    first = bank_line(bank, 0)
    set_memory(env, read_latency=600)
    env.l1s[0].submit(Load(addr_of(first)))
    assert await env.wait_for(lambda: read_seen(first), 200), "first miss did not read memory"
    await env.execute(1, Load(addr_of(conflict(first))))
    set_memory(env, read_latency=150)
    await env.wait_idle()
    counts = await read_counters(env, [("replay_ways_busy", bank), ("back_invalidates", bank)])
    # one replay when the way is found busy, and at most one more for the release of the first line
    check.within("BANK_REPLAY_WAYS_BUSY behind a held way", counts[("replay_ways_busy", bank)], 1, 2)
    check.exact("BANK_BACK_INVALIDATES of the owned victim", counts[("back_invalidates", bank)], tally.back_invalidations(bank))

    # dirty lines with no L1 holder, one a set, each in the only way its ports may use
    dirty = [bank_line(bank, 8 + index) for index in range(72)]
    for index, line in enumerate(dirty):
        env.l1s[2 + index % 5].submit(Store(addr_of(line), line))
    await env.wait_idle()
    for index, line in enumerate(dirty):
        await give_up(env, 2 + index % 5, line)
    await env.wait_idle()

    # with W held, the memory interface takes at most 48 writes of the bank and the victim buffer
    # 16 more, so one of the 72 evictions must find no victim entry; each conflicting line is
    # evicted from its L1 again, so that it needs no victim entry of its own later
    set_memory(env, w_ready=0.0)
    held = env.cycle
    blocked = None
    for index, line in enumerate(dirty):
        port = 2 + index % 5
        load = Load(addr_of(conflict(line)))
        env.l1s[port].submit(load)
        if not await env.wait_for(lambda: load.done, 1_000):
            blocked = index
            break
        await give_up(env, port, conflict(line))
    assert blocked is not None and blocked > 16, f"eviction {blocked} of {len(dirty)} found no victim entry"

    # the newest dirty victim still sits in the victim buffer and refills a miss of its line
    refilled = dirty[blocked - 1]
    seen = await env.execute(0, Load(addr_of(refilled)), limit=2_000)
    assert seen.result == refilled and not read_seen(refilled, held), "the dirty line was not refilled from the victim buffer"

    # the refilled entry is drain-only, so the next miss of its line must wait for it to drain
    await give_up(env, 0, refilled)
    await env.execute(1, Load(addr_of(conflict(refilled))), limit=2_000)
    await give_up(env, 1, conflict(refilled))
    drained = Load(addr_of(refilled))
    env.l1s[0].submit(drained)
    await env.cycles(400)
    assert not drained.done, "a miss completed past a drain-only victim entry with W held"
    set_memory(env, w_ready=1.0)
    await env.wait_idle()
    assert drained.done and drained.result == refilled
    counts = await read_counters(env, [("replay_no_victim", bank), ("replay_victim_drain", bank), ("victim_hits", bank)])
    check.exact("BANK_VICTIM_HITS with W held", counts[("victim_hits", bank)], 1)
    check.within("BANK_REPLAY_NO_VICTIM", counts[("replay_no_victim", bank)], 1, 2 * env.cycle)
    check.within("BANK_REPLAY_VICTIM_DRAIN", counts[("replay_victim_drain", bank)], 1, 2 * env.cycle)

    # sixty-four misses held by a slow memory take more than the 48 tracker entries
    for port in range(NUM_PORTS):
        await env.write_register(PORT_MASK + 4 * port, WAY_MASK_ALL)
    set_memory(env, read_latency=1_500)
    misses = [bank_line(bank, 128 + index) for index in range(64)]
    for index, line in enumerate(misses):
        env.l1s[index % NUM_PORTS].submit(Load(addr_of(line)))
    await env.cycles(400)
    set_memory(env, read_latency=150)
    await env.wait_idle()
    counts = await read_counters(env)
    check.within("BANK_REPLAY_NO_TRACKER", counts[("replay_no_tracker", bank)], 1, 2 * env.cycle)

    compare_traffic(check, counts, tally)
    check.exact(f"BANK_VICTIM_HITS({bank})", counts[("victim_hits", bank)], 1)
    for other_bank in set(range(NUM_BANKS)) - {bank}:
        idle_bank_zero(check, counts, other_bank)
    dut._log.info(f"eviction {blocked} found no victim entry")
    dut._log.info("bank %d: %s" % (bank, ", ".join(f"{name} {counts[(name, bank)]}" for name in BANK_EVENTS)))
    check.verdict()
    await finish(env)


@cocotb.test()
async def counters_lookups_of_writebacks_and_evicts(dut):
    env, tally, check = await counting(dut)
    lines = [(bank_line(bank, 0, base=0x6_0000), bank_line(bank, 1, base=0x6_0000)) for bank in range(NUM_BANKS)]
    for clean, dirty in lines:
        await env.execute(0, Load(addr_of(clean)))
        await env.execute(0, Store(addr_of(dirty), dirty))
    await env.wait_idle()
    names = [(name, bank) for bank in range(NUM_BANKS) for name in ("lookups", "hits", "writebacks")]
    before = await read_counters(env, names)
    mark = len(tally.request_log)

    # an Evict and a WriteBack are decided at P3 from the tag and directory entry of their line, and
    # both find the line in the bank
    for clean, dirty in lines:
        assert env.l1s[0].evict(clean) and env.l1s[0].evict(dirty)
        await env.wait_idle()
    after = await read_counters(env, names)
    for bank in range(NUM_BANKS):
        sent = [opcode for _, _, line, opcode in tally.request_log[mark:] if bank_of(line) == bank]
        grown = {name: after[(name, bank)] - before[(name, bank)] for name in ("lookups", "hits", "writebacks")}
        check.exact(f"BANK_LOOKUPS({bank}) for an Evict and a WriteBack", grown["lookups"], len(sent))
        check.exact(f"BANK_HITS({bank}) for an Evict and a WriteBack", grown["hits"], len(sent))
        check.exact(f"BANK_WRITEBACKS({bank}) for a WriteBack", grown["writebacks"], 1)
        check.exact(f"Evicts and WriteBacks to bank {bank}", sorted(sent), [ReqOp.WRITE_BACK, ReqOp.EVICT])
    counts = await read_counters(env)
    compare_traffic(check, counts, tally)
    check.verdict()
    await finish(env)


@cocotb.test()
async def counters_random_traffic(dut):
    l1_config = L1Config(sets=4, ways=2, misses=4, writebacks=2, evict_rate=0.01)
    memory = MemoryConfig(read_latency=60, read_jitter=60, write_latency=10, write_jitter=40, ar_ready=0.7, aw_ready=0.7, w_ready=0.7)
    env, tally, check = await counting(dut, l1_config=l1_config, memory_config=memory, seed=47)

    # two ways per port over eight sets of six lines each, so the L2 evicts and back-invalidates
    await confine(env, range(NUM_PORTS), mask=0x3)
    base = 0x7000_0000
    lines = [base + tag * SET_STRIDE + index * 64 for tag in range(6) for index in range(8)]

    def program(port):
        rng = random.Random(47 * 97 + port)
        for op in shared_traffic(port, base, 8, 300, read_fraction=0.7, seed=47, idle=0.05):
            if op is not None:
                op.addr = rng.choice(lines) + (op.addr & 0x38)
            yield op

    for port, l1 in enumerate(env.l1s):
        l1.run(program(port))

    # the pipe counts may grow by two a cycle at most
    await env.cycles(1_500)
    names = [(name, bank) for bank in range(NUM_BANKS) for name in PIPE_EVENTS]
    start = env.cycle
    before = await read_counters(env, names)
    await env.cycles(500)
    after = await read_counters(env, names)
    span = env.cycle - start
    for name in names:
        check.within(f"{name[0]} of bank {name[1]} over {span} cycles", after[name] - before[name], 0, 2 * span)
    rate = max((after[("lookups", bank)] - before[("lookups", bank)]) / span for bank in range(NUM_BANKS))
    dut._log.info(f"most lookups a cycle in one bank over {span} cycles: {rate:.2f}")

    # The L1s also evict at random once their programs are done, and an Evict sent while the
    # counters are read would be in the testbench's count but not in the one read, so the random
    # evictions stop before the final reads.
    assert await env.wait_for(lambda: all(l1.program is None for l1 in env.l1s), 80_000), "programs not done"
    for l1 in env.l1s:
        l1.config.evict_rate = 0.0
    await finish(env, limit=80_000)
    start = env.cycle
    counts = await read_counters(env)
    late = [entry for entry in tally.request_log if entry[0] >= start]
    assert not late, f"requests sent while the counters were read: {late}"
    compare_traffic(check, counts, tally)
    snoops = sum(len(tally.snoop_operations(bank)) for bank in range(NUM_BANKS))
    back = sum(tally.back_invalidations(bank) for bank in range(NUM_BANKS))
    messages = sum(tally.bank_snoops(bank) for bank in range(NUM_BANKS))
    dut._log.info(
        f"{sum(tally.requests)} requests, {len(tally.reads)} memory reads, {snoops} snoops in {messages} messages, "
        f"{back} of them back-invalidations"
    )
    for bank in range(NUM_BANKS):
        dut._log.info("bank %d: %s" % (bank, ", ".join(f"{name} {counts[(name, bank)]}" for name in BANK_EVENTS)))
    # a snoop to several L1s and a back-invalidation of a line held twice both occurred
    assert messages > snoops, "every snoop went to one L1"
    assert back > 0 and sum(tally.writebacks_taken) > 0 and sum(tally.write_beats) > 0, "the traffic lacks an event kind"
    check.verdict()


@cocotb.test()
async def counters_prefetch(dut):
    env, tally, check = await counting(dut)
    names = ["pf_issued", "pf_dropped", "pf_used"]

    # one stream of stride one: the first request takes a stream, the second sets the stride and
    # the third confirms it, which places PF_DISTANCE prefetches ahead; every later request is
    # used and lets one more line be prefetched
    async def stream(first, count):
        for index in range(count):
            await env.execute(0, Load(addr_of(first + index)))
        await env.wait_idle()
        return PF_DISTANCE_RESET + count - 3, count - 3

    # the first burst of prefetches lands on the eight pipes of the four banks
    await env.write_register(PF_CTRL, 1)
    first = 0x20_0001
    chosen, used = await stream(first, 20)
    counts = await read_counters(env, names)
    prefetched = tally.read_before_request()
    check.exact("PF_ISSUED + PF_DROPPED", counts["pf_issued"] + counts["pf_dropped"], chosen)
    check.exact("PF_ISSUED against memory reads ahead of demand", counts["pf_issued"], len(prefetched))
    check.exact("PF_USED", counts["pf_used"], used)
    assert set(prefetched) <= set(range(first + 3, first + 3 + chosen)), "a prefetch read a line off the stream"

    # a zero threshold drops every prefetch, and nothing reaches memory ahead of demand
    await env.write_register(PF_THRESHOLD, 0)
    chosen, used = await stream(0x21_0001, 12)
    later = await read_counters(env, names)
    check.exact("PF_DROPPED with threshold 0", later["pf_dropped"] - counts["pf_dropped"], chosen)
    check.exact("PF_ISSUED with threshold 0", later["pf_issued"], counts["pf_issued"])
    check.exact("prefetch reads with threshold 0", len(tally.read_before_request()), len(prefetched))
    dut._log.info(f"PF_USED grew by {later['pf_used'] - counts['pf_used']} with every prefetch dropped")

    # a zero distance stops issue, and a cleared enable stops training; the distance is restored
    # only once the prefetcher is off, because the confirmed stream would issue at once
    await env.write_register(PF_THRESHOLD, PF_THRESHOLD_RESET)
    await env.write_register(PF_DISTANCE, 0)
    await stream(0x22_0001, 12)
    await env.write_register(PF_CTRL, 0)
    await env.write_register(PF_DISTANCE, PF_DISTANCE_RESET)
    await stream(0x23_0001, 12)
    final = await read_counters(env, names)
    for name in ("pf_issued", "pf_dropped"):
        check.exact(f"{name} with distance 0 and then disabled", final[name], later[name])
    check.exact("PF_USED with distance 0 and then disabled", final["pf_used"], later["pf_used"])

    # every prefetch placed in a queue head is looked up once, also one that the bank drops
    counts = await read_counters(env)
    lookups = sum(counts[("lookups", bank)] for bank in range(NUM_BANKS))
    requests = sum(tally.bank_lookups(bank) for bank in range(NUM_BANKS))
    check.exact("BANK_LOOKUPS of all banks", lookups, requests + final["pf_issued"])
    compare_traffic(check, counts, tally, lookups=[counts[("lookups", bank)] for bank in range(NUM_BANKS)])
    check.verdict()
    await finish(env)


@cocotb.test()
async def counters_snoop_targets(dut):
    env, tally, check = await counting(dut)
    bank = 0

    # one SnpInv record for three sharers, sent as three messages
    shared = bank_line(bank, 0, base=0x7_0000)
    for port in range(3):
        await env.execute(port, Load(addr_of(shared)))
    await env.wait_idle()
    before = await read_counters(env, [("snoops", bank)])
    mark = len(tally.snoops)
    await env.execute(3, Store(addr_of(shared), 1))
    await env.wait_idle()
    after = await read_counters(env, [("snoops", bank)])
    messages = len(tally.snoops) - mark
    check.exact("SnpInv messages for a ReadUnique over three sharers", messages, 3)
    fanned = after[("snoops", bank)] - before[("snoops", bank)]
    check.exact("BANK_SNOOPS for one snoop to three sharers", fanned, 1)

    # a back-invalidation of a line held by two sharers
    await confine(env, range(NUM_PORTS))
    victim = bank_line(bank, 1, base=0x7_0000)
    for port in (4, 5):
        await env.execute(port, Load(addr_of(victim)))
    await env.wait_idle()
    names = [("snoops", bank), ("back_invalidates", bank)]
    before = await read_counters(env, names)
    mark = len(tally.snoops)
    await env.execute(6, Load(addr_of(victim + SET_LINES)))
    await env.wait_idle()
    after = await read_counters(env, names)
    messages = len(tally.snoops) - mark
    check.exact("back-invalidation messages for a victim held by two sharers", tally.back_messages(bank), 2)
    check.exact("snoop messages after the miss", messages, 2)
    check.exact("BANK_BACK_INVALIDATES for one victim line held twice", after[names[1]] - before[names[1]], 1)
    check.exact("BANK_SNOOPS for a back-invalidation to two sharers", after[names[0]] - before[names[0]], 1)
    dut._log.info(
        "one snoop to three sharers counted %d; a back-invalidation to two sharers counted %d back-invalidations and %d snoops"
        % (fanned, after[names[1]] - before[names[1]], after[names[0]] - before[names[0]])
    )
    check.verdict()
    await finish(env)


@cocotb.test()
async def counters_io(dut):
    env, tally, check = await counting(dut)
    env.enable_dma()

    # lines held in E and in M by the cores, and fresh lines, in every bank
    held, modified, fresh = ([bank_line(bank, index, base=0x5_0000) for bank in range(NUM_BANKS)] for index in (0, 1, 2))
    extra = [bank_line(bank, 3, base=0x5_0000) for bank in range(NUM_BANKS)]
    for line in held:
        await env.execute(0, Load(addr_of(line)))
    for line in modified:
        await env.execute(1, Store(addr_of(line), line))
    await env.wait_idle()
    await clear_counters(env)
    tally.clear()

    # one I/O request at a time: a full write over E (SnpInv), a read of M (SnpDown), a partial
    # write and a read that miss, and a full write that misses without reading memory
    line_requests = [0] * NUM_BANKS
    full_misses = [0] * NUM_BANKS
    for bank in range(NUM_BANKS):
        for kind, line, beats in (("write", held[bank], 4), ("read", modified[bank], 4), ("write", fresh[bank], 2),
                                  ("read", fresh[bank] + SET_LINES, 4), ("write", extra[bank], 4)):
            item = await getattr(env.dma, kind)(addr_of(line), beats, ident=bank)
            line_requests[bank] += len(item.lines)
            await env.wait_idle()
        full_misses[bank] += 1

    counts = await read_counters(env)
    compare_traffic(check, counts, tally, lookups=line_requests)
    for bank in range(NUM_BANKS):
        check.exact(f"BANK_MISSES({bank})", counts[("misses", bank)], tally.bank_reads(bank) + full_misses[bank])
        check.exact(f"BANK_SNOOPS({bank})", counts[("snoops", bank)], tally.bank_snoops(bank))
        check.exact(f"snoop messages of bank {bank}", tally.bank_snoops(bank), 2)
        check.exact(f"BANK_BACK_INVALIDATES({bank})", counts[("back_invalidates", bank)], 0)
        for name in REPLAYS:
            check.exact(f"{name} of bank {bank}", counts[(name, bank)], 0)
    check.exact("requests from the cores", sum(tally.requests), 0)
    check.verdict()
    await finish(env)


@cocotb.test()
async def counters_maintenance(dut):
    env, tally, check = await counting(dut)
    bank = 2
    owned, shared, dirty, clean = (bank_line(bank, index, base=0x9_0000) for index in range(4))
    await env.execute(0, Store(addr_of(owned), 0xA1))
    await env.execute(1, Load(addr_of(shared)))
    await env.execute(2, Store(addr_of(dirty), 0xC1))
    await give_up(env, 2, dirty)
    await env.execute(3, Load(addr_of(clean)))
    await give_up(env, 3, clean)
    await env.wait_idle()
    await clear_counters(env)
    tally.clear()

    async def operate(command, line=None):
        if line is not None:
            await env.write_register(MAINT_ADDR_LO, addr_of(line) & 0xFFFF_FFC0)
            await env.write_register(MAINT_ADDR_HI, addr_of(line) >> 32)
        await env.write_register(MAINT_CMD, command)
        deadline = env.cycle + 40_000
        while await env.read_register(MAINT_STATUS) & 1:
            assert env.cycle < deadline, f"maintenance command {command:#x} still busy"
            await env.cycles(50)
        await env.wait_idle()

    # a clean of an M line (SnpDown and a write), an invalidate of an E line (SnpInv, no write),
    # a clean-and-invalidate of a dirty line with no holder whose write fails, and a flush
    for model in env.axi:
        model.inject_write_error(dirty)
    await operate(MAINT_CLEAN, owned)
    await operate(MAINT_INVALIDATE, shared)
    await operate(MAINT_CLEAN_INVALIDATE, dirty)
    write_error = await env.read_register(MAINT_STATUS) >> 1 & 1
    await operate(MAINT_FLUSH)

    counts = await read_counters(env)
    compare_traffic(check, counts, tally)
    check.exact("memory writes of the operations", tally.write_beats[bank >> 1], 4)
    check.exact("CNT_MEM_WRITE_ERR", counts["mem_write_err"], sum(tally.failed_writes))
    check.exact("failed writes seen", sum(tally.failed_writes), 1)
    check.exact("MAINT_STATUS write error", write_error, 1)
    check.exact("requests from the cores", sum(tally.requests), 0)
    check.exact(f"BANK_WRITEBACKS({bank})", counts[("writebacks", bank)], 0)

    # line operations are not lookups and their retries are not replays; the snoops are a SnpDown for
    # the clean, a SnpInv for the invalidate and a SnpInv of the cleaned line's sharer by the flush
    check.exact(f"snoops of the operations in bank {bank}", len(tally.snoop_operations(bank)), 3)
    for other in range(NUM_BANKS):
        for name in ("lookups",) + REPLAYS:
            check.exact(f"{name} of bank {other}", counts[(name, other)], 0)
    dut._log.info(
        f"maintenance in bank {bank}: {tally.bank_snoops(bank)} snoop messages; "
        + ", ".join(f"{name} {counts[(name, bank)]}" for name in BANK_EVENTS)
    )
    check.verdict()
    await finish(env)


@cocotb.test()
async def counters_replay_behind_line_operation(dut):
    """A load reaches its pipe two cycles after its req transfer, through the head register and the
    intake FIFO. The delay from the command write to the clean's queue head is not specified, so the
    sweep places one load at each of a run of consecutive gaps and locates the replay from the counts."""
    env, tally, check = await counting(dut, memory_config=FAST_MEMORY)
    maint = Maintenance(env)
    bank = 1
    counter = OFFSETS[("replay_behind_maint", bank)]
    gaps = range(-8, 12)
    lines = (line_at(bank, 40 + index, 0x1A0) for index in range(len(gaps) + 1))

    # setup phases of the command writes, in the numbering of the req transfers, which are sampled a
    # cycle after they are driven
    pins = {name: getattr(dut, f"s_apb_{name}") for name in ("psel", "penable", "pwrite", "paddr")}
    setups = []

    def watch(cycle):
        if int(pins["psel"].value) and not int(pins["penable"].value) and int(pins["pwrite"].value):
            if int(pins["paddr"].value) == MAINT_CMD:
                setups.append(cycle - 1)

    env.cycle_hooks.append(watch)

    async def trial(offset, port):
        # a clean of a dirty line with no holder, and a load of the line sent offset cycles after the
        # command write starts
        line = next(lines)
        await env.execute(0, Store(addr_of(line), offset & 0xFF))
        assert env.l1s[0].evict(line)
        assert await env.wait_for(lambda: not env.l1s[0].writebacks, 2_000)
        await maint.aim(BY_ADDRESS, line)
        before = await env.read_register(counter)
        sent = len(tally.request_log)
        load = Load(addr_of(line))

        async def command():
            await env.cycles(max(0, -offset))
            await maint.start(CLEAN, BY_ADDRESS, line, aim=False)

        writing = cocotb.start_soon(command())
        await env.cycles(max(0, offset))
        env.l1s[port].submit(load)
        await writing
        await maint.wait()
        assert await env.wait_for(lambda: load.done, 5_000), f"load {offset} cycles from the clean not done"
        await env.wait_idle()
        requests = [entry for entry in tally.request_log[sent:] if entry[2] == line]
        assert len(requests) == 1 and requests[0][3] == ReqOp.READ_SHARED, f"line {line:#x} got {requests}"
        return requests[0][0] - setups[-1], await env.read_register(counter) - before

    # the testbench's own delay from the two starts to the pins, taken far from any replay
    shift = (await trial(-30, 1))[0] + 30
    replays = {}
    for index, gap in enumerate(gaps):
        seen, count = await trial(gap - shift, 1 + index % 7)
        assert seen not in replays, f"two loads at gap {seen}"
        replays[seen] = count
    assert sorted(replays) == list(gaps), f"the loads met the gaps {sorted(replays)}, not {list(gaps)}"
    env.cycle_hooks.remove(watch)

    # only a load issued in the cycle after the clean is replayed; a load that meets the clean at the
    # pipe goes right behind it or ahead of it, as the turn between them falls
    for gap in gaps:
        check.within(f"replays of the load at gap {gap}", replays[gap], 0, 1)
    replayed = [gap for gap in gaps if replays[gap]]
    assert replayed, "no load was replayed behind the clean of its line"
    behind = replayed[-1]
    together = behind - 1
    assert replayed in ([behind], [together, behind]), f"loads replayed at gaps {replayed}"
    assert together - 1 in replays and behind + 1 in replays, f"the sweep has no gap beside the replays at {replayed}"
    first = "clean" if replays[together] else "load"
    dut._log.info(f"replay behind the clean at gap {behind}; at gap {together} the load met the clean at its "
                  f"pipe and the {first} was issued first, so the clean reached its pipe {together + 2} cycles "
                  f"after its command write started")

    counts = await read_counters(env)
    compare_traffic(check, counts, tally)
    check.exact(f"BANK_REPLAY_BEHIND_MAINT({bank})", counts[("replay_behind_maint", bank)], sum(replays.values()))
    for other in range(NUM_BANKS):
        for name in REPLAYS:
            if (name, other) != ("replay_behind_maint", bank):
                check.exact(f"{name} of bank {other}", counts[(name, other)], 0)
    check.verdict()
    await finish(env)


@cocotb.test()
async def counters_errors(dut):
    env, tally, check = await counting(dut)
    await confine(env, range(4))

    # one injected error each, read once
    poisoned = 0
    for double, addr in ((False, 0x31_0000), (True, 0x32_0040)):
        line = line_of(addr)
        await env.execute(0, Store(addr + 16, 0x77))
        await env.wait_idle()
        await env.write_register(INJECT_BASE + 4 * bank_of(line), 1 | (int(double) << 1) | (2 << 4))
        if double:
            env.reference.expect_poison(line, 1 << 2)
        assert env.l1s[0].evict(line)
        await env.wait_idle()
        seen = await env.execute(1, Load(addr + 16))
        poisoned += int(seen.poisoned)
        await env.wait_idle()
    assert poisoned == 1, f"{poisoned} poisoned reads from one double-bit error"

    # memory errors, one report per failed line read and per failed write
    for index, resp in enumerate((RESP_SLVERR, RESP_DECERR, RESP_SLVERR)):
        line = line_of(0x33_0000) + index
        for model in env.axi:
            model.inject_read_error(line, resp)
        failed = await env.execute(2, Load(addr_of(line)))
        assert failed.status == Status.BUS_ERROR
    for index in range(2):
        line = line_of(0x34_0000) + index
        await env.execute(2, Store(addr_of(line), index))
        assert env.l1s[2].evict(line)
        await env.wait_idle()
        for model in env.axi:
            model.inject_write_error(line)
        await evict_from_l2(env, 3, addr_of(line))

    # protocol errors: two misaligned atomics, an unknown operation, an undefined opcode and an
    # acknowledgment to a free tracker entry
    atomic_line = addr_of(line_of(0x35_0000))
    for op in (Atomic(atomic_line + 4, AmoOp.ADD, 1), Atomic(atomic_line + 2, AmoOp.ADD, 1, size64=False)):
        refused = await env.execute(4, op)
        assert refused.status == Status.UNSUPPORTED
    refused = await env.execute(4, Atomic(atomic_line, 12, 1))
    assert refused.status == Status.UNSUPPORTED
    await env.wait_idle()
    port = env.ports[7]
    port.req.append(ReqMsg(6, atomic_line, 0))
    port.srsp.append(SrspMsg(SrspOp.COMP_ACK, (2 << 6) | 9))
    await env.cycles(100)
    await env.wait_idle()

    counts = await read_counters(env)
    check.exact("CNT_ECC_CORRECTED", counts["ecc_corrected"], 1)
    check.exact("CNT_ECC_UNCORRECTED", counts["ecc_uncorrected"], poisoned)
    check.exact("CNT_MEM_READ_ERR", counts["mem_read_err"], sum(tally.failed_reads))
    check.exact("CNT_MEM_WRITE_ERR", counts["mem_write_err"], sum(tally.failed_writes))
    check.exact("CNT_PROTOCOL_ERR", counts["protocol_err"], 5)
    check.exact("failed line reads seen", sum(tally.failed_reads), 3)
    check.exact("failed writes seen", sum(tally.failed_writes), 2)
    # the request with an undefined opcode is dropped at the port, and the refused atomics are not lookups
    sent = sum(1 for _, port, _, _ in tally.request_log if port == 7)
    check.exact("req transfers of port 7", sent, tally.requests[7] + 1)
    check.exact("refused atomics", sum(tally.refused), 3)
    compare_traffic(check, counts, tally)
    check.verdict()
    await finish(env)
