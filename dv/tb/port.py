from collections import deque

OUTBOUND = ("req", "srsp")
INBOUND = ("rsp", "dat", "snp")


class CoherentPort:
    """Channel queues of one coherent port, seen from the L1.

    The driver fills rsp, dat and snp, sends req and srsp through next_message(),
    calls add_credit() for every credit pulse from the L2, and once a cycle asks
    take_return() whether to pulse an rsp, dat or snp credit back.
    """

    def __init__(self, name: str = "port"):
        self.name = name
        self.req = deque()
        self.srsp = deque()
        self.rsp = deque()
        self.dat = deque()
        self.snp = deque()
        self.credits = {channel: 0 for channel in OUTBOUND}
        self.returns = {channel: 0 for channel in INBOUND}
        self.pulsed = {channel: 0 for channel in INBOUND}
        self.credit_hooks = []
        self.paused = set()

    def reset(self):
        for channel in OUTBOUND + INBOUND:
            getattr(self, channel).clear()
        for channel in OUTBOUND:
            self.credits[channel] = 0
        for channel in INBOUND:
            self.returns[channel] = 0
            self.pulsed[channel] = 0
        self.paused.clear()

    def add_credit(self, channel: str):
        self.credits[channel] += 1
        for hook in self.credit_hooks:
            hook(channel)

    def next_message(self, channel: str):
        queue = getattr(self, channel)
        if queue and self.credits[channel] > 0 and channel not in self.paused:
            self.credits[channel] -= 1
            return queue.popleft()
        return None

    def take_return(self, channel: str) -> bool:
        if self.returns[channel] > 0:
            self.returns[channel] -= 1
            self.pulsed[channel] += 1
            return True
        return False
