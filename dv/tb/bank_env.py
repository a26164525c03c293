import inspect

from cocotb.triggers import ClockCycles, FallingEdge

from tb.bank_adapter import BankAdapter
from tb.bank_agent import LineCheck, PortAgent, wait_done
from tb.bank_coverage import BankCoverage, export
from tb.protocol import ReqOp

WATCHDOG = 20000


class BankEnv:
    def __init__(self, dut, seed=1, name="bank", snoop_delay=(0, 2), **adapter_options):
        self.dut = dut
        self.name = name
        self.seed = seed
        self.adapter = BankAdapter(dut, seed=seed, **adapter_options)
        self.check = LineCheck()
        self.agents = [PortAgent(self.adapter, port, self.check, seed, snoop_delay)
                       for port in range(self.adapter.ports)]
        self.next_tag = 1
        self.coverage = BankCoverage(self.adapter, lambda line: self.check.holders.get(line, {}))

    @property
    def cycle(self):
        return self.adapter.cycle

    @property
    def memory(self):
        return self.adapter.memory

    async def start(self):
        await self.adapter.start()
        await self.wait_for(lambda: self.adapter.init_done, 2000, "bank_init_done_o")

    async def reset(self, cycles=3):
        """Reset the bank together with its ports and memory, keeping the memory contents."""
        self.dut.rst_ni.value = 0
        self.adapter.init_done = False
        self.adapter.clear()
        for agent in self.agents:
            agent.clear()
        self.check.restart(self.memory.lines)
        self.memory.write_log.clear()
        await ClockCycles(self.dut.clk_i, cycles)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await ClockCycles(self.dut.clk_i, 1)
        raise AssertionError(f"{what} not reached within {limit} cycles")

    def fresh_line(self, set_index=0):
        """A line never used before in this test, in the given set."""
        tag = self.next_tag
        self.next_tag += 1
        return self.adapter.line_at(set_index, tag)

    async def run(self, *requests, limit=WATCHDOG):
        await wait_done(self.adapter, list(requests), limit)
        return requests[0] if len(requests) == 1 else requests

    async def access(self, port, op, line, limit=WATCHDOG):
        request = self.agents[port].issue(op, line)
        await wait_done(self.adapter, [request], limit)
        return request

    async def release(self, line, limit=WATCHDOG):
        """Every port drops its copy of the line."""
        requests = [agent.drop(line) for agent in self.agents if agent.state.get(line)]
        await wait_done(self.adapter, requests, limit)

    def snoops_since(self, cycle, line):
        seen = []
        for agent in self.agents:
            for entry in agent.log:
                if entry[0] >= cycle and entry[1] == "snp" and entry[3] == line:
                    seen.append((agent.port, entry[2]))
        return seen

    def memory_reads_since(self, cycle, line):
        return [entry for entry in self.memory.read_log if entry[0] >= cycle and entry[1] == line]

    async def drain(self, limit=WATCHDOG):
        await self.wait_for(lambda: self.adapter.quiet() and all(agent.idle() for agent in self.agents), limit,
                            "quiet bank")

    async def finish(self, limit=WATCHDOG):
        await self.drain(limit)
        export(self.name)
        self.check.check_memory_writes(self.memory.write_log)
        self.adapter.check()
        if self.check.errors:
            shown = "\n".join(str(error) for error in self.check.errors[:20])
            raise AssertionError(f"{len(self.check.errors)} check errors, first:\n{shown}")

    def replays(self, cause):
        return self.adapter.event_totals.get(("replay", cause), 0)


async def started(dut, seed=1, **options):
    """A started environment named after the calling test."""
    env = BankEnv(dut, seed=seed, name=inspect.stack()[1].function, **options)
    await env.start()
    return env


def needs(op):
    return {ReqOp.READ_SHARED: "I", ReqOp.READ_UNIQUE: "I", ReqOp.UPGRADE: "S", ReqOp.WRITE_BACK: "M",
            ReqOp.EVICT: "SE"}[op]


async def prepare(env, line, states, helper):
    """Bring the ports to the given states for one line (S, E, M or I), using a helper port."""
    owners = [port for port, state in states.items() if state in ("E", "M")]
    sharers = [port for port, state in states.items() if state == "S"]
    for port in owners:
        request = await env.access(port, ReqOp.READ_UNIQUE if states[port] == "M" else ReqOp.READ_SHARED, line)
        if states[port] == "M":
            env.agents[port].store(line)
        assert env.agents[port].state.get(line) == states[port], f"setup of {line:#x} failed"
    if len(sharers) == 1:
        await env.access(sharers[0], ReqOp.READ_SHARED, line)
        await env.access(helper, ReqOp.READ_SHARED, line)
        await env.run(env.agents[helper].evict(line))
    else:
        for port in sharers:
            await env.access(port, ReqOp.READ_SHARED, line)
    for port, state in states.items():
        held = env.agents[port].state.get(line, "I")
        assert held == state, f"port {port} holds {line:#x} in {held}, wanted {state}"
