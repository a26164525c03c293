import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from tb.bank_adapter import pack_array

CLOCK_NS = 2
TRACKERS = 48
VICTIM_ID_BASE = 48


def parameter(name, default):
    """A build parameter, given to the testbench in the environment under its own name."""
    return int(os.environ.get(name, default))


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
    fields = []
    for index in range(count):
        end = len(text) - index * field_bits
        chunk = text[end - field_bits:end]
        fields.append(int(chunk, 2) if set(chunk) <= {"0", "1"} else None)
    return fields


def value(signal):
    """A port as an integer. A gate netlist leaves X on outputs that nothing has set yet."""
    resolved = signal.value
    if not resolved.is_resolvable:
        raise AssertionError(f"{signal._name} is not known: {resolved}")
    return int(resolved)


def check_width(signal, expected, parameter_name):
    assert len(signal) == expected, (
        f"{signal._name} has {len(signal)} bits, {parameter_name} gives {expected}: "
        f"set {parameter_name} in the environment to the build's value"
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
