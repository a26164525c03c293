import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from tb.bank_adapter import pack_array
from tb.bank_pkg import Layout
from tb.netlist import known_bits, parameter

CLOCK_NS = 2
TRACKERS = 48
VICTIM_ID_BASE = 48
AGE_BITS = 16

BANK_REQ = Layout("bank_req_t", [
    ("opcode", 4), ("src", 4), ("line", 42), ("offset", 6), ("txn", 5), ("amo_op", 4), ("amo_size64", 1),
    ("amo_slot", 3), ("mask_index", 3), ("io_full", 1), ("age", AGE_BITS)])


def pack_layout_array(layout, elements):
    return pack_array([layout.pack(element) for element in elements], layout.width)


def unpack_layout_array(layout, word, count):
    return [layout.unpack(element) for element in fields_of(word, layout.width, count)]


def bits(word, count):
    return [(word >> index) & 1 for index in range(count)]


def fields_of(word, field_bits, count):
    mask = (1 << field_bits) - 1
    return [(word >> (index * field_bits)) & mask for index in range(count)]


def known_fields(signal, field_bits, count):
    """Fields of an array port, None where a field holds X, as a data register does before its first load."""
    text = str(signal.value)
    return [known_bits(text, index * field_bits, field_bits) for index in range(count)]


def value(signal):
    """A port as an integer. A gate netlist leaves X on outputs that nothing has set yet."""
    resolved = signal.value
    if not resolved.is_resolvable:
        raise AssertionError(f"{signal._name} is not known: {resolved}")
    return int(resolved)


def check_width(signal, expected, parameter_name):
    assert len(signal) == expected, (
        f"{signal._name} has {len(signal)} bits, {parameter_name} gives {expected}: "
        f"set ALQ_PARAM_{parameter_name} to the build's value"
    )


async def start(dut, idle):
    for name, level in idle.items():
        getattr(dut, name).value = level
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


class CycleBench:
    """Inputs are driven at the falling edge and the cycle's transfers are read once they settle."""

    def __init__(self, dut, seed, counts):
        self.dut = dut
        self.random = random.Random(seed)
        self.cycle = 0
        self.generating = True
        self.last_single = None
        self.counts = dict.fromkeys(counts, 0)
        self.after_reset = False
        self.first_handled = False

    async def step(self):
        self.drive()
        await ReadOnly()
        self.observe()

    async def run(self, cycles, limit):
        for cycle in range(limit):
            self.cycle = cycle
            self.generating = cycle < cycles
            await self.step()
            await FallingEdge(self.dut.clk_i)
            if not self.generating and self.idle():
                self.cycle += 1
                return
        raise AssertionError(f"not idle after {limit} cycles: {self.busy()}")

    def check_pair_offer(self, valid, offered, free):
        """The lowest free entry goes to pipe 0 and the highest to pipe 1, and a single one to each in turn."""
        if not free:
            assert valid == [0, 0], f"cycle {self.cycle}: offers {valid} with no entry free"
            self.last_single = None
        elif len(free) == 1:
            assert sum(valid) == 1, f"cycle {self.cycle}: single free entry {free} offered as {valid}"
            pipe = valid.index(1)
            assert offered[pipe] == free[0], f"cycle {self.cycle}: offered {offered[pipe]}, free {free}"
            if self.last_single is not None:
                assert pipe != self.last_single, f"cycle {self.cycle}: single entry offered to pipe {pipe} twice"
                self.counts["single_turns"] += 1
            self.last_single = pipe
        else:
            assert valid == [1, 1] and offered == [free[0], free[-1]], (
                f"cycle {self.cycle}: offers {valid} {offered}, free {free}")
            self.last_single = None

    async def traffic(self, cycles, hazard, limit):
        """Generates for at least `cycles` cycles and then until the first request after a reset
        has been handled, work is open on both sides of the clock edge and the hazard holds.
        Returns the open work in the read-only phase of that cycle."""
        for cycle in range(limit):
            if cycle:
                await FallingEdge(self.dut.clk_i)
            self.cycle = cycle
            self.generating = True
            before = self.open_work()
            await self.step()
            opened = min(before, self.open_work())
            handled = self.first_handled or not self.after_reset
            if cycle + 1 >= cycles and opened and handled and hazard in self.hazards():
                return opened
        raise AssertionError(f"no cycle with work open and {hazard} in {limit} cycles: {self.busy()}")

    def open_work(self):
        """Entries that hold work before and after this cycle's clock edge."""
        raise NotImplementedError

    def hazards(self):
        """Names of the states worth a reset that hold before and after this cycle's clock edge."""
        raise NotImplementedError

    def handled_first(self):
        self.first_handled = True
        self.counts["first_handled"] += 1

    def check_counts(self, name, least):
        self.dut._log.info("%s counts %s", name, self.counts)
        for count, minimum in least.items():
            assert self.counts[count] >= minimum, f"{count}: {self.counts[count]} seen, at least {minimum} expected"


def check_outputs(dut, expected, when):
    for name, level in expected.items():
        seen = value(getattr(dut, name))
        assert seen == level, f"{when}: {name} is {seen:#x}, reset value {level:#x}"


async def pulse_reset(dut, idle, reset_state, rng):
    """Asserts rst_ni at a random point of the current cycle, away from the rising edge, holds it
    over one to four rising edges and releases it at a falling edge."""
    half = CLOCK_NS * 500
    offset = rng.choice([rng.randint(100, half - 100), rng.randint(half + 100, 2 * half - 100)])
    await Timer(offset, unit="ps")
    dut.rst_ni.value = 0
    for name, level in idle.items():
        getattr(dut, name).value = level
    await ReadOnly()
    check_outputs(dut, reset_state, "at reset")

    for edge in range(rng.randint(1, 4)):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        check_outputs(dut, reset_state, f"edge {edge} in reset")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def reset_in_traffic(dut, idle, reset_state, make_bench, seed, hazards, resets, cycles, final, limit):
    """Random traffic cut by resets, each while work is open and in one of the hazards in turn.
    Every reset starts a new bench, and so a new model, which presents a request in the first
    cycle after the reset."""
    rng = random.Random(seed)
    bench = make_bench(rng.getrandbits(32))
    counts = bench.counts
    counts.update(resets=0, first_handled=0)
    opened = []
    for index in range(resets):
        hazard = hazards[index % len(hazards)]
        opened.append(await bench.traffic(rng.randint(*cycles), hazard, limit))
        await pulse_reset(dut, idle, reset_state, rng)
        counts["resets"] += 1
        counts[f"reset_{hazard}"] = counts.get(f"reset_{hazard}", 0) + 1
        bench = make_bench(rng.getrandbits(32))
        bench.counts = counts
        bench.after_reset = True
    await bench.run(final, limit)
    dut._log.info("work open at each reset: %s", opened)
    assert len(opened) == resets and min(opened) > 0, f"resets with no work open: {opened}"
    assert counts["first_handled"] == resets, (
        f"{counts['first_handled']} of {resets} requests in the first cycle after a reset handled")
    return bench
