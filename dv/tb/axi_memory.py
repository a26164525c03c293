import random
from collections import deque
from dataclasses import dataclass, field

from .protocol import LINE_BYTES, WORDS_PER_BEAT, bank_of, initial_word, line_of

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


@dataclass
class MemoryConfig:
    read_latency: int = 150
    read_jitter: int = 16
    write_latency: int = 20
    write_jitter: int = 8
    ar_ready: float = 1.0
    aw_ready: float = 1.0
    w_ready: float = 1.0
    read_error_rate: float = 0.0
    write_error_rate: float = 0.0


@dataclass
class Burst:
    id: int
    addr: int
    due: int
    resp: int = RESP_OKAY
    # beats that carry resp, bit 0 for the first
    error_beats: int = 0b11
    beats: list = field(default_factory=list)
    sent: int = 0


def _first_due(queue, cycle, due, count=4):
    ready = []
    for item in queue:
        if due(item) <= cycle:
            ready.append(item)
            if len(ready) == count:
                break
    return ready


class Memory:
    """Sparse word store with per-word poison, shared by both masters."""

    def __init__(self):
        self.words = {}
        self.poison = set()

    def read(self, word_addr):
        value = self.words.get(word_addr)
        return initial_word(word_addr) if value is None else value

    def write(self, word_addr, value, poisoned):
        self.words[word_addr] = value
        if poisoned:
            self.poison.add(word_addr)
        else:
            self.poison.discard(word_addr)

    def read_beat(self, addr):
        data = 0
        poison = 0
        for index in range(WORDS_PER_BEAT):
            word_addr = addr + 8 * index
            data |= self.read(word_addr) << (64 * index)
            if word_addr in self.poison:
                poison |= 1 << index
        return data, poison

    def line_words(self, line):
        base = line * LINE_BYTES
        return [self.read(base + 8 * index) for index in range(8)]


class AxiMemoryModel:
    """AXI4 slave for one memory master, stepped once a cycle with the master's sampled outputs."""

    def __init__(self, name, memory: Memory, config: MemoryConfig = None, seed=0, error=None, master=None):
        self.name = name
        self.master = master
        self.memory = memory
        self.config = config or MemoryConfig()
        self.rng = random.Random(seed)
        self.error = error or (lambda cycle, source, text: None)
        self.read_errors = {}
        self.write_errors = {}
        self.reset()

    def reset(self):
        self.reads = []
        self.next_read_due = None
        self.read_active = None
        self.write_addrs = deque()
        self.write_beats = deque()
        self.writes_done = []
        self.next_write_due = None
        self.writes_open = {}
        self.reads_open = {}
        self.drive = {"arready": 0, "awready": 0, "wready": 0, "rvalid": 0, "bvalid": 0}
        self.r_beat = None
        self.b_out = None
        self.read_beats = 0
        self.write_bursts = 0
        self.read_bursts = 0
        self.max_reads_open = 0
        self.max_writes_open = 0
        self.errors_injected = 0
        self.lines_written = {}

    def inject_read_error(self, line, resp=RESP_SLVERR, count=1, beats=0b11):
        self.read_errors[line] = [resp, count, beats]

    def inject_write_error(self, line, resp=RESP_SLVERR, count=1):
        self.write_errors[line] = [resp, count]

    def _check_burst(self, cycle, kind, fields):
        addr = fields["addr"]
        problems = []
        if addr % LINE_BYTES:
            problems.append(f"address {addr:#x} not line aligned")
        if fields["len"] != 1:
            problems.append(f"len {fields['len']}")
        if fields["size"] != 5:
            problems.append(f"size {fields['size']}")
        if fields["burst"] != 1:
            problems.append(f"burst {fields['burst']}")
        if fields.get("cache", 3) != 3 or fields.get("prot", 0) or fields.get("lock", 0) or fields.get("qos", 0):
            problems.append("attributes differ from AxCACHE 3, AxPROT 0, AxLOCK 0, AxQOS 0")
        for problem in problems:
            self.error(cycle, self.name, f"{kind} {problem}")

    def _check_bank(self, cycle, kind, line, ident):
        if self.master is None:
            return
        bank = bank_of(line)
        if bank >> 1 != self.master:
            self.error(cycle, self.name, f"{kind} line {line:#x} belongs to bank {bank}")
        if ident is not None and ident >> 6 != (bank & 1):
            self.error(cycle, self.name, f"ARID {ident:#x} does not carry bank {bank}")

    def _injected(self, table, line, rate):
        entry = table.get(line)
        if entry is not None:
            entry[1] -= 1
            if entry[1] <= 0:
                del table[line]
            self.errors_injected += 1
            return entry[0]
        if rate and self.rng.random() < rate:
            self.errors_injected += 1
            return RESP_SLVERR
        return RESP_OKAY

    def step(self, cycle, sampled):
        config = self.config
        drive = self.drive

        # read address
        if sampled["arvalid"] and drive["arready"]:
            self._check_burst(cycle, "AR", sampled["ar"])
            addr = sampled["ar"]["addr"]
            line = line_of(addr)
            self._check_bank(cycle, "AR", line, sampled["ar"]["id"])
            if line in self.writes_open:
                self.error(cycle, self.name, f"read of line {line:#x} while its write is outstanding")
            burst = Burst(sampled["ar"]["id"], addr, cycle + config.read_latency + self.rng.randint(0, config.read_jitter))
            injected = self.read_errors.get(line)
            burst.resp = self._injected(self.read_errors, line, config.read_error_rate)
            if injected is not None:
                burst.error_beats = injected[2]
            for beat in range(2):
                burst.beats.append(self.memory.read_beat(addr + 32 * beat))
            self.reads.append(burst)
            if self.next_read_due is None or burst.due < self.next_read_due:
                self.next_read_due = burst.due
            self.reads_open[line] = self.reads_open.get(line, 0) + 1
            self.max_reads_open = max(self.max_reads_open, len(self.reads))
            self.read_bursts += 1

        # read data, whole bursts, oldest due first among a random pick of the ready ones
        if drive["rvalid"]:
            if not sampled["rready"]:
                self.error(cycle, self.name, "RREADY low while RVALID")
            else:
                burst = self.read_active
                burst.sent += 1
                self.read_beats += 1
                if burst.sent == 2:
                    line = line_of(burst.addr)
                    self.reads_open[line] -= 1
                    if not self.reads_open[line]:
                        del self.reads_open[line]
                    self.read_active = None

        # write address and data
        if sampled["awvalid"] and drive["awready"]:
            self._check_burst(cycle, "AW", sampled["aw"])
            line = line_of(sampled["aw"]["addr"])
            self._check_bank(cycle, "AW", line, None)
            if line in self.writes_open:
                self.error(cycle, self.name, f"write of line {line:#x} while an older write is outstanding")
            self.writes_open[line] = self.writes_open.get(line, 0) + 1
            self.write_addrs.append(dict(sampled["aw"]))
            self.max_writes_open = max(self.max_writes_open, sum(self.writes_open.values()))
        if sampled["wvalid"] and drive["wready"]:
            beat = sampled["w"]
            if beat["strb"] != (1 << 32) - 1:
                self.error(cycle, self.name, f"WSTRB {beat['strb']:#x} is not all ones")
            self.write_beats.append(dict(beat))
        while self.write_addrs and len(self.write_beats) >= 2:
            address = self.write_addrs.popleft()
            first, second = self.write_beats.popleft(), self.write_beats.popleft()
            if first["last"] or not second["last"]:
                self.error(cycle, self.name, "WLAST not on the second beat")
            addr = address["addr"]
            for beat_index, beat in enumerate((first, second)):
                for word in range(WORDS_PER_BEAT):
                    self.memory.write(
                        addr + 32 * beat_index + 8 * word, beat["data"] >> (64 * word) & ((1 << 64) - 1), beat["user"] >> word & 1
                    )
            resp = self._injected(self.write_errors, line_of(addr), config.write_error_rate)
            due = cycle + config.write_latency + self.rng.randint(0, config.write_jitter)
            self.writes_done.append((due, address["id"], resp, line_of(addr)))
            if self.next_write_due is None or due < self.next_write_due:
                self.next_write_due = due
            self.write_bursts += 1
            self.lines_written[line_of(addr)] = self.lines_written.get(line_of(addr), 0) + 1

        # write response
        if drive["bvalid"]:
            if not sampled["bready"]:
                self.error(cycle, self.name, "BREADY low while BVALID")
            else:
                line = self.b_out[3]
                self.writes_open[line] -= 1
                if not self.writes_open[line]:
                    del self.writes_open[line]
                self.b_out = None

        # next cycle's outputs
        drive["arready"] = int(self.rng.random() < config.ar_ready)
        drive["awready"] = int(self.rng.random() < config.aw_ready)
        drive["wready"] = int(self.rng.random() < config.w_ready)
        # scan the queues only once their earliest due cycle has come
        if self.read_active is None and self.reads and self.next_read_due <= cycle:
            ready = _first_due(self.reads, cycle, lambda burst: burst.due)
            burst = self.rng.choice(ready)
            self.reads.remove(burst)
            self.next_read_due = min((item.due for item in self.reads), default=None)
            self.read_active = burst
        if self.read_active is not None:
            burst = self.read_active
            data, poison = burst.beats[burst.sent]
            resp = burst.resp if burst.error_beats >> burst.sent & 1 else RESP_OKAY
            self.r_beat = {"id": burst.id, "data": data, "user": poison, "resp": resp, "last": int(burst.sent == 1)}
            drive["rvalid"] = 1
        else:
            drive["rvalid"] = 0
        if self.b_out is None and self.writes_done and self.next_write_due <= cycle:
            ready = _first_due(self.writes_done, cycle, lambda entry: entry[0])
            entry = self.rng.choice(ready)
            self.writes_done.remove(entry)
            self.next_write_due = min((item[0] for item in self.writes_done), default=None)
            self.b_out = entry
        drive["bvalid"] = int(self.b_out is not None)
        return drive

    def idle(self):
        return not (self.reads or self.read_active or self.write_addrs or self.write_beats or self.writes_done or self.b_out)
