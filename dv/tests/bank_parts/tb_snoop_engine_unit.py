from dataclasses import dataclass

import cocotb

from part_bench import VICTIM_ID_BASE, CycleBench, check_width, fields_of, known_fields, pack_layout_array
from part_bench import bits, parameter, reset_in_traffic, start, value
from tb.bank_pkg import Layout

PIPES = 2
PORTS = 8
LINE_BITS = 42
ENTRY_BITS = 6
SEND_LIMIT = 80
SNP_INV, SNP_DOWN, SNP_FWD = 0, 1, 2

SNOOP_REQUEST = Layout("snp_req_t", [
    ("entry", ENTRY_BITS), ("back_invalidate", 1), ("victim_valid", 1), ("victim", 4), ("opcode", 2),
    ("targets", PORTS), ("line", LINE_BITS)])
SNOOP_MESSAGE = Layout("snp_msg_t", [("opcode", 2), ("line", LINE_BITS), ("id", 2 + ENTRY_BITS)])
RESPONSE = Layout("srsp_event_t", [("entry", ENTRY_BITS), ("data", 1), ("dirty", 1), ("keep_shared", 1)])
SNOOP_RESULT = Layout("snp_result_t", [("data", 1), ("dirty", 1), ("keep", PORTS)])

IDLE = {
    "pipe_snp_valid_i": 0, "pipe_snp_i": 0, "trk_snp_line_i": 0, "trk_snp_vline_i": 0,
    "egr_bank_snp_ready_i": 0, "srsp_snp_valid_i": 0, "srsp_snp_i": 0,
}


@dataclass
class Record:
    entry: int
    loaded: int
    opcode: int
    targets: int
    back_invalidate: bool
    victim: int | None
    line: int
    victim_line: int
    taken: int = 0
    first_offer: int | None = None
    last_take: int | None = None
    answered: int = 0
    data: int = 0
    dirty: int = 0
    keep: int = 0
    complete_since: int = 1 << 30

    @property
    def snoop_id(self):
        return VICTIM_ID_BASE + self.victim if self.victim is not None else self.entry

    def complete(self):
        return self.taken == self.targets and self.answered == self.targets


class SnoopBench(CycleBench):
    def __init__(self, dut, trackers, victims, bank, seed):
        super().__init__(dut, seed, [
            "loads", "both_pipes", "back_invalidations", "victim_ids", "messages", "partial_takes",
            "back_to_back", "early_answers", "data_answers", "completions", "releases", "victim_waits",
            "owed_before_all_took"])
        self.trackers = trackers
        self.victims = victims
        self.bank = bank
        self.records = {}
        self.lines = [self.random.getrandbits(LINE_BITS) for _ in range(trackers)]
        self.victim_lines = [self.random.getrandbits(LINE_BITS) for _ in range(trackers)]
        self.current = None
        self.last_message_end = None
        self.responses_due = []
        self.first_records = []

    def drive(self):
        dut = self.dut

        # P3 loads on free entries, each back-invalidation with a victim entry of its own
        requests = [{} for _ in range(PIPES)]
        self.loading = [None] * PIPES
        free = [entry for entry in range(self.trackers) if entry not in self.records]
        victims_in_use = {record.victim for record in self.records.values()}
        # a load in the first cycle after a reset
        first_pipe = self.random.randrange(PIPES) if self.after_reset and self.cycle == 0 else None
        for pipe in range(PIPES):
            if not (self.generating and free and (self.random.random() < 0.3 or pipe == first_pipe)):
                continue
            entry = free.pop(self.random.randrange(len(free)))
            back_invalidate = self.random.random() < 0.35
            victim = None
            if back_invalidate and self.random.random() < 0.8:
                spare = [index for index in range(self.victims) if index not in victims_in_use]
                if spare:
                    victim = self.random.choice(spare)
                    victims_in_use.add(victim)
            opcode = SNP_INV if back_invalidate else self.random.choice([SNP_INV, SNP_DOWN, SNP_FWD])
            targets = self.random.getrandbits(PORTS) or 1 << self.random.randrange(PORTS)
            self.lines[entry] = self.random.getrandbits(LINE_BITS)
            self.victim_lines[entry] = self.random.getrandbits(LINE_BITS)
            record = Record(entry, self.cycle, opcode, targets, back_invalidate, victim, self.lines[entry],
                            self.victim_lines[entry])
            self.loading[pipe] = record
            if self.after_reset and self.cycle == 0:
                self.first_records.append(record)
            requests[pipe] = {"entry": entry, "back_invalidate": int(back_invalidate),
                              "victim_valid": int(victim is not None), "victim": victim or 0,
                              "opcode": opcode, "targets": targets,
                              "line": record.victim_line if back_invalidate else record.line}
        dut.pipe_snp_valid_i.value = sum(1 << pipe for pipe in range(PIPES) if self.loading[pipe])
        dut.pipe_snp_i.value = pack_layout_array(SNOOP_REQUEST, requests)

        # the tracker holds the lines of a snooping entry, and the others change freely
        for entry in range(self.trackers):
            if entry not in self.records and all(record is None or record.entry != entry
                                                 for record in self.loading):
                self.lines[entry] = self.random.getrandbits(LINE_BITS)
                self.victim_lines[entry] = self.random.getrandbits(LINE_BITS)
        dut.trk_snp_line_i.value = sum(line << (LINE_BITS * entry) for entry, line in enumerate(self.lines))
        dut.trk_snp_vline_i.value = sum(line << (LINE_BITS * entry) for entry, line in enumerate(self.victim_lines))

        self.ready = self.random.getrandbits(PORTS) if self.random.random() < 0.8 else 0
        dut.egr_bank_snp_ready_i.value = self.ready

        # responses, one per port and cycle
        answers = [{} for _ in range(PORTS)]
        self.answering = {}
        for item in sorted(self.responses_due):
            due, port, entry = item
            if due <= self.cycle and port not in self.answering:
                self.responses_due.remove(item)
                record = self.records[entry]
                # a back-invalidation sent with the entry id reaches S holders, which answer without data
                data = int(self.random.random() < 0.3) and not (record.back_invalidate and record.victim is None)
                answer = {"entry": record.snoop_id, "data": int(data), "keep_shared": self.random.getrandbits(1)}
                answer["dirty"] = answer["data"] & self.random.getrandbits(1)
                answers[port] = answer
                self.answering[port] = (record, answer)
        dut.srsp_snp_valid_i.value = sum(1 << port for port in self.answering)
        dut.srsp_snp_i.value = pack_layout_array(RESPONSE, answers)

    def observe(self):
        dut = self.dut
        self.check_waits()
        sent = self.last_message_end is not None and self.last_message_end == self.cycle - 1
        assert value(dut.snp_sent_o) == sent, f"cycle {self.cycle}: sent event {value(dut.snp_sent_o)}, model {sent}"
        self.check_completion()
        self.check_message()

        for record in self.loading:
            if record is not None:
                self.records[record.entry] = record
                self.counts["loads"] += 1
                self.counts["back_invalidations"] += record.back_invalidate
                self.counts["victim_ids"] += record.victim is not None
        if all(self.loading):
            self.counts["both_pipes"] += 1

        for port, (record, answer) in self.answering.items():
            record.answered |= 1 << port
            record.data |= answer["data"]
            record.dirty |= answer["dirty"]
            record.keep |= answer["keep_shared"] << port
            self.counts["data_answers"] += answer["data"]
            if record.taken != record.targets:
                self.counts["early_answers"] += 1

        for entry, record in self.records.items():
            assert record.first_offer is not None or self.cycle - record.loaded < SEND_LIMIT, (
                f"cycle {self.cycle}: snoop of entry {entry} not sent since {record.loaded}")
            if record.complete():
                record.complete_since = min(record.complete_since, self.cycle)
                assert self.cycle - record.complete_since <= self.trackers + 2, (
                    f"cycle {self.cycle}: entry {entry} answered since {record.complete_since} and not completed")

    def check_waits(self):
        """Ports that took a snoop and owe its answer, by record, or by victim id for a back-invalidation
        with a victim entry, and the records that may be answered with data."""
        by_record = fields_of(value(self.dut.snp_srsp_wait_o), PORTS, self.trackers)
        by_victim = fields_of(value(self.dut.snp_srsp_victim_wait_o), PORTS, self.victims)
        takes_data = bits(value(self.dut.snp_srsp_takes_data_o), self.trackers)
        record_expected = [0] * self.trackers
        victim_expected = [0] * self.victims
        for entry, record in self.records.items():
            owed = record.taken & ~record.answered
            if record.victim is None:
                record_expected[entry] = owed
            else:
                victim_expected[record.victim] = owed
                self.counts["victim_waits"] += owed != 0
            if not record.complete():
                assert takes_data[entry] == (not record.back_invalidate), (
                    f"cycle {self.cycle}: entry {entry} takes data {takes_data[entry]}, back-invalidation "
                    f"{record.back_invalidate}")
            self.counts["owed_before_all_took"] += owed != 0 and record.taken != record.targets
        idle = [entry for entry in range(self.trackers) if entry not in self.records and takes_data[entry]]
        assert not idle, f"cycle {self.cycle}: idle records {idle} take data"
        assert by_record == record_expected, (
            f"cycle {self.cycle}: ports owing by record {by_record}, model {record_expected}")
        assert by_victim == victim_expected, (
            f"cycle {self.cycle}: ports owing by victim id {by_victim}, model {victim_expected}")

    def check_message(self):
        dut = self.dut
        offered = value(dut.bank_egr_snp_valid_o)
        if not offered:
            assert self.current is None or self.current.taken == self.current.targets, (
                f"cycle {self.cycle}: snoop of entry {self.current.entry} dropped")
            self.current = None
            return
        message = SNOOP_MESSAGE.unpack(value(dut.bank_egr_snp_o))
        assert message.id >> ENTRY_BITS == self.bank, f"cycle {self.cycle}: snoop id {message.id:#x} of another bank"
        snoop_id = message.id & ((1 << ENTRY_BITS) - 1)
        owners = [record for record in self.records.values() if record.snoop_id == snoop_id]
        assert len(owners) == 1, f"cycle {self.cycle}: snoop id {snoop_id} names no loaded record"
        record = owners[0]
        if record is not self.current:
            assert self.current is None or self.current.taken == self.current.targets, (
                f"cycle {self.cycle}: entry {record.entry} sent before entry {self.current.entry} was taken")
            assert record.first_offer is None, f"cycle {self.cycle}: snoop of entry {record.entry} sent twice"
            assert self.cycle >= record.loaded + 2, f"cycle {self.cycle}: snoop of entry {record.entry} sent early"
            record.first_offer = self.cycle
            self.current = record
            self.counts["messages"] += 1
            if self.last_message_end == self.cycle - 1:
                self.counts["back_to_back"] += 1
        expected_line = record.victim_line if record.back_invalidate else record.line
        assert (message.opcode, message.line) == (record.opcode, expected_line), (
            f"cycle {self.cycle}: snoop of entry {record.entry} is {message.opcode} {message.line:#x}, "
            f"model {record.opcode} {expected_line:#x}")
        assert offered == record.targets & ~record.taken, (
            f"cycle {self.cycle}: entry {record.entry} offered to {offered:#04x}, "
            f"targets {record.targets:#04x}, taken {record.taken:#04x}")

        took = offered & self.ready
        if took and took != offered:
            self.counts["partial_takes"] += 1
        record.taken |= took
        for port in range(PORTS):
            if took >> port & 1:
                self.responses_due.append((self.cycle + self.random.randint(1, 12), port, record.entry))
        if record.taken == record.targets:
            record.last_take = self.cycle
            self.last_message_end = self.cycle

    def check_completion(self):
        dut = self.dut
        release_valid = value(dut.trk_data_vb_release_valid_o)
        if not value(dut.snp_trk_done_valid_o):
            assert not release_valid, f"cycle {self.cycle}: victim release without a completion"
            return
        entry = value(dut.snp_trk_done_entry_o)
        record = self.records.get(entry)
        assert record is not None, f"cycle {self.cycle}: completion of entry {entry}, which has no snoop"
        assert record.complete(), (
            f"cycle {self.cycle}: entry {entry} completed with takes {record.taken:#04x}, "
            f"answers {record.answered:#04x}, targets {record.targets:#04x}")
        assert value(dut.snp_trk_done_back_invalidate_o) == record.back_invalidate, (
            f"cycle {self.cycle}: entry {entry} completion back-invalidation flag")
        result = SNOOP_RESULT.unpack(fields_of(value(dut.snp_trk_result_o), SNOOP_RESULT.width, self.trackers)[entry])
        targets = known_fields(dut.snp_trk_targets_o, PORTS, self.trackers)
        assert (result.data, result.dirty, result.keep, targets[entry]) == (
            record.data, record.dirty, record.keep, record.targets), (
            f"cycle {self.cycle}: entry {entry} result {result} targets {targets[entry]}, model data "
            f"{record.data} dirty {record.dirty} keep {record.keep:#04x} targets {record.targets:#04x}")
        if record.victim is not None:
            assert release_valid and value(dut.trk_data_vb_release_o) == record.victim, (
                f"cycle {self.cycle}: victim entry {record.victim} of entry {entry} not released")
            self.counts["releases"] += 1
        else:
            assert not release_valid, f"cycle {self.cycle}: victim release for entry {entry}"
        del self.records[entry]
        self.counts["completions"] += 1
        if record in self.first_records:
            self.first_records.remove(record)
            if not self.first_records:
                self.handled_first()

    def idle(self):
        return not self.records

    def hazards(self):
        found = set()
        if self.current is not None and 0 < self.current.taken != self.current.targets:
            found.add("message_partly_taken")
        if any(record.taken & ~record.answered for record in self.records.values()):
            found.add("answers_owed")
        return found

    def open_work(self):
        # a record whose message is out and answered may already be free
        return sum(not record.complete() for record in self.records.values())

    def busy(self):
        return f"entries {sorted(self.records)} not completed"


def build_parameters(dut):
    trackers = parameter("Trackers", 48)
    check_width(dut.snp_trk_targets_o, trackers * PORTS, "Trackers")
    return trackers, parameter("Victims", 16), parameter("BankId", 0)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def random_snoops(dut):
    trackers, victims, bank = build_parameters(dut)
    await start(dut, IDLE)
    bench = SnoopBench(dut, trackers, victims, bank, cocotb.RANDOM_SEED)
    await bench.run(cycles=800, limit=4000)
    bench.check_counts("snoop engine", {
        "loads": 150, "both_pipes": 5, "back_invalidations": 40, "victim_ids": 20, "messages": 150,
        "partial_takes": 50, "back_to_back": 20, "early_answers": 30, "data_answers": 30, "releases": 20,
        "victim_waits": 100, "owed_before_all_took": 20})


@cocotb.test(timeout_time=100, timeout_unit="us")
async def reset_in_traffic_snoops(dut):
    trackers, victims, bank = build_parameters(dut)
    reset_state = {
        "bank_egr_snp_valid_o": 0, "snp_trk_done_valid_o": 0, "snp_trk_done_back_invalidate_o": 0,
        "snp_trk_result_o": 0, "trk_data_vb_release_valid_o": 0, "snp_sent_o": 0, "snp_srsp_wait_o": 0,
        "snp_srsp_takes_data_o": 0, "snp_srsp_victim_wait_o": 0}
    await start(dut, IDLE)
    bench = await reset_in_traffic(
        dut, IDLE, reset_state, lambda seed: SnoopBench(dut, trackers, victims, bank, seed), cocotb.RANDOM_SEED,
        hazards=["message_partly_taken", "answers_owed"], resets=6, cycles=(20, 100), final=150, limit=2000)
    bench.check_counts("snoop engine", {"loads": 60, "messages": 60, "partial_takes": 10, "releases": 5})
