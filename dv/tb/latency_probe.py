from collections import defaultdict

from .protocol import L2_REQ_CREDITS, NUM_PORTS, SrspOp, bank_of
from .top_env import _reader

NUM_BANKS = 4
NUM_PIPES = 2
REPLAY_CAUSES = ("set_alloc", "no_tracker", "no_victim", "ways_busy", "subbank_full", "victim_drain", "behind_maint")

# internal signals read by the probe, per module; a build that exposes them passes this to Verilator
PROBE_SIGNALS = {
    "alq_port_ingress": ["queue_count", "entry_free_q"],
    "alq_port_egress": ["dat_count_q", "rsp_valid_q"],
    "alq_bank": [
        "pipe_arb_take",
        "arb_pipe_req",
        "pipe_arb_replay_valid",
        "pipe_arb_replay",
        "pipe_rsp_valid",
        "pipe_rsp",
        "pipe_data_cmd_valid",
        "pipe_data_cmd",
        "rsp_queue_count",
        "trk_free_count",
        "srsp_trk_ack_valid",
        "srsp_trk_ack_entry",
        "issue_allow",
        "pipe_trk_take",
        "arb_pipe_valid",
        "trk_pipe_valid",
    ],
    "alq_bank_pipe": ["tag_write_q"],
    "alq_bank_arb": ["replay_valid_q"],
    "alq_data_pipe": ["lane_push", "lane_beat", "lane_count"],
    "alq_subbank": ["queue_valid_q"],
    "alq_top": ["bank_egr_rsp_valid", "egr_bank_rsp_ready", "bank_egr_rsp",
                "bank_egr_dat_valid", "egr_bank_dat_ready", "bank_egr_dat"],
    "alq_tracker": ["phase_q", "opcode_q", "mem_read_q", "read_pick", "reenter_q", "kind_q", "acked",
                    "drain_count_q"],
    "alq_mem_if": ["rd_cmp_valid_q", "rd_hold_valid_q", "wr_cmp_valid_q", "wr_hold_valid_q", "slot_busy_q",
                   "r_valid_q", "r_id_q", "r_last_q", "bank_mem_rd_valid_i", "mem_bank_rd_ready_o"],
    "alq_fifo": ["count_q"],
    "alq_victim_buffer": ["valid_q"],
    "alq_slot_store": ["mem_valid_i", "fill_valid_i", "copy_valid_i", "srsp_valid_i", "srsp_ready_o"],
}


def verilator_config():
    lines = ["`verilator_config"]
    for module, names in PROBE_SIGNALS.items():
        for name in names:
            lines.append(f'public_flat_rw -module "{module}" -var "{name}"')
    return "\n".join(lines) + "\n"


def _layout(fields):
    # packed struct fields, most significant first, as name -> (lsb, width)
    positions = {}
    lsb = sum(width for _, width in fields)
    for name, width in fields:
        lsb -= width
        positions[name] = (lsb, width)
    return positions, sum(width for _, width in fields)


BANK_REQ, BANK_REQ_W = _layout(
    [("opcode", 4), ("src", 4), ("line", 42), ("offset", 6), ("txn", 5), ("amo_op", 4), ("amo_size64", 1),
     ("amo_slot", 3), ("mask_index", 3), ("io_full", 1), ("age", 16)]
)
REPLAY_W = BANK_REQ_W + 6
BANK_RSP, BANK_RSP_W = _layout([("dst", 3), ("opcode", 3), ("txn", 5), ("id", 8), ("status", 2), ("data", 64)])
DARR_CMD, DARR_CMD_W = _layout(
    [("opcode", 3), ("set", 9), ("way", 4), ("entry", 6), ("line", 42), ("grant_valid", 1), ("dst", 3), ("to_io", 1),
     ("gopcode", 2), ("txn", 5), ("id", 8), ("status", 2)]
)
BANK_DAT, BANK_DAT_W = _layout(
    [("dst", 3), ("to_io", 1), ("opcode", 2), ("txn", 5), ("id", 8), ("beat", 1), ("status", 2), ("poison", 4),
     ("data", 256)]
)


def _get(value, layout, name):
    lsb, width = layout[name]
    return (value >> lsb) & ((1 << width) - 1)


def _slice(vector, index, width):
    return (vector >> (index * width)) & ((1 << width) - 1)


def _scope(parent, name, index):
    # generate scopes are looked up by their full name, since Verilator does not index them
    return parent[f"{name}[{index}]"]


class Record:
    __slots__ = ("port", "txn", "opcode", "line", "times", "replays", "replay_wait", "issues", "last_replay")

    def __init__(self, port, txn, opcode, line, cycle):
        self.port = port
        self.txn = txn
        self.opcode = opcode
        self.line = line
        self.times = {"create": cycle}
        self.replays = defaultdict(int)
        self.replay_wait = defaultdict(int)
        self.issues = 0
        self.last_replay = None


class Occupancy:
    def __init__(self):
        self.total = 0
        self.samples = 0
        self.peak = 0

    def add(self, value):
        self.total += value
        self.samples += 1
        self.peak = max(self.peak, value)

    @property
    def mean(self):
        return self.total / self.samples if self.samples else 0.0


class LatencyProbe:
    """Splits the life of every request in a window into the waits along its path.

    Port-side times come from the testbench. Times inside the block are read from
    internal signals when the build exposes them (see PROBE_SIGNALS).
    """

    def __init__(self, env, internal=True, required=False):
        self.env = env
        self.required = required
        self.dut = env.dut
        self.open = {}
        self.done = []
        self.by_grant = {}
        self.by_ack = {}
        self.active = False
        self.occupancy = defaultdict(Occupancy)
        self.internal = internal and self._bind()
        self._hook_testbench()

    # signal access

    def _bind(self):
        dut = self.dut
        try:
            self.top = {name: _reader(getattr(dut, name)) for name in PROBE_SIGNALS["alq_top"]}
            self.rsp_outputs = NUM_BANKS * NUM_PIPES
            self.banks = []
            for bank in range(NUM_BANKS):
                unit = _scope(dut, "g_bank", bank).u_bank
                readers = {name: _reader(getattr(unit, name)) for name in PROBE_SIGNALS["alq_bank"]}
                readers["tag_write"] = [_reader(_scope(unit, "g_pipe", pipe).u_pipe.tag_write_q) for pipe in range(NUM_PIPES)]
                readers["replay_slots"] = [_reader(_scope(unit, "g_pipe", pipe).u_arb.replay_valid_q) for pipe in range(NUM_PIPES)]
                data_pipes = [_scope(unit.u_data, "g_pipe", pipe).u_pipe for pipe in range(NUM_PIPES)]
                readers["lane_push"] = [_reader(pipe.lane_push) for pipe in data_pipes]
                readers["lane_beat"] = [_reader(pipe.lane_beat) for pipe in data_pipes]
                readers["lane_count"] = [_reader(pipe.lane_count) for pipe in data_pipes]
                readers["subbank"] = [
                    _reader(_scope(pipe, "g_subbank", index).u_subbank.queue_valid_q) for pipe in data_pipes for index in range(4)
                ]
                self.banks.append(readers)
            self.ingress = [
                {name: _reader(getattr(_scope(dut, "g_ingress", port).u_ingress, name)) for name in PROBE_SIGNALS["alq_port_ingress"]}
                for port in range(NUM_PORTS)
            ]
            self.egress = [
                {name: _reader(getattr(_scope(dut, "g_egress", port).u_egress, name)) for name in PROBE_SIGNALS["alq_port_egress"]}
                for port in range(NUM_PORTS)
            ]
        except (AttributeError, KeyError, TypeError) as missing:
            if self.required:
                raise RuntimeError(f"latency probe: internal signal not visible ({missing})") from None
            self.dut._log.info(f"latency probe: internal signals not visible ({missing}), port times only")
            return False
        return True

    def _hook_testbench(self):
        env = self.env
        reference = env.reference
        on_request = reference.on_request

        def request(port, txn, opcode, line, cycle):
            on_request(port, txn, opcode, line, cycle)
            if self.active:
                self.open[(port, txn)] = Record(port, txn, opcode, line, cycle)

        reference.on_request = request

        on_req = env.packed.on_req

        def sent(port, message, cycle):
            on_req(port, message, cycle)
            record = self.open.get((port, message.txn))
            if record is not None:
                record.times["sent"] = cycle + 1

        env.packed.on_req = sent

        for port, l1 in enumerate(env.l1s):
            self._hook_l1(port, l1)

    def _hook_l1(self, port, l1):
        response = l1._response
        data = l1._data
        link = l1.port
        next_message = link.next_message

        def on_response(message):
            record = self.open.pop((port, message.txn), None)
            if record is not None:
                record.times["l1"] = self.env.cycle
                self.done.append(record)
            response(message)

        def on_data(message):
            record = self.open.get((port, message.txn))
            if record is not None:
                if message.beat == 0:
                    record.times["l1"] = self.env.cycle
                    self.by_grant[(port, message.id)] = record
                else:
                    record.times["l1_last"] = self.env.cycle
            data(message)

        def on_next(channel):
            message = next_message(channel)
            if message is not None and channel == "srsp" and message.opcode == SrspOp.COMP_ACK:
                record = self.by_grant.pop((port, message.id), None)
                if record is not None:
                    record.times["ack_sent"] = self.env.cycle + 1
                    self.by_ack[(port, message.id)] = record
                    self.open.pop((record.port, record.txn), None)
                    self.done.append(record)
            return message

        l1._response = on_response
        l1._data = on_data
        link.next_message = on_next

    # window

    def start(self):
        self.active = True
        self.env.cycle_hooks.append(self._sample)

    def stop(self):
        self.active = False

    def _find(self, port, txn):
        return self.open.get((port, txn))

    def _sample(self, cycle):
        # occupancy is sampled in the window only, and events until every request of the window is done
        occupancy = self.occupancy if self.active else defaultdict(Occupancy)
        occupancy["requests open"].add(len(self.env.reference.outstanding))
        occupancy["L1 req waiting for a credit"].add(sum(len(link.req) for link in self.env.ports))
        if not self.internal:
            return
        top = self.top

        for bank, readers in enumerate(self.banks):
            take = readers["pipe_arb_take"]()
            if take:
                requests = readers["arb_pipe_req"]()
                for pipe in range(NUM_PIPES):
                    if take >> pipe & 1:
                        request = _slice(requests, pipe, BANK_REQ_W)
                        record = self._find(_get(request, BANK_REQ, "src"), _get(request, BANK_REQ, "txn"))
                        if record is not None:
                            record.issues += 1
                            record.times.setdefault("issue", cycle)
                            record.times["issue_last"] = cycle
                            if record.last_replay is not None:
                                cause, when = record.last_replay
                                record.replay_wait[cause] += cycle - when
                                record.last_replay = None
            replay = readers["pipe_arb_replay_valid"]()
            if replay:
                entries = readers["pipe_arb_replay"]()
                for pipe in range(NUM_PIPES):
                    if replay >> pipe & 1:
                        entry = _slice(entries, pipe, REPLAY_W)
                        request = entry >> 6
                        cause = REPLAY_CAUSES[(entry >> 3) & 7]
                        record = self._find(_get(request, BANK_REQ, "src"), _get(request, BANK_REQ, "txn"))
                        if record is not None:
                            record.replays[cause] += 1
                            record.last_replay = (cause, cycle)
            pushed = readers["pipe_rsp_valid"]()
            if pushed:
                messages = readers["pipe_rsp"]()
                for pipe in range(NUM_PIPES):
                    if pushed >> pipe & 1:
                        message = _slice(messages, pipe, BANK_RSP_W)
                        record = self._find(_get(message, BANK_RSP, "dst"), _get(message, BANK_RSP, "txn"))
                        if record is not None:
                            record.times["p3"] = cycle
                            record.times["rsp_push"] = cycle
            commands = readers["pipe_data_cmd_valid"]()
            if commands:
                values = readers["pipe_data_cmd"]()
                for pipe in range(NUM_PIPES):
                    if commands >> pipe & 1:
                        command = _slice(values, pipe, DARR_CMD_W)
                        if _get(command, DARR_CMD, "grant_valid") and not _get(command, DARR_CMD, "to_io"):
                            record = self._find(_get(command, DARR_CMD, "dst"), _get(command, DARR_CMD, "txn"))
                            if record is not None:
                                record.times["data_cmd"] = cycle
            for pipe in range(NUM_PIPES):
                if readers["lane_push"][pipe]():
                    beat = readers["lane_beat"][pipe]()
                    if _get(beat, BANK_DAT, "beat") == 0:
                        record = self._find(_get(beat, BANK_DAT, "dst"), _get(beat, BANK_DAT, "txn"))
                        if record is not None:
                            record.times["lane_push"] = cycle
            acks = readers["srsp_trk_ack_valid"]()
            if acks:
                entries = readers["srsp_trk_ack_entry"]()
                for port in range(NUM_PORTS):
                    if acks >> port & 1:
                        grant_id = (bank << 6) | _slice(entries, port, 6)
                        record = self.by_ack.pop((port, grant_id), None)
                        if record is not None:
                            record.times["ack_bank"] = cycle

            # pipe issue: a request, a tracker re-entry, or idle with a reason
            trk_take = readers["pipe_trk_take"]()
            offered = readers["arb_pipe_valid"]()
            allow = readers["issue_allow"]()
            for pipe in range(NUM_PIPES):
                if take >> pipe & 1:
                    state = "request"
                elif trk_take >> pipe & 1:
                    state = "tracker re-entry"
                elif not offered >> pipe & 1:
                    state = "nothing offered"
                elif readers["tag_write"][pipe]():
                    state = "held by a tag write"
                elif not allow >> pipe & 1:
                    state = "held by the rsp count"
                else:
                    state = "held otherwise"
                for name in ("request", "tracker re-entry", "nothing offered", "held by a tag write", "held by the rsp count", "held otherwise"):
                    occupancy[f"pipe issue: {name} b{bank}p{pipe}"].add(int(state == name))

            # occupancy
            counts = readers["rsp_queue_count"]()
            for pipe in range(NUM_PIPES):
                occupancy[f"bank rsp queue (of 16) b{bank}p{pipe}"].add(_slice(counts, pipe, 4))
                occupancy[f"replay slots (of 8) b{bank}p{pipe}"].add(bin(readers["replay_slots"][pipe]()).count("1"))
                occupancy[f"response lane (of 6) b{bank}p{pipe}"].add(readers["lane_count"][pipe]())
            occupancy[f"trackers in use (of 48) b{bank}"].add(48 - readers["trk_free_count"]())
            for index, read in enumerate(readers["subbank"]):
                occupancy[f"sub-bank queue (of 4) b{bank}s{index}"].add(bin(read()).count("1"))

        # bank rsp outputs and lane heads, taken by an egress
        outputs = self.rsp_outputs
        valid = top["bank_egr_rsp_valid"]()
        ready = top["egr_bank_rsp_ready"]() if valid else 0
        if valid:
            messages = top["bank_egr_rsp"]()
            for output in range(outputs):
                if valid >> output & 1:
                    message = _slice(messages, output, BANK_RSP_W)
                    record = self._find(_get(message, BANK_RSP, "dst"), _get(message, BANK_RSP, "txn"))
                    if record is not None:
                        record.times.setdefault("rsp_head", cycle)
                        if ready >> output & 1:
                            record.times["rsp_take"] = cycle
        for output in range(outputs):
            occupancy[f"bank rsp output blocked o{output}"].add(int((valid >> output & 1) and not (ready >> output & 1)))
        valid = top["bank_egr_dat_valid"]()
        if valid:
            ready = top["egr_bank_dat_ready"]()
            beats = top["bank_egr_dat"]()
            for lane in range(NUM_BANKS * NUM_PIPES):
                if valid >> lane & 1:
                    beat = _slice(beats, lane, BANK_DAT_W)
                    if _get(beat, BANK_DAT, "beat") == 0:
                        record = self._find(_get(beat, BANK_DAT, "dst"), _get(beat, BANK_DAT, "txn"))
                        if record is not None:
                            record.times.setdefault("lane_head", cycle)
                            if ready >> lane & 1:
                                record.times["lane_take"] = cycle
                    occupancy[f"lane head blocked l{lane}"].add(int(not (ready >> lane & 1)))
                else:
                    occupancy[f"lane head blocked l{lane}"].add(0)

        for port in range(NUM_PORTS):
            counts = self.ingress[port]["queue_count"]()
            used = L2_REQ_CREDITS - bin(self.ingress[port]["entry_free_q"]()).count("1")
            occupancy[f"ingress entries (of {L2_REQ_CREDITS}) p{port}"].add(used)
            width = L2_REQ_CREDITS.bit_length()
            occupancy["ingress, longest bank pipe queue of a port"].add(max(_slice(counts, queue, width) for queue in range(8)))
            occupancy[f"egress dat buffer p{port}"].add(self.egress[port]["dat_count_q"]())
            occupancy[f"egress rsp register p{port}"].add(self.egress[port]["rsp_valid_q"]())

    # report

    SEGMENTS = (
        ("req credit at the L1", "create", "sent"),
        ("ingress queue and bank arbiter", "sent", "issue"),
        ("replays and pipe to P3", "issue", "p3"),
        ("tracker (fill, snoop, chain)", "p3", "data_cmd"),
        ("sub-bank queue and array read", "data_cmd", "lane_push"),
        ("response lane", "lane_push", "lane_take"),
        ("egress buffer", "lane_take", "l1"),
        ("bank rsp queue", "rsp_push", "rsp_head"),
        ("bank rsp output", "rsp_head", "rsp_take"),
        ("egress rsp register", "rsp_take", "l1"),
        ("grant to acknowledgment", "l1", "ack_sent"),
        ("acknowledgment to tracker", "ack_sent", "ack_bank"),
    )

    def _fill_p3(self, record):
        # a grant's P3 is not seen directly; it is taken as four cycles after its last issue
        times = record.times
        if "p3" not in times and "issue_last" in times:
            times["p3"] = times["issue_last"] + 4

    def breakdown(self):
        groups = defaultdict(list)
        for record in self.done:
            self._fill_p3(record)
            name = record.opcode.name.lower()
            groups[name].append(record)
        rows = []
        for name, records in sorted(groups.items()):
            rows.append((name, len(records), self._segments(records)))
        return rows

    def _segments(self, records):
        result = []
        life = [record.times["l1"] - record.times["create"] for record in records if "l1" in record.times]
        result.append(("life to first response", sum(life) / len(life) if life else 0.0, len(life)))
        for label, first, last in self.SEGMENTS:
            values = [record.times[last] - record.times[first] for record in records if first in record.times and last in record.times]
            if values:
                result.append((label, sum(values) / len(values), len(values)))
        for cause in REPLAY_CAUSES:
            count = sum(record.replays[cause] for record in records)
            if count:
                wait = sum(record.replay_wait[cause] for record in records)
                result.append((f"replay {cause} ({count / len(records):.2f} each)", wait / len(records), len(records)))
        return result

    def report(self, log):
        for name, count, segments in self.breakdown():
            log(f"profile: {name}, {count} requests")
            for label, mean, samples in segments:
                log(f"profile:   {label:<44s} {mean:7.2f} cycles ({samples})")
        grouped = defaultdict(list)
        for name, value in self.occupancy.items():
            key = name.rsplit(" ", 1)[0] if name[-1].isdigit() and " " in name else name
            grouped[key].append(value)
        for key, values in sorted(grouped.items()):
            mean = sum(value.mean for value in values) / len(values)
            peak = max(value.peak for value in values)
            log(f"profile: occupancy {key:<44s} mean {mean:6.2f} peak {peak}")


TRACKERS = 48
ENTRY_BITS = 6
PHASES = ("free", "chained", "fill", "snoop", "ack", "wb data", "drain", "unlock")
PHASE_FILL, PHASE_ACK, PHASE_WB_DATA, PHASE_DRAIN = 2, 4, 5, 6
OP_READ_SHARED, OP_READ_UNIQUE, OP_WRITE_BACK, OP_EVICT = 0, 1, 3, 4
KIND_FILL, KIND_WB_INSTALL = 3, 4
WRITE_BACK_GO = 1


class TrackerLife:
    __slots__ = ("bank", "entry", "kind", "times")

    def __init__(self, bank, entry, kind, cycle):
        self.bank = bank
        self.entry = entry
        self.kind = kind
        self.times = {"alloc": cycle}


class TrackerProbe:
    """Splits the life of every tracker entry allocated in a window at the points of its kind.

    Works on the profile build only, which exposes the tracker, memory interface, victim
    buffer and slot store signals named in PROBE_SIGNALS.
    """

    MISS = (
        ("allocation at P3 to memory read raised", "alloc", "rd_raise"),
        ("read raised to offered to the memory interface", "rd_raise", "rd_offer"),
        ("offered to accepted by the memory interface", "rd_offer", "rd_accept"),
        ("accepted to AR taken by memory", "rd_accept", "ar"),
        ("AR to first R beat at the bank", "ar", "r_first"),
        ("first to last R beat", "r_first", "r_last"),
        ("last R beat to fill event", "r_last", "fill"),
        ("fill event to re-entry issue", "fill", "reenter"),
        ("re-entry issue to grant at P3", "reenter", "grant"),
        ("grant to last dat beat taken by the egress", "grant", "dat_last"),
        ("last dat beat to CompAck taken", "dat_last", "ack"),
        ("CompAck to entry freed", "ack", "free"),
    )
    WRITE_BACK = (
        ("allocation at P3 to WriteBackGo taken by the egress", "alloc", "wbgo"),
        ("WriteBackGo to data in the slot", "wbgo", "wb_data"),
        ("data in to re-entry issue", "wb_data", "reenter"),
        ("re-entry issue to install at P3", "reenter", "install"),
        ("install to sub-bank command started", "install", "drain_cmd"),
        ("command started to entry freed", "drain_cmd", "free"),
    )
    OTHER = (
        ("allocation at P3 to grant at P3", "alloc", "grant"),
        ("grant to last dat beat taken by the egress", "grant", "dat_last"),
        ("last dat beat to CompAck taken", "dat_last", "ack"),
        ("CompAck to entry freed", "ack", "free"),
    )
    KINDS = ("read miss", "WriteBack", "Evict", "other")

    def __init__(self, env):
        self.env = env
        dut = env.dut
        try:
            self.top = {name: _reader(getattr(dut, name)) for name in PROBE_SIGNALS["alq_top"]}
            self.trackers = []
            self.replays = []
            self.victims = []
            self.slots = []
            for bank in range(NUM_BANKS):
                unit = _scope(dut, "g_bank", bank).u_bank
                tracker = unit.u_tracker
                self.trackers.append({name: _reader(getattr(tracker, name)) for name in PROBE_SIGNALS["alq_tracker"]})
                self.replays.append({
                    "slots": [_reader(_scope(unit, "g_pipe", pipe).u_arb.replay_valid_q) for pipe in range(NUM_PIPES)],
                    "valid": _reader(unit.pipe_arb_replay_valid),
                    "entry": _reader(unit.pipe_arb_replay),
                })
                self.victims.append(_reader(unit.u_data.u_victims.valid_q))
                slots = unit.u_data.u_slots
                self.slots.append({name: _reader(getattr(slots, name)) for name in PROBE_SIGNALS["alq_slot_store"]})
            self.memory = []
            for index in range(2):
                unit = getattr(dut, f"u_mem_if{index}")
                readers = {name: _reader(getattr(unit, name)) for name in PROBE_SIGNALS["alq_mem_if"]}
                readers["ar_fifo"] = _reader(unit.u_ar_fifo.count_q)
                self.memory.append(readers)
        except (AttributeError, KeyError, TypeError) as missing:
            raise RuntimeError(f"tracker probe: internal signal not visible ({missing})") from None
        self.active = False
        self.live = [[None] * TRACKERS for _ in range(NUM_BANKS)]
        self.done = []
        self.previous = [None] * NUM_BANKS
        self.reads_open = [0, 0]
        self.occupancy = defaultdict(Occupancy)
        self.cycles = 0
        env.memory_hooks.append(self._memory)
        env.cycle_hooks.append(self._sample)

    def start(self):
        self.active = True

    def stop(self):
        self.active = False

    def pending(self):
        return sum(life is not None for lives in self.live for life in lives)

    def detach(self):
        self.env.memory_hooks.remove(self._memory)
        self.env.cycle_hooks.remove(self._sample)

    def _memory(self, cycle, sampled):
        for master, values in enumerate(sampled):
            if "ar" in values:
                self.reads_open[master] += 1
                ident = values["ar"]["id"]
                bank = master * 2 + (ident >> ENTRY_BITS & 1)
                entry = ident & ((1 << ENTRY_BITS) - 1)
                life = self.live[bank][entry] if entry < TRACKERS else None
                if life is not None:
                    life.times.setdefault("ar", cycle)

    def _kind(self, opcode, phase):
        if opcode in (OP_READ_SHARED, OP_READ_UNIQUE) and phase == PHASE_FILL:
            return "read miss"
        if opcode == OP_WRITE_BACK:
            return "WriteBack"
        if opcode == OP_EVICT:
            return "Evict"
        return "other"

    def _sample(self, cycle):
        occupancy = self.occupancy if self.active else defaultdict(Occupancy)
        if self.active:
            self.cycles += 1
        for bank, readers in enumerate(self.trackers):
            state = {name: read() for name, read in readers.items()}
            previous = self.previous[bank]
            self.previous[bank] = state
            phases = state["phase_q"]
            counts = [0] * len(PHASES)
            for entry in range(TRACKERS):
                counts[phases >> (3 * entry) & 7] += 1
            for index, name in enumerate(PHASES[1:], start=1):
                occupancy[f"tracker entries in {name} (of 48) b{bank}"].add(counts[index])
            occupancy[f"tracker entries waiting to re-enter b{bank}"].add(bin(state["reenter_q"]).count("1"))
            occupancy[f"tracker memory reads waiting b{bank}"].add(bin(state["mem_read_q"]).count("1"))
            occupancy[f"victim buffer entries (of 16) b{bank}"].add(bin(self.victims[bank]()).count("1"))
            replays = self.replays[bank]
            for pipe, read in enumerate(replays["slots"]):
                occupancy[f"replay slots (of 8) b{bank}p{pipe}"].add(bin(read()).count("1"))
            replayed = replays["valid"]()
            entries = replays["entry"]() if replayed else 0
            for pipe in range(NUM_PIPES):
                cause = REPLAY_CAUSES[(_slice(entries, pipe, REPLAY_W) >> 3) & 7] if replayed >> pipe & 1 else None
                for name in REPLAY_CAUSES:
                    occupancy[f"replays a cycle, {name} b{bank}p{pipe}"].add(int(cause == name))
            slot = {name: read() for name, read in self.slots[bank].items()}
            occupancy[f"slot store write port: memory beat b{bank}"].add(slot["mem_valid_i"])
            occupancy[f"slot store write port: array and copy beats offered b{bank}"].add(
                bin(slot["fill_valid_i"]).count("1") + slot["copy_valid_i"])
            occupancy[f"slot store write port: snoop or writeback beat held b{bank}"].add(
                int(slot["srsp_valid_i"] and not slot["srsp_ready_o"]))
            if previous is None:
                continue
            lives = self.live[bank]
            # entries allocated or freed
            changed = phases ^ previous["phase_q"]
            entry = 0
            while changed:
                if changed & 7:
                    old = previous["phase_q"] >> (3 * entry) & 7
                    new = phases >> (3 * entry) & 7
                    life = lives[entry]
                    if old == 0 and self.active:
                        opcode = state["opcode_q"] >> (4 * entry) & 15
                        lives[entry] = TrackerLife(bank, entry, self._kind(opcode, new), cycle - 1)
                    elif life is not None:
                        if new == 0:
                            life.times["free"] = cycle
                            self.done.append(life)
                            lives[entry] = None
                        elif new == PHASE_ACK:
                            life.times.setdefault("grant", cycle - 1)
                        elif new == PHASE_DRAIN:
                            life.times.setdefault("install", cycle - 1)
                changed >>= 3
                entry += 1
            for name in ("mem_read_q", "reenter_q"):
                changed = state[name] ^ previous[name]
                while changed:
                    low = changed & -changed
                    entry = low.bit_length() - 1
                    changed ^= low
                    life = lives[entry]
                    if life is None:
                        continue
                    rising = bool(state[name] & low)
                    if name == "mem_read_q":
                        life.times.setdefault("rd_raise" if rising else "rd_accept", cycle if rising else cycle - 1)
                    else:
                        kind = state["kind_q"] >> (3 * entry) & 7
                        if rising and kind == KIND_FILL:
                            life.times.setdefault("fill", cycle)
                        elif rising and kind == KIND_WB_INSTALL:
                            life.times.setdefault("wb_data", cycle)
                        elif not rising and ("fill" in life.times or "wb_data" in life.times):
                            life.times.setdefault("reenter", cycle - 1)
            pick = state["read_pick"]
            if pick:
                life = lives[pick.bit_length() - 1]
                if life is not None:
                    life.times.setdefault("rd_offer", cycle)
            if state["acked"]:
                acked = state["acked"]
                while acked:
                    low = acked & -acked
                    acked ^= low
                    life = lives[low.bit_length() - 1]
                    if life is not None:
                        life.times.setdefault("ack", cycle)
            for entry, life in enumerate(lives):
                if life is not None and "install" in life.times and "drain_cmd" not in life.times:
                    if state["drain_count_q"] >> (3 * entry) & 7 == 0:
                        life.times["drain_cmd"] = cycle

        # memory interfaces
        for master, readers in enumerate(self.memory):
            state = {name: read() for name, read in readers.items()}
            occupancy[f"memory interface read compare stage (of 1 per bank) m{master}"].add(bin(state["rd_cmp_valid_q"]).count("1"))
            occupancy[f"memory interface read hold stage (of 2 per bank) m{master}"].add(bin(state["rd_hold_valid_q"]).count("1"))
            occupancy[f"memory interface AR queue (of 2) m{master}"].add(state["ar_fifo"])
            occupancy[f"memory interface bank read offered and not taken m{master}"].add(
                bin(state["bank_mem_rd_valid_i"] & ~state["mem_bank_rd_ready_o"] & 3).count("1"))
            occupancy[f"memory interface write compare and hold stages m{master}"].add(
                bin(state["wr_cmp_valid_q"]).count("1") + bin(state["wr_hold_valid_q"]).count("1"))
            occupancy[f"memory writes outstanding (of 96) m{master}"].add(bin(state["slot_busy_q"]).count("1"))
            occupancy[f"AXI reads outstanding (of 96) m{master}"].add(self.reads_open[master])
            if state["r_valid_q"]:
                ident = state["r_id_q"]
                bank = master * 2 + (ident >> ENTRY_BITS & 1)
                entry = ident & ((1 << ENTRY_BITS) - 1)
                if state["r_last_q"]:
                    self.reads_open[master] -= 1
                life = self.live[bank][entry] if entry < TRACKERS else None
                if life is not None:
                    life.times.setdefault("r_first", cycle)
                    if state["r_last_q"]:
                        life.times.setdefault("r_last", cycle)

        # grant beats and WriteBackGo taken by the egresses, named by their grant id
        top = self.top
        valid = top["bank_egr_dat_valid"]()
        if valid:
            ready = top["egr_bank_dat_ready"]() & valid
            if ready:
                beats = top["bank_egr_dat"]()
                for lane in range(NUM_BANKS * NUM_PIPES):
                    if ready >> lane & 1:
                        beat = _slice(beats, lane, BANK_DAT_W)
                        if _get(beat, BANK_DAT, "beat") == 1 and not _get(beat, BANK_DAT, "to_io"):
                            self._mark(_get(beat, BANK_DAT, "id"), "dat_last", cycle)
        valid = top["bank_egr_rsp_valid"]()
        if valid:
            ready = top["egr_bank_rsp_ready"]() & valid
            if ready:
                messages = top["bank_egr_rsp"]()
                for output in range(NUM_BANKS * NUM_PIPES):
                    if ready >> output & 1:
                        message = _slice(messages, output, BANK_RSP_W)
                        if _get(message, BANK_RSP, "opcode") == WRITE_BACK_GO:
                            self._mark(_get(message, BANK_RSP, "id"), "wbgo", cycle)

    def _mark(self, grant_id, point, cycle):
        entry = grant_id & ((1 << ENTRY_BITS) - 1)
        if entry < TRACKERS:
            life = self.live[grant_id >> ENTRY_BITS & 3][entry]
            if life is not None:
                life.times.setdefault(point, cycle)

    def report(self, log):
        for kind in self.KINDS:
            lives = [life for life in self.done if life.kind == kind]
            if not lives:
                continue
            total = sum(life.times["free"] - life.times["alloc"] for life in lives) / len(lives)
            held = sum(life.times["free"] - life.times["alloc"] for life in lives) / max(self.cycles, 1) / NUM_BANKS
            log(f"tracker: {kind}, {len(lives)} entries, held {total:.1f} cycles, {held:.1f} entries a bank")
            segments = self.MISS if kind == "read miss" else self.WRITE_BACK if kind == "WriteBack" else self.OTHER
            for label, first, last in segments:
                values = [life.times[last] - life.times[first] for life in lives
                          if first in life.times and last in life.times]
                if values:
                    log(f"tracker:   {label:<52s} {sum(values) / len(values):7.2f} cycles ({len(values)})")
        grouped = defaultdict(list)
        for name, value in self.occupancy.items():
            grouped[name.rsplit(" ", 1)[0]].append(value)
        for key, values in sorted(grouped.items()):
            mean = sum(value.mean for value in values) / len(values)
            peak = max(value.peak for value in values)
            log(f"tracker: occupancy {key:<64s} mean {mean:6.2f} peak {peak}")
