import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiBus, AxiRam

from messages import L2_REQ_CREDITS, L2_SRSP_CREDITS, bank_of, field

L1_CREDITS = 4
INIT_LIMIT = 5000
INIT_WALK = 256
HIT_LATENCY_LIMIT = 14
MEMORY_BYTES = 1 << 20

REQ_READ_SHARED = 0
REQ_EVICT = 4
RSP_EVICT_ACK = 3
DAT_GRANT_E = 1
SRSP_COMP_ACK = 2
STATUS_OK = 0
ERR_KIND_PROTOCOL = 4
REG_ERR_INFO = 0x0088
REG_ERR_ADDR_LO = 0x008C
REG_CNT_PROTOCOL_ERR = 0x00B0


def bit(handle, index):
    return (int(handle.value) >> index) & 1


class PortSignals:
    """Per-port view of the packed port arrays, written as whole vectors once a cycle."""

    def __init__(self, dut, ports):
        self.dut = dut
        self.req = [None] * ports
        self.srsp = [None] * ports
        self.credits = {name: [0] * ports for name in ("rsp", "dat", "snp")}

    def drive(self):
        dut = self.dut
        fields = {
            "l1_l2_req_valid_i": (1, lambda r: 1),
            "l1_l2_req_opcode_i": (3, lambda r: r["opcode"]),
            "l1_l2_req_addr_i": (48, lambda r: r["addr"]),
            "l1_l2_req_txn_i": (5, lambda r: r["txn"]),
        }
        for name, (width, get) in fields.items():
            value = 0
            for port, request in enumerate(self.req):
                if request is not None:
                    value |= get(request) << (port * width)
            getattr(dut, name).value = value
        srsp_fields = {
            "l1_l2_srsp_valid_i": (1, lambda s: 1),
            "l1_l2_srsp_opcode_i": (2, lambda s: s["opcode"]),
            "l1_l2_srsp_id_i": (8, lambda s: s["id"]),
        }
        for name, (width, get) in srsp_fields.items():
            value = 0
            for port, flit in enumerate(self.srsp):
                if flit is not None:
                    value |= get(flit) << (port * width)
            getattr(dut, name).value = value
        for name in ("rsp", "dat", "snp"):
            getattr(dut, f"l1_l2_{name}_credit_i").value = sum(
                credit << port for port, credit in enumerate(self.credits[name])
            )


class L1Stub:
    """Just enough of an l1 to open the port, send a request and sink what comes back."""

    def __init__(self, port):
        self.port = port
        self.req_credits = 0
        self.req_credits_seen = False
        self.srsp_credits = 0
        self.initial_left = {"rsp": L1_CREDITS, "dat": L1_CREDITS, "snp": L1_CREDITS}
        self.returns = {"rsp": 0, "dat": 0, "snp": 0}
        self.requests = deque()
        self.flits = deque()
        self.rsp = deque()
        self.dat = deque()
        self.snp = deque()
        self.sent_cycle = {}


class Top:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        ports = int(dut.Ports.value)
        self.signals = PortSignals(dut, ports)
        self.l1 = [L1Stub(port) for port in range(ports)]
        self.init_cycle = None
        self.credit_before_init = False

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            for stub in self.l1:
                port = stub.port
                self.signals.req[port] = None
                if stub.requests and stub.req_credits:
                    request = stub.requests.popleft()
                    stub.req_credits -= 1
                    stub.sent_cycle[request["txn"]] = self.cycle
                    self.signals.req[port] = request
                self.signals.srsp[port] = None
                if stub.flits and stub.srsp_credits:
                    stub.srsp_credits -= 1
                    self.signals.srsp[port] = stub.flits.popleft()
                for name in ("rsp", "dat", "snp"):
                    pulse = 0
                    if stub.returns[name]:
                        stub.returns[name] -= 1
                        pulse = 1
                    elif stub.req_credits_seen and stub.initial_left[name]:
                        stub.initial_left[name] -= 1
                        pulse = 1
                    self.signals.credits[name][port] = pulse
            self.signals.drive()
            await ReadOnly()
            self.sample()
            self.cycle += 1

    def sample(self):
        dut = self.dut
        for stub in self.l1:
            port = stub.port
            req_credit = bit(dut.l2_l1_req_credit_o, port)
            srsp_credit = bit(dut.l2_l1_srsp_credit_o, port)
            if (req_credit or srsp_credit) and self.init_cycle is None:
                self.init_cycle = self.cycle
            stub.req_credits += req_credit
            stub.srsp_credits += srsp_credit
            stub.req_credits_seen = stub.req_credits_seen or bool(req_credit)
            if bit(dut.l2_l1_rsp_valid_o, port):
                stub.rsp.append(dict(
                    opcode=field(int(dut.l2_l1_rsp_opcode_o.value), port, 3),
                    txn=field(int(dut.l2_l1_rsp_txn_o.value), port, 5),
                    id=field(int(dut.l2_l1_rsp_id_o.value), port, 8),
                    status=field(int(dut.l2_l1_rsp_status_o.value), port, 2),
                    cycle=self.cycle,
                ))
                stub.returns["rsp"] += 1
            if bit(dut.l2_l1_dat_valid_o, port):
                stub.dat.append(dict(
                    opcode=field(int(dut.l2_l1_dat_opcode_o.value), port, 2),
                    txn=field(int(dut.l2_l1_dat_txn_o.value), port, 5),
                    id=field(int(dut.l2_l1_dat_id_o.value), port, 8),
                    beat=bit(dut.l2_l1_dat_beat_o, port),
                    status=field(int(dut.l2_l1_dat_status_o.value), port, 2),
                    poison=field(int(dut.l2_l1_dat_poison_o.value), port, 4),
                    data=field(int(dut.l2_l1_dat_data_o.value), port, 256),
                    cycle=self.cycle,
                ))
                stub.returns["dat"] += 1
            if bit(dut.l2_l1_snp_valid_o, port):
                stub.snp.append(dict(
                    opcode=field(int(dut.l2_l1_snp_opcode_o.value), port, 2),
                    addr=field(int(dut.l2_l1_snp_addr_o.value), port, 48),
                    id=field(int(dut.l2_l1_snp_id_o.value), port, 8),
                ))
                stub.returns["snp"] += 1


async def start(dut):
    dut.rst_ni.value = Immediate(0)
    for name in ("req_valid", "req_opcode", "req_addr", "req_txn", "req_amo_op", "req_amo_size64",
                 "req_operand", "req_compare", "rsp_credit", "dat_credit", "snp_credit",
                 "srsp_valid", "srsp_opcode", "srsp_id", "srsp_beat", "srsp_dirty",
                 "srsp_keep_shared", "srsp_poison", "srsp_data"):
        getattr(dut, f"l1_l2_{name}_i").value = Immediate(0)
    for name in ("paddr", "psel", "penable", "pwrite", "pwdata", "pstrb", "pprot"):
        getattr(dut, f"s_apb_{name}").value = Immediate(0)
    for name in ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot",
                 "awqos", "awuser", "awvalid", "wdata", "wstrb", "wlast", "wvalid", "bready",
                 "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot",
                 "arqos", "aruser", "arvalid", "rready"):
        getattr(dut, f"s_io_axi_{name}").value = Immediate(0)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())


async def wait_for(top, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await FallingEdge(top.dut.clk_i)
    raise AssertionError(f"timed out waiting for {what}")


async def read_line(top, stub, addr, txn, memory):
    """ReadShared with no other holder: GrantE in two beats, then the acknowledgment."""
    stub.requests.append(dict(opcode=REQ_READ_SHARED, addr=addr, txn=txn))
    await wait_for(top, lambda: len(stub.dat) >= 2, 2000, f"grant of {addr:#x}")
    beats = [stub.dat.popleft(), stub.dat.popleft()]
    for index, beat in enumerate(beats):
        assert beat["opcode"] == DAT_GRANT_E and beat["txn"] == txn, f"grant {beat}"
        assert beat["beat"] == index and beat["status"] == STATUS_OK and beat["poison"] == 0
        expect = int.from_bytes(memory[addr + 32 * index: addr + 32 * index + 32], "little")
        assert beat["data"] == expect, f"data of {addr:#x} beat {index}"
    assert beats[0]["id"] == beats[1]["id"]
    stub.flits.append(dict(opcode=SRSP_COMP_ACK, id=beats[0]["id"]))
    return beats[0]["cycle"] - stub.sent_cycle[txn]


async def bring_up(dut, rng):
    """Reset the block with memory models behind both masters and wait for every credit."""
    await start(dut)
    memory_image = bytes(rng.getrandbits(8) for _ in range(MEMORY_BYTES))
    for prefix in ("m0_axi", "m1_axi"):
        ram = AxiRam(AxiBus.from_prefix(dut, prefix), dut.clk_i, dut.rst_ni,
                     reset_active_level=False, size=MEMORY_BYTES)
        ram.write(0, memory_image)
    top = Top(dut)
    top.task = cocotb.start_soon(top.run())
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await wait_for_credits(top)
    return top, memory_image


async def wait_for_credits(top):
    def opened():
        return all(stub.req_credits == L2_REQ_CREDITS and stub.srsp_credits == L2_SRSP_CREDITS
                   for stub in top.l1)

    await wait_for(top, opened, INIT_LIMIT, "initial credits")
    assert top.init_cycle >= INIT_WALK, f"credits at cycle {top.init_cycle}, before initialisation"


def line_per_bank(rng):
    lines = {}
    while len(lines) < 4:
        line = rng.randrange(MEMORY_BYTES >> 6)
        lines.setdefault(bank_of(line), line)
    return lines


@cocotb.test()
async def ports_open_and_hit_latency(dut):
    rng = random.Random(8)
    top, memory_image = await bring_up(dut, rng)
    dut._log.info("initial credits out at cycle %d", top.init_cycle)

    # one line per bank from a different port: a miss, an evict, then a hit
    worst = 0
    for bank, line in sorted(line_per_bank(rng).items()):
        stub = top.l1[(2 * bank + 1) % len(top.l1)]
        addr = line << 6
        await read_line(top, stub, addr, 1, memory_image)
        stub.requests.append(dict(opcode=REQ_EVICT, addr=addr, txn=2))
        await wait_for(top, lambda: stub.rsp, 500, f"evict ack of {addr:#x}")
        assert stub.rsp.popleft()["opcode"] == RSP_EVICT_ACK
        latency = await read_line(top, stub, addr, 3, memory_image)
        dut._log.info("bank %d hit: first beat %d cycles after acceptance", bank, latency)
        worst = max(worst, latency)
        stub.requests.append(dict(opcode=REQ_EVICT, addr=addr, txn=4))
        await wait_for(top, lambda: stub.rsp, 500, f"evict ack of {addr:#x}")
        stub.rsp.popleft()
    assert worst <= HIT_LATENCY_LIMIT, f"hit latency {worst} cycles"


@cocotb.test()
async def undefined_opcode_logged(dut):
    """An undefined request is dropped, its credit comes back and the error log names the port."""
    top, _ = await bring_up(dut, random.Random(10))
    apb = ApbMaster(Apb4Bus.from_prefix(dut, "s_apb"), dut.clk_i)

    ports = len(top.l1)
    first = 0x12340 | (5 << 6)
    top.l1[0].requests.append(dict(opcode=6, addr=first, txn=9))
    top.l1[ports - 1].requests.append(dict(opcode=7, addr=0x56780, txn=10))
    await ClockCycles(dut.clk_i, 20)
    for stub in top.l1:
        assert stub.req_credits == L2_REQ_CREDITS, f"port {stub.port} lost a req credit"
        assert not stub.rsp and not stub.dat and not stub.snp, "answer to a dropped request"

    info = await read_register(apb, REG_ERR_INFO)
    assert info & 1, "no error captured"
    assert (info >> 4) & 7 == ERR_KIND_PROTOCOL, f"error kind in {info:#x}"
    assert (info >> 16) & 7 in (0, ports - 1), f"error port in {info:#x}"
    address = await read_register(apb, REG_ERR_ADDR_LO)
    expect = first if (info >> 16) & 7 == 0 else 0x56780
    assert address == expect & ~63, f"error address {address:#x}"
    assert await read_register(apb, REG_CNT_PROTOCOL_ERR) == 2, "protocol error count"


async def read_register(apb, offset):
    value = await apb.read(offset)
    return int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else int(value)


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with misses in flight discards them, and the ports reopen after initialisation."""
    rng = random.Random(11)
    top, memory_image = await bring_up(dut, rng)
    lines = list(line_per_bank(rng).values())
    for stub in top.l1:
        stub.requests.append(dict(opcode=REQ_READ_SHARED, addr=rng.choice(lines) << 6, txn=1))
    await ClockCycles(dut.clk_i, rng.randrange(5, 40))

    # reset away from a clock edge, with the l1s reset alongside
    await FallingEdge(dut.clk_i)
    await Timer(500, unit="ps")
    dut.rst_ni.value = 0
    top.task.cancel()
    top = Top(dut)
    top.task = cocotb.start_soon(top.run())
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    # the i/o slave is asked in the first cycle after reset and takes the address once
    # initialisation ends
    dut.s_io_axi_arid.value = 3
    dut.s_io_axi_araddr.value = 0x3000
    dut.s_io_axi_arlen.value = 1
    dut.s_io_axi_arsize.value = 4
    dut.s_io_axi_arburst.value = 1
    dut.s_io_axi_aruser.value = 0
    dut.s_io_axi_arvalid.value = 1
    dut.s_io_axi_rready.value = 1
    taken = None
    for _ in range(INIT_LIMIT):
        await FallingEdge(dut.clk_i)
        if dut.s_io_axi_arready.value:
            taken = top.cycle
            await FallingEdge(dut.clk_i)
            break
    dut.s_io_axi_arvalid.value = 0
    assert taken is not None, "the i/o slave never took the address"
    await wait_for_credits(top)
    assert taken >= INIT_WALK, f"address taken at cycle {taken}, before initialisation"
    for index, line in enumerate(lines):
        await read_line(top, top.l1[index % len(top.l1)], line << 6, 5, memory_image)
