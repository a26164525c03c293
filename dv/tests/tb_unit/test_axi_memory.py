from tb.axi_memory import RESP_OKAY, RESP_SLVERR, AxiMemoryModel, Memory, MemoryConfig
from tb.protocol import initial_word


def address(addr, ident, length=1, size=5, burst=1):
    return {"id": ident, "addr": addr, "len": length, "size": size, "burst": burst, "lock": 0, "cache": 3, "prot": 0, "qos": 0}


class Master:
    def __init__(self, config=None):
        self.errors = []
        self.memory = Memory()
        self.model = AxiMemoryModel("m0", self.memory, config or MemoryConfig(read_latency=5, read_jitter=0), seed=1, error=self._error)
        self.cycle = 0
        self.beats = []
        self.responses = []

    def _error(self, cycle, source, text):
        self.errors.append(text)

    def step(self, ar=None, aw=None, w=None):
        drive = self.model.drive
        sampled = {"arvalid": int(ar is not None), "awvalid": int(aw is not None), "wvalid": int(w is not None), "rready": 1, "bready": 1}
        if ar is not None:
            sampled["ar"] = ar
        if aw is not None:
            sampled["aw"] = aw
        if w is not None:
            sampled["w"] = w
        accepted = {"ar": bool(ar and drive["arready"]), "aw": bool(aw and drive["awready"]), "w": bool(w and drive["wready"])}
        if drive["rvalid"]:
            self.beats.append(dict(self.model.r_beat))
        if drive["bvalid"]:
            self.responses.append(self.model.b_out)
        self.model.step(self.cycle, sampled)
        self.cycle += 1
        return accepted

    def run(self, cycles):
        for _ in range(cycles):
            self.step()


def test_read_returns_memory_in_two_beats():
    master = Master()
    master.step()
    assert master.step(ar=address(0x1000, 3))["ar"]
    master.run(20)
    assert [beat["last"] for beat in master.beats] == [0, 1]
    assert all(beat["id"] == 3 and beat["resp"] == RESP_OKAY for beat in master.beats)
    assert master.beats[0]["data"] & ((1 << 64) - 1) == initial_word(0x1000)
    assert master.beats[1]["data"] >> 192 == initial_word(0x1038)
    assert not master.errors


def test_write_keeps_poison_and_reads_it_back():
    master = Master()
    master.step()
    ones = (1 << 32) - 1
    master.step(aw=address(0x2000, 1), w={"data": 5, "strb": ones, "last": 0, "user": 0b0010})
    master.step(w={"data": 7 << 192, "strb": ones, "last": 1, "user": 0})
    master.run(40)
    assert master.responses and master.responses[0][1] == 1
    assert master.memory.read(0x2000) == 5 and 0x2008 in master.memory.poison
    master.step(ar=address(0x2000, 2))
    master.run(20)
    assert master.beats[0]["user"] == 0b0010
    assert master.beats[1]["data"] >> 192 == 7
    assert not master.errors


def test_protocol_checks():
    master = Master()
    master.step()
    master.step(ar=address(0x1010, 1, length=0))
    master.step(aw=address(0x3000, 1), w={"data": 0, "strb": 1, "last": 1, "user": 0})
    master.step(w={"data": 0, "strb": (1 << 32) - 1, "last": 1, "user": 0})
    master.step(ar=address(0x3000, 4))
    text = " ".join(master.errors)
    assert "not line aligned" in text and "len 0" in text
    assert "WSTRB" in text and "WLAST" in text
    assert "while its write is outstanding" in text


def test_reads_reorder_and_errors():
    master = Master(MemoryConfig(read_latency=10, read_jitter=30))
    master.model.inject_read_error(0x4000 >> 6)
    master.step()
    for index in range(16):
        master.step(ar=address(0x4000 + index * 64, index))
    master.run(200)
    order = [beat["id"] for beat in master.beats if beat["last"]]
    assert sorted(order) == list(range(16)) and order != list(range(16))
    assert all(beat["resp"] == RESP_SLVERR for beat in master.beats if beat["id"] == 0)
    assert all(beat["resp"] == RESP_OKAY for beat in master.beats if beat["id"] != 0)
