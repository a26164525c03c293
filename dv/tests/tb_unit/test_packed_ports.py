from tb.port import CoherentPort
from tb.protocol import DatMsg, DatOp, ReqMsg, ReqOp, SnpOp, SrspMsg, SrspOp, Status
from tb.top_env import PackedPorts


class Handle:
    def __init__(self, name):
        self._name = name
        self.value = 0


class FakeTop:
    def __getattr__(self, name):
        handle = Handle(name)
        setattr(self, name, handle)
        return handle


def test_request_and_response_packing():
    dut = FakeTop()
    ports = [CoherentPort(f"p{index}") for index in range(8)]
    packed = PackedPorts(dut, ports)
    ports[3].credits["req"] = 1
    ports[3].req.append(ReqMsg(ReqOp.READ_UNIQUE, 0xABCDE40, 17))
    ports[6].credits["srsp"] = 1
    ports[6].srsp.append(SrspMsg(SrspOp.SNP_DATA, 0x85, 1, 1, 0, 0b1010, (1 << 255) | 9))
    ports[1].returns["dat"] = 1
    packed.prepare(0)
    packed.drive()
    assert dut.l1_l2_req_valid_i.value == 1 << 3
    assert (dut.l1_l2_req_addr_i.value >> (3 * 48)) & ((1 << 48) - 1) == 0xABCDE40
    assert (dut.l1_l2_req_txn_i.value >> 15) & 31 == 17
    assert (dut.l1_l2_req_opcode_i.value >> 9) & 7 == ReqOp.READ_UNIQUE
    assert dut.l1_l2_srsp_valid_i.value == 1 << 6
    assert (dut.l1_l2_srsp_data_i.value >> (6 * 256)) == (1 << 255) | 9
    assert (dut.l1_l2_srsp_poison_i.value >> 24) & 15 == 0b1010
    assert (dut.l1_l2_srsp_id_i.value >> 48) & 255 == 0x85
    assert dut.l1_l2_dat_credit_i.value == 1 << 1

    dut.l2_l1_dat_valid_o.value = 1 << 5
    dut.l2_l1_dat_opcode_o.value = DatOp.GRANT_E << 10
    dut.l2_l1_dat_txn_o.value = 9 << 25
    dut.l2_l1_dat_id_o.value = 0xC3 << 40
    dut.l2_l1_dat_beat_o.value = 1 << 5
    dut.l2_l1_dat_status_o.value = 0
    dut.l2_l1_dat_poison_o.value = 0b0100 << 20
    dut.l2_l1_dat_data_o.value = 0x1234 << (5 * 256)
    dut.l2_l1_snp_valid_o.value = 1
    dut.l2_l1_snp_opcode_o.value = SnpOp.FWD
    dut.l2_l1_snp_addr_o.value = 0x4000
    dut.l2_l1_snp_id_o.value = 0x41
    dut.l2_l1_req_credit_o.value = 0b10000001
    packed.sample(1)
    assert ports[5].dat[0] == DatMsg(DatOp.GRANT_E, 9, 0xC3, 1, Status.OK, 0b0100, 0x1234)
    assert ports[0].snp[0].line == 0x100 and ports[0].snp[0].opcode == SnpOp.FWD
    assert ports[0].credits["req"] == 1 and ports[7].credits["req"] == 1
