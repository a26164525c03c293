import itertools
import random

import cocotb
from cocotb.triggers import Timer

DATA_BITS = 64
CHECK_BITS = 8
POISON_FLIP = 0x81


def hsiao_columns():
    """Columns built from the rule: the weight-3 bytes in order, then the rotations of 0x1f."""
    columns = [sum(1 << b for b in bits) for bits in itertools.combinations(range(8), 3)]
    columns += [((0x1F << k) | (0x1F >> (8 - k))) & 0xFF for k in range(8)]
    return columns


COLUMNS = hsiao_columns()
CHECK_COLUMNS = [1 << k for k in range(CHECK_BITS)]


def encode(data, poison=False):
    check = 0
    for bit in range(DATA_BITS):
        if data >> bit & 1:
            check ^= COLUMNS[bit]
    return check ^ (POISON_FLIP if poison else 0)


def decode(data, check):
    """Reference decode: (data, syndrome, single, double, poison)."""
    syndrome = encode(data) ^ check
    if syndrome == 0:
        return data, 0, False, False, False
    if syndrome in COLUMNS:
        return data ^ (1 << COLUMNS.index(syndrome)), syndrome, True, False, False
    if syndrome in CHECK_COLUMNS:
        return data, syndrome, True, False, False
    if syndrome == POISON_FLIP:
        return data, syndrome, False, False, True
    return data, syndrome, False, True, False


async def settle():
    await Timer(1, unit="ns")


@cocotb.test()
async def encoder(dut):
    """Check bits for walking ones, edge values and random words, with and without poison."""
    words = [0, (1 << DATA_BITS) - 1] + [1 << b for b in range(DATA_BITS)]
    words += [random.getrandbits(DATA_BITS) for _ in range(2000)]
    for data in words:
        for poison in (0, 1):
            dut.data_i.value = data
            dut.poison_i.value = poison
            await settle()
            assert int(dut.check_o.value) == encode(data, poison), f"{data:#x} poison {poison}"


async def check_decode(dut, data, check, label):
    dut.data_i.value = data
    dut.check_i.value = check
    await settle()
    expected = decode(data, check)
    actual = (
        int(dut.data_o.value),
        int(dut.syndrome_o.value),
        bool(dut.single_error_o.value),
        bool(dut.double_error_o.value),
        bool(dut.poison_o.value),
    )
    assert actual == expected, f"{label}: data {data:#x} check {check:#x}: {actual} != {expected}"
    return expected


@cocotb.test()
async def single_flips(dut):
    """Every single flip of the 72-bit word is corrected, for several data words."""
    for data in [0, (1 << DATA_BITS) - 1] + [random.getrandbits(DATA_BITS) for _ in range(12)]:
        check = encode(data)
        await check_decode(dut, data, check, "clean")
        for position in range(DATA_BITS + CHECK_BITS):
            if position < DATA_BITS:
                word, bits = data ^ (1 << position), check
            else:
                word, bits = data, check ^ (1 << (position - DATA_BITS))
            result = await check_decode(dut, word, bits, f"flip {position}")
            assert result[0] == data and result[2]


@cocotb.test()
async def double_flips(dut):
    """All double flips of a few words and random ones of many: never corrected, never silent."""
    pairs = list(itertools.combinations(range(DATA_BITS + CHECK_BITS), 2))
    cases = [(random.getrandbits(DATA_BITS), pair) for pair in pairs for _ in range(2)]
    cases += [(random.getrandbits(DATA_BITS), random.choice(pairs)) for _ in range(3000)]
    for data, pair in cases:
        word, bits = data, encode(data)
        for position in pair:
            if position < DATA_BITS:
                word ^= 1 << position
            else:
                bits ^= 1 << (position - DATA_BITS)
        result = await check_decode(dut, word, bits, f"flips {pair}")
        assert not result[2] and (result[3] or result[4])


@cocotb.test()
async def poison(dut):
    """A poisoned word decodes as poison and never as a corrected or clean word."""
    for data in [0, (1 << DATA_BITS) - 1] + [random.getrandbits(DATA_BITS) for _ in range(500)]:
        result = await check_decode(dut, data, encode(data, poison=True), "poison")
        assert result[4] and not result[2] and not result[3]
