from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from tb.bank_pkg import PKG
from tb.protocol import RspOp, SnpOp

REQUESTS = ["ReadShared", "ReadUnique", "Upgrade", "WriteBack", "Evict", "Atomic"]
DIRECTORY = ["none", "sharers", "owner"]
REPLAYS = ["ReplaySetAlloc", "ReplayNoTracker", "ReplayNoVictim", "ReplayWaysBusy", "ReplaySubbankFull",
           "ReplayVictimDrain"]
ERRORS = ["ErrEccCorrected", "ErrEccUncorrected", "ErrMemRead", "ErrMemWrite", "ErrProtocol"]


@CoverPoint("bank.request.op", xf=lambda op, directory: op, bins=REQUESTS)
@CoverPoint("bank.request.directory", xf=lambda op, directory: directory, bins=DIRECTORY)
@CoverCross("bank.request.op_x_directory", items=["bank.request.op", "bank.request.directory"],
            ign_bins=[("WriteBack", None), ("Evict", None), ("Atomic", None)])
def sample_request(op, directory):
    pass


@CoverPoint("bank.replay", xf=lambda cause: cause, bins=REPLAYS)
def sample_replay(cause):
    pass


@CoverPoint("bank.snoop", xf=lambda op, victim: op, bins=["SnpInv", "SnpDown", "SnpFwd"])
@CoverPoint("bank.snoop.back_invalidation", xf=lambda op, victim: victim, bins=[True])
def sample_snoop(op, victim):
    pass


@CoverPoint("bank.same_line_distance", xf=lambda distance: distance, bins=[1, 2, 3, 4])
def sample_same_line(distance):
    pass


@CoverPoint("bank.same_set_distance", xf=lambda distance: distance, bins=[1, 2, 3, 4])
def sample_same_set(distance):
    pass


@CoverPoint("bank.writeback", xf=lambda outcome: outcome, bins=["WriteBackGo", "WriteBackAck"])
def sample_writeback(outcome):
    pass


@CoverPoint("bank.resource", xf=lambda what: what, bins=["tracker_full", "ways_busy", "subbank_full",
                                                        "victim_hit"])
def sample_resource(what):
    pass


@CoverPoint("bank.error", xf=lambda kind: kind, bins=ERRORS)
def sample_error(kind):
    pass


REPLAY_NAMES = {getattr(PKG, name): name for name in REPLAYS}
ERROR_NAMES = {getattr(PKG, name): name for name in ERRORS}
REQUEST_NAMES = {index: name for index, name in enumerate(REQUESTS)}


class BankCoverage:
    """Samples the bank boundary; holders(line) gives the directory as the testbench believes it."""

    def __init__(self, adapter, holders):
        self.adapter = adapter
        self.holders = holders
        self.last_line = {}
        self.last_set = {}
        self.seen_pops = 0
        self.seen_reports = 0
        self.victim_ids = range(PKG.VictimIdBase, PKG.VictimIdBase + adapter.victims)
        adapter.monitors.append(self.sample)
        adapter.event_listeners.append(self.on_event)
        adapter.message_listeners.append(self.on_message)

    def directory(self, line):
        states = self.holders(line)
        if not states:
            return "none"
        if any(state in ("E", "M") for state in states.values()):
            return "owner"
        return "sharers"

    def sample(self, cycle):
        adapter = self.adapter
        for _, src, msg in adapter.popped[self.seen_pops:]:
            line = msg.addr >> 6
            set_index = (line >> 2) & (adapter.sets - 1)
            sample_request(REQUEST_NAMES.get(int(msg.opcode), "other"), self.directory(line))
            previous = self.last_line.get(line)
            if previous is not None and previous[1] != src and 1 <= cycle - previous[0] <= 4:
                sample_same_line(cycle - previous[0])
            previous = self.last_set.get(set_index)
            if previous is not None and previous[1] != line and 1 <= cycle - previous[0] <= 4:
                sample_same_set(cycle - previous[0])
            self.last_line[line] = (cycle, src)
            self.last_set[set_index] = (cycle, line)
        self.seen_pops = len(adapter.popped)

        for _, report in adapter.err_reports[self.seen_reports:]:
            sample_error(ERROR_NAMES.get(report.kind, "other"))
        self.seen_reports = len(adapter.err_reports)

    def on_event(self, name, index):
        if name == "replay":
            cause = REPLAY_NAMES.get(index)
            sample_replay(cause)
            resource = {"ReplayNoTracker": "tracker_full", "ReplayWaysBusy": "ways_busy",
                        "ReplaySubbankFull": "subbank_full"}.get(cause)
            if resource:
                sample_resource(resource)
        elif name == "victim_hit":
            sample_resource("victim_hit")

    def on_message(self, channel, msg):
        if channel == "snp":
            sample_snoop({SnpOp.INV: "SnpInv", SnpOp.DOWN: "SnpDown", SnpOp.FWD: "SnpFwd"}[msg.opcode],
                         (msg.id & 0x3F) in self.victim_ids)
        elif channel == "rsp" and msg.opcode in (RspOp.WRITE_BACK_GO, RspOp.WRITE_BACK_ACK):
            sample_writeback("WriteBackGo" if msg.opcode == RspOp.WRITE_BACK_GO else "WriteBackAck")


def export(name):
    coverage_db.export_to_yaml(f"coverage_bank_{name}.yml")
