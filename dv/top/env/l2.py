from .config import (
    A_READ_SHARED, A_READ_UNIQUE, A_UPGRADE, C_WRITEBACK, D_GRANT, D_GRANT_DATA, D_WB_ACK,
    GRANT_EXCLUSIVE, GRANT_SHARED, LINE_BYTES,
)
from .model import fill_line

A_NAMES = {A_READ_SHARED: "ReadShared", A_READ_UNIQUE: "ReadUnique", A_UPGRADE: "Upgrade"}


class Response:
    __slots__ = ("ready", "opcode", "param", "source", "line", "data")

    def __init__(self, ready, opcode, param, source, line):
        self.ready = ready
        self.opcode = opcode
        self.param = param
        self.source = source
        self.line = line
        self.data = None


class L2Model:
    """The private L2 behind channels A to E, with a directory of the L1's copy.

    Memory is kept per 64-byte line and starts from the default fill. The
    directory holds what the L1 may have: I (absent), S, or E, which also
    stands for M because the L1 writes an E line silently. Clean lines leave
    the L1 silently, so a read for a line the directory shows S or E is taken
    as such a drop, unless its grant is still waiting for CompAck. Every
    message that the state does not allow fails the test. Probes are not
    sent in this release: channel B stays idle and its ready must stay low.
    A second agent that writes and probes will add its own requests to
    `directory` and `memory` and its messages to channel B.
    """

    def __init__(self, cfg, knobs, rng, seed, sb, counters):
        self.cfg = cfg
        self.knobs = knobs
        self.rng = rng
        self.sb = sb
        self.counters = counters
        self.reset(seed)

    def reset(self, seed):
        self.seed = seed
        self.memory = {}
        self.written = set()
        self.directory = {}
        self.outstanding = {}          # source -> (line, opcode) of a request not yet granted
        self.requested = set()         # lines with a request not yet granted
        self.await_ack = {}            # line -> source of a grant waiting for CompAck
        self.writebacks = {}           # line -> buffer of a Writeback not yet acknowledged
        self.c_first = None            # beat 0 of a Writeback
        self.queue = []
        self.sending = None            # GrantData with its second beat to go
        self.a_ready = 0
        self.c_ready = 0

    def line(self, line):
        data = self.memory.get(line)
        if data is None:
            data = fill_line(self.seed, line)
        return bytes(data)

    def idle(self):
        return (not self.outstanding and not self.queue and self.sending is None
                and not self.await_ack and not self.writebacks and self.c_first is None)

    # INPUTS OF THE CYCLE
    def drive(self, c, drive):
        rng = self.rng
        knobs = self.knobs
        self.a_ready = int(rng.random() < knobs.l2a_ready_rate)
        self.c_ready = int(rng.random() < knobs.l2c_ready_rate)
        drive.a_ready = self.a_ready
        drive.c_ready = self.c_ready

        if self.sending is not None:
            if rng.random() < knobs.l2_beat_gap_rate:
                return
            self._beat(drive, self.sending, 1)
            self.sending = None
            return
        # WbAcks to one buffer go in the order of its Writebacks
        ready = []
        acked = set()
        for response in self.queue:
            if response.opcode == D_WB_ACK:
                if response.source in acked:
                    continue
                acked.add(response.source)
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
            del self.writebacks[response.line]
            return

        # A grant moves the directory and opens the wait for CompAck
        del self.outstanding[response.source]
        self.requested.discard(response.line)
        self.directory[response.line] = "E" if response.param == GRANT_EXCLUSIVE else "S"
        self.await_ack[response.line] = response.source
        if response.opcode == D_GRANT:
            drive.d_valid = 1
            drive.d_opcode = D_GRANT
            drive.d_param = GRANT_EXCLUSIVE
            drive.d_source = response.source
            return
        response.data = self.line(response.line)
        self._beat(drive, response, 0)
        self.sending = response

    def _beat(self, drive, response, beat):
        half = LINE_BYTES // 2
        drive.d_valid = 1
        drive.d_opcode = D_GRANT_DATA
        drive.d_param = response.param
        drive.d_source = response.source
        drive.d_beat = beat
        drive.d_data = int.from_bytes(response.data[beat * half:(beat + 1) * half], "little")

    # OUTPUTS OF THE CYCLE
    def observe(self, c, post):
        fail = self.sb.fail
        if post.b_ready:
            fail(c, "o_l2b_ready is high, but probes are not built")
        if post.a_valid and self.a_ready:
            self._request(c, post.a_opcode, post.a_addr, post.a_source)
        if post.c_valid and self.c_ready:
            self._release(c, post)
        if post.e_valid:
            line, source = post.e_addr, post.e_source
            if self.await_ack.get(line) != source:
                fail(c, f"CompAck for line {line:#x} source {source} without a grant waiting for it")
            del self.await_ack[line]

    def _request(self, c, opcode, line, source):
        fail = self.sb.fail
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
        if line in self.writebacks:
            fail(c, f"{name} for line {line:#x}, whose Writeback is not yet acknowledged")
        if line in self.await_ack:
            fail(c, f"{name} for line {line:#x}, which the L1 holds: its grant waits for CompAck")
        state = self.directory.get(line, "I")
        if opcode == A_UPGRADE:
            if state != "S":
                fail(c, f"Upgrade for line {line:#x}, which the L1 holds in {state}, not S")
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
        fail = self.sb.fail
        opcode, line, source, beat = post.c_opcode, post.c_addr, post.c_source, post.c_beat
        if opcode != C_WRITEBACK:
            fail(c, f"channel C opcode {opcode} for line {line:#x}, but no probe was sent")
        if self.c_first is None:
            if beat != 0:
                fail(c, f"Writeback of line {line:#x} starts with beat {beat}")
            if source >= self.cfg.wb_buffers:
                fail(c, f"Writeback of line {line:#x} from buffer {source}, past the writeback buffers")
            if line in self.writebacks:
                fail(c, f"second Writeback of line {line:#x} before the WbAck of the first")
            if line in self.requested or line in self.await_ack:
                fail(c, f"Writeback of line {line:#x}, which the L1 has requested and not yet installed")
            state = self.directory.get(line, "I")
            if state != "E":
                fail(c, f"Writeback of line {line:#x}, which the L1 holds in {state}, not M")
            self.c_first = (line, source, post.c_data)
            return
        first_line, first_source, first_data = self.c_first
        if beat != 1 or line != first_line or source != first_source:
            fail(c, f"Writeback beat {beat} of line {line:#x} buffer {source} after beat 0 of "
                    f"line {first_line:#x} buffer {first_source}")
        self.c_first = None
        data = first_data.to_bytes(32, "little") + post.c_data.to_bytes(32, "little")
        self.memory[line] = bytearray(data)
        self.written.add(line)
        del self.directory[line]
        self.writebacks[line] = source
        self.counters.l2_writebacks += 1
        ready = c + self.rng.randint(*self.knobs.l2_wback_latency)
        self.queue.append(Response(ready, D_WB_ACK, 0, source, line))
