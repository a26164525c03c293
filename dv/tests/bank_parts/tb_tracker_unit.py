import random
from dataclasses import dataclass, field

import cocotb
from part_bench import (
    BANK_REQ,
    CycleBench,
    bits,
    check_width,
    fields_of,
    pack_layout_array,
    parameter,
    reset_in_traffic,
    start,
    unpack_layout_array,
    value,
)
from tb.bank_pkg import Layout

PIPES = 2
PORTS = 8
LANES = 3
PIPE_STAGES = 3
SENT_LANES = 4
STALL_LIMIT = 60

PHASE_CHAINED, PHASE_FILL, PHASE_SNOOP, PHASE_ACK, PHASE_WB_DATA, PHASE_DRAIN = 1, 2, 3, 4, 5, 6
KIND_WAKE, KIND_RESUME, KIND_FILL, KIND_WB_INSTALL = 1, 2, 3, 4
SLOT_MEM_FILL, SLOT_SRSP_DATA = 0, 1
OP_READ_SHARED, OP_READ_UNIQUE, OP_WRITE_BACK = 0, 1, 3
# an install that releases its line with no sub-bank command counted frees the entry this much later
DRAIN_FREE = 9

TRK_CMD = Layout("trk_cmd_t", [
    ("valid", 1), ("entry", 6), ("alloc", 1), ("line", 42), ("opcode", 4), ("src", 4), ("txn", 5),
    ("phase", 3), ("way_valid", 1), ("way", 4), ("chain", 1), ("prev", 6), ("mem_read", 1),
    ("victim_lock", 1), ("victim_line", 42), ("release_line", 1), ("takeover", 1), ("drain_count", 3),
    ("subbank", 3), ("repost", 1), ("repost_kind", 3), ("repost_wait", 3), ("mask_index", 3),
    ("io_full", 1), ("io_ready", 1), ("io_mem_write", 1), ("io_bypass", 1)])
PIPE_OP = Layout("pipe_op_t", [
    ("kind", 3), ("req", BANK_REQ), ("entry", 6), ("way_valid", 1), ("way", 4), ("fill_error", 1),
    ("snoop_data", 1), ("snoop_dirty", 1), ("snoop_targets", 8), ("snoop_keep", 8)])
SNOOP_RESULT = Layout("snp_result_t", [("data", 1), ("dirty", 1), ("keep", 8)])
SLOT_EVENT = Layout("slot_event_t", [("src", 2), ("entry", 6), ("error", 1), ("poisoned", 1)])
READ_REQUEST = Layout("mem_rd_req_t", [("line", 42), ("entry", 6)])

IDLE = {
    "pipe_trk_cmd_i": 0, "pipe_trk_take_i": 0, "srsp_trk_ack_valid_i": 0, "srsp_trk_ack_entry_i": 0,
    "srsp_trk_wb_valid_i": 0, "srsp_trk_wb_entry_i": 0, "egr_trk_sent_valid_i": 0, "egr_trk_sent_entry_i": 0,
    "snp_trk_done_valid_i": 0, "snp_trk_done_entry_i": 0, "snp_trk_done_back_invalidate_i": 0,
    "snp_trk_result_i": 0, "snp_trk_targets_i": 0, "data_trk_event_valid_i": 0, "data_trk_event_i": 0,
    "data_pipe_credit_i": 0, "wait_events_i": 0, "wait_recent_i": 0, "mem_bank_rd_ready_i": 0,
    "data_trk_commit_valid_i": 0, "data_trk_commit_entry_i": 0, "data_trk_io_wr_ready_i": 0,
    "data_trk_io_accept_valid_i": 0, "data_trk_io_accept_entry_i": 0,
}


@dataclass
class Transaction:
    entry: int
    line: int
    src: int
    txn: int
    opcode: int
    allocated: int
    phase: int = PHASE_CHAINED
    way_valid: int = 0
    way: int = 0
    fill_error: int = 0
    victim_lock: bool = False
    victim_line: int = 0
    unlocked: bool = True
    unlocked_at: int | None = None
    read_wanted: int | None = None
    read_taken: bool = False
    snoop: dict = field(default_factory=dict)
    reenter_kind: int | None = None
    reenter_from: int = 0
    acked: int | None = None
    released: int | None = None
    wb_taken: int | None = None
    sent: int | None = None
    answer_delay: int = 1
    drained: int | None = None


class TrackerBench(CycleBench):
    def __init__(self, dut, trackers, seed):
        super().__init__(dut, seed, [
            "alloc", "both_pipes", "single_turns", "chained", "wakes", "takeovers", "wakes_after_error",
            "fills", "fill_errors", "reads", "resumes", "resume_data_late", "reposts", "unlock_after_ack",
            "unlock_before_ack", "unlock_with_release", "acks", "frees", "writebacks", "writeback_data",
            "installs", "ack_waits"])
        self.trackers = trackers
        self.live = {}
        self.freed_at = dict.fromkeys(range(trackers), -10)
        self.allocated_at = dict.fromkeys(range(trackers), -20)
        self.chains = {}
        self.lines = [[self.random.getrandbits(39) << 3 | pipe << 2 | self.random.getrandbits(2) for _ in range(4)]
                      for pipe in range(PIPES)]
        # WriteBacks, and the cycles in which grants and WriteBackGo leave, come from a stream of their
        # own, and WriteBacks use lines that no request uses
        self.writeback_random = random.Random(seed * 7 + 1)
        self.wb_due = []
        self.sent_due = []
        self.in_pipe = [[] for _ in range(PIPES)]
        self.ack_due = []
        self.done_due = []
        self.unlocks_at_release = set()
        self.fill_due = []
        self.data_due = []
        self.first_transactions = []
        self.first_pipe = None

    # offers come from registers: entries free in the previous cycle, less those allocated then

    def offer_pool(self):
        return sorted(entry for entry in range(self.trackers)
                      if entry not in self.live and self.freed_at[entry] <= self.cycle - 2
                      and self.allocated_at[entry] < self.freed_at[entry])

    def check_offers(self):
        valid = bits(value(self.dut.trk_alloc_valid_o), PIPES)
        offered = fields_of(value(self.dut.trk_alloc_entry_o), 6, PIPES)
        count = value(self.dut.trk_free_count_o)
        if self.after_reset and self.cycle == 0:
            # the offer registers still hold their reset values
            assert valid == [0, 0] and count == 0, f"offers {valid}, free count {count} in the first cycle after reset"
        if self.cycle < (1 if self.after_reset else 2):
            return [0, 0], offered
        pool = self.offer_pool()
        assert count == len(pool), f"cycle {self.cycle}: free count {count}, model {len(pool)} ({pool})"
        self.check_pair_offer(valid, offered, pool)
        return valid, offered

    # the lookup pipes: new requests and the P3 outcome of re-entries

    def new_writeback(self, pipe, entry):
        chooser = self.writeback_random
        line = 1 << 41 | chooser.getrandbits(38) << 3 | pipe << 2 | chooser.getrandbits(2)
        transaction = Transaction(entry, line, chooser.randrange(PORTS), chooser.getrandbits(5), OP_WRITE_BACK,
                                  self.cycle, phase=PHASE_WB_DATA, way_valid=1, way=chooser.randrange(16))
        command = {"valid": 1, "entry": entry, "alloc": 1, "line": line, "opcode": OP_WRITE_BACK,
                   "src": transaction.src, "txn": transaction.txn, "phase": PHASE_WB_DATA, "way_valid": 1,
                   "way": transaction.way}
        transaction.answer_delay = chooser.randint(1, 12)
        self.sent_due.append((self.cycle + chooser.randint(1, 6), entry))
        self.counts["writebacks"] += 1
        return transaction, command

    def new_request(self, pipe, entry):
        if self.writeback_random.random() < 0.12:
            return self.new_writeback(pipe, entry)
        line = self.random.choice(self.lines[pipe])
        chain = self.chains.get(line, [])
        # a tail that releases its line now cannot be chained onto, and the line is busy until then
        if chain and self.live[chain[-1]].released == self.cycle:
            return None
        transaction = Transaction(entry, line, self.random.randrange(PORTS), self.random.getrandbits(5),
                                  self.random.choice([OP_READ_SHARED, OP_READ_UNIQUE]), self.cycle)
        command = {"valid": 1, "entry": entry, "alloc": 1, "line": line, "opcode": transaction.opcode,
                   "src": transaction.src, "txn": transaction.txn}
        if chain:
            command.update(phase=PHASE_CHAINED, chain=1, prev=chain[-1])
            transaction.phase = PHASE_CHAINED
            self.counts["chained"] += 1
        else:
            self.start_flow(transaction, command, fresh=True)
        return transaction, command

    def start_flow(self, transaction, command, fresh):
        transaction.way = self.random.randrange(16)
        transaction.way_valid = 1
        command.update(way_valid=1, way=transaction.way)
        if not fresh or self.random.random() < 0.6:
            transaction.phase = PHASE_FILL
            transaction.read_wanted = self.cycle
            transaction.read_taken = False
            command.update(phase=PHASE_FILL, mem_read=1)
            if fresh and self.random.random() < 0.4:
                transaction.victim_lock = True
                transaction.unlocked = False
                transaction.victim_line = self.random.getrandbits(42)
                command.update(victim_lock=1, victim_line=transaction.victim_line)
                self.done_due.append((self.cycle + self.random.randint(3, 40), transaction.entry, True))
        else:
            transaction.phase = PHASE_SNOOP
            transaction.snoop = {"data": self.random.getrandbits(1), "dirty": self.random.getrandbits(1),
                                 "keep": self.random.getrandbits(8), "targets": self.random.getrandbits(8) | 1,
                                 "done": None, "data_in": None}
            command.update(phase=PHASE_SNOOP)
            self.done_due.append((self.cycle + self.random.randint(2, 20), transaction.entry, False))
            if transaction.snoop["data"]:
                self.data_due.append((self.cycle + self.random.randint(1, 25), transaction.entry))

    def p3_outcome(self, transaction, kind):
        command = {"valid": 1, "entry": transaction.entry, "line": transaction.line, "opcode": transaction.opcode}
        if kind == KIND_WB_INSTALL:
            return self.install(transaction, command)
        if self.random.random() < 0.15:
            command.update(repost=1, repost_kind=kind, repost_wait=0, phase=transaction.phase)
            transaction.reenter_kind = kind
            transaction.reenter_from = self.cycle + 1
            self.counts["reposts"] += 1
            return command
        if kind == KIND_WAKE and not transaction.way_valid:
            # the way went with a failed fill, so the woken request misses again
            self.start_flow(transaction, command, fresh=False)
            return command
        transaction.phase = PHASE_ACK
        command.update(phase=PHASE_ACK, way_valid=transaction.way_valid, way=transaction.way)
        transaction.answer_delay = self.random.randint(1, 12)
        self.sent_due.append((self.cycle + self.writeback_random.randint(1, 6), transaction.entry))
        return command

    def install(self, transaction, command):
        if self.writeback_random.random() < 0.2:
            command.update(repost=1, repost_kind=KIND_WB_INSTALL, repost_wait=0, phase=PHASE_WB_DATA)
            transaction.reenter_kind = KIND_WB_INSTALL
            transaction.reenter_from = self.cycle + 1
            self.counts["reposts"] += 1
            return command
        transaction.phase = PHASE_DRAIN
        transaction.drained = self.cycle + DRAIN_FREE
        del self.chains[transaction.line]
        command.update(phase=PHASE_DRAIN, way_valid=1, way=transaction.way, release_line=1,
                       subbank=(transaction.line >> 2) & 7)
        self.counts["installs"] += 1
        return command

    def drive(self):
        dut = self.dut
        if self.after_reset and self.cycle == 1:
            self.first_pipe = self.random.randrange(PIPES)
        self.check_view()
        valid, offered = self.check_offers()

        commands = [{} for _ in range(PIPES)]
        self.new = [None] * PIPES
        for pipe in range(PIPES):
            if self.in_pipe[pipe] and self.in_pipe[pipe][0][0] == self.cycle:
                _, transaction, kind = self.in_pipe[pipe].pop(0)
                commands[pipe] = self.p3_outcome(transaction, kind)
            elif self.generating and valid[pipe] and (self.random.random() < 0.5 or self.leading(pipe)):
                made = self.new_request(pipe, offered[pipe])
                if made:
                    self.new[pipe] = made[0]
                    commands[pipe] = made[1]
                    if self.cycle == 1 and self.after_reset:
                        self.first_transactions.append(made[0])
        dut.pipe_trk_cmd_i.value = pack_layout_array(TRK_CMD, commands)
        self.takes = [self.random.random() < 0.8 for _ in range(PIPES)]
        dut.pipe_trk_take_i.value = sum(1 << pipe for pipe in range(PIPES) if self.takes[pipe])

        # acknowledgments, one per port
        acks = {}
        for item in sorted(self.ack_due):
            due, entry = item
            port = self.live[entry].src
            if due <= self.cycle and port not in acks:
                acks[port] = entry
                self.ack_due.remove(item)
        dut.srsp_trk_ack_valid_i.value = sum(1 << port for port in acks)
        dut.srsp_trk_ack_entry_i.value = sum(entry << (6 * port) for port, entry in acks.items())
        self.acks = acks

        # grants and WriteBackGo leaving, up to one a lane
        self.sent = [item for item in sorted(self.sent_due) if item[0] <= self.cycle][:SENT_LANES]
        lanes = self.writeback_random.sample(range(SENT_LANES), len(self.sent))
        for item in self.sent:
            self.sent_due.remove(item)
        dut.egr_trk_sent_valid_i.value = sum(1 << lane for lane in lanes)
        dut.egr_trk_sent_entry_i.value = sum(item[1] << (6 * lane) for item, lane in zip(self.sent, lanes))

        # writeback data taken by the bank, one a cycle, and written into the slot a few cycles later
        self.wb_taken = next((item for item in sorted(self.wb_due) if item[0] <= self.cycle), None)
        if self.wb_taken:
            self.wb_due.remove(self.wb_taken)
            self.data_due.append((self.cycle + self.writeback_random.randint(2, 8), self.wb_taken[1]))
        dut.srsp_trk_wb_valid_i.value = int(self.wb_taken is not None)
        dut.srsp_trk_wb_entry_i.value = self.wb_taken[1] if self.wb_taken else 0

        # snoop completions and unlocks, one a cycle, an unlock moved to its entry's release first
        self.done = None
        for item in sorted(self.done_due, key=lambda item: (item not in self.unlocks_at_release, item)):
            due, entry, back_invalidate = item
            if due <= self.cycle:
                self.done = item
                self.done_due.remove(item)
                break
        dut.snp_trk_done_valid_i.value = int(self.done is not None)
        dut.snp_trk_done_entry_i.value = self.done[1] if self.done else 0
        dut.snp_trk_done_back_invalidate_i.value = int(self.done[2]) if self.done else 0
        results = [{} for _ in range(self.trackers)]
        targets = [0] * self.trackers
        for entry, transaction in self.live.items():
            if transaction.snoop:
                results[entry] = transaction.snoop
                targets[entry] = transaction.snoop["targets"]
        dut.snp_trk_result_i.value = pack_layout_array(SNOOP_RESULT, results)
        dut.snp_trk_targets_i.value = sum(target << (8 * entry) for entry, target in enumerate(targets))

        # slot events: memory fills on lane 0, snoop data on lane 1
        events = [{} for _ in range(LANES)]
        self.fill = next((item for item in sorted(self.fill_due) if item[0] <= self.cycle), None)
        if self.fill:
            self.fill_due.remove(self.fill)
            events[0] = {"src": SLOT_MEM_FILL, "entry": self.fill[1], "error": self.fill[2]}
        self.data = next((item for item in sorted(self.data_due) if item[0] <= self.cycle), None)
        if self.data:
            self.data_due.remove(self.data)
            events[1] = {"src": SLOT_SRSP_DATA, "entry": self.data[1]}
        dut.data_trk_event_valid_i.value = int(self.fill is not None) | int(self.data is not None) << 1
        dut.data_trk_event_i.value = pack_layout_array(SLOT_EVENT, events)
        dut.mem_bank_rd_ready_i.value = int(self.random.random() < 0.6)

    def leading(self, pipe):
        """After a reset, a pipe allocates at the first offers, which come in the second cycle."""
        return self.after_reset and self.cycle == 1 and pipe == self.first_pipe

    def check_view(self):
        dut = self.dut
        release = bits(value(dut.trk_release_o), self.trackers)
        vlock = bits(value(dut.trk_vlock_o), self.trackers)
        for entry in range(self.trackers):
            transaction = self.live.get(entry)
            releasing = transaction is not None and transaction.released == self.cycle
            assert release[entry] == releasing, f"cycle {self.cycle}: entry {entry} release {release[entry]}"
            if transaction is not None and transaction.allocated < self.cycle:
                assert vlock[entry] == (not transaction.unlocked), (
                    f"cycle {self.cycle}: entry {entry} victim lock {vlock[entry]}")
        self.check_srsp_wait()

    def check_srsp_wait(self):
        """The requester's acknowledgment is awaited until one arrives, and its writeback data likewise."""
        ack_wait = fields_of(value(self.dut.trk_srsp_ack_wait_o), PORTS, self.trackers)
        wb_wait = fields_of(value(self.dut.trk_srsp_wb_wait_o), PORTS, self.trackers)
        for entry in range(self.trackers):
            transaction = self.live.get(entry)
            ack_expected = wb_expected = 0
            if transaction is not None and transaction.allocated < self.cycle:
                answered = transaction.sent is not None
                if transaction.phase == PHASE_ACK and answered and transaction.acked is None:
                    ack_expected = 1 << transaction.src
                if transaction.phase == PHASE_WB_DATA and answered and transaction.wb_taken is None:
                    wb_expected = 1 << transaction.src
            assert (ack_wait[entry], wb_wait[entry]) == (ack_expected, wb_expected), (
                f"cycle {self.cycle}: entry {entry} awaits acknowledgment from {ack_wait[entry]:#04x} and data "
                f"from {wb_wait[entry]:#04x}, model {ack_expected:#04x} and {wb_expected:#04x}")
            if ack_expected:
                self.counts["ack_waits"] += 1

    # what the tracker did this cycle

    def observe(self):
        dut = self.dut
        self.cycle_commands()
        for entry in self.acks.values():
            transaction = self.live[entry]
            transaction.acked = self.cycle
            transaction.released = self.cycle + 1
            self.counts["acks"] += 1
            pending = [item for item in self.done_due if item[1] == entry and item[2]]
            if pending and self.random.random() < 0.7:
                self.done_due.remove(pending[0])
                self.done_due.append((transaction.released, entry, True))
                self.unlocks_at_release.add((transaction.released, entry, True))
        release_next = bits(value(dut.trk_release_next_o), self.trackers)
        assert release_next == [int(entry in self.acks.values()) for entry in range(self.trackers)], (
            f"cycle {self.cycle}: release ahead {release_next} for acknowledgments to {sorted(self.acks.values())}")

        if self.done is not None:
            _, entry, back_invalidate = self.done
            transaction = self.live[entry]
            if back_invalidate:
                transaction.unlocked = True
                transaction.unlocked_at = self.cycle
                if transaction.acked is None:
                    self.counts["unlock_before_ack"] += 1
                else:
                    with_release = self.cycle == transaction.released
                    self.counts["unlock_with_release" if with_release else "unlock_after_ack"] += 1
            else:
                transaction.snoop["done"] = self.cycle
                self.resume_ready(transaction)
        for _, entry in self.sent:
            transaction = self.live[entry]
            transaction.sent = self.cycle
            due = (self.cycle + transaction.answer_delay, entry)
            (self.wb_due if transaction.opcode == OP_WRITE_BACK else self.ack_due).append(due)
        if self.wb_taken is not None:
            self.live[self.wb_taken[1]].wb_taken = self.cycle
            self.counts["writeback_data"] += 1
        if self.data is not None:
            transaction = self.live[self.data[1]]
            if transaction.opcode == OP_WRITE_BACK:
                transaction.reenter_kind = KIND_WB_INSTALL
                transaction.reenter_from = self.cycle + 1
            else:
                transaction.snoop["data_in"] = self.cycle
                self.resume_ready(transaction)
        if self.fill is not None:
            transaction = self.live[self.fill[1]]
            transaction.fill_error = self.fill[2]
            transaction.reenter_kind = KIND_FILL
            transaction.reenter_from = self.cycle + 1
            self.counts["fills"] += 1
            self.counts["fill_errors"] += self.fill[2]
        self.releases_and_frees()

        if value(dut.bank_mem_rd_valid_o) and value(dut.mem_bank_rd_ready_i):
            self.read_taken(READ_REQUEST.unpack(value(dut.bank_mem_rd_o)))

        offers = bits(value(dut.trk_pipe_valid_o), PIPES)
        ops = unpack_layout_array(PIPE_OP, value(dut.trk_pipe_op_o), PIPES)
        for pipe in range(PIPES):
            if offers[pipe]:
                self.check_reentry(pipe, ops[pipe])
        self.check_stalls(offers)

    def cycle_commands(self):
        for pipe, transaction in enumerate(self.new):
            if transaction is None:
                continue
            self.live[transaction.entry] = transaction
            self.allocated_at[transaction.entry] = self.cycle
            self.chains.setdefault(transaction.line, []).append(transaction.entry)
            self.counts["alloc"] += 1
        if all(self.new):
            self.counts["both_pipes"] += 1

    def releases_and_frees(self):
        for entry, transaction in list(self.live.items()):
            if transaction.released == self.cycle:
                chain = self.chains[transaction.line]
                assert chain[0] == entry
                chain.pop(0)
                if chain:
                    successor = self.live[chain[0]]
                    successor.way_valid = int(transaction.way_valid and not transaction.fill_error)
                    successor.way = transaction.way
                    successor.reenter_kind = KIND_WAKE
                    successor.reenter_from = self.cycle + 1
                    self.counts["wakes"] += 1
                    self.counts["takeovers" if successor.way_valid else "wakes_after_error"] += 1
                else:
                    del self.chains[transaction.line]
            # An unlock in the release cycle finds the entry still in Ack, and the entry is freed
            # in the next cycle, its first in Unlock.
            if transaction.unlocked_at == transaction.released == self.cycle:
                continue
            if transaction.drained == self.cycle or (
                    transaction.released is not None and transaction.released <= self.cycle and transaction.unlocked):
                del self.live[entry]
                self.freed_at[entry] = self.cycle
                self.counts["frees"] += 1
                if transaction in self.first_transactions:
                    self.first_transactions.remove(transaction)
                    if not self.first_transactions:
                        self.handled_first()

    def resume_ready(self, transaction):
        snoop = transaction.snoop
        if snoop["done"] is not None and (not snoop["data"] or snoop["data_in"] is not None):
            transaction.reenter_kind = KIND_RESUME
            transaction.reenter_from = self.cycle + 1
            if snoop["data"] and snoop["data_in"] > snoop["done"]:
                self.counts["resume_data_late"] += 1

    def read_taken(self, request):
        transaction = self.live.get(request.entry)
        assert transaction is not None and transaction.read_wanted is not None and not transaction.read_taken, (
            f"cycle {self.cycle}: memory read for entry {request.entry} that wants none")
        assert request.line == transaction.line, (
            f"cycle {self.cycle}: read of entry {request.entry} for line {request.line:#x}, "
            f"model {transaction.line:#x}")
        assert self.cycle >= transaction.read_wanted + 2, f"cycle {self.cycle}: read offered too early"
        transaction.read_taken = True
        self.counts["reads"] += 1
        self.fill_due.append((self.cycle + self.random.randint(2, 30), request.entry,
                              int(self.random.random() < 0.15)))

    def check_reentry(self, pipe, op):
        transaction = self.live.get(op.entry)
        assert transaction is not None and transaction.reenter_kind is not None, (
            f"cycle {self.cycle}: pipe {pipe} offered entry {op.entry}, which has no re-entry")
        assert self.cycle >= transaction.reenter_from, f"cycle {self.cycle}: entry {op.entry} re-entered early"
        assert (transaction.line >> 2) & 1 == pipe, f"cycle {self.cycle}: entry {op.entry} offered to pipe {pipe}"
        expected = {"kind": transaction.reenter_kind, "line": transaction.line, "src": transaction.src,
                    "txn": transaction.txn, "opcode": transaction.opcode, "way_valid": transaction.way_valid}
        seen = {"kind": op.kind, "line": op.req.line, "src": op.req.src, "txn": op.req.txn,
                "opcode": op.req.opcode, "way_valid": op.way_valid}
        if transaction.way_valid:
            expected["way"], seen["way"] = transaction.way, op.way
        if transaction.reenter_kind == KIND_FILL:
            expected["fill_error"], seen["fill_error"] = transaction.fill_error, op.fill_error
        if transaction.reenter_kind == KIND_RESUME:
            snoop = transaction.snoop
            expected.update(data=snoop["data"], dirty=snoop["dirty"], keep=snoop["keep"], targets=snoop["targets"])
            seen.update(data=op.snoop_data, dirty=op.snoop_dirty, keep=op.snoop_keep, targets=op.snoop_targets)
        assert seen == expected, f"cycle {self.cycle}: entry {op.entry} re-entry {seen}, model {expected}"
        if self.takes[pipe]:
            if transaction.reenter_kind == KIND_RESUME:
                self.counts["resumes"] += 1
            self.in_pipe[pipe].append((self.cycle + PIPE_STAGES, transaction, transaction.reenter_kind))
            transaction.reenter_kind = None

    def check_stalls(self, offers):
        for entry, transaction in self.live.items():
            if transaction.reenter_kind is not None and self.cycle > transaction.reenter_from:
                assert self.cycle - transaction.reenter_from < STALL_LIMIT, (
                    f"cycle {self.cycle}: entry {entry} waits to re-enter since {transaction.reenter_from}")
                assert offers[(transaction.line >> 2) & 1], (
                    f"cycle {self.cycle}: entry {entry} waits to re-enter and its pipe is offered nothing")
            if transaction.read_wanted is not None and not transaction.read_taken:
                assert self.cycle - transaction.read_wanted < STALL_LIMIT, (
                    f"cycle {self.cycle}: entry {entry} waits for its memory read")

    def idle(self):
        return not self.live and not any(self.in_pipe)

    def hazards(self):
        dut = self.dut
        found = set()
        if value(dut.bank_mem_rd_valid_o) and not value(dut.mem_bank_rd_ready_i):
            found.add("read_waiting")
        offers = bits(value(dut.trk_pipe_valid_o), PIPES)
        if any(offers[pipe] and not self.takes[pipe] for pipe in range(PIPES)):
            found.add("reentry_waiting")
        if any(len(chain) > 1 and self.live[chain[1]].allocated < self.cycle for chain in self.chains.values()):
            found.add("chain_waiting")
        return found

    def open_work(self):
        return len(self.live)

    def busy(self):
        return f"entries {sorted(self.live)} still busy"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def random_transactions(dut):
    trackers = parameter("Trackers", 48)
    check_width(dut.trk_release_o, trackers, "Trackers")
    await start(dut, IDLE)
    bench = TrackerBench(dut, trackers, cocotb.RANDOM_SEED)
    await bench.run(cycles=800, limit=4000)

    bench.check_counts("tracker", {
        "alloc": 100, "both_pipes": 5, "single_turns": 5, "chained": 20, "wakes": 20, "takeovers": 10,
        "wakes_after_error": 1, "fills": 40, "fill_errors": 3, "reads": 40, "resumes": 20, "resume_data_late": 3,
        "reposts": 10, "unlock_after_ack": 1, "unlock_before_ack": 3, "unlock_with_release": 1, "writebacks": 10,
        "writeback_data": 10, "installs": 10, "ack_waits": 100})


@cocotb.test(timeout_time=100, timeout_unit="us")
async def reset_in_traffic_transactions(dut):
    trackers = parameter("Trackers", 48)
    check_width(dut.trk_release_o, trackers, "Trackers")
    reset_state = {
        "trk_alloc_valid_o": 0, "trk_free_count_o": 0, "trk_pipe_valid_o": 0, "trk_tail_o": 0, "trk_vlock_o": 0,
        "trk_hold_o": 0, "trk_release_o": 0, "trk_release_next_o": 0, "trk_prefetch_o": 0,
        "bank_mem_rd_valid_o": 0, "bank_io_ready_valid_o": 0, "trk_data_io_wr_valid_o": 0,
        "trk_pipe_bypass_tail_valid_o": 0, "trk_free_event_o": 0, "trk_srsp_ack_wait_o": 0,
        "trk_srsp_wb_wait_o": 0, "trk_maint_busy_o": 0}
    await start(dut, IDLE)
    bench = await reset_in_traffic(
        dut, IDLE, reset_state, lambda seed: TrackerBench(dut, trackers, seed), cocotb.RANDOM_SEED,
        hazards=["read_waiting", "reentry_waiting", "chain_waiting"], resets=6, cycles=(20, 120), final=200,
        limit=2000)
    bench.check_counts("tracker", {"alloc": 60, "chained": 10, "wakes": 10, "fills": 20, "resumes": 5, "frees": 40})
