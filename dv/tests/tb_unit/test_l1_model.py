import pytest

from tb import traffic
from tb.l1_model import Atomic, Fence, L1Config, L1Model, Load, Store
from tb.port import CoherentPort
from tb.protocol import LINE_BYTES, AmoOp, line_of
from tb.reference import ReferenceModel
from tb.simple_l2 import SimpleL2


class System:
    def __init__(self, ports=8, config=None, seed=1, **l2_options):
        self.reference = ReferenceModel(bound=5_000)
        self.ports = [CoherentPort(f"p{index}") for index in range(ports)]
        self.l1s = [L1Model(index, port, config or L1Config(), self.reference, seed) for index, port in enumerate(self.ports)]
        self.l2 = SimpleL2(self.ports, seed=seed, **l2_options)
        self.cycle = 0

    def step(self):
        self.l2.step(self.cycle)
        for l1 in self.l1s:
            l1.step(self.cycle)
        self.reference.watchdog(self.cycle)
        self.cycle += 1

    def run(self, cycles=None, until_idle=True, limit=200_000):
        start = self.cycle
        while True:
            self.step()
            if cycles is not None and self.cycle - start >= cycles:
                break
            if until_idle and cycles is None and self.cycle - start > 20:
                if all(l1.program is None and l1.idle() for l1 in self.l1s) and self.l2.idle():
                    break
            if self.cycle - start > limit:
                raise AssertionError("system did not go idle")
        self.check()

    def check(self):
        errors = self.reference.errors + self.l2.errors
        for l1 in self.l1s:
            errors += [error for error in l1.errors if error not in self.reference.errors]
        assert not errors, "\n".join(errors[:20])

    def clear(self, *addrs):
        for addr in addrs:
            self.execute(0, Store(addr, 0))
        self.execute(0, Fence())

    def execute(self, port, op):
        self.l1s[port].submit(op)
        for _ in range(2_000):
            self.step()
            if op.done:
                return op
        raise AssertionError(f"{op.kind} {op.addr:#x} on port {port} did not finish")


def test_credits_start_after_first_req_credit():
    system = System(ports=1, init_cycles=10)
    port = system.ports[0]
    for _ in range(10):
        system.step()
        assert port.pulsed == {"rsp": 0, "dat": 0, "snp": 0}
    system.run(cycles=40, until_idle=False)
    config = system.l1s[0].config
    assert port.pulsed == {"rsp": config.rsp_credits, "dat": config.dat_credits, "snp": config.snp_credits}


def test_read_then_hit_then_store():
    system = System(ports=2)
    system.run(cycles=30, until_idle=False)
    addr = 0x1000
    system.execute(0, Load(addr))
    assert system.l1s[0].state_of(line_of(addr)) == "E"
    second = system.execute(0, Load(addr + 8))
    assert second.done_cycle == second.submit_cycle + 1
    system.execute(0, Store(addr, 0x1234))
    assert system.l1s[0].state_of(line_of(addr)) == "M"
    seen = system.execute(1, Load(addr))
    assert seen.result == 0x1234
    assert system.l1s[0].state_of(line_of(addr)) == "S"
    assert system.l1s[1].state_of(line_of(addr)) == "S"
    system.check()


def test_three_processor_sequence():
    system = System(ports=3)
    system.run(cycles=30, until_idle=False)
    addr = 0x4000
    line = line_of(addr)
    p1, p2, p3 = 0, 1, 2

    def states():
        return tuple(system.l1s[port].state_of(line) for port in (p1, p2, p3))

    system.execute(p1, Load(addr))
    assert states() == ("E", "I", "I")
    system.execute(p3, Load(addr))
    assert states() == ("S", "I", "S")
    system.execute(p3, Store(addr, 7))
    assert states() == ("I", "I", "M")
    seen = system.execute(p1, Load(addr))
    assert seen.result == 7 and states() == ("S", "I", "S")
    seen = system.execute(p2, Load(addr))
    assert seen.result == 7 and states() == ("S", "S", "S")
    system.check()


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_random_sharing(seed):
    config = L1Config(sets=2, ways=2, misses=4, writebacks=1, rsp_credits=1, dat_credits=2, snp_credits=1, credit_delay=4, evict_rate=0.02)
    system = System(config=config, seed=seed, max_delay=6)
    for index, l1 in enumerate(system.l1s):
        l1.run(traffic.shared_traffic(index, 0x10000, 12, 600, read_fraction=0.6, seed=seed))
    system.run()
    assert sum(l1.stats.counts.get("store", 0) for l1 in system.l1s) > 1000
    assert system.l2.stats.get("upgrade_lost_race", 0) + system.l2.stats.get("writeback_stale", 0) > 0


def test_small_writeback_buffer_crossing():
    config = L1Config(sets=1, ways=1, misses=1, writebacks=1, credit_delay=3)
    system = System(ports=2, config=config, seed=5)
    for index, l1 in enumerate(system.l1s):
        l1.run(traffic.shared_traffic(index, 0x20000, 3, 400, read_fraction=0.3, seed=5))
    system.run()


def test_lr_sc_counter():
    system = System(ports=4, config=L1Config(credit_delay=2), seed=7)
    counter = 0x30000
    system.run(cycles=20, until_idle=False)
    system.clear(counter)
    for l1 in system.l1s:
        l1.run(traffic.lr_sc_counter(counter, 25))
    system.run()
    assert system.reference.value(counter) == 100


@pytest.mark.parametrize("lock", ["tas", "ttas", "ticket", "array"])
def test_locks(lock):
    system = System(ports=4, config=L1Config(credit_delay=1), seed=11)
    system.run(cycles=20, until_idle=False)
    lock_addr, next_addr, counter = 0x40000, 0x40040, 0x40080
    slots = 0x41000
    system.clear(lock_addr, next_addr, counter)
    if lock == "array":
        system.clear(*(slots + index * LINE_BYTES for index in range(1, 4)))
        system.execute(0, Store(slots, 1))
        system.execute(0, Fence())
    for index, l1 in enumerate(system.l1s):
        if lock == "tas":
            program = traffic.test_and_set_lock(lock_addr, counter, 10, seed=index)
        elif lock == "ttas":
            program = traffic.test_and_test_and_set_lock(lock_addr, counter, 10)
        elif lock == "ticket":
            program = traffic.ticket_lock(next_addr, lock_addr, counter, 10)
        else:
            program = traffic.array_lock(next_addr, slots, 4, counter, 10)
        l1.run(program)
    system.run()
    assert system.reference.value(counter) == 40


def test_barrier_and_fetch_add():
    system = System(ports=4, seed=13)
    system.run(cycles=20, until_idle=False)
    system.clear(0x50000, 0x50040)
    for index, l1 in enumerate(system.l1s):
        l1.run(traffic.sense_reversing_barrier(0x50000, 0x50040, 4, 5, 0x50080, index))
    system.run()
    system2 = System(ports=8, seed=14)
    system2.run(cycles=20, until_idle=False)
    system2.clear(0x60000)
    for l1 in system2.l1s:
        l1.run(traffic.fetch_add_counter(0x60000, 20))
    system2.run()
    assert system2.reference.value(0x60000) == 160


def test_atomic_narrow_cas():
    system = System(ports=2, seed=3)
    system.run(cycles=20, until_idle=False)
    addr = 0x70004
    system.execute(0, Store(addr & ~7, 0x1111_2222_3333_4444))
    old = system.execute(1, Atomic(addr, AmoOp.CAS, 0xAAAA, compare=0x1111_2222, size64=False))
    assert old.result == 0x1111_2222
    seen = system.execute(0, Load(addr & ~7))
    assert seen.result == 0x0000_AAAA_3333_4444
    system.check()


def test_reference_catches_stale_data():
    system = System(ports=2)
    system.run(cycles=20, until_idle=False)
    addr = 0x8000
    system.execute(0, Store(addr, 5))
    system.l1s[0].lookup(line_of(addr)).words[0] = 6
    system.execute(1, Load(addr))
    assert any("expected" in error for error in system.reference.errors)


def test_reference_catches_two_writers():
    system = System(ports=2)
    system.run(cycles=20, until_idle=False)
    addr = 0x9000
    system.execute(0, Load(addr))
    system.reference.on_state(1, line_of(addr), "I", "S", system.cycle)
    assert any("single writer" in error for error in system.reference.errors)


def test_watchdog_fires():
    system = System(ports=1)
    system.run(cycles=20, until_idle=False)
    system.reference.bound = 50
    system.l2.miss_latency = 10_000
    system.l1s[0].submit(Load(0xA000))
    with pytest.raises(AssertionError):
        for _ in range(200):
            system.step()
