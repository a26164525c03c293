from dataclasses import dataclass, field
from enum import IntEnum

NUM_PORTS = 8
NUM_BANKS = 4
LINE_BYTES = 64
LINE_OFFSET_BITS = 6
WORD_BITS = 64
WORD_MASK = (1 << WORD_BITS) - 1
WORDS_PER_BEAT = 4
BEATS_PER_LINE = 2
WORDS_PER_LINE = WORDS_PER_BEAT * BEATS_PER_LINE
BEAT_BITS = WORD_BITS * WORDS_PER_BEAT
TXN_COUNT = 32
L2_REQ_CREDITS = 16
L2_SRSP_CREDITS = 8
MAX_L1_CREDITS = 15
NUM_TRACKERS = 48
VICTIM_ID_BASE = 48


class ReqOp(IntEnum):
    READ_SHARED = 0
    READ_UNIQUE = 1
    UPGRADE = 2
    WRITE_BACK = 3
    EVICT = 4
    ATOMIC = 5


class RspOp(IntEnum):
    GRANT_M_NO_DATA = 0
    WRITE_BACK_GO = 1
    WRITE_BACK_ACK = 2
    EVICT_ACK = 3
    ATOMIC_RESULT = 4


class DatOp(IntEnum):
    GRANT_S = 0
    GRANT_E = 1
    GRANT_M = 2


class SnpOp(IntEnum):
    INV = 0
    DOWN = 1
    FWD = 2


class SrspOp(IntEnum):
    SNP_ACK = 0
    SNP_DATA = 1
    COMP_ACK = 2
    WB_DATA = 3


class Status(IntEnum):
    OK = 0
    BUS_ERROR = 1
    POISONED = 2
    UNSUPPORTED = 3


class AmoOp(IntEnum):
    SWAP = 0
    ADD = 1
    AND = 2
    OR = 3
    XOR = 4
    MIN = 5
    MAX = 6
    MINU = 7
    MAXU = 8
    CAS = 9


def line_of(addr: int) -> int:
    return addr >> LINE_OFFSET_BITS


def addr_of(line: int) -> int:
    return line << LINE_OFFSET_BITS


def word_index(addr: int) -> int:
    return (addr >> 3) & (WORDS_PER_LINE - 1)


def bank_of(line: int) -> int:
    bank = 0
    for shift in range(0, 12, 2):
        bank ^= (line >> shift) & 3
    return bank


def line_in_bank(upper: int, bank: int) -> int:
    """The line with the given bits above line-address bit 1 that hashes to the bank."""
    low = bank
    for shift in range(0, 10, 2):
        low ^= (upper >> shift) & 3
    return (upper << 2) | low


def pipe_of(line: int) -> int:
    # set bit 0, which is line-address bit 2
    return (line >> 2) & 1


def pack_beat(words, beat: int) -> int:
    value = 0
    for index in range(WORDS_PER_BEAT):
        value |= (words[beat * WORDS_PER_BEAT + index] & WORD_MASK) << (WORD_BITS * index)
    return value


def unpack_beat(value: int) -> list:
    return [(value >> (WORD_BITS * index)) & WORD_MASK for index in range(WORDS_PER_BEAT)]


def beat_poison(line_poison: int, beat: int) -> int:
    return (line_poison >> (beat * WORDS_PER_BEAT)) & ((1 << WORDS_PER_BEAT) - 1)


def initial_word(word_addr: int) -> int:
    # memory starts from a hash of the address so that stale data is never zero by accident
    value = (word_addr * 0x9E3779B97F4A7C15 + 0x5DEECE66D) & WORD_MASK
    return value ^ (value >> 29)


def initial_line(line: int) -> list:
    base = addr_of(line)
    return [initial_word(base + 8 * index) for index in range(WORDS_PER_LINE)]


def sign64(value: int, size64: bool = True) -> int:
    bits = 64 if size64 else 32
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def amo_apply(op: int, old: int, operand: int, compare: int, size64: bool) -> int:
    bits = 64 if size64 else 32
    mask = (1 << bits) - 1
    old &= mask
    operand &= mask
    if op == AmoOp.SWAP:
        return operand
    if op == AmoOp.ADD:
        return (old + operand) & mask
    if op == AmoOp.AND:
        return old & operand
    if op == AmoOp.OR:
        return old | operand
    if op == AmoOp.XOR:
        return old ^ operand
    if op == AmoOp.MIN:
        return old if sign64(old, size64) <= sign64(operand, size64) else operand
    if op == AmoOp.MAX:
        return old if sign64(old, size64) >= sign64(operand, size64) else operand
    if op == AmoOp.MINU:
        return min(old, operand)
    if op == AmoOp.MAXU:
        return max(old, operand)
    if op == AmoOp.CAS:
        return operand if old == (compare & mask) else old
    raise ValueError(f"unknown atomic op {op}")


def amo_field(word: int, addr: int, size64: bool) -> int:
    return word if size64 else word >> ((addr & 4) * 8) & 0xFFFF_FFFF


def amo_word(word: int, addr: int, op: int, operand: int, compare: int, size64: bool) -> int:
    """The 64-bit word that holds an atomic's operand after the atomic."""
    if size64:
        return amo_apply(op, word, operand, compare, True)
    shift = (addr & 4) * 8
    new = amo_apply(op, word >> shift & 0xFFFF_FFFF, operand, compare, False)
    return (word & ~(0xFFFF_FFFF << shift)) | (new << shift)


def amo_extend(field: int, size64: bool) -> int:
    """The rsp data for an old value: a 32-bit value is returned zero-extended."""
    return field if size64 else field & 0xFFFF_FFFF


def amo_result(word: int, addr: int, size64: bool) -> int:
    """The rsp data of an atomic that found word."""
    return amo_extend(amo_field(word, addr, size64), size64)


@dataclass
class ReqMsg:
    opcode: ReqOp
    addr: int
    txn: int
    amo_op: int = 0
    amo_size64: int = 1
    operand: int = 0
    compare: int = 0

    @property
    def line(self) -> int:
        return line_of(self.addr)


@dataclass
class RspMsg:
    opcode: RspOp
    txn: int
    id: int
    status: Status = Status.OK
    data: int = 0


@dataclass
class DatMsg:
    opcode: DatOp
    txn: int
    id: int
    beat: int
    status: Status = Status.OK
    poison: int = 0
    data: int = 0


@dataclass
class SnpMsg:
    opcode: SnpOp
    line: int
    id: int


@dataclass
class SrspMsg:
    opcode: SrspOp
    id: int
    beat: int = 0
    dirty: int = 0
    keep_shared: int = 0
    poison: int = 0
    data: int = 0


@dataclass
class ProtocolError:
    cycle: int
    source: str
    text: str

    def __str__(self):
        return f"cycle {self.cycle}: {self.source}: {self.text}"


@dataclass
class Stats:
    counts: dict = field(default_factory=dict)

    def add(self, name: str, amount: int = 1):
        self.counts[name] = self.counts.get(name, 0) + amount
