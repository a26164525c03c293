import inspect
from collections import Counter

import cocotb

from tb.bank_adapter import RSP
from tb.bank_env import BankEnv
from tb.bank_pkg import PKG
from tb.protocol import ReqOp, RspOp, Status, pipe_of

RS, RU, AT = ReqOp.READ_SHARED, ReqOp.READ_UNIQUE, ReqOp.ATOMIC
SETTLE = 200
QUIET = 30

# refusals as (offset, amo_op, size64), answered StatusUnsupported; an undefined opcode is never sent,
# because the port ingress drops it and the intake checker asserts that no port offers one
MISALIGNED = [(3, 1, 1), (4, 1, 1), (12, 0, 1), (2, 1, 0), (7, 0, 0), (33, 3, 1), (62, 4, 0), (21, 8, 1)]
UNKNOWN_OP = [(0, 10, 1), (8, 15, 0), (16, 11, 1), (40, 12, 0), (48, 13, 1), (56, 14, 1)]


async def started(dut, **options):
    name = inspect.stack()[1].function
    env = BankEnv(dut, seed=options.pop("seed", 7), name=name, **options)
    await env.start()
    return env


class Refusals:
    """Refused requests, the pipes' P3 rsp pushes and the bank's reports, matched by port and line.

    The P3 cycle of a refusal is the cycle in which its pipe pushes its rsp message on pipe_rsp_valid and
    pipe_rsp, the nets that the latency probe reads for P3."""

    def __init__(self, env):
        self.env = env
        self.adapter = env.adapter
        self.first_report = len(env.adapter.err_reports)
        self.sent = []
        self.pushes = []
        self.dut = env.dut
        self.adapter.monitors.append(self._watch)

    def _watch(self, cycle):
        valid = int(self.dut.pipe_rsp_valid.value)
        if not valid:
            return
        packed = int(self.dut.pipe_rsp.value)
        for pipe in range(PKG.NumPipes):
            if (valid >> pipe) & 1:
                out = RSP.unpack((packed >> (pipe * RSP.width)) & ((1 << RSP.width) - 1))
                self.pushes.append((cycle, pipe, out.dst, out.msg.txn, out.msg.opcode, out.msg.status))

    def refuse(self, port, line, kind):
        offset, amo_op, size64 = kind
        request = self.env.agents[port].issue(AT, line, offset=offset, amo_op=amo_op, amo_size64=size64,
                                              operand=0x5A5A)
        request.port = port
        request.kind = kind
        request.start = self.env.cycle
        self.sent.append(request)
        return request

    def p3(self, request):
        """The P3 cycle of a refused atomic, the last rsp push of its port and txn after it was issued."""
        cycles = [cycle for cycle, _, dst, txn, opcode, _ in self.pushes
                  if dst == request.port and txn == request.txn and opcode == RspOp.ATOMIC_RESULT
                  and cycle >= request.start]
        return cycles[0] if cycles else None

    def reports(self):
        return self.adapter.err_reports[self.first_report:]

    def protocol_reports(self):
        return [(cycle, report) for cycle, report in self.reports() if report.kind == PKG.ErrProtocol]

    async def settle(self, what, count=None):
        """Every refusal answered, then its reports out, then a quiet spell in which no extra report may come."""
        env = self.env
        await env.run(*self.sent)
        total = len(self.sent) if count is None else count
        try:
            await env.wait_for(lambda: len(self.protocol_reports()) >= total, SETTLE,
                               f"{total} protocol-error reports for {what}")
        except AssertionError:
            pass
        await env.cycles(QUIET)
        if self._watch in self.adapter.monitors:
            self.adapter.monitors.remove(self._watch)

    def check_answers(self, what):
        for request in self.sent:
            name = f"{what}: port {request.port} line {request.line:#x} kind {request.kind}"
            assert request.answer == RspOp.ATOMIC_RESULT, f"{name}: answered {request.answer}"
            assert request.status == Status.UNSUPPORTED, f"{name}: status {Status(request.status).name}"
            assert request.data == 0, f"{name}: data {request.data:#x}"
            reads = self.env.memory_reads_since(request.start, request.line)
            assert not reads, f"{name}: the refused atomic read memory {reads}"
            assert not self.env.snoops_since(request.start, request.line), f"{name}: the refused atomic snooped"

    def timeline(self):
        """The refusals by P3 cycle and pipe, and the reports by cycle, for a failure message."""
        refusals = sorted((self.p3(request), pipe_of(request.line), request.port, request.line)
                          for request in self.sent)
        shown = ", ".join(f"P3 {cycle} pipe {pipe} port {port} line {line:#x}" for cycle, pipe, port, line in refusals)
        reports = ", ".join(f"{cycle}: kind {report.kind} port {report.word} line {report.line:#x}"
                            for cycle, report in self.reports())
        return f"refusals [{shown}]; reports [{reports}]"

    def check_reports(self, what):
        """Exactly one protocol report per refusal, each with the refusal's port and line."""
        reports = self.protocol_reports()
        seen = Counter((report.word, report.line) for _, report in reports)
        expected = Counter((request.port, request.line) for request in self.sent)
        missing = expected - seen
        extra = seen - expected
        assert not missing and not extra, (
            f"{what}: {len(self.sent)} refusals, {len(reports)} protocol reports; missing (port, line) "
            f"{[(port, hex(line)) for port, line in sorted(missing)]}, extra "
            f"{[(port, hex(line)) for port, line in sorted(extra)]}; {self.timeline()}")
        cycles = Counter(cycle for cycle, _ in self.reports())
        assert max(cycles.values(), default=0) <= 1, f"{what}: more than one report in a cycle {cycles}"


async def conclude(env, failures, heading):
    """The bench's closing checks (drain, line checker, memory writes, boundary), then the report failures."""
    try:
        await env.finish()
    except AssertionError as error:
        failures.insert(0, f"closing checks: {error}")
    assert not failures, f"{heading}:\n" + "\n".join(failures)


async def schedule(env, events, send):
    """Send each event at its cycle, relative to the earliest, in cycle order."""
    events = sorted(events, key=lambda item: item[0])
    base = env.cycle - events[0][0]
    for when, event in events:
        if when > env.cycle - base:
            await env.cycles(when - (env.cycle - base))
        send(event)


def pipe_line(env, pipe, set_offset=0):
    """A fresh line of the given lookup pipe: its set's bit 0 is the pipe number."""
    sets = [index for index in range(env.adapter.sets) if index % PKG.NumPipes == pipe]
    return env.fresh_line(sets[set_offset % len(sets)])


@cocotb.test()
async def both_pipes_one_cycle(dut):
    """Two misaligned atomics from two ports (not port 0), one to each pipe, refused in one cycle."""
    env = await started(dut, ready_rate=1.0, srsp_rate=1.0)
    ports = env.adapter.ports
    pairs = [(1, 2), (ports - 1, ports - 2)]
    together = []
    failures = []
    trials = [(pair, lead) for pair in pairs for lead in (0, 1, -1)]
    for trial, ((first_port, second_port), lead) in enumerate(trials):
        refusals = Refusals(env)
        # the first port's line goes to pipe trial % 2, the second port's to the other pipe
        first = (first_port, pipe_line(env, trial % 2, trial), MISALIGNED[trial % len(MISALIGNED)])
        second = (second_port, pipe_line(env, 1 - trial % 2, trial), MISALIGNED[(trial + 1) % len(MISALIGNED)])
        await schedule(env, [(0, first), (lead, second)], lambda sent: refusals.refuse(*sent))
        await refusals.settle(f"trial {trial}")
        by_port = {request.port: request for request in refusals.sent}
        cycles = [refusals.p3(by_port[first_port]), refusals.p3(by_port[second_port])]
        what = (f"trial {trial}: port {first_port} line {first[1]:#x} (pipe {trial % 2}) and port {second_port} "
                f"line {second[1]:#x} (pipe {1 - trial % 2}), second sent {lead} cycles after, P3 cycles {cycles}")
        assert None not in cycles, f"{what}: a refusal was not seen at P3"
        if cycles[0] == cycles[1]:
            together.append(trial)
        refusals.check_answers(what)
        try:
            refusals.check_reports(what)
        except AssertionError as error:
            failures.append(str(error))
    assert together, "no trial refused both atomics at P3 in one cycle"
    await conclude(env, failures, f"{len(failures)} of {len(trials)} trials failed (both pipes refused in one cycle in "
                                  f"trials {together})")


@cocotb.test()
async def burst(dut):
    """Misaligned and unknown-operation atomics from several ports to both pipes back to back, 12 per pipe."""
    env = await started(dut)
    adapter = env.adapter
    per_pipe = 12
    ports = list(range(1, adapter.ports))
    kinds = MISALIGNED + UNKNOWN_OP
    refusals = Refusals(env)

    # each pipe is fed by its own ports, so that each takes an atomic a cycle; with three ports the third
    # alternates between the pipes
    feeders = {0: ports[0::2], 1: ports[1::2]}
    if len(ports) % 2:
        feeders[1] = feeders[1] + [ports[-1]]
    plan = {pipe: [] for pipe in range(PKG.NumPipes)}
    for pipe in range(PKG.NumPipes):
        for index in range(per_pipe):
            port = feeders[pipe][index % len(feeders[pipe])]
            plan[pipe].append((port, pipe_line(env, pipe, index), kinds[(index * 2 + pipe) % len(kinds)]))

    # the first refusal goes alone, one cycle before the others
    first = refusals.refuse(*plan[0].pop(0))
    await env.cycles(1)
    for step in range(per_pipe):
        for pipe in range(PKG.NumPipes):
            if step < len(plan[pipe]):
                refusals.refuse(*plan[pipe][step])
    await refusals.settle("burst")

    cycles = {id(request): refusals.p3(request) for request in refusals.sent}
    assert None not in cycles.values(), f"burst: refusals never seen at P3: {refusals.timeline()}"
    spread = {pipe: sorted(cycles[id(request)] for request in refusals.sent if pipe_of(request.line) == pipe)
              for pipe in range(PKG.NumPipes)}
    # the case: both pipes refuse in many of the same cycles, each mostly back to back
    both = set(spread[0]) & set(spread[1])
    assert both, f"burst: the pipes never refused in one cycle: {spread}"

    refusals.check_answers("burst")
    earliest = min(cycles.values())
    assert cycles[id(first)] == earliest and list(cycles.values()).count(earliest) == 1, (
        f"burst: the first atomic was not refused alone first: {refusals.timeline()}")

    failures = []
    reports = refusals.protocol_reports()
    if not reports or (reports[0][1].word, reports[0][1].line) != (first.port, first.line):
        shown = f"port {reports[0][1].word} line {reports[0][1].line:#x}" if reports else "none"
        failures.append(f"first report {shown}, first refusal port {first.port} line {first.line:#x}")
    try:
        refusals.check_reports(f"burst of {len(refusals.sent)} ({len(both)} cycles with both pipes refusing)")
    except AssertionError as error:
        failures.append(str(error))
    await conclude(env, failures, "burst")


async def poisoned_line(env, port, word):
    """A line held in no L1 whose word has a double-bit error in the array; its grants carry poison."""
    line = pipe_line(env, 0, 1)
    await env.access(port, RU, line)
    words = env.agents[port].store(line)
    await env.cycles(20)
    env.adapter.inject = {"enable": 1, "double_bit": 1, "word": word}
    await env.release(line)
    await env.cycles(20)
    env.check.write(line, words, poison=1 << word)
    return line


def ecc_cycles(refusals, line):
    return [cycle for cycle, report in refusals.reports()
            if report.kind == PKG.ErrEccUncorrected and report.line == line]


@cocotb.test()
async def behind_data_report(dut):
    """Refusals in consecutive cycles while the data path reports a double-bit error of a grant read."""
    env = await started(dut, ready_rate=1.0, srsp_rate=1.0)
    ports = env.adapter.ports
    reader, first_port = ports - 1, 1
    line = await poisoned_line(env, 0, 5)

    # calibration: the cycle of the ECC report after the read is issued, and of a lone refusal's P3
    refusals = Refusals(env)
    start = env.cycle
    await env.access(reader, RS, line)
    await env.release(line)
    await env.cycles(QUIET)
    found = ecc_cycles(refusals, line)
    assert len(found) == 1, f"calibration read: ECC reports at {found}, expected one"
    ecc_lead = found[0] - start
    lone = refusals.refuse(first_port, pipe_line(env, 0, 2), MISALIGNED[0])
    await refusals.settle("calibration refusal")
    refusals.check_reports("calibration refusal")
    refusal_lead = refusals.p3(lone) - lone.start

    # three refusals from one port to one pipe in consecutive cycles, the first at P3 from four cycles before
    # the ECC report to the cycle of it, on the other pipe than the read and on the same one
    hits = []
    failures = []
    trials = [(pipe, shift) for pipe in (1, 0) for shift in range(-3, 2)]
    for pipe, shift in trials:
        what = f"pipe {pipe} shift {shift}"
        refusals = Refusals(env)
        offset = ecc_lead - 1 + shift - refusal_lead
        events = [(0, "read")] + [
            (offset + index, (first_port, pipe_line(env, pipe, shift + index),
                              (MISALIGNED if index % 2 == 0 else UNKNOWN_OP)[(shift + index) % 6]))
            for index in range(3)]
        issued = {}

        def send(event):
            if event == "read":
                issued["read"] = env.agents[reader].issue(RS, line)
            else:
                refusals.refuse(*event)

        await schedule(env, events, send)
        read = issued["read"]
        await env.run(read)
        await refusals.settle(what)
        await env.release(line)
        await env.cycles(QUIET)
        found = ecc_cycles(refusals, line)
        assert read.poison == 1 << 5, f"{what}: grant poison {read.poison:#04x}"
        p3 = sorted(refusals.p3(request) for request in refusals.sent)
        assert None not in p3, f"{what}: a refusal was not seen at P3: {refusals.timeline()}"
        # a refusal whose report would leave in the cycle of the ECC report, and one in the next cycle
        waited = [cycle for cycle in p3 if cycle + 1 in found and cycle + 1 in p3]
        if waited:
            hits.append(what)
        refusals.check_answers(what)
        try:
            assert len(found) == 1, (f"{what}: the grant read of {line:#x} gave ECC reports at {found}, expected one; "
                                     f"{refusals.timeline()}")
            refusals.check_reports(f"{what}, ECC report at {found}, P3 {p3}")
        except AssertionError as error:
            failures.append(str(error))
    assert hits, "no trial put consecutive refusals at P3 against the ECC report"
    await conclude(env, failures, f"{len(failures)} of {len(trials)} trials failed (consecutive refusals against the "
                                  f"ECC report in {hits})")
