import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Lock, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from .axi_memory import AxiMemoryModel, Memory, MemoryConfig
from .io_master import DmaMaster
from .l1_model import L1Config, L1Model
from .port import CoherentPort
from .protocol import (
    NUM_PORTS,
    DatMsg,
    DatOp,
    RspMsg,
    RspOp,
    SnpMsg,
    SnpOp,
    Status,
    line_of,
)
from .reference import COMPLETION_BOUND, CheckFailure, ReferenceModel

CLOCK_PS = 2084
# decoded by index, because calling an IntEnum for every message is slow
SNP_OPS = tuple(SnpOp)
RSP_OPS = tuple(RspOp)
DAT_OPS = tuple(DatOp)
STATUSES = tuple(Status)


def _field(vector, port, width):
    return (vector >> (port * width)) & ((1 << width) - 1)


def _reader(handle):
    # read the GPI handle directly, because building a LogicArray for every wide read costs several times more
    sim = getattr(handle, "_handle", None)
    if sim is None:
        return lambda: int(handle.value)
    get = sim.get_signal_val_binstr
    name = getattr(handle, "_path", "signal")

    def read():
        text = get()
        try:
            return int(text, 2)
        except ValueError:
            raise ValueError(f"{name} is {text}, not a known value") from None

    return read


def _ports_set(vector):
    port = 0
    while vector:
        if vector & 1:
            yield port
        vector >>= 1
        port += 1


class PackedPorts:
    """Moves the eight coherent ports between their CoherentPort queues and the top's packed vectors."""

    REQ = (("opcode", 3), ("addr", 48), ("txn", 5), ("amo_op", 4), ("amo_size64", 1), ("operand", 64), ("compare", 64))
    SRSP = (("opcode", 2), ("id", 8), ("beat", 1), ("dirty", 1), ("keep_shared", 1), ("poison", 4), ("data", 256))
    RSP = ("opcode", "txn", "id", "status", "data")
    DAT = ("opcode", "txn", "id", "beat", "status", "poison", "data")
    SNP = ("opcode", "addr", "id")

    def __init__(self, dut, ports, count=NUM_PORTS):
        self.dut = dut
        self.ports = ports
        self.count = count
        self.req_in = {name: getattr(dut, f"l1_l2_req_{name}_i") for name, _ in self.REQ}
        self.srsp_in = {name: getattr(dut, f"l1_l2_srsp_{name}_i") for name, _ in self.SRSP}
        self.req_valid = dut.l1_l2_req_valid_i
        self.srsp_valid = dut.l1_l2_srsp_valid_i
        self.credit_in = {channel: getattr(dut, f"l1_l2_{channel}_credit_i") for channel in ("rsp", "dat", "snp")}
        self.req_credit = dut.l2_l1_req_credit_o
        self.srsp_credit = dut.l2_l1_srsp_credit_o
        self.rsp = {name: getattr(dut, f"l2_l1_rsp_{name}_o") for name in ("valid", *self.RSP)}
        self.dat = {name: getattr(dut, f"l2_l1_dat_{name}_o") for name in ("valid", *self.DAT)}
        self.snp = {name: getattr(dut, f"l2_l1_snp_{name}_o") for name in ("valid", *self.SNP)}
        self.read_req_credit = _reader(self.req_credit)
        self.read_srsp_credit = _reader(self.srsp_credit)
        self.read_rsp = {name: _reader(handle) for name, handle in self.rsp.items()}
        self.read_dat = {name: _reader(handle) for name, handle in self.dat.items()}
        self.read_snp = {name: _reader(handle) for name, handle in self.snp.items()}
        self.last = {}
        self.pending = []
        self.sent_req = []
        self.dat_beats = 0
        self.dat_beats_by_port = [0] * count
        self.rsp_messages = 0
        self.snoops = 0
        self.req_sent = 0
        self.srsp_sent = 0
        self.on_req = None
        self.on_dat = None
        self.on_rsp = None
        self.on_snp = None
        self.on_error = None

    def protocol_error(self, cycle, port, text):
        if self.on_error is not None:
            self.on_error(cycle, f"port {port}", f"undefined {text}")

    def _write(self, handle, value):
        # keyed by id, because hashing a cocotb handle runs Python code
        key = id(handle)
        if self.last.get(key) != value:
            handle.value = value
            self.last[key] = value

    def zero(self):
        for handle in [self.req_valid, self.srsp_valid, *self.credit_in.values(), *self.req_in.values(), *self.srsp_in.values()]:
            handle.value = 0
            self.last[id(handle)] = 0

    def drive(self):
        for handle, value in self.pending:
            self._write(handle, value)
        self.pending.clear()

    def sample(self, cycle):
        ports = self.ports
        credit = self.read_req_credit()
        if credit:
            for port in _ports_set(credit):
                ports[port].add_credit("req")
        credit = self.read_srsp_credit()
        if credit:
            for port in _ports_set(credit):
                ports[port].add_credit("srsp")

        # payloads are read only in a cycle with a valid message
        valid = self.read_snp["valid"]()
        if valid:
            opcode, addr, ids = (self.read_snp[name]() for name in self.SNP)
            for port in _ports_set(valid):
                raw = _field(opcode, port, 2)
                if raw >= len(SNP_OPS):
                    self.protocol_error(cycle, port, f"snp opcode {raw}")
                    continue
                line = line_of(_field(addr, port, 48))
                message = SnpMsg(SNP_OPS[raw], line, _field(ids, port, 8))
                ports[port].snp.append(message)
                self.snoops += 1
                if self.on_snp is not None:
                    self.on_snp(port, message, cycle)

        valid = self.read_rsp["valid"]()
        if valid:
            opcode, txn, ids, status, data = (self.read_rsp[name]() for name in self.RSP)
            for port in _ports_set(valid):
                raw = _field(opcode, port, 3)
                if raw >= len(RSP_OPS):
                    self.protocol_error(cycle, port, f"rsp opcode {raw}")
                    continue
                message = RspMsg(
                    RSP_OPS[raw],
                    _field(txn, port, 5),
                    _field(ids, port, 8),
                    STATUSES[_field(status, port, 2)],
                    _field(data, port, 64),
                )
                ports[port].rsp.append(message)
                self.rsp_messages += 1
                if self.on_rsp is not None:
                    self.on_rsp(port, message, cycle)

        valid = self.read_dat["valid"]()
        if valid:
            opcode, txn, ids, beat, status, poison, data = (self.read_dat[name]() for name in self.DAT)
            for port in _ports_set(valid):
                raw = _field(opcode, port, 2)
                if raw >= len(DAT_OPS):
                    self.protocol_error(cycle, port, f"dat opcode {raw}")
                    continue
                message = DatMsg(
                    DAT_OPS[raw],
                    _field(txn, port, 5),
                    _field(ids, port, 8),
                    _field(beat, port, 1),
                    STATUSES[_field(status, port, 2)],
                    _field(poison, port, 4),
                    _field(data, port, 256),
                )
                ports[port].dat.append(message)
                self.dat_beats += 1
                self.dat_beats_by_port[port] += 1
                if self.on_dat is not None:
                    self.on_dat(port, message, cycle)

    def _pack(self, channel, fields, valid_handle, payload):
        sent = []
        valid = 0
        values = None
        for port in range(self.count):
            link = self.ports[port]
            if not getattr(link, channel):
                continue
            message = link.next_message(channel)
            if message is None:
                continue
            if values is None:
                values = dict.fromkeys(payload, 0)
            valid |= 1 << port
            for name, width in fields:
                values[name] |= (getattr(message, name) & ((1 << width) - 1)) << (port * width)
            sent.append((port, message))
        self.pending.append((valid_handle, valid))
        if valid:
            for name, handle in payload.items():
                self.pending.append((handle, values[name]))
        return sent

    def prepare(self, cycle):
        for port, message in self._pack("req", self.REQ, self.req_valid, self.req_in):
            self.req_sent += 1
            if self.on_req is not None:
                self.on_req(port, message, cycle)
        self.srsp_sent += len(self._pack("srsp", self.SRSP, self.srsp_valid, self.srsp_in))

        for channel, handle in self.credit_in.items():
            pulses = 0
            for port in range(self.count):
                if self.ports[port].returns[channel] and self.ports[port].take_return(channel):
                    pulses |= 1 << port
            self.pending.append((handle, pulses))


class AxiPins:
    """Signal access for one memory master, reading payloads only when valid."""

    ADDRESS = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos")

    def __init__(self, dut, prefix):
        def signal(name):
            return getattr(dut, f"{prefix}_{name}")

        self.ar = {name: _reader(signal(f"ar{name}")) for name in self.ADDRESS}
        self.aw = {name: _reader(signal(f"aw{name}")) for name in self.ADDRESS}
        self.w = {name: _reader(signal(f"w{name}")) for name in ("data", "strb", "last", "user")}
        self.read_arvalid, self.read_awvalid, self.read_wvalid = (_reader(signal(f"{name}valid")) for name in ("ar", "aw", "w"))
        self.read_rready = _reader(signal("rready"))
        self.read_bready = _reader(signal("bready"))
        self.out = {
            name: signal(name)
            for name in ("arready", "awready", "wready", "rvalid", "rid", "rdata", "rresp", "rlast", "ruser", "bvalid", "bid", "bresp")
        }
        self.last = {}
        self.pending = {}

    def zero(self):
        for name, handle in self.out.items():
            handle.value = 0
            self.last[name] = 0

    def sample(self, drive):
        sampled = {
            "arvalid": self.read_arvalid(),
            "awvalid": self.read_awvalid(),
            "wvalid": self.read_wvalid(),
            "rready": self.read_rready() if drive["rvalid"] else 1,
            "bready": self.read_bready() if drive["bvalid"] else 1,
        }
        if sampled["arvalid"] and drive["arready"]:
            sampled["ar"] = {name: read() for name, read in self.ar.items()}
        if sampled["awvalid"] and drive["awready"]:
            sampled["aw"] = {name: read() for name, read in self.aw.items()}
        if sampled["wvalid"] and drive["wready"]:
            sampled["w"] = {name: read() for name, read in self.w.items()}
        return sampled

    def prepare(self, model: AxiMemoryModel):
        drive = model.drive
        values = self.pending
        values["arready"] = drive["arready"]
        values["awready"] = drive["awready"]
        values["wready"] = drive["wready"]
        values["rvalid"] = drive["rvalid"]
        if drive["rvalid"]:
            beat = model.r_beat
            values.update(rid=beat["id"], rdata=beat["data"], rresp=beat["resp"], rlast=beat["last"], ruser=beat["user"])
        values["bvalid"] = drive["bvalid"]
        if drive["bvalid"]:
            values.update(bid=model.b_out[1], bresp=model.b_out[2])

    def drive(self):
        last = self.last
        for name, value in self.pending.items():
            if last.get(name) != value:
                self.out[name].value = value
                last[name] = value
        self.pending.clear()


class TopEnv:
    def __init__(self, dut, l1_config: L1Config = None, memory_config: MemoryConfig = None, seed=1, bound=COMPLETION_BOUND):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.cycle = 0
        self.reference = ReferenceModel(bound=bound)
        self.reference.log = dut._log.error
        self.ports = [CoherentPort(f"port{index}") for index in range(NUM_PORTS)]
        configs = l1_config if isinstance(l1_config, (list, tuple)) else [l1_config or L1Config()] * NUM_PORTS
        self.l1s = [L1Model(index, self.ports[index], configs[index], self.reference, seed) for index in range(NUM_PORTS)]
        for l1 in self.l1s:
            l1.check_ids = True
        self.packed = PackedPorts(dut, self.ports)
        self.memory = Memory()
        self.axi = [
            AxiMemoryModel(f"m{index}", self.memory, memory_config or MemoryConfig(), seed * 10 + index, self.reference.error, index)
            for index in range(2)
        ]
        self.pins = [AxiPins(dut, f"m{index}_axi") for index in range(2)]
        self.in_reset = True
        self.hit_latency = {}
        self.latencies = []
        self.packed.on_req = self._req_sent
        self.packed.on_dat = self._dat_seen
        self.packed.on_error = self.reference.error
        self._loop = None
        self.apb = None
        self.apb_lock = Lock()
        self.cycle_hooks = []
        # called with the sampled outputs of both memory masters, before the memory models answer them
        self.memory_hooks = []
        self.waiters = []
        self.dma = None
        self.memory_watch = None

    # latency of first grant beat

    def _req_sent(self, port, message, cycle):
        self.hit_latency[(port, message.txn)] = cycle + 1

    def _dat_seen(self, port, message, cycle):
        start = self.hit_latency.pop((port, message.txn), None)
        if start is not None and message.beat == 0:
            self.latencies.append((port, message.txn, cycle - start))

    # start, reset and the cycle loop

    def _zero_inputs(self):
        dut = self.dut
        self.packed.zero()
        for pins in self.pins:
            pins.zero()
        for name in ("awvalid", "wvalid", "arvalid"):
            getattr(dut, f"s_io_axi_{name}").value = 0
        dut.s_io_axi_bready.value = 1
        dut.s_io_axi_rready.value = 1
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, f"s_apb_{name}").value = 0

    async def start(self, reset_cycles=8):
        self._zero_inputs()
        self.dut.rst_ni.value = 0
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_PS, unit="ps").start())
        await RisingEdge(self.dut.clk_i)
        self._loop = cocotb.start_soon(self._run())
        await self.reset(reset_cycles)

    async def reset(self, cycles=8):
        self.dut.rst_ni.value = 0
        self.in_reset = True
        for l1 in self.l1s:
            l1.reset()
        for model in self.axi:
            model.reset()
        self.reference.reset()
        if self.dma is not None:
            self.dma.reset()
        self.reference.memory = dict(self.memory.words)
        self.reference.poison = set(self.memory.poison)
        self.hit_latency.clear()
        self.latencies.clear()
        await self.cycles(cycles)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.in_reset = False
        if self.dma is not None:
            self.dma.live = True

    async def _run(self):
        # one callback per cycle: sample at the rising edge, before the block evaluates it, and
        # drive the next inputs, which cocotb applies once the edge has been evaluated
        edge = RisingEdge(self.dut.clk_i)
        while True:
            await edge
            self._advance()
            self.packed.drive()
            for pins in self.pins:
                pins.drive()
            self._wake()

    def _advance(self):
        cycle = self.cycle
        in_reset = self.in_reset
        if not in_reset:
            self.packed.sample(cycle)
        sampled = [pins.sample(model.drive) for pins, model in zip(self.pins, self.axi)]
        if self.memory_watch is not None:
            self.memory_watch(sampled, cycle)
        for l1 in self.l1s:
            l1.step(cycle)
        for hook in self.memory_hooks:
            hook(cycle, sampled)
        for model, values in zip(self.axi, sampled):
            if in_reset:
                drive = model.drive
                for name in drive:
                    drive[name] = 0
            else:
                model.step(cycle, values)
        self.packed.prepare(cycle)
        for pins, model in zip(self.pins, self.axi):
            pins.prepare(model)
        if self.dma is not None and not in_reset:
            self._sample_io(cycle)
        for hook in self.cycle_hooks:
            hook(cycle)
        if cycle % 10_000 == 0 and cycle:
            self.dut._log.info(
                f"cycle {cycle}: {self.reference.completed} requests completed, {len(self.reference.outstanding)} open, "
                f"{self.packed.dat_beats} grant beats, {sum(model.read_bursts for model in self.axi)} memory reads"
            )
        if cycle % 64 == 0:
            try:
                self.reference.watchdog(cycle)
                if self.dma is not None:
                    self.dma.watchdog(cycle, self.reference.bound)
            except CheckFailure:
                self.dut._log.error(self.pending_summary())
                raise
        self.cycle += 1

    # waiting, woken by the cycle loop once it has handled the edge

    def _wake(self):
        if not self.waiters:
            return
        cycle = self.cycle
        waiting = []
        for waiter in self.waiters:
            condition, deadline, event, _ = waiter
            met = condition is not None and bool(condition())
            if met or cycle >= deadline:
                waiter[3] = met
                event.set()
            else:
                waiting.append(waiter)
        self.waiters = waiting

    async def wait_for(self, condition, limit):
        """Wait until condition() holds after a cycle, for at most limit cycles, and return whether it held."""
        waiter = [condition, self.cycle + limit, Event(), False]
        self.waiters.append(waiter)
        await waiter[2].wait()
        return waiter[3]

    async def cycles(self, count):
        if count > 0:
            await self.wait_for(None, count)

    def idle(self):
        return (
            all(l1.program is None and l1.idle() for l1 in self.l1s)
            and all(model.idle() for model in self.axi)
            and not any(port.rsp or port.dat or port.snp for port in self.ports)
            and (self.dma is None or self.dma.idle())
        )

    async def wait_idle(self, limit=COMPLETION_BOUND, settle=40):
        quiet = [0]
        reference = self.reference

        def settled():
            quiet[0] = quiet[0] + 1 if self.idle() else 0
            return quiet[0] >= settle or bool(reference.errors)

        if await self.wait_for(settled, limit):
            self.check()
            return
        self.dut._log.error(self.pending_summary())
        raise CheckFailure(f"not idle after {limit} cycles")

    async def wait_started(self, limit=2_000):
        def started():
            return all(port.credits["req"] > 0 or l1.started for port, l1 in zip(self.ports, self.l1s))

        if not await self.wait_for(started, limit):
            raise CheckFailure(f"no req credit on every port within {limit} cycles of reset")

    async def execute(self, port, op, limit=COMPLETION_BOUND):
        self.l1s[port].submit(op)
        if await self.wait_for(lambda: op.done, limit):
            return op
        self.dut._log.error(self.pending_summary())
        raise CheckFailure(f"{op.kind} {op.addr:#x} on port {port} not done after {limit} cycles")

    def pending_summary(self):
        lines = []
        for (port, txn), (start, opcode, line) in sorted(self.reference.outstanding.items(), key=lambda item: item[1][0])[:12]:
            lines.append(f"  l1[{port}] txn {txn} {opcode.name} line {line:#x} since cycle {start}")
        for model in self.axi:
            lines.append(f"  {model.name}: {len(model.reads)} reads waiting, {len(model.writes_open)} lines with writes open")
        return "outstanding at cycle %d:\n%s" % (self.cycle, "\n".join(lines))

    # control port

    # One access at a time, because the APB master hands a read result to whichever read
    # collects it first and drops the others, so concurrent readers would hang.

    async def read_register(self, offset):
        async with self.apb_lock:
            value = await self._control().read(offset)
        return value if isinstance(value, int) else int.from_bytes(value, "little")

    async def write_register(self, offset, value):
        async with self.apb_lock:
            await self._control().write(offset, value)

    def _control(self):
        if self.apb is None:
            self.apb = ApbMaster(ApbBus.from_prefix(self.dut, "s_apb"), self.dut.clk_i)
        return self.apb

    def poison_word(self, addr):
        self.memory.poison.add(addr & ~7)
        self.reference.poison.add(addr & ~7)

    # memory accesses per line, for the maintenance and way-partition checks

    def watch_memory(self, on_access=None):
        """Counts the AR and AW transfers of each line from now on and passes each to on_access(kind, line, cycle)."""
        self.line_reads = Counter()
        self.line_writes = Counter()
        channels = (("ar", "read", self.line_reads), ("aw", "write", self.line_writes))

        def watch(sampled, cycle):
            for values in sampled:
                for channel, kind, counts in channels:
                    fields = values.get(channel)
                    if fields is not None:
                        line = line_of(fields["addr"])
                        counts[line] += 1
                        if on_access is not None:
                            on_access(kind, line, cycle)

        self.memory_watch = watch

    # DMA engine on the I/O slave, off unless a test enables it

    def enable_dma(self, seed=None, io_class=0):
        self.dma = DmaMaster(
            self.dut,
            self.dut.clk_i,
            self.dut.rst_ni,
            self.reference,
            lambda: self.cycle,
            self.wait_for,
            seed=self.seed * 31 + 5 if seed is None else seed,
            io_class=io_class,
        )
        self.dma.live = not self.in_reset
        # a DMA read is checked against every value its line held while it was open
        self.reference.history = max(self.reference.history, 256)
        names = ("awvalid", "awready", "wvalid", "wready", "arvalid", "arready", "rvalid", "rready", "bvalid", "bready")
        self._io_pins = [_reader(getattr(self.dut, f"s_io_axi_{name}")) for name in names]
        self.io_beats = {"aw": [], "w": [], "ar": [], "r": [], "b": []}
        return self.dma

    def _sample_io(self, cycle):
        pins = self._io_pins
        beats = self.io_beats
        for index, channel in enumerate(("aw", "w", "ar", "r", "b")):
            if pins[2 * index]() and pins[2 * index + 1]():
                beats[channel].append(cycle)

    def check(self):
        self.reference.assert_clean()

    def report(self, name, value, target, comparison=">="):
        met = value >= target if comparison == ">=" else value <= target
        line = f"figure: {name} = {value:.3f} (target {comparison} {target}) [make test]"
        self.dut._log.info(line)
        print(line, flush=True)
        return met
