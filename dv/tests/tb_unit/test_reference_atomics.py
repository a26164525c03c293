import pytest

from tb import traffic
from tb.l1_model import Atomic, Fence, L1Config, Load, Store
from tb.protocol import AmoOp, ReqOp, RspMsg, RspOp, SnpMsg, SnpOp, Status, line_of
from tb.reference import ATOMIC_ERROR_STATUS
from tb.simple_l2 import SimpleL2
from test_l1_model import System


class FaultyL2(SimpleL2):
    """Atomics performed with one planted fault."""

    def __init__(self, ports, fault, **options):
        super().__init__(ports, **options)
        self.fault = fault
        self.atomics = 0

    def _start(self, transaction):
        if transaction.opcode == ReqOp.ATOMIC and self.fault == "keeps_sharers":
            transaction.id = self.free_ids.popleft()
            self.by_id[transaction.id] = transaction
            self.active[transaction.line] = transaction
            self._grant(transaction)
            return
        request = transaction.request
        if transaction.opcode == ReqOp.ATOMIC and self._refused(request):
            transaction.id = self.free_ids.popleft()
            self.by_id[transaction.id] = transaction
            self.active[transaction.line] = transaction
            status = Status.OK if self.fault == "performs_errors" else ATOMIC_ERROR_STATUS
            self._send(transaction.port, "rsp", RspMsg(RspOp.ATOMIC_RESULT, transaction.txn, 0, status, 0))
            self._finish(transaction)
            return
        super()._start(transaction)

    @staticmethod
    def _refused(request):
        size = 8 if request.amo_size64 else 4
        return request.addr % size or request.amo_op > max(AmoOp)

    def _send(self, port, channel, message, extra_delay=0):
        if channel == "rsp" and message.opcode == RspOp.ATOMIC_RESULT and message.status == Status.OK:
            self.atomics += 1
            if self.fault == "wrong_old" and self.atomics == 5:
                message.data += 1
        super()._send(port, channel, message, extra_delay)

    def _grant(self, transaction):
        if transaction.opcode == ReqOp.ATOMIC and self.fault == "lost_update" and self.atomics == 3:
            saved = list(self.line_data(transaction.line))
            super()._grant(transaction)
            self.data[transaction.line] = saved
            return
        super()._grant(transaction)


def faulty_system(fault, ports=4, seed=3):
    system = System(ports=ports, seed=seed)
    system.l2 = FaultyL2(system.ports, fault, seed=seed)
    system.run(cycles=20, until_idle=False)
    return system


def test_fetch_add_from_every_port_is_exact():
    system = faulty_system(None, ports=8)
    counter = 0x60000
    system.clear(counter)
    for l1 in system.l1s:
        l1.run(traffic.fetch_add_counter(counter, 12))
    system.run()
    assert system.reference.value(counter) == 96
    assert system.reference.atomics_done == 96


def test_atomics_interleaved_with_stores_and_loads():
    system = faulty_system(None, ports=4, seed=5)
    lock = 0x61000
    system.clear(lock, lock + 8)
    for index, l1 in enumerate(system.l1s):
        l1.run(traffic.test_and_set_lock(lock, lock + 8, 8, seed=index))
    system.run()
    assert system.reference.value(lock + 8) == 32


@pytest.mark.parametrize("fault, text", [
    ("wrong_old", "no serial order"),
    ("lost_update", "no serial order"),
    ("keeps_sharers", "while an L1 held the line"),
])
def test_reference_catches_atomic_faults(fault, text):
    system = faulty_system(fault)
    counter = 0x62000
    system.clear(counter)
    for l1 in system.l1s:
        l1.run(traffic.fetch_add_counter(counter, 4))
    if fault == "keeps_sharers":
        for l1 in system.l1s:
            l1.program = None
        system.execute(1, Load(counter))
        system.execute(2, Load(counter))
        system.execute(3, Atomic(counter, AmoOp.ADD, 1))
        system.execute(1, Load(counter))
    else:
        with pytest.raises(AssertionError):
            system.run()
    assert any(text in error for error in system.reference.errors), system.reference.errors[:3]


@pytest.mark.parametrize("case", ["misaligned", "unknown_op"])
def test_refused_atomics_have_no_effect(case):
    system = faulty_system(None, ports=2)
    addr = 0x63000
    system.clear(addr)
    op = Atomic(addr + 4, AmoOp.ADD, 1) if case == "misaligned" else Atomic(addr, 15, 1)
    result = system.execute(1, op)
    assert result.status == ATOMIC_ERROR_STATUS
    assert system.execute(0, Load(addr)).result == 0
    system.check()

    bad = faulty_system("performs_errors", ports=2)
    bad.clear(addr)
    bad.execute(1, Atomic(addr + 4, AmoOp.ADD, 1) if case == "misaligned" else Atomic(addr, 15, 1))
    assert any("expected" in error for error in bad.reference.errors)


def test_poisoned_word_expects_poisoned_status():
    system = faulty_system(None, ports=2)
    addr = 0x64000
    system.clear(addr)
    system.reference.poison.add(addr)
    system.execute(1, Atomic(addr, AmoOp.ADD, 1))
    assert any("performed on a poisoned word" in error for error in system.reference.errors)


def test_swap_release_store_and_cas():
    system = faulty_system(None, ports=3)
    lock = 0x65000
    system.clear(lock)
    assert system.execute(0, Atomic(lock, AmoOp.SWAP, 1)).result == 0
    assert system.execute(1, Atomic(lock, AmoOp.SWAP, 1)).result == 1
    system.execute(0, Store(lock, 0))
    system.execute(0, Fence())
    assert system.execute(2, Atomic(lock, AmoOp.SWAP, 1)).result == 0
    failed = system.execute(1, Atomic(lock, AmoOp.CAS, 7, compare=0))
    assert failed.result == 1
    taken = system.execute(1, Atomic(lock, AmoOp.CAS, 7, compare=1))
    assert taken.result == 1
    assert system.execute(0, Load(lock)).result == 7
    system.check()


LOCKS = ["test_and_set", "test_and_test_and_set", "lr_sc", "ticket", "array"]


def lock_programs(kind, system, ports, increments, log):
    lock, next_addr, counter, slots = 0x70000, 0x70040, 0x70080, 0x71000
    system.clear(lock, next_addr, counter)
    if kind == "array":
        system.clear(*(slots + index * 64 for index in range(1, ports)))
        system.execute(0, Store(slots, 1))
        system.execute(0, Fence())
    programs = []
    for port in range(ports):
        if kind == "test_and_set":
            programs.append(traffic.test_and_set_lock(lock, counter, increments, seed=port, port=port, log=log))
        elif kind == "test_and_test_and_set":
            programs.append(traffic.test_and_test_and_set_lock(lock, counter, increments, port=port, log=log))
        elif kind == "lr_sc":
            programs.append(traffic.lr_sc_lock(lock, counter, increments, port=port, log=log))
        elif kind == "ticket":
            programs.append(traffic.ticket_lock(next_addr, lock, counter, increments, port=port, log=log))
        else:
            programs.append(traffic.array_lock(next_addr, slots, ports, counter, increments, port=port, log=log))
    return programs, counter


@pytest.mark.parametrize("kind", LOCKS)
def test_lock_log(kind):
    ports, increments = 4, 6
    system = faulty_system(None, ports=ports, seed=9)
    log = traffic.LockLog(kind)
    programs, counter = lock_programs(kind, system, ports, increments, log)
    for l1, program in zip(system.l1s, programs):
        l1.run(program)
    system.run()
    assert system.reference.value(counter) == ports * increments
    assert log.shares() == {port: increments for port in range(ports)}
    assert not log.overlaps()
    assert all(wait > 0 for wait in log.longest_wait().values())
    if kind in ("ticket", "array"):
        assert max(log.handovers().values()) <= ports - 1
    assert all(log.overtaken()[port] >= log.handovers()[port] for port in range(ports))


def test_barrier_log():
    system = faulty_system(None, ports=4, seed=13)
    system.clear(0x72000, 0x72040)
    log = []
    for port, l1 in enumerate(system.l1s):
        l1.run(traffic.sense_reversing_barrier(0x72000, 0x72040, 4, 3, 0x72080, port, log=log))
    system.run()
    assert len(log) == 12


class RefusingL2(FaultyL2):
    """Answers every atomic with the error status but changes the word anyway."""

    def _start(self, transaction):
        if transaction.opcode != ReqOp.ATOMIC:
            super()._start(transaction)
            return
        transaction.id = self.free_ids.popleft()
        self.by_id[transaction.id] = transaction
        self.active[transaction.line] = transaction
        for holder in self._holders(transaction.line):
            transaction.waiting.add(holder)
            self._send(holder, "snp", SnpMsg(SnpOp.INV, transaction.line, transaction.id))
        if not transaction.waiting:
            self._grant(transaction)

    result_delay = 0

    def _send(self, port, channel, message, extra_delay=0):
        if channel == "rsp" and message.opcode == RspOp.ATOMIC_RESULT:
            message.status = ATOMIC_ERROR_STATUS
            message.data = 0
            extra_delay += self.result_delay
        SimpleL2._send(self, port, channel, message, extra_delay)


def test_refused_atomic_with_an_effect_is_caught():
    system = System(ports=2, seed=4)
    system.l2 = RefusingL2(system.ports, None, seed=4)
    system.run(cycles=20, until_idle=False)
    addr = 0x66000
    system.clear(addr)
    system.execute(1, Atomic(addr + 4, AmoOp.ADD, 1))
    system.execute(0, Load(addr))
    assert any("expected 0x0" in error for error in system.reference.errors), system.reference.errors[:3]

    # the same with the changed word granted before the refusal arrives
    system.reference.errors.clear()
    system.l2.result_delay = 200
    system.clear(addr)
    refused = Atomic(addr + 4, AmoOp.ADD, 1)
    system.l1s[1].submit(refused)
    for _ in range(60):
        system.step()
    system.execute(0, Load(addr))
    while not refused.done:
        system.step()
    assert any("no serial order" in error for error in system.reference.errors), system.reference.errors[:3]


def independent(op, old, operand, compare, bits):
    # two's complement and unsigned views through ctypes, apart from the reference arithmetic
    import ctypes

    signed = ctypes.c_int64 if bits == 64 else ctypes.c_int32
    unsigned = ctypes.c_uint64 if bits == 64 else ctypes.c_uint32
    a, b = unsigned(old).value, unsigned(operand).value
    sa, sb = signed(old).value, signed(operand).value
    table = {
        AmoOp.SWAP: b,
        AmoOp.ADD: unsigned(a + b).value,
        AmoOp.AND: a & b,
        AmoOp.OR: a | b,
        AmoOp.XOR: a ^ b,
        AmoOp.MIN: unsigned(min(sa, sb)).value,
        AmoOp.MAX: unsigned(max(sa, sb)).value,
        AmoOp.MINU: min(a, b),
        AmoOp.MAXU: max(a, b),
        AmoOp.CAS: b if a == unsigned(compare).value else a,
    }
    return table[op]


def test_atomic_arithmetic_matches_an_independent_model():
    from tb.protocol import amo_result, amo_word

    rng = __import__("random").Random(5)
    edges = [0, 1, 2, 0x7FFF_FFFF, 0x8000_0000, 0xFFFF_FFFF, 0x1_0000_0000, 0x7FFF_FFFF_FFFF_FFFF,
             0x8000_0000_0000_0000, 0xFFFF_FFFF_FFFF_FFFF]
    for op in AmoOp:
        for _ in range(200):
            word = rng.choice(edges + [rng.getrandbits(64)])
            operand = rng.choice(edges + [rng.getrandbits(64)])
            compare = rng.choice([word, word >> 32, word & 0xFFFF_FFFF, operand])
            assert amo_word(word, 0, op, operand, compare, True) == independent(op, word, operand, compare, 64)
            assert amo_result(word, 0, True) == word
            for offset in (0, 4):
                field = word >> (offset * 8) & 0xFFFF_FFFF
                new = independent(op, field, operand, compare, 32)
                expected = (word & ~(0xFFFF_FFFF << (offset * 8))) | (new << (offset * 8))
                assert amo_word(word, offset, op, operand, compare, False) == expected
                assert amo_result(word, offset, False) == field
