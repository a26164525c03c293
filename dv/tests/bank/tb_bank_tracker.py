import cocotb

from tb.bank_adapter import RD_REQ, WR_REQ
from tb.protocol import ReqOp, Status
from tb_bank_io import IoPort, random_words, started, tracker_writes

RS = ReqOp.READ_SHARED
LIMIT = 5000


class ReadyOnChain:
    """Memory write ready only in a cycle in which a request chains onto the given tracker entry."""

    def __init__(self, dut, entry):
        self.chain = dut.u_tracker.g_entry[entry].chain_hit

    def __call__(self):
        return int(self.chain.value) != 0


@cocotb.test()
async def io_write_accept_meets_chain(dut):
    """A read that chains onto an I/O write without a way in the cycle memory accepts the write's memory
    write is woken, and returns the written line."""
    env = await started(dut)
    adapter = env.adapter
    tracker = dut.u_tracker
    io = IoPort(env)
    set_index = 2

    # I/O class 1 and port 1 may use way 0 only, and port 1 holds it with its acknowledgment held back
    adapter.set_io_mask(1, 0b01)
    adapter.set_port_mask(1, 0b01)
    held = env.fresh_line(set_index)
    env.agents[1].hold_acks = True
    await env.access(1, RS, held)

    # the write finds no way, and memory holds off its memory write after the commit
    target = env.fresh_line(set_index)
    strobe = 0xFF00_0000_0000_00FF
    start = env.cycle
    tag = io.send_write(target, strobe, mask_index=1)
    entry, status = await io.ready(tag)
    assert status == Status.OK, f"write ready carried {status}"
    normal = adapter.mem_wr_ready
    normal.hold = True
    await io.commit(target, entry, status, strobe, random_words(env))
    await env.wait_for(lambda: adapter._read("bank_mem_wr_valid_o"), 2000, "memory write of the I/O write")
    offered = WR_REQ.unpack(adapter._read("bank_mem_wr_o"))
    assert (offered.line, offered.tag) == (target, entry), f"memory write offered {offered}"

    # memory takes the write in the cycle a read of the line chains onto it
    chain = tracker.g_entry[entry].chain_hit
    accepted_on_chain = []

    def watch(cycle):
        if (int(tracker.data_trk_io_accept_valid_i.value) and int(tracker.data_trk_io_accept_entry_i.value) == entry
                and int(chain.value)):
            accepted_on_chain.append(cycle)

    adapter.monitors.append(watch)
    adapter.mem_wr_ready = ReadyOnChain(dut, entry)
    reader = env.agents[0].issue(RS, target)
    await env.wait_for(lambda: accepted_on_chain, 1000, "a chain in the cycle of the acceptance")
    adapter.mem_wr_ready = normal
    normal.hold = False
    await env.run(reader, limit=LIMIT)
    adapter.monitors.remove(watch)
    assert len(accepted_on_chain) == 1, f"chains onto the accepted write at cycles {accepted_on_chain}"
    assert reader.status == Status.OK, f"the chained read answered {reader.status}"
    written = tracker_writes(env, target, start)
    assert len(written) == 1, f"the write went to memory {len(written)} times"
    assert written[0][3] == env.check.value(target)[0], "memory got other data than the merged line"

    env.agents[1].release_acks()
    await env.release(held)
    await env.release(target)
    await env.finish()


@cocotb.test()
async def memory_reads_held(dut):
    """Memory takes a read only every few cycles, so reads are held off while other entries wait for
    theirs. No pending read sees as many reads of other entries taken as the tracker has entries."""
    env = await started(dut, read_latency=(12, 20))
    adapter = env.adapter
    tracker = dut.u_tracker
    trackers = adapter.trackers
    period = 24
    passes = [0] * trackers
    worst = [0, None]
    counts = {"taken": 0, "held with others waiting": 0}
    others_waited = [False]

    def watch(cycle):
        pending = int(tracker.mem_read_q.value)
        if not adapter._read("bank_mem_rd_valid_o"):
            return
        entry = RD_REQ.unpack(adapter._read("bank_mem_rd_o")).entry
        if not adapter.written["mem_bank_rd_ready_i"]:
            others_waited[0] |= (pending & ~(1 << entry)) != 0
            return
        counts["taken"] += 1
        counts["held with others waiting"] += others_waited[0]
        others_waited[0] = False
        for other in range(trackers):
            if not (pending >> other) & 1 or other == entry:
                passes[other] = 0
            else:
                passes[other] += 1
                if passes[other] > worst[0]:
                    worst[:] = [passes[other], (cycle, other)]

    adapter.monitors.append(watch)
    normal = adapter.mem_rd_ready
    adapter.mem_rd_ready = lambda: adapter.cycle % period == 0

    # more misses than trackers, from every port, within the ports' transaction numbers
    count = max(48, min(6 * trackers, 24 * adapter.ports))
    lines = [env.fresh_line(index % adapter.sets) for index in range(count)]
    requests = [env.agents[index % adapter.ports].issue(RS, line) for index, line in enumerate(lines)]
    await env.run(*requests, limit=4 * len(lines) * period)
    adapter.mem_rd_ready = normal
    adapter.monitors.remove(watch)

    dut._log.info(f"{counts}, at most {worst[0]} reads of other entries taken while one waited")
    assert counts["taken"] == len(lines), f"{counts['taken']} memory reads for {len(lines)} misses"
    assert counts["held with others waiting"] >= len(lines) // 2, f"too few reads held off: {counts}"
    assert worst[0] < trackers, f"a pending read saw {worst[0]} reads of other entries taken (cycle and " \
                                f"entry {worst[1]}), the bound is {trackers - 1}"
    for line in lines:
        await env.release(line)
    await env.finish()
