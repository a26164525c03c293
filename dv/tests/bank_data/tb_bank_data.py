import random
from collections import Counter, deque
from functools import partial

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from tb.netlist import parameter, valid_elements

from bank_data_model import (
    COLUMNS,
    VICTIM_ID_BASE,
    Beat,
    DataPathModel,
    Victim,
)

CMD = [
    ("opcode", 3), ("set", 9), ("way", 4), ("entry", 6), ("line", 42), ("grant_valid", 1),
    ("dst", 3), ("to_io", 1), ("grant_opcode", 2), ("txn", 5), ("id", 8), ("status", 2),
    ("amo_op", 4), ("amo_size64", 1), ("amo_offset", 6), ("amo_operand", 64), ("amo_compare", 64),
]
SRSP = [
    ("opcode", 2), ("id", 8), ("beat", 1), ("dirty", 1), ("keep_shared", 1), ("poison", 4),
    ("data", 256),
]
MEM_RDAT = [("entry", 6), ("beat", 1), ("error", 1), ("poison", 4), ("data", 256)]
EVENT = [("src", 2), ("entry", 6), ("error", 1), ("poisoned", 1)]
ALLOC = [("victim", 4), ("line", 42), ("l2_dirty", 1), ("read_array", 1), ("back_invalidate", 1),
         ("drain_only", 1)]
REFILL = [("victim", 4), ("entry", 6)]
WR_REQ = [("line", 42), ("tag", 6)]
WR_DAT = [("beat", 1), ("poison", 4), ("data", 256)]
WR_DONE = [("tag", 6), ("error", 1)]
DAT = [
    ("dst", 3), ("to_io", 1), ("opcode", 2), ("txn", 5), ("id", 8), ("beat", 1), ("status", 2),
    ("poison", 4), ("data", 256),
]
INJECT = [("enable", 1), ("double_bit", 1), ("word", 3)]
ERR = [("kind", 3), ("line", 42), ("word", 3), ("syndrome", 8)]

DA_READ_GRANT, DA_READ_VICTIM, DA_READ_SLOT, DA_WRITE_SLOT, DA_SLOT_GRANT = range(5)
SLOT_MEM_FILL, SLOT_SRSP_DATA, SLOT_ARRAY_READ, SLOT_VICTIM_COPY = range(4)
SRSP_SNP_DATA = 1
STATUS_OK, STATUS_BUS_ERROR = 0, 1
ERR_ECC_CORRECTED, ERR_ECC_UNCORRECTED, ERR_MEM_WRITE = 0, 1, 3
PIPES = 2
SUBBANKS = 8
QUEUE_DEPTH = 4
BANK = 0


def width(fields):
    return sum(bits for _, bits in fields)


def pack(fields, values):
    value = 0
    for name, bits in fields:
        value = (value << bits) | (values.get(name, 0) & ((1 << bits) - 1))
    return value


def unpack(fields, value):
    out = {}
    position = width(fields)
    for name, bits in fields:
        position -= bits
        out[name] = (value >> position) & ((1 << bits) - 1)
    return out


def pack_array(fields, elements):
    value = 0
    for index, element in enumerate(elements):
        value |= pack(fields, element) << (index * width(fields))
    return value


def unpack_valid(signal, fields, count, valid):
    return [unpack(fields, element) for element in valid_elements(signal, width(fields), count, valid)]


def bit(value, index):
    return (value >> index) & 1


def random_beat(poison_rate=0.0):
    poison = sum(1 << word for word in range(4) if random.random() < poison_rate)
    return Beat(random.getrandbits(256), poison)


class Bench:
    """Runs the data path one cycle at a time.

    Outputs are sampled at the falling edge, the flows (generators that yield once a cycle)
    advance, and the inputs for the next rising edge are driven. Expected values come from
    DataPathModel, updated when a command or a beat is sent.
    """

    def __init__(self, dut, lane_ready=0.8, mem_ready=0.7, mem_error_rate=0.05):
        self.dut = dut
        self.sets = parameter("Sets", dut=dut)
        self.ways = parameter("Ways", dut=dut)
        self.trackers = parameter("Trackers", dut=dut)
        self.victims = parameter("Victims", dut=dut)
        self.lane_ready_rate = lane_ready
        self.mem_ready_rate = mem_ready
        self.mem_error_rate = mem_error_rate
        self.force_memory = False
        self.cycle = 0
        self.flows = []
        self.reset_state()

    def reset_state(self):
        self.model = DataPathModel()
        self.credits = [QUEUE_DEPTH] * SUBBANKS
        self.started = [deque() for _ in range(SUBBANKS)]
        self.cmd_queue = [deque() for _ in range(PIPES)]
        self.alloc_requests = [deque() for _ in range(PIPES)]
        self.clear_requests = deque()
        self.release_requests = deque()
        self.refill_requests = [None] * PIPES
        self.srsp_queue = deque()
        self.mem_queue = deque()
        self.done_schedule = []
        self.lanes = {}
        self.events = {}
        self.expected_events = {}
        self.creation = []
        self.written_lines = [[] for _ in range(PIPES)]
        self.free_entries = list(range(self.trackers))
        random.shuffle(self.free_entries)
        self.live_lines = set()
        self.victim_records = {}
        self.write_beats = deque()
        self.write_records = deque()
        self.expected_errors = deque()
        self.tag_lines = {}
        self.counts = Counter()
        self.err_reports = []
        self.corrected = [0, 0]
        self.uncorrected = [0, 0]
        self.freed = 0
        self.allocated = 0
        self.lane_beats = 0
        self.grant_tag = 0
        self.inject_level = 0
        self.latencies = []
        self.flows = []
        self.free_valid = 0
        self.free_index = 0
        self.vb_valid = 0
        self.vb_matchable = 0

    # clock and reset
    def idle_inputs(self):
        dut = self.dut
        dut.pipe_data_cmd_valid_i.value = 0
        dut.pipe_data_cmd_i.value = 0
        dut.trk_data_slot_clear_valid_i.value = 0
        dut.trk_data_slot_clear_entry_i.value = 0
        dut.srsp_data_valid_i.value = 0
        dut.srsp_data_i.value = 0
        dut.mem_bank_rdat_valid_i.value = 0
        dut.mem_bank_rdat_i.value = 0
        dut.pipe_data_vb_alloc_valid_i.value = 0
        dut.pipe_data_vb_alloc_i.value = 0
        dut.pipe_data_vb_refill_valid_i.value = 0
        dut.pipe_data_vb_refill_i.value = 0
        dut.trk_data_vb_release_valid_i.value = 0
        dut.trk_data_vb_release_i.value = 0
        dut.mem_bank_wr_ready_i.value = 0
        dut.mem_bank_wdat_ready_i.value = 0
        dut.mem_bank_wr_done_valid_i.value = 0
        dut.mem_bank_wr_done_i.value = 0
        dut.egr_bank_dat_ready_i.value = 0
        dut.ctrl_bank_inject_i.value = 0
        # maintenance drain idle
        dut.maint_data_drain_i.value = 0

        # no I/O write traffic
        dut.io_bank_commit_valid_i.value = 0
        dut.io_bank_commit_i.value = 0
        dut.pipe_data_unmatch_valid_i.value = 0
        dut.pipe_data_unmatch_i.value = 0
        dut.trk_data_io_wr_valid_i.value = 0
        dut.trk_data_io_wr_i.value = 0

    async def start(self):
        self.idle_inputs()
        self.dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start())
        await ClockCycles(self.dut.clk_i, 3)
        self.dut.rst_ni.value = 1
        await FallingEdge(self.dut.clk_i)

    async def reset(self, first_cycle_flows=()):
        """Reset in mid-traffic. The flows given start in the first cycle after reset."""
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        self.idle_inputs()
        await ClockCycles(self.dut.clk_i, 3)
        await FallingEdge(self.dut.clk_i)
        self.reset_state()
        self.dut.rst_ni.value = 1
        self.flows.extend(first_cycle_flows)
        self.force_memory = True
        for flow in list(self.flows):
            next(flow)
        self.drive_inputs()
        self.force_memory = False

    # requests from flows
    def next_tag(self):
        self.grant_tag = (self.grant_tag + 1) & 0xFFFF
        return {"dst": self.grant_tag & 7, "txn": (self.grant_tag >> 3) & 31,
                "id": (self.grant_tag >> 8) & 255, "grant_opcode": random.randrange(3),
                "to_io": random.randrange(2)}

    def send(self, pipe, fields, apply=None, started=None):
        self.cmd_queue[pipe].append((fields, apply, started))

    def expect_grant(self, pipe, header, status, beats, source=""):
        key = (header["dst"], header["txn"], header["id"])
        assert key not in self.lanes, f"grant tag reused {key}"
        expected = deque()
        for index, beat in enumerate(beats):
            expected.append({"dst": header["dst"], "to_io": header["to_io"],
                             "opcode": header["grant_opcode"], "txn": header["txn"],
                             "id": header["id"], "beat": index, "status": status,
                             "poison": beat.poison, "data": beat.data, "pipe": pipe,
                             "issued": self.cycle, "source": source})
        self.lanes[key] = expected

    def expect_event(self, index, entry, src, error, poisoned):
        self.expected_events[(index, entry)] = {"src": src, "entry": entry, "error": int(error),
                                               "poisoned": int(poisoned)}

    def random_line(self, pipe):
        return random.randrange(pipe, self.sets, 2), random.randrange(self.ways)

    # one cycle: sample outputs, run flows, drive inputs
    def sample(self):
        dut = self.dut
        credits = int(dut.data_pipe_credit_o.value)
        for subbank in range(SUBBANKS):
            if bit(credits, subbank):
                self.credits[subbank] += 1
                assert self.credits[subbank] <= QUEUE_DEPTH
                _, started = self.started[subbank].popleft()
                if started:
                    started()

        event_valid = int(dut.data_trk_event_valid_o.value)
        events = unpack_valid(dut.data_trk_event_o, EVENT, 3, event_valid)
        for index in range(3):
            if bit(event_valid, index):
                event = events[index]
                key = (index, event["entry"])
                expected = self.expected_events.pop(key, None)
                assert expected is not None, f"unexpected slot event {index} {event}"
                assert event == expected, f"slot event {event}, expected {expected}"
                self.events[key] = event

        corrected = int(dut.data_ctrl_ecc_corrected_o.value)
        uncorrected = int(dut.data_ctrl_ecc_uncorrected_o.value)
        for pipe in range(PIPES):
            self.corrected[pipe] += bit(corrected, pipe)
            self.uncorrected[pipe] += bit(uncorrected, pipe)
        if int(dut.data_ctrl_err_valid_o.value):
            report = unpack(ERR, int(dut.data_ctrl_err_o.value))
            self.err_reports.append(report)
            if report["kind"] == ERR_MEM_WRITE:
                assert self.expected_errors, f"unexpected memory write error report {report}"
                assert report["line"] == self.expected_errors.popleft()
        self.freed += int(dut.data_pipe_vb_freed_o.value)

        self.free_valid = int(dut.data_pipe_vb_free_valid_o.value)
        free = unpack_valid(dut.data_pipe_vb_free_idx_o, [("index", 4)], PIPES, self.free_valid)
        self.free_index = sum(element["index"] << (4 * pipe) for pipe, element in enumerate(free))
        self.vb_valid = int(dut.data_pipe_vb_valid_o.value)
        self.vb_matchable = int(dut.data_pipe_vb_matchable_o.value)

    def drive_lanes(self):
        dut = self.dut
        valid = int(dut.bank_egr_dat_valid_o.value)
        beats = unpack_valid(dut.bank_egr_dat_o, DAT, PIPES, valid)
        ready = 0
        for pipe in range(PIPES):
            if random.random() < self.lane_ready_rate:
                ready |= 1 << pipe
            if bit(valid, pipe) and bit(ready, pipe):
                self.check_lane(pipe, beats[pipe])
        dut.egr_bank_dat_ready_i.value = ready

    def check_lane(self, pipe, beat):
        key = (beat["dst"], beat["txn"], beat["id"])
        expected = self.lanes.get(key)
        assert expected, f"unexpected beat on lane {pipe}: {key}"
        want = expected.popleft()
        if not expected:
            del self.lanes[key]
        if want["beat"] == 0:
            self.latencies.append(self.cycle - want["issued"])
        issued_pipe = want.pop("pipe")
        issued = want.pop("issued")
        source = want.pop("source")
        assert issued_pipe == pipe, f"grant {key} on lane {pipe}, expected {issued_pipe}"
        for name, value in want.items():
            assert beat[name] == value, (f"lane {pipe} grant {key} {name}: {beat[name]:#x} != "
                                         f"{value:#x}, {source} issued in cycle {issued}")
        self.lane_beats += 1

    def drive_memory_writes(self):
        dut = self.dut
        # responses first, so that a request taken in this cycle does not change the logged line
        dut.mem_bank_wr_done_valid_i.value = 0
        for entry in self.done_schedule:
            entry[0] -= 1
        due = [entry for entry in self.done_schedule if entry[0] <= 0]
        if due:
            self.done_schedule.remove(due[0])
            _, record, error = due[0]
            dut.mem_bank_wr_done_valid_i.value = 1
            dut.mem_bank_wr_done_i.value = pack(WR_DONE, {"tag": VICTIM_ID_BASE + record.index,
                                                          "error": int(error)})
            if error:
                self.counts["memory write error"] += 1
                self.expected_errors.append(self.tag_lines[record.index])
        aw_ready = int(random.random() < self.mem_ready_rate)
        w_ready = int(random.random() < self.mem_ready_rate)
        dut.mem_bank_wr_ready_i.value = aw_ready
        dut.mem_bank_wdat_ready_i.value = w_ready
        if int(dut.bank_mem_wr_valid_o.value) and aw_ready:
            request = unpack(WR_REQ, int(dut.bank_mem_wr_o.value))
            record = self.next_write_record()
            assert record is not None, f"unexpected memory write {request}"
            assert request["line"] == record.line, (f"write line {request['line']:#x}, "
                                                    f"expected {record.line:#x}")
            assert request["tag"] == VICTIM_ID_BASE + record.index
            self.write_records.append(record)
            self.tag_lines[record.index] = record.line
            self.write_beats.extend((record, beat) for beat in range(2))
        if int(dut.bank_mem_wdat_valid_o.value) and w_ready:
            data = unpack(WR_DAT, int(dut.bank_mem_wdat_o.value))
            assert self.write_beats, "write data ahead of its request"
            record, beat = self.write_beats.popleft()
            want = record.data()[beat]
            assert data["beat"] == beat
            assert data["data"] == want.data, f"victim {record.index} beat {beat} data"
            assert data["poison"] == want.poison, f"victim {record.index} beat {beat} poison"
            if beat == 1:
                self.write_records.popleft()
                error = random.random() < self.mem_error_rate
                self.done_schedule.append([random.randint(2, 20), record, error])

    def next_write_record(self):
        while self.creation:
            record = self.creation[0]
            if not record.released:
                return None
            self.creation.pop(0)
            if record.write_needed():
                return record
            self.counts["victim freed without write"] += 1
        return None

    def drive_inputs(self):
        dut = self.dut
        cmd_valid = 0
        cmds = [{}, {}]
        alloc_valid = 0
        allocs = [{}, {}]
        for pipe in range(PIPES):
            if self.alloc_requests[pipe] and bit(self.free_valid, pipe):
                record, set_index, way = self.alloc_requests[pipe][0]
                subbank = set_index % SUBBANKS
                if self.credits[subbank] > 0 and not self.cmd_queue[pipe]:
                    self.alloc_requests[pipe].popleft()
                    index = (self.free_index >> (4 * pipe)) & 0xF
                    record.index = index
                    if record.read_array:
                        record.array = self.model.read_line(set_index, way).beats
                    self.victim_records[index] = record
                    self.creation.append(record)
                    self.allocated += 1
                    alloc_valid |= 1 << pipe
                    allocs[pipe] = {"victim": index, "line": record.line,
                                    "l2_dirty": int(record.l2_dirty),
                                    "read_array": int(record.read_array),
                                    "back_invalidate": int(not record.released)}
                    if record.read_array:
                        cmd_valid |= 1 << pipe
                        cmds[pipe] = {"opcode": DA_READ_VICTIM, "set": set_index, "way": way,
                                      "entry": index}
                        self.credits[subbank] -= 1
                        self.started[subbank].append((cmds[pipe], None))
                    continue
            if self.cmd_queue[pipe]:
                fields, apply, started = self.cmd_queue[pipe][0]
                subbank = fields["set"] % SUBBANKS
                if self.credits[subbank] > 0:
                    self.cmd_queue[pipe].popleft()
                    self.credits[subbank] -= 1
                    self.started[subbank].append((fields, started))
                    if apply:
                        apply()
                    cmd_valid |= 1 << pipe
                    cmds[pipe] = fields
        dut.pipe_data_cmd_valid_i.value = cmd_valid
        dut.pipe_data_cmd_i.value = pack_array(CMD, cmds)
        dut.pipe_data_vb_alloc_valid_i.value = alloc_valid
        dut.pipe_data_vb_alloc_i.value = pack_array(ALLOC, allocs)

        # slot clears, refills and releases
        clear_valid = 0
        clear_entries = 0
        for pipe in range(PIPES):
            if self.clear_requests:
                entry = self.clear_requests.popleft()
                clear_valid |= 1 << pipe
                clear_entries |= entry << (6 * pipe)
        dut.trk_data_slot_clear_valid_i.value = clear_valid
        dut.trk_data_slot_clear_entry_i.value = clear_entries
        refill_valid = 0
        refills = [{}, {}]
        for pipe in range(PIPES):
            if self.refill_requests[pipe]:
                refill_valid |= 1 << pipe
                refills[pipe] = self.refill_requests[pipe]
                self.refill_requests[pipe] = None
        dut.pipe_data_vb_refill_valid_i.value = refill_valid
        dut.pipe_data_vb_refill_i.value = pack_array(REFILL, refills)
        dut.trk_data_vb_release_valid_i.value = 0
        if self.release_requests:
            record = self.release_requests.popleft()
            record.released = True
            dut.trk_data_vb_release_valid_i.value = 1
            dut.trk_data_vb_release_i.value = record.index

        # snoop response data
        dut.srsp_data_valid_i.value = 0
        if self.srsp_queue:
            flit, accepted = self.srsp_queue[0]
            dut.srsp_data_valid_i.value = 1
            dut.srsp_data_i.value = pack(SRSP, flit)
            if int(dut.data_srsp_ready_o.value):
                self.srsp_queue.popleft()
                accepted()

        # memory read data, never refused
        dut.mem_bank_rdat_valid_i.value = 0
        if self.mem_queue and (self.force_memory or random.random() < 0.7):
            beat, written = self.mem_queue.popleft()
            dut.mem_bank_rdat_valid_i.value = 1
            dut.mem_bank_rdat_i.value = pack(MEM_RDAT, beat)
            written()

        dut.ctrl_bank_inject_i.value = self.inject_level

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.sample()
        self.drive_lanes()
        self.drive_memory_writes()
        for flow in list(self.flows):
            try:
                next(flow)
            except StopIteration:
                self.flows.remove(flow)
        self.drive_inputs()

    async def run_until_idle(self, limit=20000):
        for _ in range(limit):
            await self.step()
            if self.idle():
                return
        raise AssertionError(f"not idle after {limit} cycles: {len(self.flows)} flows, "
                             f"{len(self.lanes)} grants, {len(self.expected_events)} events")

    def idle(self):
        return (not self.flows and not self.lanes and not self.expected_events
                and not any(self.cmd_queue) and not self.srsp_queue and not self.mem_queue
                and not self.write_records and not self.done_schedule
                and not any(self.started) and self.vb_valid == 0)

    # flow helpers, each yield waits one cycle
    def take_entry(self):
        while not self.free_entries:
            yield
        return self.free_entries.pop()

    def clear(self, entry):
        self.model.clear_slot(entry)
        self.clear_requests.append(entry)
        yield
        yield

    def wait_event(self, index, entry):
        while (index, entry) not in self.events:
            yield
        return self.events.pop((index, entry))

    def issue(self, pipe, fields, apply=None):
        done = []
        self.send(pipe, fields, apply, started=lambda: done.append(1))
        while not done:
            yield

    def send_memory(self, entry, beats, error):
        for index, beat in enumerate(beats):
            fields = {"entry": entry, "beat": index, "error": int(error[index]),
                      "poison": beat.poison, "data": beat.data}
            self.mem_queue.append((fields, partial(self.model.fill_slot, entry, index, beat)))

    def send_snoop_data(self, ident, beats, dirty, on_accept):
        for index, beat in enumerate(beats):
            flit = {"opcode": SRSP_SNP_DATA, "id": (BANK << 6) | ident, "beat": index,
                    "dirty": int(dirty), "keep_shared": 0, "poison": beat.poison,
                    "data": beat.data}
            self.srsp_queue.append((flit, lambda i=index, b=beat: on_accept(i, b)))

    def note_written(self, pipe, set_index, way):
        if (set_index, way) not in self.written_lines[pipe]:
            self.written_lines[pipe].append((set_index, way))

    def write_slot_command(self, pipe, entry, set_index, way, grant, status=STATUS_OK):
        header = self.next_tag()
        fields = {"opcode": DA_WRITE_SLOT, "set": set_index, "way": way, "entry": entry,
                  "line": random.getrandbits(42), "grant_valid": int(grant), "status": status,
                  **header}

        def apply():
            beats = self.model.slot_beats(entry)
            self.model.write_line(set_index, way, beats)
            self.note_written(pipe, set_index, way)
            if grant:
                self.expect_grant(pipe, header, status, beats,
                                  f"write slot {entry} to {set_index},{way}")

        return fields, apply

    def write_slot(self, pipe, entry, set_index, way, grant, status=STATUS_OK):
        fields, apply = self.write_slot_command(pipe, entry, set_index, way, grant, status)
        yield from self.issue(pipe, fields, apply)

    def slot_grant(self, pipe, entry, status=STATUS_OK):
        header = self.next_tag()
        set_index = pipe + 2 * random.randrange(self.sets // 2)
        fields = {"opcode": DA_SLOT_GRANT, "set": set_index, "way": 0, "entry": entry,
                  "grant_valid": 1, "status": status, **header}
        yield from self.issue(pipe, fields,
                              lambda: self.expect_grant(pipe, header, status,
                                                        self.model.slot_beats(entry),
                                                        f"slot grant {entry}"))

    def read_grant(self, pipe, set_index, way, result=None):
        header = self.next_tag()
        fields = {"opcode": DA_READ_GRANT, "set": set_index, "way": way,
                  "line": random.getrandbits(42), "grant_valid": 1, **header}

        def apply():
            read = self.model.read_line(set_index, way)
            if result is not None:
                result.append((read, fields))
            self.expect_grant(pipe, header, STATUS_OK, read.beats, f"read {set_index},{way}")

        self.send(pipe, fields, apply)

    # flows
    def fill_flow(self, pipe, poison_rate=0.05, error_rate=0.1):
        entry = yield from self.take_entry()
        yield from self.clear(entry)
        set_index, way = self.random_line(pipe)
        beats = [random_beat(poison_rate) for _ in range(2)]
        error = [random.random() < error_rate / 2 for _ in range(2)]
        poisoned = any(beat.poison for beat in beats)
        self.expect_event(0, entry, SLOT_MEM_FILL, any(error), poisoned)
        self.send_memory(entry, beats, error)
        yield from self.wait_event(0, entry)
        if any(error):
            self.counts["bus error grant"] += 1
            yield from self.slot_grant(pipe, entry, STATUS_BUS_ERROR)
        else:
            yield from self.write_slot(pipe, entry, set_index, way, random.random() < 0.7)
        self.free_entries.append(entry)

    def first_cycle_flow(self, pipe):
        """Memory data for an entry that reset left empty, sent without a clear."""
        entry = self.free_entries.pop()
        self.model.clear_slot(entry)
        beats = [random_beat() for _ in range(2)]
        self.expect_event(0, entry, SLOT_MEM_FILL, False, False)
        self.send_memory(entry, beats, [False, False])
        yield
        yield from self.wait_event(0, entry)
        set_index, way = self.random_line(pipe)
        yield from self.write_slot(pipe, entry, set_index, way, True)
        self.free_entries.append(entry)

    def hit_flow(self, pipe):
        if not self.written_lines[pipe]:
            return
        set_index, way = random.choice(self.written_lines[pipe])
        self.read_grant(pipe, set_index, way)
        yield

    def snoop_flow(self, pipe):
        entry = yield from self.take_entry()
        yield from self.clear(entry)
        beats = [random_beat(0.05) for _ in range(2)]
        self.expect_event(1, entry, SLOT_SRSP_DATA, False, any(beat.poison for beat in beats))
        self.send_snoop_data(entry, beats, True,
                             lambda index, beat: self.model.fill_slot(entry, index, beat))
        yield from self.wait_event(1, entry)
        if random.random() < 0.5:
            set_index, way = self.random_line(pipe)
            yield from self.write_slot(pipe, entry, set_index, way, True)
        else:
            yield from self.slot_grant(pipe, entry)
        self.free_entries.append(entry)

    def read_slot_flow(self, pipe):
        if not self.written_lines[pipe]:
            return
        entry = yield from self.take_entry()
        yield from self.clear(entry)
        if random.random() < 0.4:
            accepted = []
            beat_index = random.randrange(2)
            beat = random_beat(0.05)
            flit = {"opcode": SRSP_SNP_DATA, "id": entry, "beat": beat_index, "dirty": 1,
                    "poison": beat.poison, "data": beat.data}
            self.srsp_queue.append((flit, lambda: accepted.append(1)))
            while not accepted:
                yield
            self.model.fill_slot(entry, beat_index, beat)
            self.counts["partial slot merge"] += 1
            for _ in range(30):
                yield
        set_index, way = random.choice(self.written_lines[pipe])
        fields = {"opcode": DA_READ_SLOT, "set": set_index, "way": way, "entry": entry}

        def apply():
            read = self.model.read_line(set_index, way)
            for index, beat in enumerate(read.beats):
                self.model.fill_slot(entry, index, beat)
            self.expect_event(2, entry, SLOT_ARRAY_READ, False,
                              any(beat.poison for beat in read.beats))

        self.send(pipe, fields, apply)
        yield from self.wait_event(2, entry)
        yield from self.slot_grant(pipe, entry)
        self.free_entries.append(entry)

    def victim_flow(self, pipe, snoop_rate=0.6, refill_rate=0.4):
        if not self.written_lines[pipe]:
            return
        set_index, way = random.choice(self.written_lines[pipe])
        line = random.getrandbits(42)
        while line in self.live_lines:
            line = random.getrandbits(42)
        self.live_lines.add(line)
        l2_dirty = random.random() < 0.7
        back_invalidate = (not l2_dirty) or random.random() < 0.5
        record = Victim(index=None, line=line, l2_dirty=l2_dirty, read_array=l2_dirty,
                        released=not back_invalidate)
        self.alloc_requests[pipe].append((record, set_index, way))
        while record.index is None:
            yield
        if back_invalidate:
            for _ in range(random.randint(0, 20)):
                yield
            if random.random() < snoop_rate:
                accepted = []
                beats = [random_beat(0.05) for _ in range(2)]

                def on_accept(index, beat):
                    record.snoop[index] = beat
                    record.snoop_dirty = True
                    if record.array and index == 0:
                        self.counts["snoop data over array data"] += 1
                    accepted.append(index)

                self.send_snoop_data(VICTIM_ID_BASE + record.index, beats, True, on_accept)
                while len(accepted) < 2:
                    yield
            self.release_requests.append(record)
            while not record.released:
                yield
        if random.random() < refill_rate and (record.read_array or record.snoop_dirty):
            entry = yield from self.take_entry()
            yield from self.clear(entry)
            live = self.victim_records.get(record.index) is record
            if live and bit(self.vb_matchable, record.index) and self.refill_requests[pipe] is None:
                self.refill_requests[pipe] = {"victim": record.index, "entry": entry}
                record.refilled = True
                self.counts["victim refill"] += 1
                beats = record.data()
                for index, beat in enumerate(beats):
                    self.model.fill_slot(entry, index, beat)
                self.expect_event(2, entry, SLOT_VICTIM_COPY, False,
                                  any(beat.poison for beat in beats))
                yield from self.wait_event(2, entry)
                yield from self.slot_grant(pipe, entry)
            self.free_entries.append(entry)
        while bit(self.vb_valid, record.index) and self.victim_records.get(record.index) is record:
            yield
        self.live_lines.discard(line)


async def random_traffic(dut, cycles, flow_limit, seed_flows=()):
    bench = Bench(dut)
    await bench.start()
    for pipe in range(PIPES):
        for _ in range(3):
            bench.flows.append(bench.fill_flow(pipe, error_rate=0.0))
    kinds = [bench.fill_flow, bench.hit_flow, bench.hit_flow, bench.snoop_flow,
             bench.read_slot_flow, bench.victim_flow]
    for _ in range(cycles):
        if len(bench.flows) < flow_limit and random.random() < 0.3:
            bench.flows.append(random.choice(kinds)(random.randrange(PIPES)))
        await bench.step()
    await bench.run_until_idle()
    return bench


@cocotb.test()
async def random_mix(dut):
    """Fills, hits, snoop data, slot merges and victims at random, with back-pressure."""
    bench = await random_traffic(dut, 6000, 14)
    assert bench.freed == bench.allocated
    assert sum(bench.corrected) == 0 and sum(bench.uncorrected) == 0
    assert bench.lane_beats > 500
    dut._log.info(f"{bench.lane_beats} lane beats, {bench.allocated} victims, {dict(bench.counts)}")
    for case in ("partial slot merge", "snoop data over array data", "victim refill",
                 "bus error grant", "memory write error", "victim freed without write"):
        assert bench.counts[case] > 0, f"random traffic never reached: {case}"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then a command in the first cycle after reset."""
    bench = Bench(dut)
    await bench.start()
    kinds = [bench.fill_flow, bench.hit_flow, bench.snoop_flow, bench.victim_flow]
    for pipe in range(PIPES):
        bench.flows.append(bench.fill_flow(pipe, error_rate=0.0))
    for _ in range(600):
        if len(bench.flows) < 12 and random.random() < 0.4:
            bench.flows.append(random.choice(kinds)(random.randrange(PIPES)))
        await bench.step()
    await bench.reset([bench.first_cycle_flow(1)])
    for _ in range(1500):
        if len(bench.flows) < 12 and random.random() < 0.3:
            bench.flows.append(random.choice(kinds)(random.randrange(PIPES)))
        await bench.step()
    await bench.run_until_idle()
    assert bench.freed == bench.allocated
    assert bench.lane_beats > 50


def single_flow(bench, flow):
    bench.flows.append(flow)


async def fill_line(bench, pipe, set_index, way, beats=None):
    def flow():
        entry = yield from bench.take_entry()
        yield from bench.clear(entry)
        data = beats or [random_beat() for _ in range(2)]
        bench.expect_event(0, entry, SLOT_MEM_FILL, False, any(beat.poison for beat in data))
        bench.send_memory(entry, data, [False, False])
        yield from bench.wait_event(0, entry)
        yield from bench.write_slot(pipe, entry, set_index, way, False)
        bench.free_entries.append(entry)

    single_flow(bench, flow())
    await bench.run_until_idle()


async def settle(bench, cycles=4):
    """Wait for the data path to go idle and for its registered reports to arrive."""
    await bench.run_until_idle()
    for _ in range(cycles):
        await bench.step()


async def arm_injection(bench, word, double):
    # a write that started but has not reached the array yet would take the injection
    await settle(bench, 6)
    bench.inject_level = pack(INJECT, {"enable": 1, "double_bit": int(double), "word": word})
    bench.model.inject = {"word": word, "double": double}
    for _ in range(2):
        await bench.step()
    bench.inject_level = 0
    await bench.step()


@cocotb.test()
async def ecc_errors(dut):
    """Injected single and double errors: correction, write-back, poison, counts and reports."""
    bench = Bench(dut, lane_ready=1.0, mem_ready=1.0, mem_error_rate=0.0)
    await bench.start()
    pipe, set_index, way = 1, 3, 1

    # single-bit error, corrected and written back
    await arm_injection(bench, 5, False)
    await fill_line(bench, pipe, set_index, way)
    reads = []
    bench.read_grant(pipe, set_index, way, reads)
    await settle(bench)
    read, fields = reads[0]
    assert read.singles[1][1], "model did not see the injected error"
    assert bench.corrected == [0, 1] and bench.uncorrected == [0, 0]
    report = bench.err_reports[-1]
    assert report == {"kind": ERR_ECC_CORRECTED, "line": fields["line"], "word": 5,
                      "syndrome": COLUMNS[0]}
    bench.model.scrub(set_index, way)
    for _ in range(20):
        await bench.step()
    bench.read_grant(pipe, set_index, way)
    await settle(bench)
    assert bench.corrected == [0, 1], "the corrected line was not written back"

    # double-bit error, poisoned toward the l1
    await arm_injection(bench, 2, True)
    await fill_line(bench, pipe, set_index, way)
    reads = []
    bench.read_grant(pipe, set_index, way, reads)
    await settle(bench)
    read, fields = reads[0]
    assert read.beats[0].poison == 0b0100
    assert bench.uncorrected == [0, 1]
    assert bench.err_reports[-1] == {"kind": ERR_ECC_UNCORRECTED, "line": fields["line"],
                                     "word": 2, "syndrome": COLUMNS[0] ^ COLUMNS[1]}

    # poisoned memory data is stored with the poison pattern and not counted
    beats = [Beat(random.getrandbits(256), 0b1000), Beat(random.getrandbits(256), 0)]
    await fill_line(bench, 0, 4, 0, beats)
    reads = []
    bench.read_grant(0, 4, 0, reads)
    await settle(bench)
    assert reads[0][0].beats[0].poison == 0b1000
    assert bench.uncorrected == [0, 1] and bench.corrected == [0, 1]

    # double-bit error on a dirty victim goes to memory poisoned
    await arm_injection(bench, 6, True)
    await fill_line(bench, 0, 2, 1)
    record = Victim(index=None, line=0x123456789, l2_dirty=True, read_array=True, released=True)
    bench.alloc_requests[0].append((record, 2, 1))
    await settle(bench)
    assert record.array[1].poison == 0b0100
    assert bench.uncorrected == [1, 1]
    assert bench.err_reports[-1]["kind"] == ERR_ECC_UNCORRECTED
    assert bench.err_reports[-1]["word"] == 6


@cocotb.test()
async def write_behind_error(dut):
    """A write queued behind a read that finds a single-bit error replaces the write-back."""
    bench = Bench(dut, lane_ready=1.0, mem_ready=1.0, mem_error_rate=0.0)
    await bench.start()
    pipe, set_index, way = 1, 5, 0
    entry = bench.free_entries.pop()
    new_beats = [random_beat() for _ in range(2)]

    def fill():
        yield from bench.clear(entry)
        bench.expect_event(0, entry, SLOT_MEM_FILL, False, False)
        bench.send_memory(entry, new_beats, [False, False])
        yield from bench.wait_event(0, entry)

    single_flow(bench, fill())
    await bench.run_until_idle()

    subbank = dut.g_pipe[pipe].u_pipe.g_subbank[(set_index % 8) // 2].u_subbank
    await fill_line(bench, pipe, set_index, 1)

    # the write runs when the error is found, then it still waits in the queue
    for reads_between in (0, 2):
        await arm_injection(bench, 1, False)
        await fill_line(bench, pipe, set_index, way)
        reads = []
        bench.read_grant(pipe, set_index, way, reads)
        others = []
        for _ in range(reads_between):
            bench.read_grant(pipe, set_index, 1, others)
        fields, apply = bench.write_slot_command(pipe, entry, set_index, way, False)
        bench.send(pipe, fields, apply)
        bench.read_grant(pipe, set_index, way, reads)
        pending = 0
        for _ in range(200):
            await bench.step()
            pending |= int(subbank.scrub_pending_q.value)
            if bench.idle():
                break
        await settle(bench)
        assert reads[0][0].singles[0][1] and not any(reads[1][0].singles[0])
        assert not any(any(beat) for read, _ in others for beat in read.singles)
        assert reads[1][0].beats == new_beats
        assert not pending, f"write-back queued with a write waiting behind {reads_between} reads"
    assert bench.corrected == [0, 2]


def flip_array_bit(bench, pipe, set_index, way, beat_index, word):
    """Flip data bit 0 of one word of a stored row, in the array and in the model."""
    subbank = bench.dut.g_pipe[pipe].u_pipe.g_subbank[(set_index % SUBBANKS) // PIPES].u_subbank
    way_bits = max(1, (bench.ways - 1).bit_length())
    row = ((set_index // SUBBANKS) << (way_bits + 1)) | ((way & (bench.ways - 1)) << 1) | beat_index
    cell = subbank.u_sram.mem_q[row]
    cell.value = int(cell.value) ^ (1 << (64 * word))
    bench.model.rows[(set_index, way)][beat_index][0][word] ^= 1


async def read_lines(bench, pipe, lines, subbank=None):
    """Read lines back to back; the most write-backs seen waiting at once in the sub-bank."""
    reads = []
    for set_index, way in lines:
        bench.read_grant(pipe, set_index, way, reads)
    most = 0
    for _ in range(400):
        await bench.step()
        if subbank is not None:
            most = max(most, bin(int(subbank.scrub_pending_q.value)).count("1"))
        if bench.idle():
            break
    await settle(bench)
    return reads, most


@cocotb.test()
async def write_back_queue(dut):
    """Single-bit errors in three lines of one sub-bank read back to back, then in both rows of
    one line: every corrected row is written back, so a later read finds no error."""
    bench = Bench(dut, lane_ready=1.0, mem_ready=1.0, mem_error_rate=0.0)
    await bench.start()
    pipe = 1
    lines = [(3, 0), (3, 1), (11, 0)]
    subbank = dut.g_pipe[pipe].u_pipe.g_subbank[(3 % SUBBANKS) // PIPES].u_subbank

    # errors back to back, the second and third while the first write-back waits
    for word, (set_index, way) in enumerate(lines):
        await arm_injection(bench, word, False)
        await fill_line(bench, pipe, set_index, way)
    reads, most = await read_lines(bench, pipe, lines, subbank)
    for word, (read, _) in enumerate(reads):
        assert read.singles[0][word], "model did not see the injected error"
    assert bench.corrected == [0, 3]
    dut._log.info(f"{most} write-backs waiting at once")
    assert most >= 2, "no error arrived while a write-back waited"
    for set_index, way in lines:
        bench.model.scrub(set_index, way)
    await read_lines(bench, pipe, lines)
    assert bench.corrected == [0, 3], "a corrected line was not written back"

    # both rows of one line
    set_index, way = 5, 1
    await arm_injection(bench, 2, False)
    await fill_line(bench, pipe, set_index, way)
    await settle(bench, 6)
    flip_array_bit(bench, pipe, set_index, way, 1, 3)
    reads, _ = await read_lines(bench, pipe, [(set_index, way)])
    assert reads[0][0].singles[0][2] and reads[0][0].singles[1][3]
    assert bench.corrected == [0, 5]
    bench.model.scrub(set_index, way)
    await read_lines(bench, pipe, [(set_index, way)])
    assert bench.corrected == [0, 5], "a corrected row was not written back"


@cocotb.test()
async def copy_holds_victim(dut):
    """A refilled victim stays allocated until its copy has been read, even once written."""
    bench = Bench(dut, lane_ready=1.0, mem_ready=1.0, mem_error_rate=0.0)
    await bench.start()
    pipe = 0
    for set_index, way in ((2, 0), (2, 1), (4, 0)):
        await fill_line(bench, pipe, set_index, way)

    # two dirty victims, held away from memory
    bench.mem_ready_rate = 0.0
    records = []
    for index, way in enumerate((0, 1)):
        record = Victim(index=None, line=0x1000 + index, l2_dirty=True, read_array=True,
                        released=True)
        bench.alloc_requests[pipe].append((record, 2, way))
        records.append(record)
    while any(record.index is None for record in records):
        await bench.step()
    for _ in range(10):
        await bench.step()

    # keep the slot write port busy with memory data, which never waits
    flood_entry = bench.free_entries.pop()
    for _ in range(60):
        fields = {"entry": flood_entry, "beat": 0, "error": 0, "poison": 0,
                  "data": random.getrandbits(256)}
        bench.mem_queue.append((fields, lambda: None))
    bench.force_memory = True
    entries = []
    for record in records:
        entry = bench.free_entries.pop()
        bench.model.clear_slot(entry)
        bench.clear_requests.append(entry)
        await bench.step()
        await bench.step()
        assert bit(bench.vb_matchable, record.index)
        bench.refill_requests[pipe] = {"victim": record.index, "entry": entry}
        for beat_index, beat in enumerate(record.data()):
            bench.model.fill_slot(entry, beat_index, beat)
        bench.expect_event(2, entry, SLOT_VICTIM_COPY, False,
                           any(beat.poison for beat in record.data()))
        entries.append(entry)
    await bench.step()

    # both lines reach memory while the second copy still waits, then a new victim is made
    bench.mem_ready_rate = 1.0
    for _ in range(20):
        await bench.step()
    assert not bench.write_records
    held = records[1].index
    assert bit(int(dut.u_victims.copy_pending_q.value), held), "the second copy did not wait"
    newer = [Victim(index=None, line=0x2000 + index, l2_dirty=True, read_array=True,
                    released=True) for index in range(bench.victims - 1)]
    for record in newer:
        bench.alloc_requests[pipe].append((record, 4, 0))
    while any(record.index is None for record in newer):
        await bench.step()
    assert held not in [record.index for record in newer]

    bench.force_memory = False
    for entry in entries:
        while (2, entry) not in bench.events:
            await bench.step()
        bench.events.pop((2, entry))
        single_flow(bench, bench.slot_grant(pipe, entry))
    await settle(bench)
    assert bench.freed == 2 + len(newer)


@cocotb.test()
async def snoop_before_array(dut):
    """Back-invalidation data that lands before the array read still wins."""
    bench = Bench(dut, lane_ready=1.0, mem_ready=1.0, mem_error_rate=0.0)
    await bench.start()
    pipe, set_index = 0, 2
    for way in range(2):
        await fill_line(bench, pipe, set_index, way)

    # hold the lane so that the victim read waits behind grants in its sub-bank
    bench.lane_ready_rate = 0.0
    for _ in range(6):
        bench.read_grant(pipe, set_index, 0)
    record = Victim(index=None, line=0xABCDE, l2_dirty=True, read_array=True, released=False)
    bench.alloc_requests[pipe].append((record, set_index, 1))
    while record.index is None:
        await bench.step()

    accepted = []

    def on_accept(index, beat):
        record.snoop[index] = beat
        record.snoop_dirty = True
        accepted.append(index)

    bench.send_snoop_data(VICTIM_ID_BASE + record.index, [random_beat(0.2) for _ in range(2)],
                          True, on_accept)
    for _ in range(12):
        await bench.step()
    assert len(accepted) == 2
    array_done = (int(dut.u_victims.array_done_q.value) >> (2 * record.index)) & 3
    assert array_done == 0, "the array read was not held back"
    bench.release_requests.append(record)
    for _ in range(8):
        await bench.step()
    bench.lane_ready_rate = 1.0
    await settle(bench)
    assert bench.freed == 1


@cocotb.test()
async def victim_drain_rate(dut):
    """Dirty victims read from the array and written to a memory that is always ready."""
    bench = Bench(dut, lane_ready=1.0, mem_ready=1.0, mem_error_rate=0.0)
    await bench.start()
    lines = [(pipe, pipe + 2 * index) for pipe in range(PIPES) for index in range(4)]
    for pipe, set_index in lines:
        await fill_line(bench, pipe, set_index, 0)
    start_cycle = bench.cycle
    count = 0
    for round_index in range(25):
        for pipe, set_index in lines:
            record = Victim(index=None, line=(round_index << 8) | (set_index << 1) | pipe,
                            l2_dirty=True, read_array=True, released=True)
            bench.alloc_requests[pipe].append((record, set_index, 0))
            count += 1
    await bench.run_until_idle()
    cycles = bench.cycle - start_cycle
    dut._log.info(f"{count} victim lines written in {cycles} cycles")
    assert bench.freed == count
    # a memory master moves one beat a cycle for two banks, a quarter line a cycle for each
    assert count / cycles > 0.25


@cocotb.test()
async def hit_latency(dut):
    """An uncontended read reaches its lane five cycles after the command."""
    bench = Bench(dut, lane_ready=1.0, mem_ready=1.0)
    await bench.start()
    for pipe in range(PIPES):
        await fill_line(bench, pipe, pipe + 2, 1)
    for pipe in range(PIPES):
        bench.latencies.clear()
        bench.read_grant(pipe, pipe + 2, 1)
        await bench.run_until_idle()
        assert bench.latencies == [5], f"pipe {pipe} latency {bench.latencies}"


@cocotb.test()
async def lane_throughput(dut):
    """Back-to-back hits on four sub-banks of a pipe keep its lane busy."""
    bench = Bench(dut, lane_ready=1.0, mem_ready=1.0)
    await bench.start()
    lines = []
    for pipe in range(PIPES):
        for index in range(4):
            set_index = pipe + 2 * index
            await fill_line(bench, pipe, set_index, 0)
            lines.append((pipe, set_index))
    for _ in range(25):
        for pipe, set_index in lines:
            bench.read_grant(pipe, set_index, 0)
    start_cycle = bench.cycle
    start_beats = bench.lane_beats
    await bench.run_until_idle()
    beats = bench.lane_beats - start_beats
    cycles = bench.cycle - start_cycle
    dut._log.info(f"{beats} beats in {cycles} cycles on two lanes")
    assert beats == 400
    assert beats / cycles > 1.6
