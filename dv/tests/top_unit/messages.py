from tb.bank_pkg import PKG
from tb.protocol import bank_of, pipe_of

NUM_BANKS = PKG.NumBanks
NUM_PIPES = PKG.NumPipes
L2_REQ_CREDITS = PKG.L2ReqCredits
L2_SRSP_CREDITS = PKG.L2SrspCredits
MAX_L1_CREDITS = PKG.MaxL1Credits
ERR_PROTOCOL = PKG.ErrProtocol
REQ_ATOMIC = PKG.ReqAtomic
ID_BANK_SHIFT = PKG.IdW - PKG.BankW

# req_op_e to bank_op_e by name, anything else is undefined
BANK_OP_OF_REQ = {value: PKG.enums["Op" + name[3:]] for name, value in PKG.enums.items() if name.startswith("Req")}

# message layouts as the package declares them
REQ_MSG = PKG.req_msg_t
BANK_REQ = PKG.bank_req_t
SRSP_MSG = PKG.srsp_msg_t
RSP_MSG = PKG.rsp_msg_t
DAT_MSG = PKG.dat_msg_t
SNP_MSG = PKG.snp_msg_t
ERR_REPORT = PKG.err_report_t
AMO_VALUE = PKG.amo_value_t


def field(value, index, width):
    """Element index of a packed array of width-bit elements."""
    return (value >> (index * width)) & ((1 << width) - 1)


def pack_array(values, width):
    packed = 0
    for index, value in enumerate(values):
        packed |= (value & ((1 << width) - 1)) << (index * width)
    return packed
