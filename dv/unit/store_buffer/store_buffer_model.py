"""Program-order memory of drained stores and a model of the L1 controller's side of the store buffer."""

import random
from dataclasses import dataclass, field

LINE_BYTES = 64
DWORD_BYTES = 8
DWORDS_PER_LINE = LINE_BYTES // DWORD_BYTES

# Answer status codes of csb_wr_status_e
WR_DONE = 0
WR_MSHR = 1
WR_RETRY = 2

# Line states as the controller sees them
INVALID = "I"
SHARED = "S"
OWNED = "M"

# Cycles from a write's acceptance to its C2 decision and to its answer
DECIDE_AFTER = 2
ANSWER_AFTER = 3


@dataclass
class Store:
    seq: int
    line: int
    dword: int  # position in the line
    mask: int  # byte mask within the doubleword
    data: int  # 64 bits, already shifted to its bytes

    def bytes(self):
        """(byte address, value) for every written byte."""
        base = self.line * LINE_BYTES + self.dword * DWORD_BYTES
        return [(base + b, (self.data >> (8 * b)) & 0xFF) for b in range(DWORD_BYTES) if self.mask >> b & 1]


class Memory:
    """Every drained store in program order, per byte.

    A store is made when it becomes the next one to drain, and each of its
    bytes holds the count of earlier stores to that byte (modulo 255, plus
    one), so that a byte value in a write names the store it came from.
    """

    def __init__(self):
        self.history = {}  # byte address -> [(seq, value)]
        self.count = 0

    def make_store(self, line, dword, mask):
        base = line * LINE_BYTES + dword * DWORD_BYTES
        data = 0
        for b in range(DWORD_BYTES):
            if mask >> b & 1:
                data |= (len(self.history.get(base + b, ())) % 255 + 1) << (8 * b)
        return Store(self.count, line, dword, mask, data)

    def drain(self, store):
        assert store.seq == self.count
        self.count += 1
        for address, value in store.bytes():
            self.history.setdefault(address, []).append((store.seq, value))

    def value(self, address):
        """Latest drained value of a byte, or None if none was drained."""
        history = self.history.get(address)
        return history[-1][1] if history else None

    def seq_of(self, address, value):
        """Newest drained store whose value at this byte is `value`."""
        for seq, stored in reversed(self.history.get(address, ())):
            if stored == value:
                return seq
        return None


@dataclass
class Write:
    cycle: int
    entry: int
    line: int
    data: int
    mask: int
    head: bool
    status: int = None
    mshr: int = 0


@dataclass
class Mshr:
    line: int
    fill_cycle: int


@dataclass
class Controller:
    """The controller's answers to store-buffer writes, from line states, MSHRs and chance.

    A write is decided in its C2 cycle from the line state of that cycle. A
    done write changes the array at the end of its answer cycle, so a load
    reading the array in that cycle still gets the old bytes.
    """

    rng: random.Random
    mshrs: int
    retry_rate: float = 0.1
    ready_rate: float = 0.8
    fill_latency: tuple = (4, 40)
    states: dict = field(default_factory=dict)
    array: dict = field(default_factory=dict)  # byte address -> value
    inflight: list = field(default_factory=list)
    busy: dict = field(default_factory=dict)  # MSHR index -> Mshr

    def state(self, line):
        return self.states.get(line, OWNED)

    def mshr_busy_bits(self):
        return sum(1 << index for index in self.busy)

    def ready(self):
        return self.rng.random() < self.ready_rate

    def accept(self, write):
        self.inflight.append(write)

    def set_busy(self, line, cycle):
        """A write to the line sits between acceptance and its C2 decision."""
        return any(w.line == line and cycle - DECIDE_AFTER <= w.cycle < cycle for w in self.inflight)

    def decide(self, cycle):
        for write in self.inflight:
            if write.cycle + DECIDE_AFTER != cycle:
                continue
            fetching = [index for index, m in self.busy.items() if m.line == write.line]
            if self.state(write.line) == OWNED:
                write.status = WR_RETRY if self.rng.random() < self.retry_rate else WR_DONE
            elif fetching:
                write.status, write.mshr = WR_MSHR, fetching[0]
            else:
                free = [index for index in range(self.mshrs) if index not in self.busy]
                if free and self.rng.random() >= self.retry_rate:
                    write.status, write.mshr = WR_MSHR, self.rng.choice(free)
                    # Busy from the answer cycle on
                    self.busy[write.mshr] = Mshr(write.line, cycle + 1 + self.rng.randint(*self.fill_latency))
                else:
                    write.status = WR_RETRY

    def answer(self, cycle):
        """The write answered in this cycle, if any."""
        for write in self.inflight:
            if write.cycle + ANSWER_AFTER == cycle:
                return write
        return None

    def retire(self, cycle):
        """End of the cycle: done writes reach the array, fills complete."""
        for write in [w for w in self.inflight if w.cycle + ANSWER_AFTER == cycle]:
            self.inflight.remove(write)
            if write.status == WR_DONE:
                for b in range(LINE_BYTES):
                    if write.mask >> b & 1:
                        self.array[write.line * LINE_BYTES + b] = (write.data >> (8 * b)) & 0xFF
        for index, mshr in list(self.busy.items()):
            if mshr.fill_cycle <= cycle:
                self.states[mshr.line] = OWNED
                del self.busy[index]

    def probe_target(self, lines, cycle):
        """A line a probe or an eviction may take away in this cycle."""
        candidates = [line for line in lines
                      if self.state(line) != INVALID and not self.set_busy(line, cycle)
                      and not any(m.line == line for m in self.busy.values())]
        return self.rng.choice(candidates) if candidates else None
