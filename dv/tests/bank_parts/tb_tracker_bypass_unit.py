import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from part_bench import bits, fields_of, pack_layout_array, parameter, start, unpack_layout_array, value
from tb_tracker_unit import IDLE, KIND_WAKE, OP_READ_SHARED, PHASE_ACK, PHASE_CHAINED, PIPE_OP, PIPES, TRK_CMD

OP_IO_WRITE = 9
SRC_IO = 8
WAIT_TRACKER = 1
ENTRY_BITS = 6
WAKE_LIMIT = 20


class BypassBench:
    """One line at a time: a head in Ack, a read chained on it and an I/O write behind the read."""

    def __init__(self, dut, trackers, seed):
        self.dut = dut
        self.trackers = trackers
        self.random = random.Random(seed)
        self.commands = [{} for _ in range(PIPES)]
        self.ack = None
        self.sent = None
        self.cycle = 0

    async def step(self):
        """Drive this cycle's commands, grant sent and acknowledgment, and return once they have settled."""
        dut = self.dut
        dut.pipe_trk_cmd_i.value = pack_layout_array(TRK_CMD, self.commands)
        dut.egr_trk_sent_valid_i.value = int(self.sent is not None)
        dut.egr_trk_sent_entry_i.value = self.sent or 0
        dut.srsp_trk_ack_valid_i.value = int(self.ack is not None)
        dut.srsp_trk_ack_entry_i.value = self.ack or 0
        dut.pipe_trk_take_i.value = (1 << PIPES) - 1
        await ReadOnly()

    async def next_cycle(self):
        await FallingEdge(self.dut.clk_i)
        self.commands = [{} for _ in range(PIPES)]
        self.ack = None
        self.sent = None
        self.cycle += 1

    async def allocate(self, pipe, line, **fields):
        """Allocate the entry offered to the pipe, waiting for an offer. Offers leave registers."""
        for _ in range(WAKE_LIMIT):
            valid = bits(value(self.dut.trk_alloc_valid_o), PIPES)
            if valid[pipe]:
                entry = fields_of(value(self.dut.trk_alloc_entry_o), ENTRY_BITS, PIPES)[pipe]
                self.commands[pipe] = dict({"valid": 1, "entry": entry, "alloc": 1, "line": line}, **fields)
                await self.step()
                await self.next_cycle()
                return entry
            await self.step()
            await self.next_cycle()
        raise AssertionError(f"no entry offered to pipe {pipe}")

    async def wake(self, pipe, entry):
        """Wait for the entry's re-entry as a wake and take it. The pick leaves registers too."""
        for _ in range(WAKE_LIMIT):
            offered = bits(value(self.dut.trk_pipe_valid_o), PIPES)[pipe]
            op = unpack_layout_array(PIPE_OP, value(self.dut.trk_pipe_op_o), PIPES)[pipe]
            await self.step()
            await self.next_cycle()
            if offered and op.entry == entry:
                assert op.kind == KIND_WAKE, f"cycle {self.cycle}: entry {entry} re-entered as kind {op.kind}"
                return op
        raise AssertionError(f"entry {entry} not woken within {WAKE_LIMIT} cycles")

    def tails(self):
        return bits(value(self.dut.trk_tail_o), self.trackers)

    async def line_case(self, pipe, behind_write):
        """The read wakes without a way, its repost lets the write go first, and the line's tail is shown."""
        line = self.random.getrandbits(39) << 3 | pipe << 2 | self.random.getrandbits(2)
        head = await self.allocate(pipe, line, opcode=OP_READ_SHARED, src=0, phase=PHASE_ACK, way_valid=1,
                                   way=self.random.randrange(16))
        read = await self.allocate(pipe, line, opcode=OP_READ_SHARED, src=1, phase=PHASE_CHAINED, chain=1,
                                   prev=head)
        write = await self.allocate(pipe, line, opcode=OP_IO_WRITE, src=SRC_IO, phase=PHASE_CHAINED, chain=1,
                                    prev=read)
        last = write
        if behind_write:
            last = await self.allocate(pipe, line, opcode=OP_READ_SHARED, src=2, phase=PHASE_CHAINED, chain=1,
                                       prev=write)
        assert self.tails()[last], f"entry {last} is not the tail of line {line:#x}"

        # the head's grant leaves the bank before its acknowledgment
        self.sent = head
        await self.step()
        await self.next_cycle()
        self.ack = head
        await self.step()
        await self.next_cycle()
        await self.wake(pipe, read)

        # the repost of the wake that found no way
        self.commands[pipe] = {"valid": 1, "entry": read, "line": line, "opcode": OP_READ_SHARED,
                               "phase": PHASE_CHAINED, "repost": 1, "repost_kind": KIND_WAKE,
                               "repost_wait": WAIT_TRACKER, "io_bypass": 1}
        await self.step()
        tail_valid = bits(value(self.dut.trk_pipe_bypass_tail_valid_o), PIPES)
        tail = fields_of(value(self.dut.trk_pipe_bypass_tail_o), ENTRY_BITS, PIPES)
        assert tail_valid[1 - pipe] == 0, f"cycle {self.cycle}: bypass tail shown on pipe {1 - pipe}"
        if behind_write:
            assert tail_valid[pipe] == 0, (
                f"cycle {self.cycle}: write {write} had entry {last} behind it, and its predecessor {read} "
                f"was shown as the new tail")
        else:
            assert tail_valid[pipe] == 1 and tail[pipe] == read, (
                f"cycle {self.cycle}: write {write} was the tail, and the pipe was shown "
                f"{'entry ' + str(tail[pipe]) if tail_valid[pipe] else 'no tail'} instead of {read}")
        await self.next_cycle()

        # the write goes first with no way, and the read follows it
        tails = self.tails()
        expected_tail = last if behind_write else read
        assert [entry for entry in (read, write, last) if tails[entry]] == [expected_tail], (
            f"cycle {self.cycle}: tails {[entry for entry in range(self.trackers) if tails[entry]]}, "
            f"expected {expected_tail}")
        op = await self.wake(pipe, write)
        assert op.way_valid == 0, f"cycle {self.cycle}: write {write} went first with a way"
        return {"head": head, "read": read, "write": write, "last": last, "line": line}


@cocotb.test(timeout_time=50, timeout_unit="us")
async def write_passes_woken_read(dut):
    trackers = parameter("Trackers", 48)
    await start(dut, IDLE)
    bench = BypassBench(dut, trackers, cocotb.RANDOM_SEED)
    cases = []
    for pipe, behind_write in ((0, False), (1, True), (1, False), (0, True)):
        cases.append(await bench.line_case(pipe, behind_write))
        dut._log.info("bypass on pipe %d, entry behind the write %s: %s", pipe, behind_write, cases[-1])
    assert len(cases) == 4
