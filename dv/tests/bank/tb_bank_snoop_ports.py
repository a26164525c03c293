import cocotb

from tb.bank_env import prepare
from tb.protocol import DatOp, ReqOp, SnpOp
from tb_bank_directed import started

RU = ReqOp.READ_UNIQUE
HELD_CYCLES = 60


@cocotb.test()
async def snoop_held_at_one_sharer(dut):
    """A ReadUnique over two sharers while one sharer's egress takes no snoop for many cycles. The other
    sharer takes its SnpInv once, and the grant waits for both answers."""
    env = await started(dut, ready_rate=1.0, snoop_ready_rate=1.0, srsp_rate=1.0)
    adapter = env.adapter
    taker, blocked, requester = 1, 2, 0
    line = env.fresh_line(1)
    await prepare(env, line, {taker: "S", blocked: "S"}, helper=3)

    # cycles in which the taker's valid is down while the blocked port's stays up
    shown = {"taken while blocked": 0, "blocked alone": 0}

    def watch(cycle):
        valid = adapter._read("bank_egr_snp_valid_o")
        ready = adapter.written["egr_bank_snp_ready_i"]
        if (valid >> blocked) & 1 and not (ready >> blocked) & 1:
            if (valid >> taker) & 1 and (ready >> taker) & 1:
                shown["taken while blocked"] += 1
            elif not (valid >> taker) & 1:
                shown["blocked alone"] += 1

    adapter.snp_ready[blocked].hold = True
    adapter.monitors.append(watch)
    start = env.cycle
    request = env.agents[requester].issue(RU, line)
    await env.cycles(HELD_CYCLES)
    assert request.answer is None, f"ReadUnique answered {request.answer} before the blocked sharer's snoop"
    adapter.snp_ready[blocked].hold = False
    await env.run(request)
    adapter.monitors.remove(watch)

    snoops = env.snoops_since(start, line)
    by_port = {port: [op for seen, op in snoops if seen == port] for port in (taker, blocked)}
    dut._log.info(f"snoops since the ReadUnique {snoops}, cycles {shown}")
    assert shown["taken while blocked"] == 1, f"the taker took the snoop beside the blocked port {shown}"
    assert shown["blocked alone"] >= HELD_CYCLES // 2, f"the blocked port's snoop was not held alone {shown}"
    assert by_port[taker] == [SnpOp.INV], f"port {taker} received {by_port[taker]}"
    assert by_port[blocked] == [SnpOp.INV], f"port {blocked} received {by_port[blocked]}"
    assert request.answer == DatOp.GRANT_M, f"ReadUnique over two sharers answered {request.answer}"
    for port in (taker, blocked):
        assert env.agents[port].state.get(line, "I") == "I", f"port {port} still holds the line"

    env.agents[requester].store(line)
    await env.release(line)
    await env.finish()
