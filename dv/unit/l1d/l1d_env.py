"""Cycle-driven environment, L2 model and reference rules of the L1 unit testbench."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly

# ENCODINGS FROM THE PACKAGE
A_READ_SHARED, A_READ_UNIQUE, A_UPGRADE = 0, 1, 2
C_WRITEBACK, C_PROBE_ACK, C_PROBE_ACK_DATA = 0, 1, 2
B_PROBE_INVALIDATE, B_PROBE_SHARED = 0, 1
D_GRANT_DATA, D_GRANT, D_WB_ACK = 0, 1, 2
GRANT_SHARED, GRANT_EXCLUSIVE = 0, 1
MISS_PRESENT, MISS_MSHR, MISS_FULL = 0, 1, 2
CSB_WR_DONE, CSB_WR_MSHR, CSB_WR_RETRY = 0, 1, 2
ATOM_DONE, ATOM_MSHR, ATOM_RETRY = 0, 1, 2
UOP_LR, UOP_SC, UOP_AMO = 3, 4, 5
(AMO_SWAP, AMO_ADD, AMO_XOR, AMO_AND, AMO_OR,
 AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU) = range(9)

A_NAMES = {A_READ_SHARED: "ReadShared", A_READ_UNIQUE: "ReadUnique", A_UPGRADE: "Upgrade"}
C_NAMES = {C_WRITEBACK: "Writeback", C_PROBE_ACK: "ProbeAck", C_PROBE_ACK_DATA: "ProbeAckData"}
MISS_NAMES = {MISS_PRESENT: "PRESENT", MISS_MSHR: "MSHR", MISS_FULL: "FULL"}
CSB_NAMES = {CSB_WR_DONE: "DONE", CSB_WR_MSHR: "MSHR", CSB_WR_RETRY: "RETRY"}
ATOM_NAMES = {ATOM_DONE: "DONE", ATOM_MSHR: "MSHR", ATOM_RETRY: "RETRY"}
AMO_NAMES = ["swap", "add", "xor", "and", "or", "min", "max", "minu", "maxu"]

# An LR keeps its line against probes and victims for this many cycles.
LR_WINDOW_CYCLES = 64

# CompAck is sent at the latest this many cycles after a fill that waits for
# its requester.
ACK_WAIT_CYCLES = 32

# GEOMETRY
LINE_BYTES = 64
SETS = 64
SET_BITS = 6
BANKS = 8
TAG_W = 44
ROB_ID_W = 9
BEAT_BITS = 256
BEAT_BYTES = 32

BUILDS = {
    "large": dict(pipes=2, lq=64, ways=8, mshrs=16, wb=2, csb=8),
    "small": dict(pipes=1, lq=16, ways=4, mshrs=4, wb=2, csb=8),
}


class TbError(Exception):
    """A rule of the L1 contract or of the L2 channels was broken."""


def amo_result(func, mask, old, operand):
    """New dword of an AMO (or an SC, as swap) by the RISC-V A extension.

    A word access has the mask 0x0F or 0xF0 and takes the low word of the
    operand. Bytes outside the mask keep their old value."""
    if mask in (0x0F, 0xF0):
        bits, shift = 32, (32 if mask == 0xF0 else 0)
    else:
        bits, shift = 64, 0
    ones = (1 << bits) - 1
    first = (old >> shift) & ones
    second = operand & ones

    def signed(value):
        return value - (1 << bits) if value >> (bits - 1) else value

    results = {
        AMO_SWAP: second,
        AMO_ADD: first + second,
        AMO_XOR: first ^ second,
        AMO_AND: first & second,
        AMO_OR: first | second,
        AMO_MIN: first if signed(first) <= signed(second) else second,
        AMO_MAX: first if signed(first) >= signed(second) else second,
        AMO_MINU: min(first, second),
        AMO_MAXU: max(first, second),
    }
    placed = (results[func] & ones) << shift
    merged = old
    for index in range(8):
        if mask >> index & 1:
            byte = 0xFF << (8 * index)
            merged = (merged & ~byte) | (placed & byte)
    return merged


class AtomOp:
    """One LR, SC or AMO request on the atomic port and its answer."""

    def __init__(self, kind, dword, mask, func=AMO_SWAP, data=0, cancel=False):
        self.kind = kind
        self.dword = dword
        self.line = dword >> 3
        self.bank = dword & 7
        self.mask = mask
        self.func = func
        self.data = data
        self.cancel = cancel
        self.accept_cycle = None
        self.perform_cycle = None
        self.cancelled = False
        self.old = None  # model's dword at acceptance
        self.new = None  # model's dword if the write happens
        self.status = None
        self.mshr = None
        self.resp_data = None
        self.sc_fail = None
        self.resp_cycle = None
        self.done = False


def set_of(line):
    return line & (SETS - 1)


def tag_of(line):
    return line >> SET_BITS


def make_line(tag, set_index):
    return (tag << SET_BITS) | set_index


def initial_line(line):
    return bytearray(random.Random(line * 7919 + 17).randbytes(LINE_BYTES))


def unsigned(handle):
    value = handle.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack(values, width):
    result = 0
    for index, value in enumerate(values):
        result |= (value & ((1 << width) - 1)) << (index * width)
    return result


class LoadOp:
    """One load through E1 (tag read), E2 (compare, data read) and E3 (data)."""

    def __init__(self, pipe, line, bank, ptr):
        self.pipe = pipe
        self.line = line
        self.bank = bank
        self.ptr = ptr
        self.e1_cycle = None
        self.way = None
        self.valid_bits = None
        self.result = None  # "hit", "miss", "nogrant" or "reset"
        self.data = None
        self.allowed = None
        self.done = False


class Probe:
    """A probe sent on B and its answer on C."""

    def __init__(self, line, invalidate):
        self.line = line
        self.invalidate = invalidate
        self.valid_cycle = None
        self.accept_cycle = None
        self.answer = None  # C opcode
        self.answer_cycle = None
        self.data = None
        self.done = False


class Request:
    """A miss request or a store buffer write and its answer."""

    def __init__(self, kind, line, idx, oldest=False, data=None, mask=0, head=False):
        self.kind = kind  # "miss" or "csb"
        self.line = line
        self.idx = idx
        self.oldest = oldest
        self.head = head
        self.data = data
        self.mask = mask
        self.drive_cycle = None  # first cycle the request was driven
        self.accept_cycle = None
        self.status = None
        self.mshr = None
        self.resp_cycle = None
        self.done = False


class L2Model:
    """Memory, a directory of what the L1 holds and the channel rules."""

    def __init__(self, env):
        self.env = env
        self.mem = {}
        self.latency = (3, 10)
        self.beat_gap = (0, 2)
        self.wb_latency = (2, 8)
        self.a_ready_p = 1.0
        self.c_ready_p = 1.0
        self.exclusive_p = 0.5
        self.hold = False
        self.hold_wb_ack = False
        self.rng = random.Random(env.seed + 1)
        self.reset()

    def reset(self):
        self.dir = {}  # line -> "S" or "E"
        self.dirty = set()  # lines written by a store or an uncancelled atomic, not yet returned
        self.probes = []  # probes not yet on B
        self.b_current = None  # probe driven on B
        self.probes_open = []  # accepted probes not yet answered, in order
        self.probe_log = []  # answered probes
        self.probe_taken = {}  # line -> cycle a ProbeInvalidate took it, until the next A
        self.grant_log = []  # (cycle, source, line, kind) at the grant's last beat
        self.outstanding = {}  # source -> dict(op, line, granted)
        self.wb_unacked = {}  # line -> count of Writebacks not yet acknowledged
        self.queue = []  # scheduled D messages
        self.held = []
        self.held_wb = []
        self.seq = 0
        self.d_current = None
        self.d_gap = 0
        self.c_current = None
        self.wb_last_time = {}
        self.a_log = []  # (cycle, op, line, source)
        self.c_log = []  # (cycle, line, source)
        self.e_log = []  # (cycle, line, source)
        self.d_log = []  # (cycle, kind, source, beat)

    def line_data(self, line):
        if line not in self.mem:
            self.mem[line] = initial_line(line)
        return self.mem[line]

    def _push(self, when, msg):
        self.seq += 1
        msg["time"] = when
        msg["seq"] = self.seq
        self.queue.append(msg)

    def release(self, source=None):
        """Schedule held grants now (all, or one source)."""
        keep = []
        for msg in self.held:
            if source is None or msg["source"] == source:
                self._push(self.env.cycle, msg)
            else:
                keep.append(msg)
        self.held = keep

    def release_wb_acks(self):
        for msg in self.held_wb:
            when = max(self.env.cycle, self.wb_last_time.get(msg["source"], 0) + 1)
            self.wb_last_time[msg["source"]] = when
            self._push(when, msg)
        self.held_wb = []

    # channel A
    def on_a(self, op, line, source):
        cycle = self.env.cycle
        self.a_log.append((cycle, op, line, source))
        if source in self.outstanding:
            raise TbError(f"A {A_NAMES.get(op)} {line:#x} reuses source {source} before CompAck")
        for other in self.outstanding.values():
            if other["line"] == line:
                raise TbError(f"A {A_NAMES.get(op)} {line:#x} while a request for the line is out")
        if (self.c_current is not None and self.c_current[0] == line
                and self.c_current[3] == C_WRITEBACK):
            raise TbError(f"A {A_NAMES.get(op)} {line:#x} while its Writeback is on C")
        if self.probing(line):
            raise TbError(f"A {A_NAMES.get(op)} {line:#x} taken while a probe for it is open")
        if op not in A_NAMES:
            raise TbError(f"A opcode {op} unknown")
        # An Upgrade already on A when a ProbeInvalidate takes the copy is
        # still taken, and answered with GrantData.
        late_upgrade = op == A_UPGRADE and line in self.probe_taken
        self.probe_taken.pop(line, None)
        if op == A_UPGRADE and self.dir.get(line) != "S" and not late_upgrade:
            raise TbError(f"Upgrade {line:#x} while the L1 holds it as {self.dir.get(line, 'I')}")
        self.outstanding[source] = dict(op=op, line=line, granted=False)
        self.env.on_a_request(op, line, source)
        if op != A_UPGRADE and line in self.dirty:
            raise TbError(f"A {A_NAMES[op]} {line:#x} before the Writeback of its dirty copy")
        if op == A_UPGRADE:
            msg = dict(kind=D_GRANT, source=source, param=GRANT_EXCLUSIVE, line=line)
        else:
            exclusive = op == A_READ_UNIQUE or self.rng.random() < self.exclusive_p
            msg = dict(kind=D_GRANT_DATA, source=source, line=line,
                       param=GRANT_EXCLUSIVE if exclusive else GRANT_SHARED)
        if self.hold:
            self.held.append(msg)
        else:
            self._push(cycle + self.rng.randint(*self.latency), msg)

    # channel C
    def on_c(self, opcode, line, source, beat, data):
        cycle = self.env.cycle
        if opcode in (C_PROBE_ACK, C_PROBE_ACK_DATA):
            self.on_probe_answer(opcode, line, beat, data)
            return
        if opcode != C_WRITEBACK:
            raise TbError(f"C opcode {opcode} unknown")
        if self.c_current is not None and self.c_current[3] != C_WRITEBACK:
            raise TbError("Writeback inside a ProbeAckData")
        if source >= self.env.cfg["wb"]:
            raise TbError(f"Writeback source {source} is not a buffer")
        if beat == 0:
            if self.c_current is not None:
                raise TbError("C beat 0 inside another message")
            self.c_current = (line, source, data, opcode)
            return
        if self.c_current is None or self.c_current[:2] != (line, source):
            raise TbError(f"C beat 1 of {line:#x} without its beat 0")
        first = self.c_current[2]
        self.c_current = None
        if self.dir.get(line) != "E":
            raise TbError(f"Writeback {line:#x} while the L1 holds it as {self.dir.get(line, 'I')}")
        if line not in self.dirty:
            raise TbError(f"Writeback {line:#x} of a line that no write has changed")
        value = first | (data << BEAT_BITS)
        received = bytearray(value.to_bytes(LINE_BYTES, "little"))
        expected = self.env.arch_line(line)
        if received != expected:
            raise TbError(f"Writeback {line:#x} data {received.hex()} expected {expected.hex()}")
        self.mem[line] = bytearray(received)
        del self.dir[line]
        self.dirty.discard(line)
        self.wb_unacked[line] = self.wb_unacked.get(line, 0) + 1
        self.c_log.append((cycle, line, source))
        msg = dict(kind=D_WB_ACK, source=source, param=0, line=line)
        if self.hold_wb_ack:
            self.held_wb.append(msg)
        else:
            when = max(cycle + self.rng.randint(*self.wb_latency),
                       self.wb_last_time.get(source, 0) + 1)
            self.wb_last_time[source] = when
            self._push(when, msg)

    def on_probe_answer(self, opcode, line, beat, data):
        cycle = self.env.cycle
        if not self.probes_open:
            raise TbError(f"{C_NAMES[opcode]} {line:#x} without a probe")
        probe = self.probes_open[0]
        if probe.line != line:
            raise TbError(f"{C_NAMES[opcode]} {line:#x} out of order, expected {probe.line:#x}")
        if opcode == C_PROBE_ACK_DATA and beat == 0:
            if self.c_current is not None:
                raise TbError("ProbeAckData beat 0 inside another message")
            self.c_current = (line, 0, data, opcode)
            return
        if opcode == C_PROBE_ACK_DATA:
            if self.c_current is None or self.c_current[3] != opcode or self.c_current[0] != line:
                raise TbError(f"ProbeAckData beat 1 of {line:#x} without its beat 0")
            value = self.c_current[2] | (data << BEAT_BITS)
            self.c_current = None
        else:
            if self.c_current is not None:
                raise TbError("ProbeAck inside another message")
            if beat != 0:
                raise TbError(f"ProbeAck {line:#x} with beat {beat}")
        # The answer follows the probe table, from what the L1 was given.
        dirty = self.dir.get(line) == "E" and line in self.dirty
        expected = C_PROBE_ACK_DATA if dirty else C_PROBE_ACK
        if opcode != expected:
            raise TbError(f"probe of {line:#x} held {self.dir.get(line, 'I')}"
                          f"{' dirty' if dirty else ''} answered {C_NAMES[opcode]}")
        if opcode == C_PROBE_ACK_DATA:
            received = bytearray(value.to_bytes(LINE_BYTES, "little"))
            expected_data = self.env.arch_line(line)
            if received != expected_data:
                raise TbError(f"ProbeAckData {line:#x} data {received.hex()} expected "
                              f"{expected_data.hex()}")
            self.mem[line] = bytearray(received)
            probe.data = bytes(received)
        self.dirty.discard(line)
        if probe.invalidate:
            self.dir.pop(line, None)
            self.probe_taken[line] = cycle
        elif line in self.dir:
            self.dir[line] = "S"
        if self.env.resv is not None and self.env.resv[0] == line:
            self.env.resv = None
        probe.answer = opcode
        probe.answer_cycle = cycle
        probe.done = True
        self.probes_open.pop(0)
        self.probe_log.append(probe)

    # channel B
    def probe(self, line, invalidate=True):
        probe = Probe(line, invalidate)
        self.probes.append(probe)
        return probe

    def probing(self, line):
        """A probe for the line is on B or accepted and not yet answered."""
        if self.b_current is not None and self.b_current.line == line:
            return True
        return any(probe.line == line for probe in self.probes_open)

    def drive_b(self):
        if self.b_current is None and self.probes:
            probe = self.probes[0]
            # No probe between a grant and its CompAck.
            granted = any(entry["line"] == probe.line and entry["granted"]
                          for entry in self.outstanding.values())
            if not granted:
                self.probes.pop(0)
                self.b_current = probe
                probe.valid_cycle = self.env.cycle
        return self.b_current

    def on_b_accept(self):
        probe = self.b_current
        probe.accept_cycle = self.env.cycle
        if self.env.resv is not None and self.env.resv[0] == probe.line:
            self.env.resv = (probe.line, "maybe")
        self.b_current = None
        self.probes_open.append(probe)

    # channel E
    def on_e(self, line, source):
        entry = self.outstanding.get(source)
        if entry is None or not entry["granted"] or entry["line"] != line:
            raise TbError(f"CompAck {line:#x} source {source} without a grant")
        del self.outstanding[source]
        self.e_log.append((self.env.cycle, line, source))

    # channel D
    def drive_d(self):
        """Values for channel D in this cycle, or None."""
        cycle = self.env.cycle
        if self.d_current is not None:
            if self.d_gap > 0:
                self.d_gap -= 1
                return None
            msg = self.d_current
            self.d_current = None
            self.grant_log.append((cycle, msg["source"], msg["line"], D_GRANT_DATA))
            data = int.from_bytes(msg["data"][BEAT_BYTES:], "little")
            self.d_log.append((cycle, msg["kind"], msg["source"], 1))
            return (D_GRANT_DATA, msg["param"], msg["source"], 1, data)
        # No grant for a line while a probe for it is unanswered.
        ready = [m for m in self.queue if m["time"] <= cycle
                 and (m["kind"] == D_WB_ACK or not self.probing(m["line"]))]
        if not ready:
            return None
        msg = min(ready, key=lambda m: (m["time"], m["seq"]))
        self.queue.remove(msg)
        self.d_log.append((cycle, msg["kind"], msg["source"], 0))
        if msg["kind"] == D_WB_ACK:
            self.wb_unacked[msg["line"]] -= 1
            if not self.wb_unacked[msg["line"]]:
                del self.wb_unacked[msg["line"]]
            return (D_WB_ACK, 0, msg["source"], 0, 0)
        entry = self.outstanding[msg["source"]]
        entry["granted"] = True
        line = msg["line"]
        # An Upgrade whose copy was taken by a probe is answered with data.
        if msg["kind"] == D_GRANT and self.dir.get(line) != "S":
            msg["kind"] = D_GRANT_DATA
        self.dir[line] = "E" if msg["param"] == GRANT_EXCLUSIVE else "S"
        self.dirty.discard(line)
        self.env.line_gone.pop(line, None)
        if msg["kind"] == D_GRANT:
            self.grant_log.append((cycle, msg["source"], line, D_GRANT))
            return (D_GRANT, GRANT_EXCLUSIVE, msg["source"], 0, 0)
        msg["data"] = bytes(self.line_data(line))
        self.d_current = msg
        self.d_gap = self.rng.randint(*self.beat_gap)
        return (D_GRANT_DATA, msg["param"], msg["source"], 0,
                int.from_bytes(msg["data"][:BEAT_BYTES], "little"))

    def idle(self):
        return (not self.outstanding and not self.queue and not self.held
                and not self.held_wb and self.d_current is None and self.c_current is None
                and not self.wb_unacked and not self.probes and self.b_current is None
                and not self.probes_open)


class L1dEnv:
    """Drivers, monitors and the reference rules around one mfl_l1d.

    One coroutine owns the clock: at each falling edge it samples the
    registered outputs, steps the models and drives the inputs, then samples
    grants and readies once they settle. Tests wait on its per-cycle event.
    """

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.build = os.environ.get("MFL_BUILD", "large")
        self.cfg = BUILDS[self.build]
        self.seed = seed
        self.rng = random.Random(seed)
        self.cycle = 0
        self.next_ptr = 0
        self.limit = 200_000
        self.error = None
        self.in_reset = 0
        self.after_reset = None
        self.tick_event = Event()
        self.mem = {}  # architectural memory: L2 contents plus stores answered DONE
        self.l2 = L2Model(self)
        self.load_queue = [[] for _ in range(self.cfg["pipes"])]
        self.stage_e2 = [None] * self.cfg["pipes"]
        self.stage_e3 = [None] * self.cfg["pipes"]
        self.miss_queue = []
        self.csb_queue = []
        self.answers = []  # accepted requests awaiting their answer, in order
        self.stores_in_flight = []
        self.csb_held = set()  # store buffer entries in use by a write or its retries
        self.mshr_line = {}  # MSHR -> line, as the testbench believes it busy
        self.expect_a = {}  # MSHR -> (line, allowed opcodes)
        self.granted_sources = set()  # MSHRs whose grant has been fully sent
        self.busy = 0
        self.filled_mshrs = set()  # busy bit fell, CompAck not yet seen
        self.acked_mshrs = set()  # busy bit fell and CompAck seen, entry may free
        self.free_marks = set()  # MSHRs showing busy in the cycle after they freed
        self.counts = dict(hits=0, misses=0, nogrant=0, unexplained_nogrant=0,
                           retry=0, done=0, full=0, present=0, merge=0, alloc=0)
        self.ready_seen = {"miss": [], "csb": []}
        self.hooks = []
        self.line_gone = {}  # line -> cycle of the event that made it Invalid
        self.event_log = []  # (cycle, line, invalid)
        self.oldest_ptr = None  # LQ pointer driven as the oldest unfinished load
        self.kill_at = {}  # cycle -> LQ entries that a flush removes in that cycle
        self.implied_oldest = None  # (LQ index, last cycle) of a request flagged oldest
        self.previous_oldest = None  # LQ pointer named last cycle and not removed
        self.oldest_wait = None  # (line, asleep, mshr) driven as the oldest load's wait
        self.b_wait = 0  # cycles the probe on B has waited for ready with C ready
        self.b_wait_max = 0
        self.atom_queue = []
        self.atom_current = None  # accepted, not yet answered
        self.atom_log = []  # answered atomics
        self.atom_counts = dict(done=0, mshr=0, retry=0, sc_fail=0, performed=0, cancelled=0)
        self.cancel_noise = False  # drive cancel high outside perform cycles too
        self.resv_clear_pulse = False
        self.resv = None  # (line, "valid" or "maybe") as the model sees the reservation
        self.atom_ready_log = []  # (cycle, valid driven, ready seen)

    # SETUP
    async def start(self):
        self._drive_idle()
        self.dut.i_rst_n.value = 0
        Clock(self.dut.i_clk, 10, unit="ns").start()
        cocotb.start_soon(self._loop())
        await self.reset(3)

    async def reset(self, cycles=2, after=None):
        """Hold reset for `cycles` cycles. `after` runs in the last reset cycle,
        so whatever it queues is driven in the first cycle after reset."""
        self.in_reset = cycles
        self.after_reset = after
        self._reset_models()
        while self.in_reset:
            await self.tick()

    def _reset_models(self):
        for pipe in range(self.cfg["pipes"]):
            for op in self.load_queue[pipe] + [self.stage_e2[pipe], self.stage_e3[pipe]]:
                if op is not None:
                    op.result = "reset"
                    op.done = True
            self.load_queue[pipe] = []
            self.stage_e2[pipe] = None
            self.stage_e3[pipe] = None
        for request in self.miss_queue + self.csb_queue + self.answers:
            request.status = "reset"
            request.done = True
        self.miss_queue = []
        self.csb_queue = []
        self.answers = []
        self.stores_in_flight = []
        self.csb_held = set()
        self.mshr_line = {}
        self.expect_a = {}
        self.granted_sources = set()
        self.filled_mshrs = set()
        self.acked_mshrs = set()
        self.free_marks = set()
        self.busy = 0
        self.line_gone = {}
        self.oldest_ptr = None
        self.kill_at = {}
        self.implied_oldest = None
        self.previous_oldest = None
        self.oldest_wait = None
        for op in self.atom_queue + ([self.atom_current] if self.atom_current else []):
            op.status = "reset"
            op.done = True
        self.atom_queue = []
        self.atom_current = None
        self.resv = None
        self.resv_clear_pulse = False
        self.l2.reset()
        # Dirty lines in the L1 are lost by reset, so memory is what the L2 has.
        self.mem = {line: bytearray(data) for line, data in self.l2.mem.items()}

    def arch_line(self, line):
        if line not in self.mem:
            self.mem[line] = bytearray(self.l2.line_data(line))
        return self.mem[line]

    # WAITING
    async def tick(self, count=1):
        for _ in range(count):
            await self.tick_event.wait()
            if self.error is not None:
                raise self.error

    async def wait_until(self, predicate, limit=2000, what="condition"):
        start = self.cycle
        while not predicate():
            if self.cycle - start > limit:
                raise TbError(f"watchdog: {what} not reached within {limit} cycles")
            await self.tick()

    # REQUEST API
    def issue_load(self, pipe, line, bank, ptr=None):
        """Queue a load. Without `ptr` it takes the next LQ pointer as it enters E1."""
        op = LoadOp(pipe, line, bank, ptr)
        self.load_queue[pipe].append(op)
        return op

    async def load(self, pipe, line, bank, ptr=None):
        op = self.issue_load(pipe, line, bank, ptr)
        await self.wait_until(lambda: op.done, 100, "load result")
        return op

    def issue_miss(self, line, oldest=False, idx=None):
        if idx is None:
            taken = {request.idx for request in self._flagged_oldest()}
            if self.implied_oldest is not None:
                taken.add(self.implied_oldest[0])
            idx = self.rng.choice([n for n in range(self.cfg["lq"]) if oldest or n not in taken])
        request = Request("miss", line, idx % self.cfg["lq"], oldest=oldest)
        self.miss_queue.append(request)
        return request

    def issue_csb(self, line, data, mask, entry=None, head=False):
        """Queue a store buffer write.

        Like the store buffer, a write takes an entry no other write holds,
        and the entry stays held after a RETRY answer: the caller sends it
        again with the same `entry`, or gives it up with release_csb.
        """
        if entry is None:
            free = [index for index in range(self.cfg["csb"]) if index not in self.csb_held]
            if not free:
                raise TbError("every store buffer entry is held")
            entry = self.rng.choice(free)
        self.csb_held.add(entry)
        request = Request("csb", line, entry, data=bytes(data), mask=mask, head=head)
        self.csb_queue.append(request)
        return request

    def release_csb(self, entry):
        self.csb_held.discard(entry)

    async def finish_request(self, request, limit=400):
        await self.wait_until(lambda: request.done, limit, f"{request.kind} answer")
        return request

    async def miss(self, line, oldest=False):
        return await self.finish_request(self.issue_miss(line, oldest))

    async def csb(self, line, data, mask, entry=None, head=False):
        return await self.finish_request(self.issue_csb(line, data, mask, entry, head))

    def issue_atom(self, kind, dword, mask, func=AMO_SWAP, data=0, cancel=False):
        op = AtomOp(kind, dword, mask, func, data, cancel)
        self.atom_queue.append(op)
        return op

    async def atom_once(self, kind, dword, mask, func=AMO_SWAP, data=0, cancel=False, limit=200):
        op = self.issue_atom(kind, dword, mask, func, data, cancel)
        await self.wait_until(lambda: op.done, limit, "atomic answer")
        return op

    async def atom(self, kind, dword, mask, func=AMO_SWAP, data=0, cancel=False, limit=3000):
        """Send an atomic until it is DONE, as the sequencer does: again when
        the named MSHR's busy bit falls, or at once after RETRY."""
        start = self.cycle
        tries = []
        while self.cycle - start < limit:
            op = await self.atom_once(kind, dword, mask, func, data, cancel)
            tries.append(op)
            if op.status == ATOM_DONE:
                return op, tries
            if op.status == ATOM_MSHR:
                mshr = op.mshr
                await self.wait_until(lambda: not self.mshr_busy(mshr), limit, "MSHR clear")
        raise TbError(f"watchdog: atomic to {dword:#x} never done")

    def mshr_busy(self, mshr):
        return (self.busy >> mshr) & 1

    async def load_until_hit(self, pipe, line, bank, oldest=True, strict=True, limit=3000):
        """Load, ask for the line on a miss, sleep on the MSHR and replay.

        With strict, a load replayed after its MSHR clears must hit.
        """
        start = self.cycle
        woken = False
        while self.cycle - start < limit:
            op = await self.load(pipe, line, bank)
            if op.result == "hit":
                return op
            if op.result == "nogrant":
                continue
            if woken and strict:
                raise TbError(f"load {line:#x} missed on replay after its MSHR cleared")
            woken = False
            request = await self.miss(line, oldest)
            if request.status == MISS_MSHR:
                mshr = request.mshr
                await self.wait_until(lambda: not self.mshr_busy(mshr), limit, "MSHR clear")
                woken = True
            elif request.status == MISS_FULL:
                await self.tick(4)
        raise TbError(f"watchdog: load {line:#x} never hit")

    async def store(self, line, data, mask, limit=3000, entry=None):
        """Write through the store buffer port until DONE, resending a refused
        entry as the store buffer does."""
        start = self.cycle
        while self.cycle - start < limit:
            request = await self.csb(line, data, mask, entry)
            entry = request.idx if request.status == CSB_WR_RETRY else None
            if request.status == CSB_WR_DONE:
                return request
            if request.status == CSB_WR_MSHR:
                mshr = request.mshr
                await self.wait_until(lambda: not self.mshr_busy(mshr), limit, "MSHR clear")
        raise TbError(f"watchdog: store to {line:#x} never done")

    async def quiesce(self, limit=5000):
        await self.wait_until(
            lambda: (not self.busy and self.l2.idle() and not self.answers
                     and not self.atom_queue and self.atom_current is None
                     and not self.miss_queue and not self.csb_queue
                     and not any(self.load_queue) and not any(self.stage_e2)
                     and not any(self.stage_e3)),
            limit, "quiet L1 and L2")
        if self.expect_a:
            raise TbError(f"allocated MSHRs never sent a request: {self.expect_a}")

    def check(self):
        if self.error is not None:
            raise self.error

    # EXPECTATIONS FED BY THE L2 MODEL
    def on_a_request(self, op, line, source):
        expected = self.expect_a.pop(source, None)
        if expected is None:
            raise TbError(f"A {A_NAMES[op]} {line:#x} from MSHR {source} that was not allocated")
        if expected[0] != line or op not in expected[1]:
            raise TbError(f"A {A_NAMES[op]} {line:#x} from MSHR {source}, expected {expected}")

    # MAIN LOOP
    async def _loop(self):
        try:
            while True:
                await FallingEdge(self.dut.i_clk)
                self.cycle += 1
                if self.cycle > self.limit:
                    raise TbError(f"watchdog: test ran past {self.limit} cycles")
                if self.in_reset:
                    self.dut.i_rst_n.value = 0
                    self._drive_idle()
                    if self.in_reset == 1 and self.after_reset is not None:
                        self.after_reset()
                        self.after_reset = None
                    self.in_reset -= 1
                    await ReadOnly()
                    self._notify()
                    continue
                self.dut.i_rst_n.value = 1
                self._sample_registered()
                self._drive()
                await ReadOnly()
                self._sample_combinational()
                for hook in list(self.hooks):
                    hook()
                self._notify()
        except Exception as exc:  # reported to the test through tick()
            self.error = exc if isinstance(exc, TbError) else TbError(repr(exc))
            self._notify()

    def _notify(self):
        event = self.tick_event
        self.tick_event = Event()
        event.set()

    def _drive_idle(self):
        dut = self.dut
        dut.i_tag_rd_valid.value = 0
        dut.i_tag_rd_set.value = 0
        dut.i_data_rd_valid.value = 0
        dut.i_data_rd_way.value = 0
        dut.i_data_rd_set.value = 0
        dut.i_data_rd_bank.value = 0
        dut.i_data_rd_lq_ptr.value = 0
        dut.i_miss_req_valid.value = 0
        dut.i_miss_req_idx.value = 0
        dut.i_miss_req_line.value = 0
        dut.i_miss_req_oldest.value = 0
        dut.i_csb_wr_valid.value = 0
        dut.i_csb_wr_entry.value = 0
        dut.i_csb_wr_line.value = 0
        dut.i_csb_wr_data.value = 0
        dut.i_csb_wr_mask.value = 0
        dut.i_csb_wr_head.value = 0
        dut.i_lq_kill.value = 0
        dut.i_flush_valid.value = 0
        dut.i_flush_rob_id.value = 0
        dut.i_oldest_valid.value = 0
        dut.i_oldest_lq_ptr.value = 0
        dut.i_oldest_rob_id.value = 0
        dut.i_oldest_wait_valid.value = 0
        dut.i_oldest_wait_line.value = 0
        dut.i_oldest_wait_asleep.value = 0
        dut.i_oldest_wait_mshr.value = 0
        dut.i_atom_req_valid.value = 0
        dut.i_atom_req_kind.value = UOP_LR
        dut.i_atom_req_dword.value = 0
        dut.i_atom_req_mask.value = 0
        dut.i_atom_req_func.value = 0
        dut.i_atom_req_data.value = 0
        dut.i_atom_cancel.value = 0
        dut.i_atom_resv_clear.value = 0
        self.driving_atom = None
        self.atom_perform_now = False
        dut.i_l2a_ready.value = 0
        dut.i_l2b_valid.value = 0
        dut.i_l2b_opcode.value = 0
        dut.i_l2b_addr.value = 0
        dut.i_l2c_ready.value = 0
        dut.i_l2d_valid.value = 0
        dut.i_l2d_opcode.value = 0
        dut.i_l2d_param.value = 0
        dut.i_l2d_source.value = 0
        dut.i_l2d_beat.value = 0
        dut.i_l2d_data.value = 0
        self.drive_a_ready = 0
        self.drive_c_ready = 0
        self.driving_miss = None
        self.driving_csb = None

    # SAMPLING OF REGISTERED OUTPUTS
    def _sample_registered(self):
        dut = self.dut
        pipes, ways = self.cfg["pipes"], self.cfg["ways"]
        self.s_tags = unsigned(dut.o_tag_rd_tags)
        self.s_way_valid = unsigned(dut.o_tag_rd_way_valid)
        self.s_data = unsigned(dut.o_data_rd_data) if any(self.stage_e3) else 0
        self.s_tag_ways = [[field(self.s_tags, p * ways + w, TAG_W) for w in range(ways)]
                           for p in range(pipes)]

        # answers
        if unsigned(dut.o_miss_resp_valid):
            self._answer("miss", unsigned(dut.o_miss_resp_idx),
                         unsigned(dut.o_miss_resp_status),
                         unsigned(dut.o_miss_resp_mshr))
        if unsigned(dut.o_csb_wr_resp_valid):
            self._answer("csb", unsigned(dut.o_csb_wr_resp_entry),
                         unsigned(dut.o_csb_wr_resp_status),
                         unsigned(dut.o_csb_wr_resp_mshr))

        # atomics
        self.atom_perform_now = bool(unsigned(dut.o_atom_perform))
        if self.atom_perform_now:
            op = self.atom_current
            if op is None or op.perform_cycle is not None or op.kind == UOP_LR:
                raise TbError("atom_perform without an atomic that may write")
            if op.kind == UOP_SC and self.resv is None:
                raise TbError(f"SC to {op.line:#x} performed without a reservation")
            if self.l2.dir.get(op.line) != "E":
                raise TbError(f"atomic performed on {op.line:#x} held as "
                              f"{self.l2.dir.get(op.line, 'I')}")
            op.perform_cycle = self.cycle
            op.cancelled = op.cancel
        if unsigned(dut.o_atom_resp_valid):
            self._atom_answer(unsigned(dut.o_atom_resp_status), unsigned(dut.o_atom_resp_mshr),
                              unsigned(dut.o_atom_resp_data), unsigned(dut.o_atom_resp_sc_fail))

        # MSHR busy levels
        # An entry that frees after its fill shows busy for exactly one cycle,
        # and only once its CompAck has been sent.
        busy = unsigned(dut.o_mshr_busy)
        for mshr in range(self.cfg["mshrs"]):
            bit = 1 << mshr
            rose = busy & bit and not self.busy & bit
            fell = self.busy & bit and not busy & bit
            if mshr in self.free_marks:
                self.free_marks.discard(mshr)
                if busy & bit and mshr not in self.mshr_line:
                    raise TbError(f"MSHR {mshr} showed busy for more than a cycle after it freed")
                continue
            if rose and mshr not in self.mshr_line:
                if mshr not in self.acked_mshrs:
                    raise TbError(f"MSHR {mshr} became busy without an answer naming it")
                self.acked_mshrs.discard(mshr)
                self.free_marks.add(mshr)
                continue
            if rose:
                self.acked_mshrs.discard(mshr)
                self.filled_mshrs.discard(mshr)
            if fell:
                if mshr not in self.granted_sources:
                    raise TbError(f"MSHR {mshr} cleared before its grant arrived")
                self.granted_sources.discard(mshr)
                self.mshr_line.pop(mshr, None)
                self.filled_mshrs.add(mshr)
        self.busy = busy

        # channel E
        if unsigned(dut.o_l2e_valid):
            source = unsigned(dut.o_l2e_source)
            self.l2.on_e(unsigned(dut.o_l2e_addr), source)
            if source in self.filled_mshrs:
                self.filled_mshrs.discard(source)
                self.acked_mshrs.add(source)

        # load pipe E3 and E2
        for pipe in range(pipes):
            op = self.stage_e3[pipe]
            self.stage_e3[pipe] = None
            if op is not None:
                data = field(self.s_data, pipe, 64).to_bytes(8, "little")
                for index, byte in enumerate(data):
                    if byte not in op.allowed[index]:
                        raise TbError(
                            f"load {op.line:#x} bank {op.bank} way {op.way} returned {data.hex()}, "
                            f"byte {index} allowed {sorted(op.allowed[index])}")
                op.data = data
                op.result = "hit"
                op.done = True
                self.counts["hits"] += 1

    def _answer(self, kind, idx, status, mshr):
        if not self.answers:
            raise TbError(f"{kind} answer with nothing outstanding")
        request = self.answers.pop(0)
        if request.kind != kind or request.idx != idx:
            raise TbError(f"{kind} answer {idx} out of order, expected {request.kind} {request.idx}")
        delay = self.cycle - request.accept_cycle
        if not 1 <= delay <= 4:
            raise TbError(f"{kind} answer {delay} cycles after acceptance")
        request.status = status
        request.mshr = mshr
        request.resp_cycle = self.cycle
        line = request.line
        held = self.l2.dir.get(line)
        if kind == "miss":
            if status == MISS_PRESENT:
                self.counts["present"] += 1
                if held is None:
                    raise TbError(f"MISS_PRESENT for {line:#x}, which the L1 does not hold")
            elif status == MISS_MSHR:
                self._mshr_named(line, mshr, {A_READ_SHARED})
            elif status == MISS_FULL:
                self.counts["full"] += 1
            else:
                raise TbError(f"miss status {status} unknown")
        else:
            self.stores_in_flight.remove(request)
            if status != CSB_WR_RETRY:
                self.csb_held.discard(request.idx)
            if status == CSB_WR_DONE:
                self.counts["done"] += 1
                if held != "E":
                    raise TbError(f"CSB_WR_DONE for {line:#x} held as {held or 'I'}")
                self.l2.dirty.add(line)
                memory = self.arch_line(line)
                for index in range(LINE_BYTES):
                    if request.mask >> index & 1:
                        memory[index] = request.data[index]
            elif status == CSB_WR_MSHR:
                self._mshr_named(line, mshr, {A_READ_UNIQUE, A_UPGRADE})
            elif status == CSB_WR_RETRY:
                self.counts["retry"] += 1
            else:
                raise TbError(f"CSB status {status} unknown")
        request.done = True

    def _atom_answer(self, status, mshr, data, sc_fail):
        op = self.atom_current
        if op is None:
            raise TbError("atomic answer with nothing outstanding")
        self.atom_current = None
        op.status, op.mshr, op.resp_data, op.sc_fail = status, mshr, data, sc_fail
        op.resp_cycle = self.cycle
        line = op.line
        if status == ATOM_DONE:
            self.atom_counts["done"] += 1
            if op.kind == UOP_SC:
                may_succeed = self.resv is not None and self.resv[0] == line
                must_succeed = may_succeed and self.resv[1] == "valid"
                if sc_fail and must_succeed:
                    raise TbError(f"SC to {line:#x} failed with the reservation set")
                if not sc_fail and not may_succeed:
                    raise TbError(f"SC to {line:#x} succeeded without its reservation")
                self.resv = None
                if sc_fail:
                    self.atom_counts["sc_fail"] += 1
                    if op.perform_cycle is not None:
                        raise TbError("failed SC raised atom_perform")
                    op.done = True
                    self.atom_log.append(op)
                    return
            elif sc_fail:
                raise TbError(f"sc_fail set on the answer to kind {op.kind}")
            if self.l2.dir.get(line) != "E":
                raise TbError(f"ATOM_DONE for {line:#x} held as {self.l2.dir.get(line, 'I')}")
            if data != op.old:
                raise TbError(f"atomic {line:#x} bank {op.bank} returned {data:#018x}, "
                              f"model {op.old:#018x}")
            if op.kind == UOP_LR:
                if op.perform_cycle is not None:
                    raise TbError("LR raised atom_perform")
                probing = any(probe.line == line for probe in self.l2.probes_open)
                self.resv = (line, "maybe" if probing else "valid")
            else:
                if op.perform_cycle is None:
                    raise TbError("AMO or SC answered DONE without atom_perform")
                if self.cycle < op.perform_cycle + 2:
                    raise TbError(f"DONE {self.cycle - op.perform_cycle} cycles after perform")
                self.atom_counts["performed"] += 1
                if op.cancelled:
                    self.atom_counts["cancelled"] += 1
                else:
                    self.l2.dirty.add(line)
                    memory = self.arch_line(line)
                    memory[op.bank * 8:op.bank * 8 + 8] = op.new.to_bytes(8, "little")
        elif status == ATOM_MSHR:
            self.atom_counts["mshr"] += 1
            if op.perform_cycle is not None or op.kind == UOP_SC:
                raise TbError(f"ATOM_MSHR for kind {op.kind} after perform or for an SC")
            self._mshr_named(line, mshr, {A_READ_UNIQUE, A_UPGRADE})
        elif status == ATOM_RETRY:
            self.atom_counts["retry"] += 1
            if op.perform_cycle is not None or op.kind == UOP_SC:
                raise TbError(f"ATOM_RETRY for kind {op.kind} after perform or for an SC")
        else:
            raise TbError(f"atomic status {status} unknown")
        op.done = True
        self.atom_log.append(op)

    def _mshr_named(self, line, mshr, opcodes):
        if mshr >= self.cfg["mshrs"]:
            raise TbError(f"MSHR {mshr} out of range")
        if mshr in self.mshr_line:
            if self.mshr_line[mshr] != line:
                raise TbError(f"line {line:#x} sent to MSHR {mshr}, busy for {self.mshr_line[mshr]:#x}")
            self.counts["merge"] += 1
            return
        for other, other_line in self.mshr_line.items():
            if other_line == line:
                raise TbError(f"line {line:#x} got MSHR {mshr} while MSHR {other} is busy for it")
        self.mshr_line[mshr] = line
        self.expect_a[mshr] = (line, opcodes)
        self.counts["alloc"] += 1

    # DRIVING
    def _drive(self):
        dut = self.dut
        pipes, ways = self.cfg["pipes"], self.cfg["ways"]
        tag_valid, tag_set = [0] * pipes, [0] * pipes
        rd_valid, rd_way, rd_set, rd_bank, rd_ptr = ([0] * pipes for _ in range(5))
        self.e2_driven = [None] * pipes
        entering = []

        for pipe in range(pipes):
            # E2: compare and data read
            op = self.stage_e2[pipe]
            self.stage_e2[pipe] = None
            if op is not None:
                valid_bits = field(self.s_way_valid, pipe, ways)
                op.valid_bits = valid_bits
                hits = [w for w in range(ways)
                        if valid_bits >> w & 1 and self.s_tag_ways[pipe][w] == tag_of(op.line)]
                if len(hits) > 1:
                    raise TbError(f"line {op.line:#x} valid in ways {hits}")
                if hits and op.line in self.line_gone and op.e1_cycle >= self.line_gone[op.line]:
                    raise TbError(f"load {op.line:#x} with E1 in cycle {op.e1_cycle} hit after "
                                  f"the line event of cycle {self.line_gone[op.line]}")
                if not hits:
                    op.result = "miss"
                    op.done = True
                    self.counts["misses"] += 1
                else:
                    if op.line not in self.l2.dir:
                        raise TbError(f"load hit on {op.line:#x}, which the L1 does not hold")
                    op.way = hits[0]
                    rd_valid[pipe] = 1
                    rd_way[pipe] = op.way
                    rd_set[pipe] = set_of(op.line)
                    rd_bank[pipe] = op.bank
                    rd_ptr[pipe] = op.ptr
                    op.allowed = self._allowed_bytes(op.line, op.bank)
                    self.e2_driven[pipe] = op

            # E1: tag read
            if self.load_queue[pipe]:
                op = self.load_queue[pipe].pop(0)
                op.e1_cycle = self.cycle
                entering.append(op)
                tag_valid[pipe] = 1
                tag_set[pipe] = set_of(op.line)
                self.stage_e2[pipe] = op

        # Loads entering together take pointers in random order, so either
        # pipe may hold the older one.
        self.rng.shuffle(entering)
        for op in entering:
            if op.ptr is None:
                op.ptr = self.next_ptr
                self.next_ptr = (self.next_ptr + 1) % (2 * self.cfg["lq"])

        pointers = [rd_ptr[pipe] for pipe in range(pipes) if rd_valid[pipe]]
        if len(set(pointers)) != len(pointers):
            raise TbError(f"testbench drove one LQ pointer on two pipes: {pointers}")
        dut.i_tag_rd_valid.value = pack(tag_valid, 1)
        dut.i_tag_rd_set.value = pack(tag_set, 6)
        dut.i_data_rd_valid.value = pack(rd_valid, 1)
        dut.i_data_rd_way.value = pack(rd_way, max(1, (ways - 1).bit_length()))
        dut.i_data_rd_set.value = pack(rd_set, 6)
        dut.i_data_rd_bank.value = pack(rd_bank, 3)
        dut.i_data_rd_lq_ptr.value = pack(rd_ptr, self.cfg["lq"].bit_length())
        kill = 0
        for index in self.kill_at.pop(self.cycle, ()):
            kill |= 1 << index
        dut.i_lq_kill.value = kill
        oldest_ptr = self._oldest_driven()
        dut.i_oldest_valid.value = int(oldest_ptr is not None)
        dut.i_oldest_lq_ptr.value = oldest_ptr or 0
        dut.i_oldest_rob_id.value = self._rob_id(oldest_ptr or 0)
        self._drive_flush(dut, kill, oldest_ptr)
        wait_line, asleep, wait_mshr = self.oldest_wait or (0, False, 0)
        dut.i_oldest_wait_valid.value = int(self.oldest_wait is not None)
        dut.i_oldest_wait_line.value = wait_line
        dut.i_oldest_wait_asleep.value = int(asleep)
        dut.i_oldest_wait_mshr.value = wait_mshr

        # miss requests and store buffer writes
        self.driving_miss = self.miss_queue[0] if self.miss_queue else None
        request = self.driving_miss
        dut.i_miss_req_valid.value = int(request is not None)
        if request is not None:
            if request.drive_cycle is None:
                request.drive_cycle = self.cycle
            dut.i_miss_req_idx.value = request.idx
            dut.i_miss_req_line.value = request.line
            dut.i_miss_req_oldest.value = int(request.oldest)
        self.driving_csb = self.csb_queue[0] if self.csb_queue else None
        request = self.driving_csb
        dut.i_csb_wr_valid.value = int(request is not None)
        if request is not None:
            if request.drive_cycle is None:
                request.drive_cycle = self.cycle
            dut.i_csb_wr_entry.value = request.idx
            dut.i_csb_wr_line.value = request.line
            dut.i_csb_wr_data.value = int.from_bytes(request.data, "little")
            dut.i_csb_wr_mask.value = request.mask
            dut.i_csb_wr_head.value = int(request.head)

        # atomic port
        self.driving_atom = None
        if self.atom_current is None and self.atom_queue:
            self.driving_atom = self.atom_queue[0]
        op = self.driving_atom
        dut.i_atom_req_valid.value = int(op is not None)
        if op is not None:
            dut.i_atom_req_kind.value = op.kind
            dut.i_atom_req_dword.value = op.dword
            dut.i_atom_req_mask.value = op.mask
            dut.i_atom_req_func.value = op.func
            dut.i_atom_req_data.value = op.data
        current = self.atom_current
        cancel = self.atom_perform_now and current is not None and current.cancel
        if self.cancel_noise and not self.atom_perform_now:
            cancel = self.rng.random() < 0.5
        dut.i_atom_cancel.value = int(cancel)
        dut.i_atom_resv_clear.value = int(self.resv_clear_pulse)
        if self.resv_clear_pulse:
            if self.atom_current is not None:
                raise TbError("testbench cleared the reservation with an atomic in the L1")
            self.resv = None
            self.resv_clear_pulse = False

        # L2 channels
        probe = self.l2.drive_b()
        dut.i_l2b_valid.value = int(probe is not None)
        if probe is not None:
            dut.i_l2b_opcode.value = B_PROBE_INVALIDATE if probe.invalidate else B_PROBE_SHARED
            dut.i_l2b_addr.value = probe.line
        self.drive_a_ready = int(self.l2.rng.random() < self.l2.a_ready_p)
        # The L2 holds a request for a line whose probe is not yet answered.
        if unsigned(dut.o_l2a_valid) and self.l2.probing(unsigned(dut.o_l2a_addr)):
            self.drive_a_ready = 0
        self.drive_c_ready = int(self.l2.rng.random() < self.l2.c_ready_p)
        dut.i_l2a_ready.value = self.drive_a_ready
        dut.i_l2c_ready.value = self.drive_c_ready
        beat = self.l2.drive_d()
        if beat is None:
            dut.i_l2d_valid.value = 0
        else:
            kind, param, source, beat_index, data = beat
            dut.i_l2d_valid.value = 1
            dut.i_l2d_opcode.value = kind
            dut.i_l2d_param.value = param
            dut.i_l2d_source.value = source
            dut.i_l2d_beat.value = beat_index
            dut.i_l2d_data.value = data
            if kind == D_GRANT or (kind == D_GRANT_DATA and beat_index == 1):
                self.granted_sources.add(source)

    def _flagged_oldest(self):
        flagged = [request for request in self.answers if request.kind == "miss" and request.oldest]
        if self.miss_queue and self.miss_queue[0].oldest:
            flagged.append(self.miss_queue[0])
        return flagged

    def _rob_id(self, ptr):
        """ROB id of the load at an LQ pointer, in the same age order."""
        ptr_w = self.cfg["lq"].bit_length()
        return (ptr % (1 << ptr_w)) << (ROB_ID_W - ptr_w)

    @staticmethod
    def _rob_older(a, b):
        top = 1 << (ROB_ID_W - 1)
        if (a & top) == (b & top):
            return (a % top) < (b % top)
        return (a % top) > (b % top)

    def _drive_flush(self, dut, kill, oldest_ptr):
        """Flush that removes the loads of the kill vector which the L1 names.

        The L1 compares the ROB ids of the oldest load and of the one named in
        the cycle before against the flush. The flush names the older of those
        two that the kill vector removes, so the kill vector must remove every
        younger one too, as a flush of the load queue does.
        """
        lq = self.cfg["lq"]
        named = []
        if oldest_ptr is not None:
            named.append(oldest_ptr)
        if self.previous_oldest is not None:
            named.append(self.previous_oldest)
        removed = [ptr for ptr in named if kill >> (ptr % lq) & 1]
        flush_id = removed[0] if removed else 0
        for ptr in removed[1:]:
            if self._rob_older(self._rob_id(ptr), self._rob_id(flush_id)):
                flush_id = ptr
        dut.i_flush_valid.value = int(bool(removed))
        dut.i_flush_rob_id.value = self._rob_id(flush_id)
        removed_now = oldest_ptr is not None and kill >> (oldest_ptr % lq) & 1
        self.previous_oldest = None if removed_now else oldest_ptr

    def _oldest_driven(self):
        """LQ pointer of the oldest load, as the load queue would drive it.

        A test names the oldest load with `oldest_ptr`. Otherwise a miss
        request flagged oldest names its own load, as the load queue flags
        only the oldest load's request, from the cycle it is driven until
        three cycles after its answer, about when that load replays.
        """
        if self.oldest_ptr is not None:
            return self.oldest_ptr
        flagged = self._flagged_oldest()
        if flagged:
            self.implied_oldest = (flagged[0].idx, self.cycle + 3)
        if self.implied_oldest is not None and self.cycle <= self.implied_oldest[1]:
            return self.implied_oldest[0]
        self.implied_oldest = None
        return None

    def _allowed_bytes(self, line, bank):
        """Bytes a load may return: memory now, or a store still in flight."""
        memory = self.arch_line(line)
        allowed = [{memory[bank * 8 + index]} for index in range(8)]
        for request in self.stores_in_flight:
            if request.line != line:
                continue
            for index in range(8):
                byte_index = bank * 8 + index
                if request.mask >> byte_index & 1:
                    allowed[index].add(request.data[byte_index])
        op = self.atom_current
        if op is not None and op.line == line and op.bank == bank and op.kind != UOP_LR:
            for index, byte in enumerate(op.new.to_bytes(8, "little")):
                allowed[index].add(byte)
        return allowed

    # SAMPLING AFTER THE INPUTS SETTLE
    def _sample_combinational(self):
        dut = self.dut
        pipes = self.cfg["pipes"]

        # Line events are sampled after the inputs are driven, because the
        # C2 decision reads the oldest load's pointer in its own cycle.
        if unsigned(dut.o_line_event_valid):
            line = unsigned(dut.o_line_event_line)
            invalid = unsigned(dut.o_line_event_invalid)
            self.event_log.append((self.cycle, line, invalid))
            if invalid:
                self.line_gone[line] = self.cycle
            if self.resv is not None and self.resv[0] == line:
                self.resv = None
        grants = unsigned(dut.o_data_rd_grant)
        driven = self.e2_driven
        for pipe in range(pipes):
            op = driven[pipe]
            if op is None:
                continue
            granted = grants >> pipe & 1
            conflict_older = False
            for other in range(pipes):
                peer = driven[other]
                if other == pipe or peer is None:
                    continue
                if peer.way == op.way and peer.bank == op.bank and self.older(peer.ptr, op.ptr):
                    if set_of(peer.line) != set_of(op.line):
                        conflict_older = True
            if granted and conflict_older:
                raise TbError(f"pipe {pipe} granted over an older load on the same RAM")
            if granted:
                self.stage_e3[pipe] = op
            else:
                op.result = "nogrant"
                op.done = True
                self.counts["nogrant"] += 1
                if not conflict_older:
                    self.counts["unexplained_nogrant"] += 1

        if self.driving_miss is not None and unsigned(dut.o_miss_req_ready):
            self._accept(self.miss_queue.pop(0), "miss")
        if self.driving_csb is not None and unsigned(dut.o_csb_wr_ready):
            request = self.csb_queue.pop(0)
            self.stores_in_flight.append(request)
            self._accept(request, "csb")

        ready = unsigned(dut.o_atom_req_ready)
        self.atom_ready_log.append((self.cycle, self.driving_atom is not None, ready))
        if self.driving_atom is not None and ready:
            op = self.atom_queue.pop(0)
            op.accept_cycle = self.cycle
            memory = self.arch_line(op.line)
            op.old = int.from_bytes(memory[op.bank * 8:op.bank * 8 + 8], "little")
            func = AMO_SWAP if op.kind == UOP_SC else op.func
            op.new = amo_result(func, op.mask, op.old, op.data)
            self.atom_current = op

        if self.l2.b_current is not None and unsigned(dut.o_l2b_ready):
            self.l2.on_b_accept()
            self.b_wait = 0
        elif self.l2.b_current is not None and self.drive_c_ready:
            self.b_wait += 1
            self.b_wait_max = max(self.b_wait_max, self.b_wait)
        if unsigned(dut.o_l2a_valid) and self.drive_a_ready:
            self.l2.on_a(unsigned(dut.o_l2a_opcode), unsigned(dut.o_l2a_addr),
                         unsigned(dut.o_l2a_source))
        if unsigned(dut.o_l2c_valid) and self.drive_c_ready:
            self.l2.on_c(unsigned(dut.o_l2c_opcode), unsigned(dut.o_l2c_addr),
                         unsigned(dut.o_l2c_source), unsigned(dut.o_l2c_beat),
                         unsigned(dut.o_l2c_data))

    def _accept(self, request, kind):
        request.accept_cycle = self.cycle
        self.answers.append(request)
        self.ready_seen[kind].append(self.cycle)

    def older(self, first, second):
        index_w = (self.cfg["lq"] - 1).bit_length()
        wrap_first, wrap_second = first >> index_w, second >> index_w
        index_first = first & ((1 << index_w) - 1)
        index_second = second & ((1 << index_w) - 1)
        if wrap_first == wrap_second:
            return index_first < index_second
        return index_first > index_second
