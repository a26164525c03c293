class TreePlru:
    """Binary tree over the ways, heap ordered. A node that is set points the victim walk right."""

    def __init__(self, ways):
        self.ways = ways
        self.nodes = [False] * (ways - 1)

    def touch(self, way):
        node, low, span = 0, 0, self.ways
        while span > 1:
            span //= 2
            right = way >= low + span
            self.nodes[node] = not right
            low += span if right else 0
            node = 2 * node + (2 if right else 1)

    def walk(self, allowed):
        node, low, span = 0, 0, self.ways
        while span > 1:
            span //= 2
            left_open = any(low <= way < low + span for way in allowed)
            right_open = any(low + span <= way < low + 2 * span for way in allowed)
            right = right_open if self.nodes[node] else not left_open
            low += span if right else 0
            node = 2 * node + (2 if right else 1)
        return low

    def copy(self):
        twin = TreePlru(self.ways)
        twin.nodes = list(self.nodes)
        return twin
