from types import SimpleNamespace

PA_BITS = 48
LINE_OFFSET_BITS = 6
LINE_BITS = PA_BITS - LINE_OFFSET_BITS
NUM_BANKS = 4
NUM_PIPES = 2
L2_REQ_CREDITS = 16
L2_SRSP_CREDITS = 8
MAX_L1_CREDITS = 15
ERR_PROTOCOL = 4

# req_op_e to bank_op_e, anything else is undefined
BANK_OP_OF_REQ = {0: 0, 1: 1, 2: 2, 3: 3, 4: 4, 5: 5}


class Layout:
    """A packed struct, first field most significant."""

    def __init__(self, *fields):
        self.fields = []
        offset = sum(width for _, width in fields)
        self.width = offset
        for name, width in fields:
            offset -= width
            self.fields.append((name, offset, width))

    def pack(self, **values):
        packed = 0
        for name, offset, width in self.fields:
            packed |= (values.get(name, 0) & ((1 << width) - 1)) << offset
        return packed

    def unpack(self, packed):
        return SimpleNamespace(
            **{name: (packed >> offset) & ((1 << width) - 1) for name, offset, width in self.fields}
        )


REQ_MSG = Layout(
    ("opcode", 3),
    ("addr", PA_BITS),
    ("txn", 5),
    ("amo_op", 4),
    ("amo_size64", 1),
    ("operand", 64),
    ("compare", 64),
)
BANK_REQ = Layout(
    ("opcode", 4),
    ("src", 4),
    ("line", LINE_BITS),
    ("offset", LINE_OFFSET_BITS),
    ("txn", 5),
    ("amo_op", 4),
    ("amo_size64", 1),
    ("operand", 64),
    ("compare", 64),
    ("mask_index", 3),
    ("io_full", 1),
    ("age", 16),
)
SRSP_MSG = Layout(
    ("opcode", 2),
    ("id", 8),
    ("beat", 1),
    ("dirty", 1),
    ("keep_shared", 1),
    ("poison", 4),
    ("data", 256),
)
RSP_MSG = Layout(("opcode", 3), ("txn", 5), ("id", 8), ("status", 2), ("data", 64))
DAT_MSG = Layout(
    ("opcode", 2),
    ("txn", 5),
    ("id", 8),
    ("beat", 1),
    ("status", 2),
    ("poison", 4),
    ("data", 256),
)
SNP_MSG = Layout(("opcode", 2), ("line", LINE_BITS), ("id", 8))
ERR_REPORT = Layout(("kind", 3), ("line", LINE_BITS), ("word", 3), ("syndrome", 8))


def bank_of(line):
    bank = 0
    for shift in range(0, 12, 2):
        bank ^= (line >> shift) & 3
    return bank


def pipe_of(line):
    return (line >> 2) & 1


def field(value, index, width):
    """Element index of a packed array of width-bit elements."""
    return (value >> (index * width)) & ((1 << width) - 1)


def pack_array(values, width):
    packed = 0
    for index, value in enumerate(values):
        packed |= (value & ((1 << width) - 1)) << (index * width)
    return packed
