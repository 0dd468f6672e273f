"""RECORD interrupt coalescing (IRQ_COAL_COUNT, IRQ_COAL_TIME), edge by edge."""

from dataclasses import dataclass

IRQ_COAL_COUNT = 0x028
IRQ_COAL_TIME = 0x02C
COUNT_MASK = 0xFFFF
TIME_MASK = 0xFFFFFF

# Rising edges from a record's B handshake to IRQ_STATUS.RECORD reading 1,
# split at the rule check. Only register writes see the split: a write taken
# at edge w is used by the check after edge w, so a lowered register that is
# already met sets RECORD at edge w + CHECK_TO_STATUS (doc/design.rst,
# Interrupts). The interface section gives only the sum.
RESPONSE_TO_CHECK = 2
CHECK_TO_STATUS = 2
LATENCY = RESPONSE_TO_CHECK + CHECK_TO_STATUS


@dataclass
class Event:
    check: int
    records: int
    by_count: bool
    by_time: bool

    @property
    def set_edge(self):
        return self.check + CHECK_TO_STATUS


class RecordCoalescing:
    """IRQ_STATUS.RECORD as a function of the record responses, clears and register writes.

    Edges are numbered by the caller and stepped one at a time. After each edge
    the rules are checked over the records answered RESPONSE_TO_CHECK edges
    earlier or before, with the register values written up to that edge. A check
    that fires empties the count and sets RECORD CHECK_TO_STATUS edges later,
    where a W1C on the same edge loses. A record answered on the edge after
    the one a firing check counts up to opens the next count.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.count_limit = 1
        self.time_limit = 0
        self.arriving = []
        self.pending = []
        self.scheduled = []
        self.events = []
        self.status = 0
        self.edge = None

    def write(self, address, value):
        """A register write taken at the edge about to be stepped."""
        if address == IRQ_COAL_COUNT:
            self.count_limit = value & COUNT_MASK
        elif address == IRQ_COAL_TIME:
            self.time_limit = value & TIME_MASK

    def step(self, edge, responses=0, clear=False):
        """Take edge ``edge`` with ``responses`` records answered OKAY on it and an optional
        W1C of RECORD; returns RECORD as it reads after the edge."""
        if self.edge is not None and edge != self.edge + 1:
            raise ValueError(f"edge {edge} after {self.edge}: every edge must be stepped")
        self.edge = edge

        # records reach the check
        self.arriving += [edge] * responses
        while self.arriving and self.arriving[0] <= edge - RESPONSE_TO_CHECK:
            self.pending.append(self.arriving.pop(0))

        # status bit
        if edge in self.scheduled:
            self.scheduled.remove(edge)
            self.status = 1
        elif clear:
            self.status = 0

        # checks after this edge, ages counted from each record's handshake
        if self.pending:
            by_count = len(self.pending) >= max(1, self.count_limit)
            age = edge - RESPONSE_TO_CHECK - self.pending[0]
            by_time = self.time_limit != 0 and age >= self.time_limit
            if by_count or by_time:
                event = Event(edge, len(self.pending), by_count, by_time)
                self.events.append(event)
                self.scheduled.append(event.set_edge)
                self.pending = []
        return self.status

    def run(self, first, last, responses=None, clears=(), writes=None):
        """Step edges ``first`` to ``last``; returns {edge: RECORD after it}.
        ``responses`` maps edge to count, ``writes`` edge to [(address, value)]."""
        responses = responses or {}
        writes = writes or {}
        clears = set(clears)
        out = {}
        for edge in range(first, last + 1):
            for address, value in writes.get(edge, ()):
                self.write(address, value)
            out[edge] = self.step(edge, responses.get(edge, 0), edge in clears)
        return out
