import os
from collections import Counter, deque

import cocotb

from tb_bank_smoke import (
    OP_EVICT,
    OP_READ_SHARED,
    OP_READ_UNIQUE,
    OP_UPGRADE,
    OP_WRITE_BACK,
    BankBench,
    bank_lines,
    line_of,
)


class SharingTraffic:
    """Small L1s reading and writing, every fill paid for by an Evict or a WriteBack."""

    def __init__(self, bench, capacity, outstanding, write_share):
        self.bench = bench
        self.capacity = capacity
        self.outstanding = outstanding
        self.write_share = write_share
        self.order = [deque() for _ in bench.l1s]
        self.issued = Counter()

    def send(self, port, line, kind):
        if self.bench.issue(port, line, kind):
            self.issued[kind] += 1
            return True
        return False

    def tick(self, pick):
        bench = self.bench
        rng = bench.rng
        for l1 in bench.l1s:
            if len(l1.pending) >= self.outstanding:
                continue
            order = self.order[l1.port]
            while order and l1.holds(order[0]) == "I" and not l1.busy(order[0]):
                order.popleft()
            if len(order) >= self.capacity:
                line = order[0]
                if l1.busy(line):
                    continue
                order.popleft()
                if l1.holds(line) != "I":
                    self.send(l1.port, line, OP_WRITE_BACK if l1.holds(line) == "M" else OP_EVICT)
                continue
            line = pick(l1.port)
            if l1.busy(line):
                continue
            state = l1.holds(line)
            if rng.random() >= self.write_share:
                if state == "I" and self.send(l1.port, line, OP_READ_SHARED):
                    order.append(line)
            elif state in ("E", "M"):
                bench.issue(l1.port, line, "write")
            elif self.send(l1.port, line, OP_UPGRADE if state == "S" else OP_READ_UNIQUE):
                if state == "I":
                    order.append(line)


class Probe:
    """Per-cycle view of the pipes' issue stage, the rsp queues and the tracker."""

    def __init__(self, dut):
        self.dut = dut
        self.pipes = [dut.g_pipe[pipe].u_pipe for pipe in range(2)]
        self.rsp_queues = [dut.g_pipe[pipe].u_rsp_queue for pipe in range(2)]
        self.counts = Counter()
        self.busy_trackers = 0
        self.samples = 0
        self.trackers = int(dut.Trackers.value)

    def sample(self):
        self.samples += 1
        for index, pipe in enumerate(self.pipes):
            issued = int(pipe.issue_valid.value)
            waiting = int(pipe.arb_pipe_valid_i.value) or int(pipe.trk_pipe_valid_i.value)
            self.counts[f"pipe{index} issue"] += issued
            self.counts[f"pipe{index} completion issue"] += int(pipe.pipe_trk_take_o.value)
            if waiting and not issued:
                if int(pipe.tag_write_q.value):
                    self.counts[f"pipe{index} stall tag write"] += 1
                elif not int(pipe.issue_allow_i.value):
                    self.counts[f"pipe{index} stall rsp space"] += 1
                else:
                    self.counts[f"pipe{index} stall other"] += 1
            if not waiting:
                self.counts[f"pipe{index} idle"] += 1
            if int(self.rsp_queues[index].count_o.value) >= 4:
                self.counts[f"pipe{index} rsp queue at 4 or more"] += 1
        self.busy_trackers += self.trackers - int(self.dut.u_tracker.trk_free_count_o.value)


@cocotb.test()
async def sharing_throughput(dut):
    """Use case 1 traffic at one bank: grants, evictions and what holds the pipes back."""
    seed = int(os.environ.get("ALQ_SEED", 51))
    bench = BankBench(dut, seed=seed, lines=[], latency=(150, 150))
    await bench.start()
    footprint = bank_lines(1024, seed)
    traffic = SharingTraffic(bench, capacity=8, outstanding=8, write_share=0.2)

    # warm the footprint into the L2
    warm = deque(footprint)
    while warm:
        traffic.tick(lambda port: warm.popleft() if warm else footprint[0])
        await bench.step()
    await bench.drain(limit=20000)

    # measure
    cycles = int(os.environ.get("ALQ_CYCLES", 3000))
    probe = Probe(dut)
    start_counts = dict(bench.counts)
    start_beats = len(bench.first_beats)
    start_issued = Counter(traffic.issued)
    for _ in range(cycles):
        traffic.tick(lambda port: bench.rng.choice(footprint))
        await bench.step()
        probe.sample()
    grants = len(bench.first_beats) - start_beats
    issued = traffic.issued - start_issued
    events = {name: count - start_counts[name] for name, count in bench.counts.items()}
    per_cycle = {name: round(count / cycles, 3) for name, count in issued.items()}
    dut._log.info("grants per cycle %.3f", grants / cycles)
    dut._log.info("requests per cycle by opcode %s", per_cycle)
    dut._log.info("events %s", events)
    stages = {name: round(count / cycles, 3) for name, count in sorted(probe.counts.items())}
    dut._log.info("issue stage %s", stages)
    dut._log.info("trackers busy on average %.1f", probe.busy_trackers / probe.samples)
    await bench.drain(limit=20000)
    assert not bench.protocol_errors(), bench.protocol_errors()
    # one bank's share of the specification's 3.2 line transfers per cycle
    assert grants / cycles >= 3.2 / 4, f"{grants / cycles:.3f} grants per cycle"


@cocotb.test()
async def streaming_misses(dut):
    """Use case 2 traffic at one bank: every request misses, against a 150-cycle memory."""
    seed = int(os.environ.get("ALQ_SEED", 52))
    bench = BankBench(dut, seed=seed, lines=[], latency=(150, 150))
    await bench.start()
    fresh = (line_of(upper, 0) for upper in range(0x10000, 0x40000))
    traffic = SharingTraffic(bench, capacity=8, outstanding=8, write_share=0.2)

    for _ in range(400):
        traffic.tick(lambda port: next(fresh))
        await bench.step()

    cycles = int(os.environ.get("ALQ_CYCLES", 3000))
    probe = Probe(dut)
    start_counts = dict(bench.counts)
    start_reads = sum(bench.memory.read_count.values())
    for _ in range(cycles):
        traffic.tick(lambda port: next(fresh))
        await bench.step()
        probe.sample()
    reads = sum(bench.memory.read_count.values()) - start_reads
    events = {name: count - start_counts[name] for name, count in bench.counts.items()}
    dut._log.info("memory reads per cycle %.3f", reads / cycles)
    dut._log.info("events %s", events)
    stages = {name: round(count / cycles, 3) for name, count in sorted(probe.counts.items())}
    dut._log.info("issue stage %s", stages)
    dut._log.info("trackers busy on average %.1f", probe.busy_trackers / probe.samples)
    await bench.drain(limit=20000)
    assert not bench.protocol_errors(), bench.protocol_errors()
    # one bank's share of the specification's 0.85 lines per cycle of memory read data
    assert reads / cycles >= 0.85 / 4, f"{reads / cycles:.3f} memory reads per cycle"
