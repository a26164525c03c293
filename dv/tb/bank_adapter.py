import random
from collections import deque
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from tb.bank_pkg import PKG
from tb.port import INBOUND, CoherentPort
from tb.protocol import (
    WORDS_PER_BEAT,
    DatMsg,
    DatOp,
    ProtocolError,
    RspMsg,
    RspOp,
    SnpMsg,
    SnpOp,
    Status,
    bank_of,
    beat_poison,
    initial_line,
    line_in_bank,
    pack_beat,
    pipe_of,
    unpack_beat,
)

REQ = PKG.bank_req_t
AMO = PKG.amo_value_t
SRSP = PKG.srsp_msg_t
RSP = PKG.bank_rsp_t
DAT = PKG.bank_dat_t
SNP = PKG.snp_msg_t
RD_REQ = PKG.mem_rd_req_t
RD_DAT = PKG.mem_rd_dat_t
WR_REQ = PKG.mem_wr_req_t
WR_DAT = PKG.mem_wr_dat_t
WR_DONE = PKG.mem_wr_done_t
MAINT_OP = PKG.maint_op_t
EVENTS = PKG.bank_events_t
ERR = PKG.err_report_t
INJECT = PKG.ecc_inject_t
IO_READY = PKG.io_ready_t
IO_COMMIT = PKG.io_commit_t
PIPES = PKG.NumPipes


def pack_array(values, width):
    packed = 0
    for index, value in enumerate(values):
        packed |= (value & ((1 << width) - 1)) << (index * width)
    return packed


class Sometimes:
    def __init__(self, rng, rate=1.0):
        self.rng = rng
        self.rate = rate
        self.hold = False

    def __call__(self):
        return not self.hold and (self.rate >= 1.0 or self.rng.random() < self.rate)


class DelayPipe:
    def __init__(self, rng, delay=(0, 0)):
        self.rng = rng
        self.delay = delay
        self.items = deque()
        self.last_due = 0

    def push(self, cycle, item):
        due = max(self.last_due, cycle + self.rng.randint(*self.delay))
        self.last_due = due
        self.items.append((due, item))

    def pop_due(self, cycle):
        if self.items and self.items[0][0] <= cycle:
            return self.items.popleft()[1]
        return None

    def __len__(self):
        return len(self.items)


class BankMemory:
    def __init__(self, rng, read_latency=(12, 40), write_latency=(6, 20), interleave=True):
        self.rng = rng
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.interleave = interleave
        self.lines = {}
        self.read_errors = set()
        self.write_errors = set()
        self.errors = []
        self.reads_open = {}
        self.writes_open = {}
        self.serial = 0
        self.waiting = []
        self.addresses = deque()
        self.beats = deque()
        self.returning = []
        self.completing = []
        self.read_log = []
        self.write_log = []

    def line(self, line):
        if line not in self.lines:
            self.lines[line] = (initial_line(line), 0)
        return self.lines[line]

    def error(self, cycle, text):
        self.errors.append(ProtocolError(cycle, "memory", text))

    def _blockers(self, line):
        return {serial for serial, open_line in self.writes_open.items() if open_line == line}

    def accept_read(self, cycle, line, entry):
        if entry in self.reads_open:
            self.error(cycle, f"read entry {entry} reused while its read of {line:#x} is open")
        self.reads_open[entry] = line
        self.read_log.append((cycle, line, entry))
        self.waiting.append({"kind": "read", "line": line, "entry": entry, "blockers": self._blockers(line)})

    def accept_write(self, cycle, line, tag):
        # a victim entry is freed when its data is accepted, so its tag may be reused before the completion
        self.serial += 1
        operation = {"kind": "write", "line": line, "tag": tag, "serial": self.serial,
                     "blockers": self._blockers(line), "words": None}
        self.writes_open[self.serial] = line
        self.addresses.append(operation)
        self.waiting.append(operation)
        self._pair(cycle)

    def accept_beat(self, cycle, beat, poison, data):
        self.beats.append((beat, poison, data))
        self._pair(cycle)

    def _pair(self, cycle):
        while self.addresses and len(self.beats) >= 2:
            operation = self.addresses.popleft()
            first, second = self.beats.popleft(), self.beats.popleft()
            if first[0] != 0 or second[0] != 1:
                self.error(cycle, f"write beats of {operation['line']:#x} out of order")
            operation["words"] = unpack_beat(first[2]) + unpack_beat(second[2])
            operation["poison"] = first[1] | (second[1] << WORDS_PER_BEAT)
            self.write_log.append((cycle, operation["line"], operation["tag"], operation["words"],
                                   operation["poison"]))

    def step(self, cycle):
        for operation in list(self.waiting):
            if operation["blockers"]:
                continue
            if operation["kind"] == "read":
                words, poison = self.line(operation["line"])
                error = operation["line"] in self.read_errors
                due = cycle + self.rng.randint(*self.read_latency)
                for beat in (0, 1):
                    self.returning.append([due + beat, operation["entry"], beat, error, beat_poison(poison, beat),
                                           pack_beat(words, beat)])
            elif operation["words"] is not None:
                due = cycle + self.rng.randint(*self.write_latency)
                self.completing.append((due, operation))
            else:
                continue
            self.waiting.remove(operation)

    def next_read_beat(self, cycle):
        ready = [item for item in self.returning if item[0] <= cycle]
        if not ready:
            return None
        if self.interleave:
            choice = self.rng.choice([item for item in ready if item[2] == 0 or not any(
                other[1] == item[1] and other[2] == 0 for other in self.returning)])
        else:
            choice = min(ready, key=lambda item: (item[0], item[2]))
        self.returning.remove(choice)
        if choice[2] == 1:
            self.reads_open.pop(choice[1], None)
        return choice[1:]

    def next_write_done(self, cycle):
        due_items = [item for item in self.completing if item[0] <= cycle]
        if not due_items:
            return None
        item = min(due_items, key=lambda entry: entry[0])
        self.completing.remove(item)
        operation = item[1]
        error = operation["line"] in self.write_errors
        if not error:
            self.lines[operation["line"]] = (operation["words"], operation["poison"])
        self.writes_open.pop(operation["serial"], None)
        for other in self.waiting:
            other["blockers"].discard(operation["serial"])
        return operation["tag"], error

    def clear(self):
        self.reads_open.clear()
        self.writes_open.clear()
        self.waiting.clear()
        self.addresses.clear()
        self.beats.clear()
        self.returning.clear()
        self.completing.clear()

    def idle(self):
        return not (self.reads_open or self.writes_open or self.waiting or self.addresses or self.beats)


class BankAdapter:
    def __init__(self, dut, seed=1, ready_rate=0.8, snoop_ready_rate=0.8, srsp_rate=0.9, request_rate=1.0,
                 egress_delay=(0, 3), read_latency=(12, 40), write_latency=(6, 20)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ports = int(dut.Ports.value)
        self.sets = int(dut.Sets.value)
        self.ways = int(dut.Ways.value)
        self.trackers = int(dut.Trackers.value)
        self.victims = int(dut.Victims.value)
        self.bank = int(dut.BankId.value)
        self.sources = self.ports + 2
        self.cycle = 0
        self.init_done = False
        self.errors = []
        self.hooks = []
        self.monitors = []
        self.event_listeners = []
        self.message_listeners = []
        self.memory = BankMemory(self.rng, read_latency, write_latency)
        self.links = [CoherentPort(f"port{port}") for port in range(self.ports)]

        self.req_queues = [[deque() for _ in range(PIPES)] for _ in range(self.sources)]
        # atomics of a port in arrival order; like the ingress, a port offers only its oldest
        self.amo_order = [deque() for _ in range(self.sources)]
        self.srsp_queues = [deque() for _ in range(self.ports)]
        self.srsp_presented = [False] * self.ports
        self.to_l1 = [{channel: DelayPipe(self.rng, egress_delay) for channel in INBOUND}
                      for _ in range(self.ports)]
        self._reset_credits()

        self.rsp_ready = Sometimes(self.rng, ready_rate)
        self.dat_ready = [Sometimes(self.rng, ready_rate) for _ in range(PIPES)]
        self.snp_ready = [Sometimes(self.rng, snoop_ready_rate) for _ in range(self.ports)]
        self.srsp_valid = [Sometimes(self.rng, srsp_rate) for _ in range(self.ports)]
        self.request_gate = [Sometimes(self.rng, request_rate) for _ in range(self.ports)]
        self.mem_rd_ready = Sometimes(self.rng, ready_rate)
        self.mem_wr_ready = Sometimes(self.rng, ready_rate)
        self.mem_wdat_ready = Sometimes(self.rng, ready_rate)

        self.port_masks = [(1 << self.ways) - 1] * self.ports
        self.io_masks = [(1 << self.ways) - 1] * PKG.NumIoClasses
        self.inject = None
        self.err_reports = []
        self.event_totals = {}
        self.stalled = {}
        self.snoop_held = None
        self.popped = []
        self.responses = []
        self.written = {}
        self.handles = {}
        self._io_init()
        self.maint = MaintLanes(self)

    # set-up

    def line_at(self, set_index, tag):
        set_bits = (self.sets - 1).bit_length()
        return line_in_bank((tag << set_bits) | set_index, self.bank)

    def error(self, text):
        self.errors.append(ProtocolError(self.cycle, "bank", text))

    def set_port_mask(self, port, mask):
        self.port_masks[port] = mask
        self._write("ctrl_bank_port_mask_i", pack_array(self.port_masks, PKG.NumWays))

    async def start(self, reset_cycles=5):
        dut = self.dut
        self._drive_idle()

        # reset is asserted before the first clock edge, so random initial state never meets a clock
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await self.reset(reset_cycles)
        cocotb.start_soon(self._run())

    async def reset(self, cycles=5):
        self.dut.rst_ni.value = 0
        self.init_done = False
        await ClockCycles(self.dut.clk_i, cycles)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def _reset_credits(self):
        # the ingress returns a req or srsp credit when the bank takes the transfer
        self.credits_due = [{"req": PKG.L2ReqCredits, "srsp": PKG.L2SrspCredits} for _ in range(self.ports)]
        self.l1_credits = [{channel: 0 for channel in INBOUND} for _ in range(self.ports)]

    def clear(self):
        # the ports and the memory lose everything in flight when the block resets
        self.maint.clear()
        for queues in self.req_queues:
            for queue in queues:
                queue.clear()
        for queue in self.amo_order:
            queue.clear()
        for queue in self.srsp_queues:
            queue.clear()
        self.srsp_presented = [False] * self.ports
        for pipes in self.to_l1:
            for pipe in pipes.values():
                pipe.items.clear()
        for link in self.links:
            link.reset()
        self._reset_credits()
        self.stalled.clear()
        self.snoop_held = None
        self.memory.clear()
        self._io_init()

    def _drive_idle(self):
        dut = self.dut
        self.written = {}
        dut.rst_ni.value = 0
        dut.ing_bank_req_valid_i.value = 0
        dut.ing_bank_req_i.value = 0
        dut.ing_bank_amo_i.value = 0
        dut.ing_bank_srsp_valid_i.value = 0
        dut.ing_bank_srsp_i.value = 0
        dut.egr_bank_rsp_ready_i.value = 0
        dut.egr_bank_dat_ready_i.value = 0
        dut.egr_bank_snp_ready_i.value = 0
        dut.mem_bank_rd_ready_i.value = 0
        dut.mem_bank_rdat_valid_i.value = 0
        dut.mem_bank_rdat_i.value = 0
        dut.mem_bank_wr_ready_i.value = 0
        dut.mem_bank_wdat_ready_i.value = 0
        dut.mem_bank_wr_done_valid_i.value = 0
        dut.mem_bank_wr_done_i.value = 0
        dut.ctrl_bank_port_mask_i.value = pack_array(self.port_masks, PKG.NumWays)
        dut.ctrl_bank_io_mask_i.value = pack_array(self.io_masks, PKG.NumWays)
        dut.ctrl_bank_inject_i.value = 0
        dut.io_bank_commit_valid_i.value = 0
        dut.io_bank_commit_i.value = 0
        dut.maint_bank_valid_i.value = 0
        dut.maint_bank_op_i.value = 0
        dut.maint_bank_drain_i.value = 0

    # traffic entry points used by the L1 side

    def enqueue_request(self, port, msg, src=None):
        line = msg.addr >> 6
        if bank_of(line) != self.bank:
            self.error(f"port {port} sent line {line:#x} of bank {bank_of(line)} to bank {self.bank}")
        source = port if src is None else src
        packed = REQ.pack(opcode=int(msg.opcode), src=source, line=line, offset=msg.addr & 63, txn=msg.txn,
                          amo_op=msg.amo_op, amo_size64=msg.amo_size64, age=self.cycle & 0xFFFF)
        self.req_queues[source][pipe_of(line)].append((packed, msg, self.cycle & 0xFFFF))
        if int(msg.opcode) == PKG.OpAtomic:
            self.amo_order[source].append(msg)

    # I/O port: source Ports of every pipe, write ready and commit, and to_io beats on the dat lanes

    def _io_init(self):
        self.io_commits = deque()
        self.io_beats = {}
        self.io_reads = []
        self.io_readies = []
        self.io_committed = []
        # the port shows no write while the one this bank popped last waits for its tracker entry
        self.io_unaccepted = None
        self.io_accepted_tags = set()
        self.io_accepts = []
        self.io_enqueued = 0

    def enqueue_io(self, opcode, line, txn, mask_index=0, io_full=False):
        if bank_of(line) != self.bank:
            self.error(f"I/O request for line {line:#x} of bank {bank_of(line)} sent to bank {self.bank}")
        age = self.cycle & 0xFFFF
        packed = REQ.pack(opcode=int(opcode), src=PKG.SrcIo, line=line, offset=0, txn=txn,
                          mask_index=mask_index, io_full=int(io_full), age=age)
        msg = SimpleNamespace(opcode=int(opcode), addr=line << 6, txn=txn, order=self.io_enqueued)
        self.io_enqueued += 1
        self.req_queues[self.ports][pipe_of(line)].append((packed, msg, age))

    def enqueue_prefetch(self, line, port):
        """A prefetch from the prefetcher's queue, allocating under the mask of the given port."""
        age = self.cycle & 0xFFFF
        packed = REQ.pack(opcode=PKG.OpPrefetch, src=PKG.SrcPrefetch, line=line, mask_index=port, age=age)
        msg = SimpleNamespace(opcode=PKG.OpPrefetch, addr=line << 6, txn=0)
        self.req_queues[self.ports + 1][pipe_of(line)].append((packed, msg, age))

    def set_io_mask(self, io_class, mask):
        self.io_masks[io_class] = mask
        self._write("ctrl_bank_io_mask_i", pack_array(self.io_masks, PKG.NumWays))

    def commit_io(self, entry, strobe, words):
        """Queue the two commit beats of a write, with a 64-bit byte strobe over the line."""
        for beat in (0, 1):
            self.io_commits.append(IO_COMMIT.pack(entry=entry, beat=beat, strobe=(strobe >> (32 * beat)) & (2**32 - 1),
                                                  data=pack_beat(words, beat)))

    def _amo_held(self, src, queue):
        msg = queue[0][1]
        return (int(msg.opcode) == PKG.OpAtomic and src < self.ports
                and not (self.amo_order[src] and self.amo_order[src][0] is msg))

    def _io_held(self, src, queue):
        if src != self.ports or queue[0][1].opcode != PKG.OpIoWrite:
            return False
        if self.io_unaccepted is not None:
            return True
        # one write is offered at a time, the older when both pipes hold one at their heads
        writes = [other[0][1].order for other in self.req_queues[src]
                  if other and other[0][1].opcode == PKG.OpIoWrite]
        return queue[0][1].order != min(writes)

    def _io_popped(self, cycle, msg):
        if msg.opcode != PKG.OpIoWrite:
            return
        if self.io_unaccepted is not None:
            self.error(f"I/O write tag {msg.txn} popped before the acceptance of tag {self.io_unaccepted[1]}")
        self.io_unaccepted = (cycle, msg.txn)

    def _drive_io(self):
        if self.io_commits:
            self._write("io_bank_commit_valid_i", 1)
            self._write("io_bank_commit_i", self.io_commits[0])
        else:
            self._write("io_bank_commit_valid_i", 0)

    def _sample_io(self):
        cycle = self.cycle
        if self._read("bank_io_accept_valid_o"):
            txn = self._read("bank_io_accept_txn_o")
            if self.io_unaccepted is None or self.io_unaccepted[1] != txn:
                self.error(f"acceptance of I/O write tag {txn}, waiting {self.io_unaccepted}")
            else:
                self.io_accepts.append((cycle, txn))
                self.io_accepted_tags.add(txn)
            self.io_unaccepted = None
        if self._read("bank_io_ready_valid_o"):
            out = IO_READY.unpack(self._read("bank_io_ready_o"))
            if out.txn not in self.io_accepted_tags:
                self.error(f"ready of I/O write tag {out.txn} before its acceptance")
            self.io_accepted_tags.discard(out.txn)
            self.io_readies.append((cycle, out.txn, out.entry, Status(out.status)))
        if self.written.get("io_bank_commit_valid_i") and self._read("bank_io_commit_ready_o"):
            beat = IO_COMMIT.unpack(self.io_commits.popleft())
            if beat.beat:
                self.io_committed.append((cycle, beat.entry))

    def _io_beat(self, body):
        beats = self.io_beats.setdefault(body.txn, [])
        if len(beats) != body.beat:
            self.error(f"I/O read tag {body.txn} beat {body.beat} out of order")
        beats.append(body)
        if len(beats) == 2:
            del self.io_beats[body.txn]
            words = unpack_beat(beats[0].data) + unpack_beat(beats[1].data)
            poison = beats[0].poison | (beats[1].poison << WORDS_PER_BEAT)
            statuses = {Status(beat.status) for beat in beats}
            if len(statuses) != 1:
                self.error(f"I/O read tag {body.txn} beats carry different status {statuses}")
            self.io_reads.append((self.cycle, body.txn, words, poison, Status(beats[1].status)))

    # main loop

    async def _run(self):
        dut = self.dut
        clk = dut.clk_i
        while True:
            await FallingEdge(clk)
            self.cycle += 1
            for hook in list(self.hooks):
                hook(self.cycle)
            self._move_from_l1()
            self._drive()
            await ReadOnly()
            self._sample()
            self._deliver_to_l1()

    def _move_from_l1(self):
        for port, link in enumerate(self.links):
            due = self.credits_due[port]
            if self.init_done:
                for channel in ("req", "srsp"):
                    if due[channel]:
                        due[channel] -= 1
                        link.add_credit(channel)
            for channel in INBOUND:
                if link.take_return(channel):
                    self.l1_credits[port][channel] += 1
            if self.request_gate[port]():
                msg = link.next_message("req")
                if msg is not None:
                    self.enqueue_request(port, msg)
            msg = link.next_message("srsp")
            if msg is not None:
                self.srsp_queues[port].append(msg)

    def _write(self, name, value):
        # only changed inputs are written, because every write crosses into the simulator
        if self.written.get(name) != value:
            self.written[name] = value
            self._handle(name).value = value

    def _handle(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, name)
        return handle

    def _read(self, name):
        return int(self._handle(name).value)

    def _drive(self):
        valid = 0
        heads = 0
        width = REQ.width
        for src in range(self.sources):
            for pipe in range(PIPES):
                queue = self.req_queues[src][pipe]
                if queue and not self._io_held(src, queue) and not self._amo_held(src, queue):
                    index = src * PIPES + pipe
                    valid |= 1 << index
                    heads |= queue[0][0] << (index * width)
        self._write("ing_bank_req_valid_i", valid)
        self._write("ing_bank_req_i", heads)
        offers = 0
        for port in range(self.ports):
            if self.amo_order[port]:
                msg = self.amo_order[port][0]
                offers |= AMO.pack(operand=msg.operand, compare=msg.compare) << (port * AMO.width)
        self._write("ing_bank_amo_i", offers)

        srsp_valid = 0
        srsp_data = 0
        for port in range(self.ports):
            queue = self.srsp_queues[port]
            if queue and (self.srsp_presented[port] or self.srsp_valid[port]()):
                self.srsp_presented[port] = True
                msg = queue[0]
                srsp_valid |= 1 << port
                srsp_data |= SRSP.pack(opcode=int(msg.opcode), id=msg.id, beat=msg.beat, dirty=msg.dirty,
                                       keep_shared=msg.keep_shared, poison=msg.poison,
                                       data=msg.data) << (port * SRSP.width)

        self._write("ing_bank_srsp_valid_i", srsp_valid)
        self._write("ing_bank_srsp_i", srsp_data)

        self._write("egr_bank_rsp_ready_i", pack_array([int(self.rsp_ready()) for _ in range(PIPES)], 1))
        self._write("egr_bank_dat_ready_i", pack_array([int(ready()) for ready in self.dat_ready], 1))
        self._write("egr_bank_snp_ready_i", pack_array([int(ready()) for ready in self.snp_ready], 1))

        memory = self.memory
        memory.step(self.cycle)
        self._write("mem_bank_rd_ready_i", int(self.mem_rd_ready()))
        self._write("mem_bank_wr_ready_i", int(self.mem_wr_ready()))
        self._write("mem_bank_wdat_ready_i", int(self.mem_wdat_ready()))
        beat = memory.next_read_beat(self.cycle)
        if beat is None:
            self._write("mem_bank_rdat_valid_i", 0)
        else:
            entry, index, error, poison, data = beat
            self._write("mem_bank_rdat_valid_i", 1)
            self._write("mem_bank_rdat_i", RD_DAT.pack(entry=entry, beat=index, error=int(error), poison=poison,
                                                       data=data))
        done = memory.next_write_done(self.cycle)
        if done is None:
            self._write("mem_bank_wr_done_valid_i", 0)
        else:
            self._write("mem_bank_wr_done_valid_i", 1)
            self._write("mem_bank_wr_done_i", WR_DONE.pack(tag=done[0], error=int(done[1])))

        self._drive_io()
        self.maint.drive()

        if self.inject is not None:
            self._write("ctrl_bank_inject_i", INJECT.pack(self.inject))
            self.inject = None
        else:
            self._write("ctrl_bank_inject_i", 0)

    def _sample(self):
        cycle = self.cycle
        if not self.init_done and self._read("bank_init_done_o"):
            self.init_done = True

        # request pops
        pops = self._read("bank_ing_req_pop_o")
        if pops:
            if not self.init_done:
                self.error("request popped before bank_init_done_o")
            for src in range(self.sources):
                for pipe in range(PIPES):
                    if (pops >> (src * PIPES + pipe)) & 1:
                        queue = self.req_queues[src][pipe]
                        if not queue:
                            self.error(f"pop of empty queue src {src} pipe {pipe}")
                            continue
                        _, msg, _ = queue.popleft()
                        self.popped.append((cycle, src, msg))
                        if src < self.ports and int(msg.opcode) == PKG.OpAtomic:
                            if not (self.amo_order[src] and self.amo_order[src][0] is msg):
                                self.error(f"port {src} atomic txn {msg.txn} popped while not offered")
                            else:
                                self.amo_order[src].popleft()
                        if src == self.ports:
                            self._io_popped(cycle, msg)
                        if src < self.ports:
                            self.credits_due[src]["req"] += 1

        # snoop responses and acknowledgments
        srsp_ready = self._read("bank_ing_srsp_ready_o")
        srsp_valid = self.written["ing_bank_srsp_valid_i"]
        taken = srsp_ready & srsp_valid
        if taken:
            if not self.init_done:
                self.error("srsp accepted before bank_init_done_o")
            for port in range(self.ports):
                if (taken >> port) & 1:
                    self.srsp_queues[port].popleft()
                    self.srsp_presented[port] = False
                    self.credits_due[port]["srsp"] += 1

        # rsp outputs, one per pipe
        rsp_valid = self._read("bank_egr_rsp_valid_o")
        rsp_ready = self.written["egr_bank_rsp_ready_i"]
        if rsp_valid:
            outputs = self._read("bank_egr_rsp_o")
        for pipe in range(PIPES):
            name = f"rsp{pipe}"
            if (rsp_valid >> pipe) & 1:
                packed = (outputs >> (pipe * RSP.width)) & ((1 << RSP.width) - 1)
                self._check_stable(name, packed, True)
                if (rsp_ready >> pipe) & 1:
                    self.stalled.pop(name, None)
                    out = RSP.unpack(packed)
                    msg = RspMsg(RspOp(out.msg.opcode), out.msg.txn, out.msg.id, Status(out.msg.status), out.msg.data)
                    if msg.opcode in (RspOp.GRANT_M_NO_DATA, RspOp.WRITE_BACK_GO):
                        self._check_id(msg.opcode.name, msg.id)
                    self.responses.append((cycle, out.dst, msg))
                    self._to_port(out.dst, "rsp", msg)
            else:
                self._check_stable(name, None, False)

        # dat lanes
        dat_valid = self._read("bank_egr_dat_valid_o")
        dat_ready = self.written["egr_bank_dat_ready_i"]
        if dat_valid:
            lanes = self._read("bank_egr_dat_o")
        for pipe in range(PIPES):
            name = f"dat{pipe}"
            if (dat_valid >> pipe) & 1:
                packed = (lanes >> (pipe * DAT.width)) & ((1 << DAT.width) - 1)
                self._check_stable(name, packed, True)
                if (dat_ready >> pipe) & 1:
                    self.stalled.pop(name, None)
                    out = DAT.unpack(packed)
                    if out.to_io:
                        self._io_beat(out.msg)
                        continue
                    body = out.msg
                    msg = DatMsg(DatOp(body.opcode), body.txn, body.id, body.beat, Status(body.status), body.poison,
                                 body.data)
                    self._check_id(msg.opcode.name, msg.id)
                    self._to_port(out.dst, "dat", msg)
            else:
                self._check_stable(name, None, False)

        # snoops, one message multicast to a port vector
        snp_valid = self._read("bank_egr_snp_valid_o")
        if self.snoop_held is not None:
            held_packed, held_targets = self.snoop_held
            if snp_valid != held_targets or (snp_valid and self._read("bank_egr_snp_o") != held_packed):
                self.error(f"snoop changed before every target took it (targets {held_targets:#x}, now "
                           f"{snp_valid:#x})")
            self.snoop_held = None
        if snp_valid:
            packed = self._read("bank_egr_snp_o")
            snp_ready = self.written["egr_bank_snp_ready_i"]
            if snp_valid >> self.ports:
                self.error(f"snoop valid {snp_valid:#x} names a port beyond {self.ports}")
            out = SNP.unpack(packed)
            self._check_id("snoop", out.id)
            for port in range(self.ports):
                if (snp_valid >> port) & 1 and (snp_ready >> port) & 1:
                    self._to_port(port, "snp", SnpMsg(SnpOp(out.opcode), out.line, out.id))
            left = snp_valid & ~snp_ready
            if left:
                self.snoop_held = (packed, left)

        # memory
        self._sample_memory()
        self._sample_io()

        # control outputs
        events = self._read("bank_ctrl_events_o")
        if events:
            fields = EVENTS.unpack(events)
            for name, value in vars(fields).items():
                if value:
                    for bit in range(value.bit_length()):
                        if (value >> bit) & 1:
                            # replay bits are per pipe, pipe 0 lowest, and count by cause
                            index = bit % PKG.NumReplayCauses if name == "replay" else bit
                            key = (name, index)
                            self.event_totals[key] = self.event_totals.get(key, 0) + 1
                            for listener in self.event_listeners:
                                listener(name, index)
        if self._read("bank_ctrl_err_valid_o"):
            self.err_reports.append((cycle, ERR.unpack(self._read("bank_ctrl_err_o"))))

        self.maint.sample(cycle)

        for monitor in self.monitors:
            monitor(cycle)

    def _check_id(self, what, msg_id):
        entry = msg_id & ((1 << PKG.EntryW) - 1)
        if msg_id >> PKG.EntryW != self.bank:
            self.error(f"{what} id {msg_id:#x} names bank {msg_id >> PKG.EntryW}, not {self.bank}")
        elif entry >= self.trackers and not PKG.VictimIdBase <= entry < PKG.VictimIdBase + self.victims:
            self.error(f"{what} id {msg_id:#x} names neither a tracker nor a victim entry")

    def _sample_memory(self):
        cycle = self.cycle
        memory = self.memory
        if self._read("bank_mem_rd_valid_o"):
            packed = self._read("bank_mem_rd_o")
            self._check_stable("mem_rd", packed, True)
            if self.written["mem_bank_rd_ready_i"]:
                self.stalled.pop("mem_rd", None)
                out = RD_REQ.unpack(packed)
                if bank_of(out.line) != self.bank:
                    self.error(f"memory read of line {out.line:#x} from another bank")
                if out.entry >= self.trackers:
                    self.error(f"memory read entry {out.entry} beyond the tracker")
                memory.accept_read(cycle, out.line, out.entry)
        else:
            self._check_stable("mem_rd", None, False)
        if self._read("bank_mem_wr_valid_o"):
            packed = self._read("bank_mem_wr_o")
            self._check_stable("mem_wr", packed, True)
            if self.written["mem_bank_wr_ready_i"]:
                self.stalled.pop("mem_wr", None)
                out = WR_REQ.unpack(packed)
                if bank_of(out.line) != self.bank:
                    self.error(f"memory write of line {out.line:#x} from another bank")
                memory.accept_write(cycle, out.line, out.tag)
        else:
            self._check_stable("mem_wr", None, False)
        if self._read("bank_mem_wdat_valid_o"):
            packed = self._read("bank_mem_wdat_o")
            self._check_stable("mem_wdat", packed, True)
            if self.written["mem_bank_wdat_ready_i"]:
                self.stalled.pop("mem_wdat", None)
                out = WR_DAT.unpack(packed)
                memory.accept_beat(cycle, out.beat, out.poison, out.data)
        else:
            self._check_stable("mem_wdat", None, False)

    def _check_stable(self, name, packed, valid):
        # a valid that was not taken must stay, with the same payload
        previous = self.stalled.get(name)
        if previous is not None and (not valid or previous != packed):
            self.error(f"{name} dropped or changed before ready")
        if valid:
            self.stalled[name] = packed
        else:
            self.stalled.pop(name, None)

    def _to_port(self, port, channel, msg):
        if port >= self.ports:
            self.error(f"{channel} message for port {port} beyond {self.ports}")
            return
        if not self.init_done:
            self.error(f"{channel} message sent before bank_init_done_o")
        self.to_l1[port][channel].push(self.cycle, msg)
        for listener in self.message_listeners:
            listener(channel, msg)

    def _deliver_to_l1(self):
        # one transfer per channel and cycle, and only against a credit from the L1
        for port, link in enumerate(self.links):
            credits = self.l1_credits[port]
            for channel in INBOUND:
                if credits[channel]:
                    msg = self.to_l1[port][channel].pop_due(self.cycle)
                    if msg is not None:
                        credits[channel] -= 1
                        getattr(link, channel).append(msg)

    # queries

    def requests_waiting(self):
        return sum(len(queue) for queues in self.req_queues for queue in queues)

    def quiet(self):
        return (self.requests_waiting() == 0 and not any(self.srsp_queues) and self.memory.idle()
                and not self.io_commits and not self.io_beats
                and not any(len(pipe) for pipes in self.to_l1 for pipe in pipes.values())
                and not any(link.req or link.srsp or link.rsp or link.dat or link.snp for link in self.links))

    def events_of(self, name):
        """Pulses of one event over both pipes, or over every cause for replays."""
        return sum(count for (kind, _), count in self.event_totals.items() if kind == name)

    def check(self):
        errors = self.errors + self.memory.errors
        if errors:
            shown = "\n".join(str(error) for error in errors[:20])
            raise AssertionError(f"{len(errors)} boundary errors, first:\n{shown}")


# maintenance


class MaintLanes:
    """The engine side of the bank's maintenance lanes: one operation offered per pipe, returned ones
    offered again, then the drain of the victim writes, each step ended once the bank's busy flag has
    stayed low a few cycles."""

    IDLE_CYCLES = 4

    def __init__(self, adapter):
        self.adapter = adapter
        self.queues = [deque() for _ in range(PIPES)]
        self.in_flight = [0] * PIPES
        self.results = []
        self.retries = 0
        self.idle_cycles = 0
        self.busy_seen = 0
        self.drained = True
        self.drain_now = False

    def _note_busy(self, taken, in_flight):
        # a step ends once the busy flag, takes and operations in flight have all been quiet
        busy = self.adapter._read("bank_maint_busy_o")
        self.busy_seen += busy
        if self.drain_now:
            self.drained = True
            self.idle_cycles = 0
        elif busy or taken or in_flight:
            self.idle_cycles = 0
        else:
            self.idle_cycles += 1

    def clear(self):
        for queue in self.queues:
            queue.clear()
        self.in_flight = [0] * PIPES
        self.idle_cycles = 0
        self.drained = True
        self.drain_now = False

    def issue(self, opcode, line=None, set_index=None, way=None):
        if line is not None:
            op = {"opcode": int(opcode), "by_way": 0, "line": line, "way": 0}
            pipe = pipe_of(line)
        else:
            op = {"opcode": int(opcode), "by_way": 1, "line": set_index << 2, "way": way}
            pipe = set_index & 1
        self.queues[pipe].append(op)
        self.idle_cycles = 0
        self.drained = False

    def _quiet(self):
        return not any(self.queues) and not any(self.in_flight) and self.idle_cycles >= self.IDLE_CYCLES

    def idle(self):
        return self.drained and self._quiet()

    def drive(self):
        valid = 0
        ops = 0
        for pipe in range(PIPES):
            if self.queues[pipe]:
                valid |= 1 << pipe
                ops |= MAINT_OP.pack(self.queues[pipe][0]) << (pipe * MAINT_OP.width)
        self.adapter._write("maint_bank_valid_i", valid)
        self.adapter._write("maint_bank_op_i", ops)
        self.drain_now = not self.drained and self._quiet()
        self.adapter._write("maint_bank_drain_i", int(self.drain_now))

    def sample(self, cycle):
        adapter = self.adapter
        taken = adapter._read("bank_maint_take_o")
        valid = adapter.written["maint_bank_valid_i"]
        if taken & ~valid:
            adapter.error(f"maintenance take {taken:#x} without an operation offered ({valid:#x})")
        results = adapter._read("bank_maint_rsp_valid_o")
        retries = adapter._read("bank_maint_retry_o")
        returned = adapter._read("bank_maint_rsp_op_o") if results else 0
        for pipe in range(PIPES):
            if (taken >> pipe) & 1 and self.queues[pipe]:
                self.queues[pipe].popleft()
                self.in_flight[pipe] += 1
            if (results >> pipe) & 1:
                if not self.in_flight[pipe]:
                    adapter.error(f"maintenance result on pipe {pipe} with nothing in flight")
                    continue
                self.in_flight[pipe] -= 1
                op = MAINT_OP.unpack((returned >> (pipe * MAINT_OP.width)) & ((1 << MAINT_OP.width) - 1))
                retried = bool((retries >> pipe) & 1)
                self.results.append((cycle, pipe, op, retried))
                if retried:
                    self.retries += 1
                    self.queues[pipe].append(vars(op))
        self._note_busy(taken, any(self.in_flight))
