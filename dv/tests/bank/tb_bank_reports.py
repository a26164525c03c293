from collections import Counter

import cocotb

from tb.bank_adapter import RSP
from tb.bank_env import started
from tb.bank_pkg import PKG
from tb.protocol import ReqOp, RspOp, Status, pipe_of

RS, RU, AT = ReqOp.READ_SHARED, ReqOp.READ_UNIQUE, ReqOp.ATOMIC
SETTLE = 200
QUIET = 30
QUEUE_LIMIT = 15
DATA_PATH = (PKG.ErrEccCorrected, PKG.ErrEccUncorrected)

# refusals as (offset, amo_op, size64), answered StatusUnsupported; an undefined opcode is never sent,
# because the port ingress drops it and the intake checker asserts that no port offers one
MISALIGNED = [(3, 1, 1), (4, 1, 1), (12, 0, 1), (2, 1, 0), (7, 0, 0), (33, 3, 1), (62, 4, 0), (21, 8, 1)]
UNKNOWN_OP = [(0, 10, 1), (8, 15, 0), (16, 11, 1), (40, 12, 0), (48, 13, 1), (56, 14, 1)]


def shown(report):
    if report is None:
        return "none"
    kind, line, port = report
    return f"kind {kind} port {port} line {line:#x}"


class ReportSlot:
    """The protocol report that a bank sends in a cycle, from its two pipe queues and their turn."""

    def __init__(self):
        self.counts = [0] * PKG.NumPipes
        self.held = [None] * PKG.NumPipes
        self.turn = 0

    def waiting(self):
        return sum(self.counts)

    def step(self, data_report, refused):
        """Send from the state at the start of the cycle, then queue the cycle's refusals, a (port, line)
        by pipe. Return the report sent as (kind, line, port), or None."""
        waiting = [pipe for pipe in range(PKG.NumPipes) if self.counts[pipe]]
        sent = None
        if waiting and not data_report:
            sent = self.turn if len(waiting) > 1 else waiting[0]
            self.turn = (sent + 1) % PKG.NumPipes
        report = None
        if sent is not None:
            port, line = self.held[sent]
            report = (PKG.ErrProtocol, line, port)

        # a queue whose last report leaves in this cycle counts as empty
        for pipe in range(PKG.NumPipes):
            count = self.counts[pipe] - (pipe == sent)
            if pipe in refused:
                if not count:
                    self.held[pipe] = refused[pipe]
                count = min(count + 1, QUEUE_LIMIT)
            self.counts[pipe] = count
        return report


class Refusals:
    """Refused requests of a test, the pipes' P3 rsp pushes and the bank's reports, checked window by window.

    The P3 cycle of a refusal is the cycle in which its pipe pushes its rsp message on pipe_rsp_valid and
    pipe_rsp, the nets that the latency probe reads for P3."""

    def __init__(self, env):
        self.env = env
        self.adapter = env.adapter
        self.dut = env.dut
        self.since = env.cycle + 1
        self.sent = []
        self.pushes = []
        self.windows = []
        self.begin()
        self.adapter.monitors.append(self._watch)

    def begin(self):
        self.first_request = len(self.sent)
        self.first_cycle = self.env.cycle + 1

    def close(self, what):
        """End the open window, whose reports the model checks, and open the next one."""
        self.windows.append((what, self.first_request, len(self.sent), self.first_cycle, self.env.cycle))
        self.begin()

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

    def refused(self, request):
        """The P3 cycle and pipe of a refused atomic, from the first rsp push of its port and txn after it was
        issued."""
        found = [(cycle, pipe) for cycle, pipe, dst, txn, opcode, _ in self.pushes
                 if dst == request.port and txn == request.txn and opcode == RspOp.ATOMIC_RESULT
                 and cycle >= request.start]
        return found[0] if found else (None, None)

    def p3(self, request):
        return self.refused(request)[0]

    def requests(self):
        return self.sent[self.first_request:]

    def reports(self, first=None, last=None):
        first = self.first_cycle if first is None else first
        last = self.env.cycle if last is None else last
        return [(cycle, report) for cycle, report in self.adapter.err_reports if first <= cycle <= last]

    def protocol_reports(self):
        return [(cycle, report) for cycle, report in self.reports() if report.kind not in DATA_PATH]

    async def settle(self, what, count=None):
        """Every refusal answered, then its reports out, then a quiet spell in which no extra report may come."""
        env = self.env
        await env.run(*self.requests())
        total = len(self.requests()) if count is None else count
        try:
            await env.wait_for(lambda: len(self.protocol_reports()) >= total, SETTLE,
                               f"{total} protocol-error reports for {what}")
        except AssertionError:
            pass
        await env.cycles(QUIET)

    def check_answers(self, what):
        for request in self.requests():
            name = f"{what}: port {request.port} line {request.line:#x} kind {request.kind}"
            assert request.answer == RspOp.ATOMIC_RESULT, f"{name}: answered {request.answer}"
            assert request.status == Status.UNSUPPORTED, f"{name}: status {Status(request.status).name}"
            assert request.data == 0, f"{name}: data {request.data:#x}"
            reads = self.env.memory_reads_since(request.start, request.line)
            assert not reads, f"{name}: the refused atomic read memory {reads}"
            assert not self.env.snoops_since(request.start, request.line), f"{name}: the refused atomic snooped"

    def timeline(self, requests=None, first=None, last=None):
        """The refusals by P3 cycle and pipe, and the reports by cycle, for a failure message."""
        requests = self.requests() if requests is None else requests
        refusals = sorted((-1 if self.p3(request) is None else self.p3(request), pipe_of(request.line),
                           request.port, request.line) for request in requests)
        listed = ", ".join(f"P3 {cycle} pipe {pipe} port {port} line {line:#x}" for cycle, pipe, port, line in refusals)
        reports = ", ".join(f"{cycle}: kind {report.kind} port {report.word} line {report.line:#x}"
                            for cycle, report in self.reports(first, last))
        return f"refusals [{listed}]; reports [{reports}]"

    def calibrate(self, lone):
        """The cycles from the P3 push of a refusal that meets both queues empty to its report.

        The bench sees P3 only through the rsp push, so the first cycle in which a refusal's report can leave is
        taken from one such refusal per test instead of being assumed."""
        cycle = self.p3(lone)
        others = [self.p3(request) for request in self.sent if request is not lone]
        assert cycle is not None and cycle not in others, (
            f"calibration: the refusal of port {lone.port} line {lone.line:#x} is not alone at P3 (cycle {cycle})")
        reports = [(when, report) for when, report in self.adapter.err_reports if when >= self.since]
        sent = [when for when, report in reports if report.kind not in DATA_PATH]
        earlier = sum(other < cycle for other in others)
        assert sum(when <= cycle for when in sent) == earlier, (
            f"calibration: reports still queued at P3 cycle {cycle}; {self.timeline(self.sent, self.since)}")
        later = [when for when in sent if when > cycle]
        assert later, f"calibration: no report after P3 cycle {cycle}"
        delay = later[0] - cycle
        data = [when for when, report in reports if report.kind in DATA_PATH and cycle < when < later[0]]
        assert 1 <= delay <= 2 and not data, (
            f"calibration: the report of a lone refusal at P3 {cycle} came at {later[0]}, data path reports {data}")
        return delay

    def check_model(self, delay):
        """Compare the protocol reports of every window with the model's, cycle by cycle. The model runs from
        the first cycle after reset, so that the turn starts at pipe 0."""
        queued = {}
        for request in self.sent:
            cycle, pipe = self.refused(request)
            assert cycle is not None, f"port {request.port} line {request.line:#x} was not seen at P3"
            refused = queued.setdefault(cycle + delay - 1, {})
            assert pipe not in refused, f"pipe {pipe} refused two requests at P3 cycle {cycle}"
            refused[pipe] = (request.port, request.line)
        data = {cycle for cycle, report in self.adapter.err_reports if report.kind in DATA_PATH}

        slot = ReportSlot()
        end = self.windows[-1][4]
        predicted = {}
        for cycle in range(self.since, end + 1):
            report = slot.step(cycle in data, queued.get(cycle, {}))
            if report is not None:
                predicted[cycle] = report

        failures = []
        for what, first_request, last_request, first, last in self.windows:
            reports = self.reports(first, last)
            observed = {cycle: (report.kind, report.line, report.word) for cycle, report in reports
                        if report.kind not in DATA_PATH}
            wrong = [cycle for cycle in range(first, last + 1) if observed.get(cycle) != predicted.get(cycle)]
            per_cycle = Counter(cycle for cycle, _ in reports)
            if max(per_cycle.values(), default=0) > 1:
                failures.append(f"{what}: more than one report in a cycle {per_cycle}")
            if wrong:
                listed = ", ".join(f"{cycle}: sent {shown(observed.get(cycle))}, model {shown(predicted.get(cycle))}"
                                   for cycle in wrong[:8])
                failures.append(f"{what}: {len(wrong)} cycles differ from the model ({listed}); "
                                f"{self.timeline(self.sent[first_request:last_request], first, last)}")
        if slot.waiting():
            failures.append(f"the model still holds {slot.waiting()} reports after cycle {end}")
        return failures

    def check_named(self, what):
        """Exactly one protocol report per refusal, each with the refusal's port and line."""
        reports = self.protocol_reports()
        seen = Counter((report.word, report.line) for _, report in reports)
        expected = Counter((request.port, request.line) for request in self.requests())
        missing = expected - seen
        extra = seen - expected
        assert not missing and not extra, (
            f"{what}: {len(self.requests())} refusals, {len(reports)} protocol reports; missing (port, line) "
            f"{[(port, hex(line)) for port, line in sorted(missing)]}, extra "
            f"{[(port, hex(line)) for port, line in sorted(extra)]}; {self.timeline()}")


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
    env = await started(dut, seed=7, ready_rate=1.0, srsp_rate=1.0)
    ports = env.adapter.ports
    pairs = [(1, 2), (ports - 1, ports - 2)]
    together = []
    lone = None
    refusals = Refusals(env)
    trials = [(pair, lead) for pair in pairs for lead in (0, 1, -1)]
    for trial, ((first_port, second_port), lead) in enumerate(trials):
        # the first port's line goes to pipe trial % 2, the second port's to the other pipe
        first = (first_port, pipe_line(env, trial % 2, trial), MISALIGNED[trial % len(MISALIGNED)])
        second = (second_port, pipe_line(env, 1 - trial % 2, trial), MISALIGNED[(trial + 1) % len(MISALIGNED)])
        await schedule(env, [(0, first), (lead, second)], lambda sent: refusals.refuse(*sent))
        await refusals.settle(f"trial {trial}")
        by_port = {request.port: request for request in refusals.requests()}
        cycles = [refusals.p3(by_port[first_port]), refusals.p3(by_port[second_port])]
        what = (f"trial {trial}: port {first_port} line {first[1]:#x} (pipe {trial % 2}) and port {second_port} "
                f"line {second[1]:#x} (pipe {1 - trial % 2}), second sent {lead} cycles after, P3 cycles {cycles}")
        assert None not in cycles, f"{what}: a refusal was not seen at P3"
        if cycles[0] == cycles[1]:
            together.append(trial)
        elif lone is None:
            lone = by_port[first_port] if cycles[0] < cycles[1] else by_port[second_port]
        refusals.check_answers(what)
        refusals.close(what)
    assert together, "no trial refused both atomics at P3 in one cycle"
    assert lone is not None, "no trial refused one atomic alone first"
    failures = refusals.check_model(refusals.calibrate(lone))
    await conclude(env, failures, f"{len(failures)} of {len(trials)} trials failed (both pipes refused in one cycle in "
                                  f"trials {together})")


async def burst_refusals(env):
    """Misaligned and unknown-operation atomics from several ports to both pipes back to back, 12 per pipe,
    the first alone one cycle ahead. Return the refusals once settled, and the first."""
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

    first = refusals.refuse(*plan[0].pop(0))
    await env.cycles(1)
    for step in range(per_pipe):
        for pipe in range(PKG.NumPipes):
            if step < len(plan[pipe]):
                refusals.refuse(*plan[pipe][step])
    await refusals.settle("burst")
    return refusals, first


@cocotb.test()
async def burst(dut):
    """A burst of refusals on both pipes, many of them in one cycle, against the report slot model."""
    env = await started(dut, seed=7)
    refusals, first = await burst_refusals(env)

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

    refusals.close(f"burst of {len(refusals.sent)} ({len(both)} cycles with both pipes refusing)")
    failures = refusals.check_model(refusals.calibrate(first))
    await conclude(env, failures, "burst")


@cocotb.test()
async def queued_reports_name_their_refusal(dut):
    """The burst, with every protocol report naming the port and line of its own refusal."""
    env = await started(dut, seed=7)
    refusals, _ = await burst_refusals(env)
    refusals.check_named("burst")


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
    env = await started(dut, seed=7, ready_rate=1.0, srsp_rate=1.0)
    ports = env.adapter.ports
    reader, first_port = ports - 1, 1
    refusals = Refusals(env)
    line = await poisoned_line(env, 0, 5)
    refusals.close("set-up of the poisoned line")

    # calibration: the cycle of the ECC report after the read is issued, and of a lone refusal's P3
    start = env.cycle
    await env.access(reader, RS, line)
    await env.release(line)
    await env.cycles(QUIET)
    found = ecc_cycles(refusals, line)
    assert len(found) == 1, f"calibration read: ECC reports at {found}, expected one"
    ecc_lead = found[0] - start
    lone = refusals.refuse(first_port, pipe_line(env, 0, 2), MISALIGNED[0])
    await refusals.settle("calibration refusal")
    refusal_lead = refusals.p3(lone) - lone.start
    refusals.close("calibration")
    delay = refusals.calibrate(lone)

    # three refusals from one port to one pipe in consecutive cycles, the first at P3 from four cycles before
    # the ECC report to the cycle of it, on the other pipe than the read and on the same one
    hits = []
    failures = []
    trials = [(pipe, shift) for pipe in (1, 0) for shift in range(-3, 2)]
    for pipe, shift in trials:
        what = f"pipe {pipe} shift {shift}"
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
        p3 = [refusals.p3(request) for request in refusals.requests()]
        assert None not in p3, f"{what}: a refusal was not seen at P3: {refusals.timeline()}"
        p3.sort()
        # a refusal whose report would leave in the cycle of the ECC report, and one in the next cycle
        waited = [cycle for cycle in p3 if cycle + delay in found and cycle + 1 in p3]
        if waited:
            hits.append(what)
        refusals.check_answers(what)
        if len(found) != 1:
            failures.append(f"{what}: the grant read of {line:#x} gave ECC reports at {found}, expected one; "
                            f"{refusals.timeline()}")
        refusals.close(f"{what}, ECC report at {found}, P3 {p3}")
    assert hits, "no trial put consecutive refusals at P3 against the ECC report"
    failures += refusals.check_model(delay)
    await conclude(env, failures, f"{len(failures)} failures in {len(trials)} trials (consecutive refusals against "
                                  f"the ECC report in {hits})")
