from cocotbext.axi import AxiResp

from tb.io_master import DATA_BYTES, INCR, WRAP, DmaMaster, IoBurst, beat_lanes
from tb.protocol import WORDS_PER_LINE, addr_of, line_of
from tb.reference import ReferenceModel

LINE = 0xA002
WORD_BYTES = 8


class Checker:
    """The read check of the DMA master, run on bursts built here."""

    def __init__(self):
        self.reference = ReferenceModel()
        # the i/o checks are live once the first dma write has opened the i/o state
        self.reference._io_state()
        self.revisited_lines = 0
        self.now = 0

    def cycle(self):
        return self.now

    def _error(self, text):
        self.reference.error(self.now, "dma", text)

    def begin(self, addr, length, size, burst):
        item = IoBurst(False, 0, addr, length, size, burst, 0, beat_lanes(addr, length, size, burst))
        item.read = self.reference.io_read_begin(item.lines, self.now)
        return item

    def answer(self, item, indices, words_of_line):
        # a read beat carries the whole quarter of the line that holds its address
        for index in indices:
            beat = item.beats[index][0]
            first = (beat & ~(DATA_BYTES - 1)) - addr_of(line_of(beat))
            words = words_of_line(line_of(beat))
            item.rdata.append(words[first // WORD_BYTES] | words[first // WORD_BYTES + 1] << 64)
            item.resp.append(AxiResp.OKAY)

    def check(self, item):
        DmaMaster._check_read(self, item)


def stores(checker):
    # port 4 writes words 5 and 1 of the line while the burst is in flight, so new word 1 with old
    # word 5 is a value the line never held
    base = addr_of(LINE)
    checker.now += 10
    checker.reference.on_store(4, base + 5 * WORD_BYTES, 0x050000000000075A, checker.now)
    checker.reference.on_store(4, base + 1 * WORD_BYTES, 0x050000000000085A, checker.now)


def test_wrap_burst_back_to_its_first_line_after_stores():
    checker = Checker()
    before = checker.reference.line_value(LINE)

    # 8-byte beats from word 2 wrap over two lines and come back for words 0 and 1
    item = checker.begin(addr_of(LINE) + 2 * WORD_BYTES, 16, 3, WRAP)
    visits = item.visits()
    assert [line for line, _ in visits] == [LINE, LINE + 1, LINE]

    checker.answer(item, visits[0][1], checker.reference.line_value)
    checker.answer(item, visits[1][1], checker.reference.line_value)
    stores(checker)
    after = checker.reference.line_value(LINE)
    checker.answer(item, visits[2][1], checker.reference.line_value)
    checker.check(item)

    # the first visit returned word 5 from before the stores and the second word 1 from after them
    first = {item.beats[index][0] for index in visits[0][1]}
    second = {item.beats[index][0] for index in visits[2][1]}
    assert addr_of(LINE) + 5 * WORD_BYTES in first and addr_of(LINE) + 1 * WORD_BYTES in second
    assert item.rdata[visits[0][1][3]] >> 64 == before[5] != after[5]
    assert item.rdata[visits[2][1][1]] >> 64 == after[1] != before[1]
    assert checker.revisited_lines == 1
    assert checker.reference.errors == []


def test_torn_line_in_one_request_still_caught():
    checker = Checker()
    before = checker.reference.line_value(LINE)

    item = checker.begin(addr_of(LINE), WORDS_PER_LINE // 2, 4, INCR)
    stores(checker)
    after = checker.reference.line_value(LINE)
    torn = after[: WORDS_PER_LINE // 2] + before[WORDS_PER_LINE // 2 :]
    checker.answer(item, range(len(item.beats)), lambda line: torn)
    checker.check(item)

    assert len(checker.reference.errors) == 1
    assert "differs from every value it held" in checker.reference.errors[0]
