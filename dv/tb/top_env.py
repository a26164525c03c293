import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from .axi_memory import AxiMemoryModel, Memory, MemoryConfig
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


def _field(vector, port, width):
    return (vector >> (port * width)) & ((1 << width) - 1)


def _read(handle) -> int:
    return int(handle.value)


class PackedPorts:
    """Moves the eight coherent ports between their CoherentPort queues and the top's packed vectors."""

    REQ = (("opcode", 3), ("addr", 48), ("txn", 5), ("amo_op", 4), ("amo_size64", 1), ("operand", 64), ("compare", 64))
    SRSP = (("opcode", 2), ("id", 8), ("beat", 1), ("dirty", 1), ("keep_shared", 1), ("poison", 4), ("data", 256))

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
        self.rsp = {name: getattr(dut, f"l2_l1_rsp_{name}_o") for name in ("valid", "opcode", "txn", "id", "status", "data")}
        self.dat = {
            name: getattr(dut, f"l2_l1_dat_{name}_o") for name in ("valid", "opcode", "txn", "id", "beat", "status", "poison", "data")
        }
        self.snp = {name: getattr(dut, f"l2_l1_snp_{name}_o") for name in ("valid", "opcode", "addr", "id")}
        self.last = {}
        self.pending = {}
        self.sent_req = []
        self.dat_beats = 0
        self.dat_beats_by_port = [0] * count
        self.rsp_messages = 0
        self.snoops = 0
        self.req_sent = 0
        self.srsp_sent = 0
        self.on_req = None
        self.on_dat = None
        self.on_error = None

    def protocol_error(self, cycle, port, text):
        if self.on_error is not None:
            self.on_error(cycle, f"port {port}", f"undefined {text}")

    def _write(self, handle, value):
        if self.last.get(handle) != value:
            handle.value = value
            self.last[handle] = value

    def zero(self):
        for handle in [self.req_valid, self.srsp_valid, *self.credit_in.values(), *self.req_in.values(), *self.srsp_in.values()]:
            handle.value = 0
            self.last[handle] = 0

    def drive(self):
        for handle, value in self.pending.items():
            self._write(handle, value)

    def sample(self, cycle):
        ports = self.ports
        credit = _read(self.req_credit)
        if credit:
            for port in range(self.count):
                if credit >> port & 1:
                    ports[port].add_credit("req")
        credit = _read(self.srsp_credit)
        if credit:
            for port in range(self.count):
                if credit >> port & 1:
                    ports[port].add_credit("srsp")

        valid = _read(self.snp["valid"])
        if valid:
            opcode, addr, ids = (_read(self.snp[name]) for name in ("opcode", "addr", "id"))
            for port in range(self.count):
                if valid >> port & 1:
                    raw = _field(opcode, port, 2)
                    if raw > max(SnpOp):
                        self.protocol_error(cycle, port, f"snp opcode {raw}")
                        continue
                    line = line_of(_field(addr, port, 48))
                    ports[port].snp.append(SnpMsg(SnpOp(_field(opcode, port, 2)), line, _field(ids, port, 8)))
                    self.snoops += 1

        valid = _read(self.rsp["valid"])
        if valid:
            opcode, txn, ids, status, data = (_read(self.rsp[name]) for name in ("opcode", "txn", "id", "status", "data"))
            for port in range(self.count):
                if valid >> port & 1:
                    raw = _field(opcode, port, 3)
                    if raw > max(RspOp):
                        self.protocol_error(cycle, port, f"rsp opcode {raw}")
                        continue
                    message = RspMsg(
                        RspOp(raw),
                        _field(txn, port, 5),
                        _field(ids, port, 8),
                        Status(_field(status, port, 2)),
                        _field(data, port, 64),
                    )
                    ports[port].rsp.append(message)
                    self.rsp_messages += 1

        valid = _read(self.dat["valid"])
        if valid:
            fields = {name: _read(self.dat[name]) for name in ("opcode", "txn", "id", "beat", "status", "poison", "data")}
            for port in range(self.count):
                if valid >> port & 1:
                    raw = _field(fields["opcode"], port, 2)
                    if raw > max(DatOp):
                        self.protocol_error(cycle, port, f"dat opcode {raw}")
                        continue
                    message = DatMsg(
                        DatOp(raw),
                        _field(fields["txn"], port, 5),
                        _field(fields["id"], port, 8),
                        _field(fields["beat"], port, 1),
                        Status(_field(fields["status"], port, 2)),
                        _field(fields["poison"], port, 4),
                        _field(fields["data"], port, 256),
                    )
                    ports[port].dat.append(message)
                    self.dat_beats += 1
                    self.dat_beats_by_port[port] += 1
                    if self.on_dat is not None:
                        self.on_dat(port, message, cycle)

    def prepare(self, cycle):
        ports = self.ports
        pending = {}
        valid = 0
        values = {name: 0 for name, _ in self.REQ}
        for port in range(self.count):
            message = ports[port].next_message("req")
            if message is not None:
                valid |= 1 << port
                for name, width in self.REQ:
                    values[name] |= (int(getattr(message, name)) & ((1 << width) - 1)) << (port * width)
                self.req_sent += 1
                if self.on_req is not None:
                    self.on_req(port, message, cycle)
        pending[self.req_valid] = valid
        if valid:
            for name, _ in self.REQ:
                pending[self.req_in[name]] = values[name]

        valid = 0
        values = {name: 0 for name, _ in self.SRSP}
        for port in range(self.count):
            message = ports[port].next_message("srsp")
            if message is not None:
                valid |= 1 << port
                for name, width in self.SRSP:
                    values[name] |= (int(getattr(message, name)) & ((1 << width) - 1)) << (port * width)
                self.srsp_sent += 1
        pending[self.srsp_valid] = valid
        if valid:
            for name, _ in self.SRSP:
                pending[self.srsp_in[name]] = values[name]

        for channel, handle in self.credit_in.items():
            pulses = 0
            for port in range(self.count):
                if ports[port].take_return(channel):
                    pulses |= 1 << port
            pending[handle] = pulses
        self.pending = pending


class AxiPins:
    """Signal access for one memory master, reading payloads only when valid."""

    ADDRESS = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos")

    def __init__(self, dut, prefix):
        def signal(name):
            return getattr(dut, f"{prefix}_{name}")

        self.ar = {name: signal(f"ar{name}") for name in self.ADDRESS}
        self.aw = {name: signal(f"aw{name}") for name in self.ADDRESS}
        self.w = {name: signal(f"w{name}") for name in ("data", "strb", "last", "user")}
        self.valid = {name: signal(f"{name}valid") for name in ("ar", "aw", "w")}
        self.rready = signal("rready")
        self.bready = signal("bready")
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
            "arvalid": _read(self.valid["ar"]),
            "awvalid": _read(self.valid["aw"]),
            "wvalid": _read(self.valid["w"]),
            "rready": _read(self.rready) if drive["rvalid"] else 1,
            "bready": _read(self.bready) if drive["bvalid"] else 1,
        }
        if sampled["arvalid"] and drive["arready"]:
            sampled["ar"] = {name: _read(handle) for name, handle in self.ar.items()}
        if sampled["awvalid"] and drive["awready"]:
            sampled["aw"] = {name: _read(handle) for name, handle in self.aw.items()}
        if sampled["wvalid"] and drive["wready"]:
            sampled["w"] = {name: _read(handle) for name, handle in self.w.items()}
        return sampled

    def prepare(self, model: AxiMemoryModel):
        drive = model.drive
        values = {"arready": drive["arready"], "awready": drive["awready"], "wready": drive["wready"]}
        values["rvalid"] = drive["rvalid"]
        if drive["rvalid"]:
            beat = model.r_beat
            values.update(rid=beat["id"], rdata=beat["data"], rresp=beat["resp"], rlast=beat["last"], ruser=beat["user"])
        values["bvalid"] = drive["bvalid"]
        if drive["bvalid"]:
            values.update(bid=model.b_out[1], bresp=model.b_out[2])
        self.pending = values

    def drive(self):
        for name, value in self.pending.items():
            if self.last.get(name) != value:
                self.out[name].value = value
                self.last[name] = value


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
        self.cycle_hooks = []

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
        self.reference.memory = dict(self.memory.words)
        self.reference.poison = set(self.memory.poison)
        self.hit_latency.clear()
        self.latencies.clear()
        await self.cycles(cycles)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.in_reset = False

    async def _run(self):
        clock = self.dut.clk_i
        while True:
            await FallingEdge(clock)
            self.packed.drive()
            for pins in self.pins:
                pins.drive()
            await ReadOnly()
            self._advance()

    def _advance(self):
        cycle = self.cycle
        if not self.in_reset:
            self.packed.sample(cycle)
        sampled = [pins.sample(model.drive) for pins, model in zip(self.pins, self.axi)]
        for l1 in self.l1s:
            l1.step(cycle)
        for model, values in zip(self.axi, sampled):
            if not self.in_reset:
                model.step(cycle, values)
        if self.in_reset:
            for model in self.axi:
                for name in model.drive:
                    model.drive[name] = 0
        self.packed.prepare(cycle)
        for pins, model in zip(self.pins, self.axi):
            pins.prepare(model)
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
            except CheckFailure:
                self.dut._log.error(self.pending_summary())
                raise
        self.cycle += 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    # waiting

    def idle(self):
        return (
            all(l1.program is None and l1.idle() for l1 in self.l1s)
            and all(model.idle() for model in self.axi)
            and not any(port.rsp or port.dat or port.snp for port in self.ports)
        )

    async def wait_idle(self, limit=COMPLETION_BOUND, settle=40):
        quiet = 0
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            quiet = quiet + 1 if self.idle() else 0
            if quiet >= settle:
                return
            if self.reference.errors:
                self.check()
        self.dut._log.error(self.pending_summary())
        raise CheckFailure(f"not idle after {limit} cycles")

    async def wait_started(self, limit=2_000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if all(port.credits["req"] > 0 or l1.started for port, l1 in zip(self.ports, self.l1s)):
                return
        raise CheckFailure(f"no req credit on every port within {limit} cycles of reset")

    async def execute(self, port, op, limit=COMPLETION_BOUND):
        self.l1s[port].submit(op)
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if op.done:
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

    async def read_register(self, offset):
        if self.apb is None:
            self.apb = ApbMaster(ApbBus.from_prefix(self.dut, "s_apb"), self.dut.clk_i)
        value = await self.apb.read(offset)
        return value if isinstance(value, int) else int.from_bytes(value, "little")

    async def write_register(self, offset, value):
        if self.apb is None:
            self.apb = ApbMaster(ApbBus.from_prefix(self.dut, "s_apb"), self.dut.clk_i)
        await self.apb.write(offset, value)

    def poison_word(self, addr):
        self.memory.poison.add(addr & ~7)
        self.reference.poison.add(addr & ~7)

    def check(self):
        self.reference.assert_clean()

    def report(self, name, value, target, comparison=">="):
        met = value >= target if comparison == ">=" else value <= target
        line = f"figure: {name} = {value:.3f} (target {comparison} {target}) [make test]"
        self.dut._log.info(line)
        print(line, flush=True)
        return met
