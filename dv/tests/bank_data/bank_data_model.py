"""Reference model of one bank's data path, written from its specification."""

from dataclasses import dataclass, field
from itertools import combinations

WORD_BITS = 64
WORDS_PER_BEAT = 4
BEAT_BITS = WORD_BITS * WORDS_PER_BEAT
WORD_MASK = (1 << WORD_BITS) - 1
POISON_CHECK_FLIP = 0x81
VICTIM_ID_BASE = 48

# Hsiao (72,64): the 56 weight-3 columns in lexicographic order, then the rotations of 0x1f
COLUMNS = [sum(1 << bit for bit in bits) for bits in combinations(range(8), 3)]
COLUMNS += [((0x1F << shift) | (0x1F >> (8 - shift))) & 0xFF for shift in range(8)]


def check_bits(word):
    check = 0
    for bit in range(WORD_BITS):
        if (word >> bit) & 1:
            check ^= COLUMNS[bit]
    return check


def decode(word, check):
    """Return (data, kind, syndrome) with kind one of ok, single, double, poison."""
    syndrome = check_bits(word) ^ check
    if syndrome == 0:
        return word, "ok", 0
    if syndrome in COLUMNS:
        return word ^ (1 << COLUMNS.index(syndrome)), "single", syndrome
    if syndrome & (syndrome - 1) == 0:
        return word, "single", syndrome
    if syndrome == POISON_CHECK_FLIP:
        return word, "poison", syndrome
    return word, "double", syndrome


def words_of(beat_data):
    return [(beat_data >> (WORD_BITS * index)) & WORD_MASK for index in range(WORDS_PER_BEAT)]


def beat_of(words):
    value = 0
    for index, word in enumerate(words):
        value |= word << (WORD_BITS * index)
    return value


def poison_bits(flags):
    return sum(1 << index for index, flag in enumerate(flags) if flag)


@dataclass
class Beat:
    data: int
    poison: int


@dataclass
class ReadResult:
    beats: list
    singles: list
    doubles: list
    syndromes: list


@dataclass
class Slot:
    filled: list = field(default_factory=lambda: [False, False])
    beats: list = field(default_factory=lambda: [Beat(0, 0), Beat(0, 0)])


@dataclass
class Victim:
    index: int
    line: int
    l2_dirty: bool
    read_array: bool
    array: list = None
    snoop: list = field(default_factory=lambda: [None, None])
    snoop_dirty: bool = False
    released: bool = False
    refilled: bool = False

    def write_needed(self):
        return self.l2_dirty or self.snoop_dirty

    def data(self):
        return [self.snoop[beat] or self.array[beat] for beat in range(2)]


class DataPathModel:
    def __init__(self):
        self.rows = {}
        self.slots = {}
        self.inject = None

    # array
    def written(self, set_index, way):
        return (set_index, way) in self.rows

    def write_line(self, set_index, way, beats):
        stored = []
        for beat_index, beat in enumerate(beats):
            words = words_of(beat.data)
            checks = []
            for word_index, word in enumerate(words):
                poisoned = (beat.poison >> word_index) & 1
                checks.append(check_bits(word) ^ (POISON_CHECK_FLIP if poisoned else 0))
            if self.inject and self.inject["word"] // WORDS_PER_BEAT == beat_index:
                word_index = self.inject["word"] % WORDS_PER_BEAT
                flip = 0b11 if self.inject["double"] else 0b01
                words[word_index] ^= flip
            stored.append((words, checks))
        self.inject = None
        self.rows[(set_index, way)] = stored

    def read_line(self, set_index, way):
        beats, singles, doubles, syndromes = [], [], [], []
        for words, checks in self.rows[(set_index, way)]:
            data_words, poison, beat_single, beat_double, beat_syndrome = [], [], [], [], []
            for word, check in zip(words, checks):
                data, kind, syndrome = decode(word, check)
                data_words.append(data)
                poison.append(kind in ("double", "poison"))
                beat_single.append(kind == "single")
                beat_double.append(kind == "double")
                beat_syndrome.append(syndrome)
            beats.append(Beat(beat_of(data_words), poison_bits(poison)))
            singles.append(beat_single)
            doubles.append(beat_double)
            syndromes.append(beat_syndrome)
        return ReadResult(beats, singles, doubles, syndromes)

    def scrub(self, set_index, way):
        """The corrected write-back of a line read with single-bit errors."""
        result = self.read_line(set_index, way)
        if any(any(beat) for beat in result.doubles):
            return
        saved = self.inject
        self.inject = None
        self.write_line(set_index, way, result.beats)
        self.inject = saved

    # tracker slots
    def slot(self, entry):
        return self.slots.setdefault(entry, Slot())

    def clear_slot(self, entry):
        self.slots[entry] = Slot()

    def fill_slot(self, entry, beat_index, beat):
        """Every writer fills only a beat that is still empty."""
        slot = self.slot(entry)
        if not slot.filled[beat_index]:
            slot.beats[beat_index] = Beat(beat.data, beat.poison)
            slot.filled[beat_index] = True

    def slot_beats(self, entry):
        return [Beat(beat.data, beat.poison) for beat in self.slot(entry).beats]
