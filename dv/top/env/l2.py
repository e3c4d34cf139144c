import re
from bisect import bisect_left
from collections import deque

from .config import (
    A_READ_SHARED, A_READ_UNIQUE, A_UPGRADE, B_PROBE_INVALIDATE, B_PROBE_SHARED, C_PROBE_ACK,
    C_PROBE_ACK_DATA, C_WRITEBACK, D_GRANT, D_GRANT_DATA, D_WB_ACK, GRANT_EXCLUSIVE, GRANT_SHARED,
    LINE_BYTES,
)
from .model import fill_line

A_NAMES = {A_READ_SHARED: "ReadShared", A_READ_UNIQUE: "ReadUnique", A_UPGRADE: "Upgrade"}
B_NAMES = {B_PROBE_INVALIDATE: "ProbeInvalidate", B_PROBE_SHARED: "ProbeShared"}
C_NAMES = {C_WRITEBACK: "Writeback", C_PROBE_ACK: "ProbeAck", C_PROBE_ACK_DATA: "ProbeAckData"}
D_NAMES = {D_GRANT_DATA: "GrantData", D_GRANT: "Grant", D_WB_ACK: "WbAck"}

# CompAck comes at most 32 + MSHRS + 2 cycles after the fill completes
# (microarchitecture, CompAck). The fill is taken to complete within 8 cycles
# of the last beat, because fill completions come first at the arbiter.
COMPACK_AFTER_FILL = 32 + 2
FILL_AFTER_BEAT = 8


class Response:
    __slots__ = ("ready", "opcode", "param", "source", "line", "data")

    def __init__(self, ready, opcode, param, source, line):
        self.ready = ready
        self.opcode = opcode
        self.param = param
        self.source = source
        self.line = line
        self.data = None


class Access:
    """One access of the second agent to a line, and the probe it needed."""

    __slots__ = ("line", "write", "force", "created", "probe", "started", "valid_at", "accepted",
                 "answered", "answer", "data", "waited", "done", "held", "written_back", "update",
                 "seen")

    def __init__(self, line, write, force, created, update=None):
        self.line = line
        self.write = write            # offset -> byte, or None for a read
        self.force = force            # probe opcode to send whatever the directory says, or None
        self.created = created
        self.update = update          # read-modify-write: line bytes -> write, or None to leave it
        self.seen = None              # line bytes that the update read
        self.probe = None             # opcode sent, None when no probe was needed
        self.started = None
        self.valid_at = None
        self.accepted = None
        self.answered = None
        self.answer = None            # C opcode of the answer
        self.data = None              # ProbeAckData bytes
        self.waited = 0               # cycles with C ready spent waiting for o_l2b_ready
        self.done = None              # cycle the access took effect
        self.held = None              # the directory's state of the line when the probe was taken
        self.written_back = False     # the line's Writeback was taken while the probe was unanswered

    @property
    def writes(self):
        return self.write is not None or self.update is not None

    def __repr__(self):
        kind = "update" if self.update is not None else "write" if self.write is not None else "read"
        probe = B_NAMES.get(self.probe, "no probe")
        return f"agent {kind} of line {self.line:#x} ({probe}, created {self.created})"


def word_bytes(offset, size, value):
    """The write of a little-endian word of 1 << `size` bytes at `offset` of a line."""
    return {offset + k: (value >> (8 * k)) & 0xFF for k in range(1 << size)}


def word_at(data, offset, size):
    return int.from_bytes(data[offset:offset + (1 << size)], "little")


def add_to_word(offset, size, amount=1):
    """An agent update that adds `amount` to the word at `offset`, as an AMO add would."""
    mask = (1 << (8 << size)) - 1

    def update(data):
        return word_bytes(offset, size, (word_at(data, offset, size) + amount) & mask)

    return update


def take_if_free(offset, size, value=1):
    """An agent update that writes `value` to a lock word only when it reads zero."""

    def update(data):
        if word_at(data, offset, size):
            return None
        return word_bytes(offset, size, value)

    return update


class AgentWrite:
    """A byte written by the second agent, with the own stores known to be before it."""

    __slots__ = ("time", "value", "performed")

    def __init__(self, time, value, performed):
        self.time = time
        self.value = value
        self.performed = performed    # possible counts of own stores to the byte that memory held


class L2Model:
    """The private L2 behind channels A to E, with a directory of the L1's copy and a second agent.

    Memory is kept per 64-byte line and starts from the default fill. The
    directory holds what the L1 may have: I (absent), S, or E, which also
    stands for M because the L1 writes an E line silently. Clean lines leave
    the L1 silently, so a read for a line the directory shows S or E is taken
    as such a drop, unless its grant is still waiting for CompAck. Every
    message that the state does not allow fails the test.

    The second agent reads and writes lines as another core behind the same
    L2 would. It takes a line from the L1 with ProbeInvalidate (to write) or
    ProbeShared (to read an E line), keeping one transaction per line with
    the L1, and its write takes effect when the probe's answer has arrived.
    It runs at random with `probe_rate`, and tests start accesses of their
    own with `access`.

    The own stores that reach the L2 are followed per byte: every byte of a
    Writeback or ProbeAckData must hold the value granted to the L1 or a
    committed own store not yet seen, in program order. The sets of store
    counts that memory can hold order the agent's writes against the own
    stores, which the scoreboard uses to accept a load value the agent wrote.
    """

    def __init__(self, cfg, knobs, rng, seed, sb, counters):
        self.cfg = cfg
        self.knobs = knobs
        self.rng = rng
        self.sb = sb
        self.counters = counters
        self.hooks = []                # callables of the cycle, run before the L2 decides
        self.agent_paused = False
        self.a_hold = False            # A ready held low, for tests that keep a request waiting
        self.c_hold = False            # C ready held low, for tests that keep a Writeback in its buffer
        self.second_beat_hold = knobs.l2_second_beat_hold  # idle cycles before a GrantData's second beat
        self.accesses = []             # every access of the agent, for tests
        self.log = []                  # (cycle, channel, opcode, line, beat) of every message taken
        self.absorbed = []             # (cycle, line, performed counts per byte) of data from the L1
        self.stats = {"probes": 0, "probe_acks": 0, "probe_ack_data": 0, "agent_writes": 0,
                      "lost_upgrades": 0, "longest_probe_wait": 0, "longest_compack": 0}
        # Lines whose values a test checks by its own rules, because own
        # atomics there compute from the agent's writes and the model cannot
        # predict them. Their bytes leaving the L1 and the final compare are
        # left to the test.
        self.unchecked = set()
        sb.agent = self
        self.reset(seed)

    def reset(self, seed):
        self.seed = seed
        self.memory = {}
        self.written = set()
        self.directory = {}
        self.outstanding = {}          # source -> (line, opcode) of a request not yet granted
        self.requested = set()         # lines with a request not yet granted
        self.await_ack = {}            # line -> [source, last beat cycle] of a grant waiting for CompAck
        self.writebacks = {}           # line -> buffers of Writebacks not yet acknowledged
        self.c_first = None            # beat 0 of a Writeback or ProbeAckData
        self.queue = []
        self.sending = None            # GrantData with its second beat to go
        self.first_beat_at = None      # cycle of the first beat of that GrantData
        self.a_ready = 0
        self.c_ready = 0
        self.a_waiting = None          # (opcode, line) shown on A and not taken
        # Second agent
        self.pending = []              # accesses not yet started
        self.b_queue = deque()         # probes not yet taken on B
        self.open = deque()            # probes taken and not answered, in order
        self.probing = set()           # lines with a probe queued or open
        self.b_driven = None
        self.lost_upgrade = set()      # lines whose Upgrade gets GrantData
        self.upgrade_in_probe = set()  # Upgrades shown on A while their copy was taken
        self.probed_away = set()       # lines taken by ProbeInvalidate since their last grant
        self.overtaken = set()         # lines whose request an agent access has gone ahead of
        self.touched = []
        self.touched_set = set()
        # Own stores and agent writes, per byte
        self.committed = {}            # pa -> bytes of committed own stores, in program order
        self.performed = {}            # pa -> possible counts of those that memory holds
        self.history = {}              # pa -> AgentWrite list, in time order
        self.granted = {}              # line -> the L1's copy when it was granted
        if self.knobs.probe_rate and self.rng.random() < self.knobs.probe_after_reset_rate:
            self.first_probe = True
        else:
            self.first_probe = False

    def line(self, line):
        data = self.memory.get(line)
        if data is None:
            data = fill_line(self.seed, line)
        return bytes(data)

    def idle(self):
        return (not self.outstanding and not self.queue and self.sending is None
                and not self.await_ack and not self.writebacks and self.c_first is None
                and not self.pending and not self.b_queue and not self.open)

    # SECOND AGENT
    def access(self, c, line, write=None, force=None, update=None):
        """Start an access of the agent to `line` as soon as the line is free.

        `write` maps offsets to bytes, or is None for a read. `force` sends
        that probe even where the directory needs none. `update` makes the
        access an atomic read-modify-write: the line is taken from the L1 as
        for a write, and when the access takes effect `update(bytes)` is
        called with the line's current contents and returns the write, or
        None to leave the line as it is.
        """
        access = Access(line, write, force, c, update)
        self.pending.append(access)
        self.accesses.append(access)
        return access

    def random_write(self, whole=False):
        rng = self.rng
        if whole:
            return {offset: rng.getrandbits(8) for offset in range(LINE_BYTES)}
        base = 8 * rng.randrange(LINE_BYTES // 8)
        return {base + k: rng.getrandbits(8) for k in range(8)}

    def _random_access(self, c):
        rng = self.rng
        knobs = self.knobs
        if self.first_probe:
            self.first_probe = False
            line = 0x200_0000 + rng.randrange(1 << 12)
            self.access(c, line, force=rng.choice((B_PROBE_INVALIDATE, B_PROBE_SHARED)))
            return
        if rng.random() >= knobs.probe_rate or len(self.pending) > 4:
            return
        held = [line for line, state in self.directory.items() if state != "I"]
        if held and rng.random() < knobs.probe_held_share:
            line = rng.choice(held)
        elif self.touched:
            line = rng.choice(self.touched)
        else:
            return
        write = self.random_write(rng.random() < 0.2) if rng.random() < knobs.probe_write_share else None
        force = None
        if rng.random() < knobs.probe_force_rate:
            force = B_PROBE_INVALIDATE if write is not None else rng.choice((B_PROBE_INVALIDATE, B_PROBE_SHARED))
        self.access(c, line, write, force)

    def _line_free(self, line):
        if line in self.await_ack or line in self.probing:
            return False
        # One access may go ahead of a request of the L1 for the line, and
        # the request is served next, so the agent cannot starve the L1
        if line in self.requested and line in self.overtaken:
            return False
        return self.sending is None or self.sending.line != line

    def _start_accesses(self, c):
        for access in list(self.pending):
            line = access.line
            if not self._line_free(line):
                continue
            self.pending.remove(access)
            state = self.directory.get(line, "I")
            in_writeback = self.c_first is not None and self.c_first[1] == line
            if access.writes:
                needed = B_PROBE_INVALIDATE if state != "I" or in_writeback else None
                force = None if access.force is None else B_PROBE_INVALIDATE
            else:
                needed = B_PROBE_SHARED if state == "E" or in_writeback else None
                force = access.force
            opcode = force if force is not None else needed
            access.started = c
            if line in self.requested:
                self.overtaken.add(line)
            if opcode is None:
                self._take_effect(c, access)
                continue
            access.probe = opcode
            self.b_queue.append(access)
            self.probing.add(line)
            self.stats["probes"] += 1

    def _take_effect(self, c, access):
        access.done = c
        if access.update is not None:
            access.seen = self.line(access.line)
            access.write = access.update(access.seen)
        if access.write is None:
            return
        line = access.line
        data = bytearray(self.line(line))
        base = line * LINE_BYTES
        for offset, value in access.write.items():
            data[offset] = value
            pa = base + offset
            performed = frozenset(self.performed.get(pa, (0,)))
            self.history.setdefault(pa, []).append(AgentWrite(c, value, performed))
        self.memory[line] = data
        self.written.add(line)
        self.stats["agent_writes"] += 1

    # INPUTS OF THE CYCLE
    def drive(self, c, drive):
        rng = self.rng
        knobs = self.knobs
        self.a_ready = int(rng.random() < knobs.l2a_ready_rate)
        self.c_ready = int(rng.random() < knobs.l2c_ready_rate)
        if self.a_hold:
            self.a_ready = 0
        if self.c_hold:
            self.c_ready = 0
        drive.a_ready = self.a_ready
        drive.c_ready = self.c_ready

        for hook in list(self.hooks):
            hook(c)
        if knobs.probe_rate and not self.agent_paused:
            self._random_access(c)
        if self.pending:
            self._start_accesses(c)
        self._drive_b(c, drive)
        self._check_waits(c)

        if self.sending is not None:
            if c <= self.first_beat_at + self.second_beat_hold:
                return
            if rng.random() < knobs.l2_beat_gap_rate:
                return
            self._beat(drive, self.sending, 1)
            self.log.append((c, "D", D_GRANT_DATA, self.sending.line, 1))
            self.await_ack[self.sending.line][1] = c
            self.sending = None
            return
        # WbAcks to one buffer go in the order of its Writebacks. No grant
        # goes to a line while a probe for it is queued or unanswered.
        ready = []
        acked = set()
        for response in self.queue:
            if response.opcode == D_WB_ACK:
                if response.source in acked:
                    continue
                acked.add(response.source)
            elif (response.line in self.probing or response.line in self.await_ack
                  or response.line in self.writebacks):
                # The WbAck of the line's Writeback goes before the grant
                continue
            if response.ready <= c:
                ready.append(response)
        if not ready:
            return
        response = rng.choice(ready)
        self.queue.remove(response)
        if response.opcode == D_WB_ACK:
            drive.d_valid = 1
            drive.d_opcode = D_WB_ACK
            drive.d_source = response.source
            self.log.append((c, "D", D_WB_ACK, response.line, 0))
            buffers = self.writebacks[response.line]
            buffers.remove(response.source)
            if not buffers:
                del self.writebacks[response.line]
            return

        # A grant moves the directory and opens the wait for CompAck
        del self.outstanding[response.source]
        self.requested.discard(response.line)
        if response.opcode == D_GRANT and response.line in self.lost_upgrade:
            # The Shared copy was taken by a probe after the Upgrade was sent
            response.opcode = D_GRANT_DATA
            self.stats["lost_upgrades"] += 1
        self.lost_upgrade.discard(response.line)
        self.probed_away.discard(response.line)
        self.overtaken.discard(response.line)
        self.directory[response.line] = "E" if response.param == GRANT_EXCLUSIVE else "S"
        self.await_ack[response.line] = [response.source, None]
        if response.opcode == D_GRANT:
            drive.d_valid = 1
            drive.d_opcode = D_GRANT
            drive.d_param = GRANT_EXCLUSIVE
            drive.d_source = response.source
            self.granted[response.line] = self.line(response.line)
            self.await_ack[response.line][1] = c
            self.log.append((c, "D", D_GRANT, response.line, 0))
            return
        response.data = self.line(response.line)
        self.granted[response.line] = response.data
        self._beat(drive, response, 0)
        self.log.append((c, "D", D_GRANT_DATA, response.line, 0))
        self.sending = response
        self.first_beat_at = c

    def _beat(self, drive, response, beat):
        half = LINE_BYTES // 2
        drive.d_valid = 1
        drive.d_opcode = D_GRANT_DATA
        drive.d_param = response.param
        drive.d_source = response.source
        drive.d_beat = beat
        drive.d_data = int.from_bytes(response.data[beat * half:(beat + 1) * half], "little")

    def _drive_b(self, c, drive):
        self.b_driven = None
        if not self.b_queue:
            return
        access = self.b_queue[0]
        if access.valid_at is None:
            access.valid_at = c
        drive.b_valid = 1
        drive.b_opcode = access.probe
        drive.b_addr = access.line
        self.b_driven = access

    def _check_waits(self, c):
        knobs = self.knobs
        fail = self._fail
        if self.b_queue:
            access = self.b_queue[0]
            if access.waited > knobs.probe_wait_limit:
                fail(c, f"{access} waited {access.waited} cycles with C ready for o_l2b_ready "
                        f"(limit {knobs.probe_wait_limit})")
        if self.open and c - self.open[0].accepted > knobs.probe_answer_limit:
            fail(c, f"{self.open[0]} taken at cycle {self.open[0].accepted} has no answer after "
                    f"{knobs.probe_answer_limit} cycles")
        limit = knobs.compack_limit
        if limit is None:
            limit = COMPACK_AFTER_FILL + self.cfg.mshrs + FILL_AFTER_BEAT
        for line, (source, last) in self.await_ack.items():
            if last is not None and c - last > limit:
                fail(c, f"no CompAck for the grant of line {line:#x} to source {source}, whose last "
                        f"beat was at cycle {last} (limit {limit} cycles)")

    # OUTPUTS OF THE CYCLE
    def observe(self, c, post):
        fail = self._fail
        access = self.b_driven
        if access is not None:
            if post.b_ready:
                self.log.append((c, "B", access.probe, access.line, 0))
                self.b_queue.popleft()
                access.accepted = c
                access.held = self.directory.get(access.line, "I")
                if self.c_first is not None and self.c_first[1] == access.line:
                    access.held = "E"
                self.open.append(access)
                self.stats["longest_probe_wait"] = max(self.stats["longest_probe_wait"], c - access.valid_at)
            elif self.c_ready:
                access.waited += 1
        self.a_waiting = (post.a_opcode, post.a_addr) if post.a_valid and not self.a_ready else None
        if post.a_valid and self.a_ready:
            self.log.append((c, "A", post.a_opcode, post.a_addr, 0))
            self._request(c, post.a_opcode, post.a_addr, post.a_source)
        if post.c_valid and self.c_ready:
            self.log.append((c, "C", post.c_opcode, post.c_addr, post.c_beat))
            self._release(c, post)
        if post.e_valid:
            self.log.append((c, "E", 0, post.e_addr, 0))
            line, source = post.e_addr, post.e_source
            waiting = self.await_ack.get(line)
            if waiting is None or waiting[0] != source:
                fail(c, f"CompAck for line {line:#x} source {source} without a grant waiting for it")
            if waiting[1] is None:
                fail(c, f"CompAck for line {line:#x} before the last beat of its grant")
            self.stats["longest_compack"] = max(self.stats["longest_compack"], c - waiting[1])
            del self.await_ack[line]

    def _request(self, c, opcode, line, source):
        fail = self._fail
        knobs = self.knobs
        name = A_NAMES.get(opcode)
        if name is None:
            fail(c, f"channel A opcode {opcode}")
        if source >= self.cfg.mshrs:
            fail(c, f"{name} for line {line:#x} from source {source}, past the MSHRs")
        if source in self.outstanding:
            fail(c, f"{name} for line {line:#x} from source {source}, which has "
                    f"{A_NAMES[self.outstanding[source][1]]} of line {self.outstanding[source][0]:#x} outstanding")
        if line in self.requested:
            fail(c, f"{name} for line {line:#x}, which has a request outstanding")
        if self.c_first is not None and self.c_first[0] == C_WRITEBACK and self.c_first[1] == line:
            fail(c, f"{name} for line {line:#x}, whose Writeback has sent one beat only")
        if line in self.await_ack:
            fail(c, f"{name} for line {line:#x}, whose grant still waits for CompAck")
        if line not in self.touched_set:
            self.touched_set.add(line)
            self.touched.append(line)
        state = self.directory.get(line, "I")
        if opcode == A_UPGRADE:
            # An Upgrade shown on A before a ProbeInvalidate took the copy
            # arrives with the directory at I and is answered GrantData. One
            # shown only after the answer should have become a ReadUnique.
            # An E line with a ProbeShared taken is already Shared in the L1,
            # while the answer may still wait for C.
            downgraded = state == "E" and any(
                access.line == line and access.probe == B_PROBE_SHARED for access in self.open)
            if state != "S" and line in self.upgrade_in_probe:
                self.lost_upgrade.add(line)
            elif state != "S" and line in self.probed_away:
                fail(c, f"Upgrade for line {line:#x}, first shown on A after a ProbeInvalidate took the "
                        f"copy: the L1 sends a ReadUnique instead")
            elif state != "S" and not downgraded:
                fail(c, f"Upgrade for line {line:#x}, which the L1 holds in {state}, not S")
            self.upgrade_in_probe.discard(line)
            param = GRANT_EXCLUSIVE
            counter = "l2_upgrades"
        else:
            # A silent drop of a clean line
            self.directory.pop(line, None)
            if opcode == A_READ_UNIQUE or self.rng.random() < knobs.l2_exclusive_rate:
                param = GRANT_EXCLUSIVE
            else:
                param = GRANT_SHARED
            counter = "l2_reads"
        setattr(self.counters, counter, getattr(self.counters, counter) + 1)
        self.outstanding[source] = (line, opcode)
        self.requested.add(line)
        ready = c + self.rng.randint(*knobs.l2_latency)
        opcode_d = D_GRANT if opcode == A_UPGRADE else D_GRANT_DATA
        self.queue.append(Response(ready, opcode_d, param, source, line))

    def _release(self, c, post):
        fail = self._fail
        opcode, line, source, beat = post.c_opcode, post.c_addr, post.c_source, post.c_beat
        name = C_NAMES.get(opcode)
        if name is None:
            fail(c, f"channel C opcode {opcode} for line {line:#x}")
        if self.c_first is not None:
            first_opcode, first_line, first_source, first_data = self.c_first
            if (opcode != first_opcode or beat != 1 or line != first_line
                    or (opcode == C_WRITEBACK and source != first_source)):
                fail(c, f"{name} beat {beat} of line {line:#x} source {source} after beat 0 of "
                        f"{C_NAMES[first_opcode]} of line {first_line:#x} source {first_source}")
            self.c_first = None
            data = bytearray(first_data.to_bytes(32, "little") + post.c_data.to_bytes(32, "little"))
            if opcode == C_WRITEBACK:
                self._writeback(c, line, source, data)
            else:
                self._answer(c, opcode, line, data)
            return
        if opcode == C_PROBE_ACK:
            self._answer(c, opcode, line, None)
            return
        if beat != 0:
            fail(c, f"{name} of line {line:#x} starts with beat {beat}")
        if opcode == C_WRITEBACK:
            if source >= self.cfg.wb_buffers:
                fail(c, f"Writeback of line {line:#x} from buffer {source}, past the writeback buffers")
            if line in self.requested or line in self.await_ack:
                fail(c, f"Writeback of line {line:#x}, which the L1 has requested and not yet installed")
            state = self.directory.get(line, "I")
            if state != "E":
                fail(c, f"Writeback of line {line:#x}, which the L1 holds in {state}, not M")
        else:
            # Dirty when the probe was taken, and not since written back
            access = self._check_answer(c, opcode, line)
            if access.held != "E":
                fail(c, f"ProbeAckData of line {line:#x}, which the L1 held in {access.held}, not M, "
                        f"when the probe was taken")
            if access.written_back:
                fail(c, f"ProbeAckData of line {line:#x}, whose Writeback was taken after the probe: "
                        f"a line in a writeback buffer is answered ProbeAck")
        self.c_first = (opcode, line, source, post.c_data)

    def _writeback(self, c, line, source, data):
        self._absorb(c, line, data, "Writeback")
        for access in self.open:
            if access.line == line:
                access.written_back = True
        self.memory[line] = data
        self.written.add(line)
        del self.directory[line]
        self.writebacks.setdefault(line, []).append(source)
        self.counters.l2_writebacks += 1
        ready = c + self.rng.randint(*self.knobs.l2_wback_latency)
        self.queue.append(Response(ready, D_WB_ACK, 0, source, line))

    def _check_answer(self, c, opcode, line):
        if not self.open:
            self._fail(c, f"{C_NAMES[opcode]} for line {line:#x}, but no probe is unanswered")
        access = self.open[0]
        if access.line != line:
            self._fail(c, f"{C_NAMES[opcode]} for line {line:#x}, but the oldest unanswered probe is "
                            f"{B_NAMES[access.probe]} of line {access.line:#x} taken at cycle {access.accepted}")
        return access

    def _answer(self, c, opcode, line, data):
        access = self._check_answer(c, opcode, line)
        self.open.popleft()
        self.probing.discard(line)
        access.answered = c
        access.answer = opcode
        state = self.directory.get(line, "I")
        if data is not None:
            access.data = bytes(data)
            self._absorb(c, line, data, "ProbeAckData")
            self.memory[line] = data
            self.written.add(line)
            self.stats["probe_ack_data"] += 1
        else:
            self.stats["probe_acks"] += 1
        if access.probe == B_PROBE_INVALIDATE:
            self.directory.pop(line, None)
            if any(request == (line, A_UPGRADE) for request in self.outstanding.values()):
                self.lost_upgrade.add(line)
            if self.a_waiting == (A_UPGRADE, line):
                self.upgrade_in_probe.add(line)
            self.probed_away.add(line)
        elif state == "E":
            self.directory[line] = "S"
        self._take_effect(c, access)

    def _fail(self, c, message, line=None):
        """Fail with the last messages of the lines named, for the report."""
        lines = {line} if line is not None else set()
        lines.update(int(found, 16) for found in re.findall(r"line (0x[0-9a-f]+)", message))
        trail = [entry for entry in self.log if entry[3] in lines][-10:]
        names = {"A": A_NAMES, "B": B_NAMES, "C": C_NAMES, "D": D_NAMES}
        shown = ", ".join(f"{c_} {ch} {names.get(ch, {}).get(op, 'CompAck')} {address:#x}"
                          + (f" beat {beat}" if ch in "CD" and op in (C_WRITEBACK, C_PROBE_ACK_DATA) else "")
                          for c_, ch, op, address, beat in trail)
        self.sb.fail(c, f"{message}; last messages of the line: {shown or 'none'}")

    def _absorb(self, c, line, data, name):
        """Check the bytes of a line that leaves the L1 against the granted copy and the own stores."""
        granted = self.granted.get(line)
        if granted is None:
            self._fail(c, f"{name} of line {line:#x}, which was never granted")
        if line in self.unchecked:
            return
        base = line * LINE_BYTES
        for offset in range(LINE_BYTES):
            pa = base + offset
            value = data[offset]
            stores = self.committed.get(pa, b"")
            before = self.performed.get(pa, (0,))
            now = set(before) if value == granted[offset] else set()
            for count in range(min(before) + 1, len(stores) + 1):
                if stores[count - 1] == value:
                    now.add(count)
            if not now:
                self._fail(c, f"{name} of line {line:#x} byte {offset} holds {value:#04x}, which is neither "
                                f"the granted {granted[offset]:#04x} nor a committed store after the "
                                f"{min(before)} already written back")
            if now != {0}:
                self.performed[pa] = now
        self.absorbed.append((c, line, {pa: frozenset(self.performed[pa])
                                        for pa in range(base, base + LINE_BYTES) if pa in self.performed}))

    # BOOKKEEPING FOR THE SCOREBOARD
    def store_committed(self, pa, nbytes, data):
        for i in range(nbytes):
            stores = self.committed.get(pa + i, b"")
            self.committed[pa + i] = stores + bytes(((data >> (8 * i)) & 0xFF,))

    def versions(self, pa, value, own, older, issue, delivered):
        """Which values of byte `pa` a load may have returned as `value`.

        -1 stands for `own` (the youngest older own store, or the fill), k for
        the agent's k-th write. A write counts only if memory can have held
        the load's youngest older store before it, it came no later than the
        delivery, and no later write came before the load issued.
        """
        writes = self.history.get(pa, ())
        # Writes before the issue, of which only the last can still be current
        before = bisect_left(writes, issue, key=lambda write: write.time)
        found = set()
        if value == own:
            if not any(min(write.performed) >= older for write in writes[:before]):
                found.add(-1)
        for k in range(max(before - 1, 0), len(writes)):
            write = writes[k]
            if write.time > delivered:
                break
            if write.value != value or max(write.performed) < older:
                continue
            found.add(k)
            if min(write.performed) < older:
                found.add(-1)
        return found

    def expected_line(self, line, model, seen):
        """The memory line expected at the end, given the agent's writes and the own stores.

        Where the order of the last agent write and the last own stores is
        not known, either value is accepted, so the seen byte is returned.
        """
        if line in self.unchecked:
            return bytes(seen)
        out = bytearray(model.line(line))
        base = line * LINE_BYTES
        for offset in range(LINE_BYTES):
            writes = self.history.get(base + offset)
            if not writes:
                continue
            last = writes[-1]
            stores = len(self.committed.get(base + offset, b""))
            if stores > max(last.performed):
                continue
            if stores <= min(last.performed) or seen[offset] == last.value:
                out[offset] = last.value
        return bytes(out)
