"""RECORD interrupt coalescing (IRQ_COAL_COUNT, IRQ_COAL_TIME), edge by edge."""

from dataclasses import dataclass

IRQ_COAL_COUNT = 0x028
IRQ_COAL_TIME = 0x02C
COUNT_MASK = 0xFFFF
TIME_MASK = 0xFFFFFF

# rising edges from the check that fires to IRQ_STATUS.RECORD reading 1
LATENCY = 4


@dataclass
class Event:
    check: int
    records: int
    by_count: bool
    by_time: bool

    @property
    def set_edge(self):
        return self.check + LATENCY


class RecordCoalescing:
    """IRQ_STATUS.RECORD as a function of the record responses, clears and register writes.

    Edges are numbered by the caller and stepped one at a time. The rules are
    checked at every edge over the records answered at that edge and before,
    with the register values written at earlier edges. A check that fires sets
    RECORD LATENCY edges later, where a W1C at the same edge loses.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.count_limit = 1
        self.time_limit = 0
        self.pending = []
        self.scheduled = []
        self.events = []
        self.status = 0
        self.edge = None
        self._writes = {}

    def write(self, address, value):
        """A register write taken at the edge being stepped; used from the next edge on."""
        if address == IRQ_COAL_COUNT:
            self._writes["count"] = value & COUNT_MASK
        elif address == IRQ_COAL_TIME:
            self._writes["time"] = value & TIME_MASK

    def step(self, edge, responses=0, clear=False):
        """Take edge ``edge`` with ``responses`` records answered OKAY on it and an optional
        W1C of RECORD; returns RECORD as it reads after the edge."""
        if self.edge is not None and edge != self.edge + 1:
            raise ValueError(f"edge {edge} after {self.edge}: every edge must be stepped")
        self.edge = edge

        # checks
        self.pending += [edge] * responses
        if self.pending:
            by_count = len(self.pending) >= max(1, self.count_limit)
            by_time = self.time_limit != 0 and edge - self.pending[0] >= self.time_limit
            if by_count or by_time:
                event = Event(edge, len(self.pending), by_count, by_time)
                self.events.append(event)
                self.scheduled.append(event.set_edge)
                self.pending = []

        # status bit
        if edge in self.scheduled:
            self.scheduled.remove(edge)
            self.status = 1
        elif clear:
            self.status = 0

        # register writes of this edge
        self.count_limit = self._writes.pop("count", self.count_limit)
        self.time_limit = self._writes.pop("time", self.time_limit)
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
