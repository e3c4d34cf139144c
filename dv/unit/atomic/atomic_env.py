"""Models of the SQ head, the ROB head, the store buffer, the L1 and the
pipe-0 slot around the sequencer, and the checks of its outputs."""

from collections import Counter
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 10
ROB_ID_W = 9
ROB_IDS = 1 << ROB_ID_W
ROB_HALF = ROB_IDS // 2
XLEN_MASK = (1 << 64) - 1

# Encodings of mfl_pkg
LOAD, STA, STD, LR, SC, AMO, FENCE = range(7)
KIND_NAMES = {LR: "LR", SC: "SC", AMO: "AMO", FENCE: "FENCE", STA: "STA"}
SIZE_W, SIZE_D = 2, 3
ATOM_DONE, ATOM_MSHR, ATOM_RETRY = 0, 1, 2
STORE_TO_LOAD_CAUSE = {6: 4, 7: 5, 15: 13, 23: 21}
GUEST_CAUSE = 23
STORE_CAUSES = tuple(STORE_TO_LOAD_CAUSE)
AMO_FUNCS = range(9)

# Bound on the sequencer's own latencies that the interface leaves open
START_SLACK = 2  # conditions met to request or completion
SLOT_REQ_SLACK = 2  # done answer to slot request


def same_or_younger(rob_id, flush_id):
    """True when a flush from flush_id removes rob_id ({wrap, index} age rule)."""
    wrap, index = rob_id >> (ROB_ID_W - 1), rob_id & (ROB_HALF - 1)
    flush_wrap, flush_index = flush_id >> (ROB_ID_W - 1), flush_id & (ROB_HALF - 1)
    if wrap == flush_wrap:
        return index >= flush_index
    return index < flush_index


def rob_add(rob_id, delta):
    return (rob_id + delta) % ROB_IDS


def access_mask(offset, size):
    return ((1 << (1 << size)) - 1) << offset


def expected_value(op, resp_data, sc_fail):
    """Value written to the destination register by an LR, SC or AMO."""
    if op.kind == SC:
        return int(sc_fail)
    if op.size == SIZE_W:
        word = (resp_data >> (32 * ((op.va >> 2) & 1))) & 0xFFFFFFFF
        return (word - (1 << 32)) & XLEN_MASK if word >> 31 else word
    return resp_data


@dataclass
class Op:
    """One micro-op at the SQ head, with the cycles (after it reaches the
    head) at which its address, its STD, the ROB head and an empty CSB
    arrive."""
    kind: int
    rob_id: int
    dest: int = 0
    va: int = 0
    dword: int = 0
    size: int = SIZE_D
    func: int = 0
    data: int = 0
    fault: bool = False
    cause: int = 6
    htval: int = 0  # of a guest-page fault
    addr_delay: int = 0
    data_delay: int = 0
    rob_delay: int = 0
    csb_delay: int = 0
    pending: bool = True
    # Run state kept by the checks
    head_at: int = None
    ready_at: int = None
    removed_at: int = None
    completed_at: int = None
    retire_at: int = None
    pending_clear_at: int = None
    sent: bool = False
    in_l1: bool = False
    accepted_at: int = None
    offered_at: int = None
    answer_at: int = None
    answer: tuple = None
    performed_at: int = None
    req_due: int = None
    req_after: int = None  # no request before this cycle
    mshr: int = None
    mshr_answer_at: int = None
    done_at: int = None
    value: int = None
    granted_at: int = None
    clear_due: tuple = None
    clear_seen: int = 0
    log: list = field(default_factory=list)

    def name(self):
        return f"{KIND_NAMES.get(self.kind, self.kind)} {self.rob_id:#x}"

    def removed_before(self, cycle):
        return self.removed_at is not None and self.removed_at < cycle

    def removed_by(self, cycle):
        return self.removed_at is not None and self.removed_at <= cycle


def make_op(rng, kind, rob_id, quick=False, fault=None, size=None):
    """A random micro-op of `kind`. `quick` gives every operand at once."""
    size = size if size is not None else rng.choice((SIZE_W, SIZE_D))
    align = 1 << size
    offset = rng.randrange(0, 8, align)
    fault = (rng.random() < 0.15) if fault is None else fault
    if fault and kind != FENCE and rng.random() < 0.3:
        offset = rng.randrange(1, 8) if size == SIZE_D else rng.choice((1, 2, 3, 5, 6, 7))
    va = (rng.getrandbits(61) << 3) | offset
    page = rng.getrandbits(44)
    op = Op(kind=kind, rob_id=rob_id, dest=rng.getrandbits(8), va=va,
            dword=(page << 9) | ((va & 0xFFF) >> 3), size=size,
            func=rng.choice(AMO_FUNCS), data=rng.getrandbits(64),
            fault=fault and kind != FENCE, cause=rng.choice(STORE_CAUSES))
    if not quick:
        op.addr_delay = rng.choice((0, 0, 1, 3, 8))
        op.data_delay = rng.choice((0, 2, 5, 12))
        op.rob_delay = rng.choice((0, 0, 2, 6))
        op.csb_delay = rng.choice((0, 0, 0, 4, 10))
        if op.fault and kind in (SC, AMO) and rng.random() < 0.5:
            op.data_delay = 10_000  # the STD never comes before the fault completes
    return op


class Environment:
    """Drives the sequencer one clock at a time and checks every output."""

    def __init__(self, dut, rng, mshrs, ready_rate=0.7, grant_rate=0.5, status_weights=(6, 2, 2),
                 answer_delay=(1, 6), busy_len=12, already_low_rate=0.3, sc_fail_rate=0.3,
                 noise_busy=True, retire_wait=(1, 3)):
        self.dut = dut
        self.rng = rng
        self.mshrs = mshrs
        self.ready_rate = ready_rate
        self.grant_rate = grant_rate
        self.status_weights = status_weights
        self.answer_delay = answer_delay
        self.busy_len = busy_len
        self.already_low_rate = already_low_rate
        self.sc_fail_rate = sc_fail_rate
        self.noise_busy = noise_busy
        self.retire_wait = retire_wait  # completion to the head leaving the SQ, in cycles
        self.cycle = 0
        self.head = None
        self.ops = []  # every micro-op with something still due
        self.busy_until = [0] * mshrs
        self.prev_slot_req = 0
        self.prev_grant = 0
        self.grant_now = 0
        self.script = []  # (status, busy already low) for the next requests
        self.cover = Counter()
        self.completed = []
        self.removed = []

    # RESET AND IDLE
    async def start(self, reset_cycles=3):
        self.drive_idle()
        self.dut.i_rst_n.value = 0
        Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start()
        await self.reset(reset_cycles)

    async def reset(self, cycles):
        """Hold reset for `cycles` clocks and forget every micro-op."""
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            self.dut.i_rst_n.value = 0
            self.drive_idle()
            self.cycle += 1
        self.head = None
        self.ops = []
        self.busy_until = [0] * self.mshrs
        self.prev_slot_req = 0
        self.prev_grant = 0

    def drive_idle(self):
        dut = self.dut
        for name in ("i_rob_head_valid", "i_rob_head_rob_id", "i_flush_valid", "i_flush_rob_id",
                     "i_sq_head_valid", "i_sq_head_kind", "i_sq_head_rob_id", "i_sq_head_pending",
                     "i_sq_head_addr_valid", "i_sq_head_fault", "i_sq_head_cause", "i_sq_head_va",
                     "i_sq_head_dword", "i_sq_head_size", "i_sq_head_amo_func", "i_sq_head_dest",
                     "i_sq_head_data_valid", "i_sq_head_data", "i_atom_req_ready",
                     "i_atom_resp_valid", "i_atom_resp_status", "i_atom_resp_mshr", "i_atom_resp_data",
                     "i_atom_resp_sc_fail", "i_atom_perform", "i_mshr_busy", "i_seq_slot_grant",
                     "i_guest_valid", "i_guest_rob_id", "i_guest_htval"):
            getattr(dut, name).value = 0
        dut.i_sq_head_cause.value = 6
        dut.i_csb_empty.value = 1

    # MICRO-OPS
    def push(self, op):
        """Place `op` at the SQ head from the next cycle on."""
        assert self.head is None, "SQ head already holds a micro-op"
        op.head_at = self.cycle
        if op.fault and op.cause == GUEST_CAUSE:
            # The store pipe writes the held htval in the cycle of the SQ
            # write, so the head shows the fault one cycle later at the soonest.
            op.addr_delay = max(op.addr_delay, 1)
            op.htval = op.htval or self.rng.getrandbits(48)
        self.head = op
        self.ops.append(op)

    def idle(self):
        """No micro-op at the head and nothing of an earlier one still due."""
        return self.head is None and not any(self.due(op) for op in self.ops)

    def due(self, op):
        if op.kind == STA:
            return False
        return (op.in_l1 or (op.clear_due is not None and not op.clear_seen)
                or (op.completed_at is None and op.removed_at is None)
                or (op.granted_at is not None and self.cycle <= op.granted_at + 4))

    # ONE CLOCK
    async def step(self, flush=None, ready=None):
        """One clock. `flush` is a flush id for this cycle or None."""
        dut = self.dut
        rng = self.rng
        c = self.cycle
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        if self.head is not None and self.head.pending_clear_at == c:
            self.head.pending = False

        # SQ head, ROB head and CSB
        op = self.head
        if op is not None and op.retire_at is not None and c >= op.retire_at:
            self.head = op = None
        if op is not None:
            age = c - op.head_at
            addr = op.kind != FENCE and age >= op.addr_delay
            std = op.kind in (SC, AMO) and age >= op.data_delay
            at_rob = age >= op.rob_delay
            csb_empty = age >= op.csb_delay
            dut.i_sq_head_valid.value = 1
            dut.i_sq_head_kind.value = op.kind
            dut.i_sq_head_rob_id.value = op.rob_id
            dut.i_sq_head_pending.value = int(op.pending)
            dut.i_sq_head_addr_valid.value = int(addr)
            dut.i_sq_head_fault.value = int(addr and op.fault)
            dut.i_sq_head_cause.value = op.cause
            dut.i_sq_head_va.value = op.va
            dut.i_sq_head_dword.value = op.dword
            dut.i_sq_head_size.value = op.size
            dut.i_sq_head_amo_func.value = op.func
            dut.i_sq_head_dest.value = op.dest
            dut.i_sq_head_data_valid.value = int(std)
            dut.i_sq_head_data.value = op.data if std else rng.getrandbits(64)
            if at_rob:
                dut.i_rob_head_valid.value = 1
                dut.i_rob_head_rob_id.value = op.rob_id
            else:
                # An older micro-op is still at the ROB head
                dut.i_rob_head_valid.value = rng.random() < 0.7
                dut.i_rob_head_rob_id.value = rob_add(op.rob_id, -rng.randrange(1, 4))
            dut.i_csb_empty.value = int(csb_empty)
            guest = (op.kind in (LR, SC, AMO) and op.fault and op.cause == GUEST_CAUSE
                     and age == op.addr_delay - 1
                     and not (flush is not None and same_or_younger(op.rob_id, flush)))
            dut.i_guest_valid.value = int(guest)
            dut.i_guest_rob_id.value = op.rob_id if guest else rng.getrandbits(ROB_ID_W)
            dut.i_guest_htval.value = op.htval if guest else rng.getrandbits(48)
        else:
            dut.i_guest_valid.value = 0
            addr = std = at_rob = False
            csb_empty = rng.random() < 0.8
            dut.i_sq_head_valid.value = 0
            dut.i_sq_head_pending.value = rng.getrandbits(1)
            dut.i_sq_head_rob_id.value = rng.getrandbits(ROB_ID_W)
            dut.i_rob_head_valid.value = rng.getrandbits(1)
            dut.i_rob_head_rob_id.value = rng.getrandbits(ROB_ID_W)
            dut.i_csb_empty.value = int(csb_empty)

        # Flush
        dut.i_flush_valid.value = int(flush is not None)
        dut.i_flush_rob_id.value = flush if flush is not None else rng.getrandbits(ROB_ID_W)

        # Conditions of a start in this cycle
        starting = (op is not None and op.pending and op.ready_at is None and at_rob and csb_empty
                    and not (flush is not None and same_or_younger(op.rob_id, flush))
                    and op.kind != STA
                    and (op.kind == FENCE or (addr and (op.fault or op.kind == LR or std))))
        if starting:
            op.ready_at = c
            if op.kind == FENCE or op.fault:
                op.log.append(f"{c}: completes without the L1")
            else:
                op.req_due = c + START_SLACK
                op.req_after = c + 1

        # L1 answers, perform and busy bits
        ready = (rng.random() < self.ready_rate) if ready is None else ready
        dut.i_atom_req_ready.value = int(ready)
        answer_op = next((o for o in self.ops if o.in_l1 and o.answer_at == c), None)
        perform_op = next((o for o in self.ops if o.in_l1 and o.answer is not None
                           and o.answer[0] == ATOM_DONE and o.answer[3] == c), None)
        dut.i_atom_resp_valid.value = int(answer_op is not None)
        if answer_op is not None:
            status, mshr, data, _, sc_fail = answer_op.answer
            dut.i_atom_resp_status.value = status
            dut.i_atom_resp_mshr.value = mshr if mshr is not None else rng.randrange(self.mshrs)
            dut.i_atom_resp_data.value = data
            dut.i_atom_resp_sc_fail.value = int(sc_fail)
        else:
            dut.i_atom_resp_status.value = rng.randrange(3)
            dut.i_atom_resp_data.value = rng.getrandbits(64)
        dut.i_atom_perform.value = int(perform_op is not None)
        busy = 0
        owned = {o.answer[1] for o in self.ops
                 if o.answer is not None and o.answer[0] == ATOM_MSHR and (o.in_l1 or o.mshr is not None)}
        for m in range(self.mshrs):
            if m in owned:
                busy |= int(c < self.busy_until[m]) << m
            elif self.noise_busy and rng.random() < 0.3:
                busy |= 1 << m
        dut.i_mshr_busy.value = busy

        # The LQ's grant is a flop and answers the request of the last cycle
        grant = int(self.prev_slot_req and not self.prev_grant and rng.random() < self.grant_rate)
        dut.i_seq_slot_grant.value = grant

        await ReadOnly()
        self.check(op, flush, ready, answer_op, perform_op, busy, grant, csb_empty)
        await RisingEdge(dut.i_clk)
        self.cycle += 1

    # CHECKS
    def check(self, head, flush, ready, answer_op, perform_op, busy, grant, csb_empty):
        dut = self.dut
        c = self.cycle
        out = {name: int(getattr(dut, name).value) for name in (
            "o_seq_done", "o_seq_csb_close", "o_atom_req_valid", "o_atom_req_kind", "o_atom_req_dword",
            "o_atom_req_mask", "o_atom_req_func", "o_atom_req_data", "o_atom_cancel",
            "o_atom_resv_clear", "o_seq_slot_req", "o_seq_wakeup_valid", "o_seq_wakeup_dest",
            "o_seq_data_valid", "o_seq_data_dest", "o_seq_data", "o_seq_cmpl_valid",
            "o_seq_cmpl_rob_id", "o_seq_cmpl_exc", "o_seq_cmpl_cause", "o_seq_cmpl_tval",
            "o_seq_cmpl_htval", "o_seq_perform_valid", "o_seq_perform_rob_id")}

        def fail(message, op=None):
            history = "; ".join(op.log[-8:]) if op is not None else ""
            raise AssertionError(f"cycle {c}: {message}" + (f" [{op.name()}: {history}]" if op else ""))

        # Removal by this cycle's flush. A completed micro-op can still be
        # removed while it is at the SQ head, because it has not retired.
        if flush is not None:
            self.cover["flush"] += 1
            for op in self.ops:
                if (op.removed_at is None
                        and (op.completed_at is None or op.completed_at == c or op is self.head)
                        and same_or_younger(op.rob_id, flush)):
                    if op.performed_at is not None and op.performed_at < c:
                        fail("testbench flushed a micro-op after its write was announced", op)
                    op.removed_at = c
                    op.log.append(f"{c}: removed by flush {flush:#x}")
                    if (op.rob_id ^ flush) >> (ROB_ID_W - 1):
                        self.cover["removed across the wrap"] += 1
                    self.removed.append(op)
                    if op is self.head:
                        op.retire_at = c + 1
                    self.cover_removal(op, c, grant)

        # Store buffer close and done
        expect_close = int(head is not None and head.pending and not csb_empty)
        if out["o_seq_csb_close"] != expect_close:
            fail(f"o_seq_csb_close {out['o_seq_csb_close']}, expected {expect_close}", head)
        if expect_close:
            self.cover["csb close"] += 1
        if out["o_seq_done"] != out["o_seq_cmpl_valid"]:
            fail("o_seq_done differs from o_seq_cmpl_valid")

        in_l1 = [op for op in self.ops if op.in_l1]
        if len(in_l1) > 1:
            fail("two requests in the L1")

        # Request port
        if out["o_atom_req_valid"]:
            op = next((o for o in self.ops if o.req_after is not None and o.req_after <= c
                       and not o.removed_before(c) and not o.in_l1), None)
            if op is None:
                fail(f"request with none due (in L1: {[o.name() for o in in_l1]})",
                     in_l1[0] if in_l1 else self.head)
            if in_l1:
                fail(f"request while {in_l1[0].name()} is in the L1", op)
            if op.offered_at is None:
                op.offered_at = c
            fields = (out["o_atom_req_kind"], out["o_atom_req_dword"], out["o_atom_req_mask"])
            want = (op.kind, op.dword, access_mask(op.va & 7, op.size))
            if fields != want:
                fail(f"request kind/dword/mask {fields}, expected {want}", op)
            if op.kind == AMO and out["o_atom_req_func"] != op.func:
                fail(f"request func {out['o_atom_req_func']}, expected {op.func}", op)
            if op.kind in (SC, AMO) and out["o_atom_req_data"] != op.data:
                fail(f"request data {out['o_atom_req_data']:#x}, expected {op.data:#x}", op)
            if ready:
                self.accept(op, c)
        for op in self.ops:
            if (op.req_due is not None and c >= op.req_due and not op.in_l1 and not op.removed_before(c)
                    and not (out["o_atom_req_valid"] and op.accepted_at == c)):
                if not out["o_atom_req_valid"]:
                    fail("request not offered when due", op)

        # Cancel while a request is in the L1, including the cycle of its answer
        for op in self.ops:
            if op.in_l1:
                want = int(op.removed_by(c))
                if out["o_atom_cancel"] != want:
                    fail(f"o_atom_cancel {out['o_atom_cancel']}, expected {want}", op)
                if want:
                    self.cover["cancel"] += 1

        # Write announcement
        if perform_op is not None:
            op = perform_op
            op.performed_at = c
            if op.removed_before(c):
                if out["o_seq_perform_valid"]:
                    fail("write announced for a removed micro-op", op)
                self.cover["perform after removal"] += 1
            elif op.removed_at == c:
                self.cover["flush in perform cycle"] += 1
            else:
                if not out["o_seq_perform_valid"] or out["o_seq_perform_rob_id"] != op.rob_id:
                    fail(f"perform shown as {out['o_seq_perform_valid']} "
                         f"id {out['o_seq_perform_rob_id']:#x}", op)
                self.cover["perform"] += 1
        elif out["o_seq_perform_valid"]:
            fail("o_seq_perform_valid without i_atom_perform")

        # Answers
        if answer_op is not None:
            self.take_answer(answer_op, c, busy)

        # MSHR wait: the request comes back once the busy bit is seen low
        for op in self.ops:
            if op.mshr is not None and op.req_after is None and not op.removed_by(c):
                if not (busy >> op.mshr & 1):
                    op.req_after = c + 1
                    op.req_due = c + 1
                    op.log.append(f"{c}: MSHR {op.mshr} seen free")
                    if op.mshr_answer_at == c:
                        self.cover["busy already low"] += 1
                    else:
                        self.cover["busy fell"] += 1
                    op.mshr = None

        # Slot request and grant
        slot_op = next((o for o in self.ops if o.done_at is not None and o.done_at < c
                        and o.granted_at is None and not o.removed_before(c)), None)
        if out["o_seq_slot_req"]:
            if slot_op is None:
                fail("slot request with no result waiting")
            self.cover["slot request"] += 1
        elif slot_op is not None and c >= slot_op.done_at + SLOT_REQ_SLACK and not slot_op.removed_by(c):
            fail("slot not requested after the done answer", slot_op)
        if grant:
            op = next((o for o in self.ops if o.done_at is not None and o.granted_at is None
                       and not o.removed_before(c)), None)
            if op is None:
                self.cover["stray grant"] += 1
            else:
                op.granted_at = c
                op.log.append(f"{c}: grant")
                self.cover["grant"] += 1

        # Wakeup, data and completion
        self.check_results(out, c, fail)

        # Reservation clear
        if out["o_atom_resv_clear"]:
            if out["o_atom_req_valid"] or in_l1:
                fail("reservation cleared with a request in the L1")
            op = next((o for o in self.ops if o.clear_due is not None and not o.clear_seen
                       and o.clear_due[0] <= c <= o.clear_due[1]), None)
            if op is None:
                fail("reservation cleared with no removed LR or SC")
            op.clear_seen += 1
            self.cover["reservation clear"] += 1
        for op in self.ops:
            if op.clear_due is not None and not op.clear_seen and c >= op.clear_due[1]:
                fail("reservation not cleared after a removed LR or SC", op)

        # Reservation clear of a removed LR or SC with no request in the L1
        for op in self.ops:
            if op.removed_at == c and op.sent and op.kind in (LR, SC) and not op.in_l1 \
                    and op.clear_due is None:
                op.clear_due = (c + 1, c + 2)

        # Finished micro-ops
        self.prev_slot_req = out["o_seq_slot_req"]
        self.prev_grant = grant
        self.ops = [op for op in self.ops if self.due(op) or op is self.head]

    def cover_removal(self, op, c, grant):
        if op.ready_at is None:
            self.cover["flush before start"] += 1
        elif op.in_l1:
            self.cover["flush with request in L1"] += 1
        elif op.mshr is not None:
            self.cover["flush in MSHR wait"] += 1
        elif op.done_at is not None and op.granted_at is None and grant:
            self.cover["flush at grant+0"] += 1
        elif op.done_at is not None and op.granted_at is None:
            self.cover["flush in slot wait"] += 1
        elif op.granted_at is not None and op.completed_at is None:
            self.cover[f"flush at grant+{c - op.granted_at}"] += 1
        elif op.completed_at == c:
            self.cover["flush in completion cycle"] += 1
        elif op.completed_at is not None:
            self.cover["flush before retire"] += 1
        elif op.ready_at is not None and op.kind in (LR, SC, AMO) and not op.fault:
            self.cover["flush with request offered"] += 1

    def accept(self, op, c):
        rng = self.rng
        op.in_l1 = True
        op.sent = True
        op.accepted_at = c
        op.req_due = op.req_after = None
        low = None
        if self.script:
            status, low = self.script.pop(0)
        else:
            status = rng.choices((ATOM_DONE, ATOM_MSHR, ATOM_RETRY), weights=self.status_weights)[0]
        delay = rng.randint(*self.answer_delay)
        sc_fail = op.kind == SC and rng.random() < self.sc_fail_rate
        perform_at = None
        if status == ATOM_DONE and (op.kind == AMO or (op.kind == SC and not sc_fail)):
            delay = max(delay, 2)
            perform_at = c + rng.randint(1, delay - 1)
        mshr = None
        if status == ATOM_MSHR:
            mshr = rng.randrange(self.mshrs)
            already_low = rng.random() < self.already_low_rate if low is None else low
            self.busy_until[mshr] = c + delay + (0 if already_low else rng.randint(1, self.busy_len))
        op.answer_at = c + delay
        op.answer = (status, mshr, rng.getrandbits(64), perform_at, sc_fail)
        op.log.append(f"{c}: accepted, answer {status} at {op.answer_at}")
        self.cover[f"request {KIND_NAMES[op.kind]}"] += 1

    def take_answer(self, op, c, busy):
        status, mshr, data, _, sc_fail = op.answer
        op.in_l1 = False
        op.log.append(f"{c}: answer {status}")
        self.cover[{ATOM_DONE: "done", ATOM_MSHR: "mshr", ATOM_RETRY: "retry"}[status]] += 1
        if op.removed_by(c):
            if op.kind in (LR, SC):
                op.clear_due = (c + 1, c + 2)
            return
        if status == ATOM_RETRY:
            op.req_after = op.req_due = c + 1
        elif status == ATOM_MSHR:
            op.mshr = mshr
            op.mshr_answer_at = c
        else:
            op.done_at = c
            op.value = expected_value(op, data, sc_fail)
            if op.kind == SC:
                self.cover["sc fail" if sc_fail else "sc success"] += 1

    def check_results(self, out, c, fail):
        # Wakeup at grant+3, data and completion at grant+4
        wakeup = data = cmpl = None
        for op in self.ops:
            if op.granted_at is None:
                continue
            if c == op.granted_at + 3:
                wakeup = (op, not op.removed_before(c), op.removed_at == c)
            if c == op.granted_at + 4:
                data = (op, not op.removed_before(c), op.removed_at == c)
        fence_or_fault = [op for op in self.ops if op.ready_at is not None and op.completed_at is None
                          and (op.kind == FENCE or op.fault) and op.ready_at < c]

        if wakeup is not None and wakeup[1]:
            op = wakeup[0]
            if not out["o_seq_wakeup_valid"] and not wakeup[2]:
                fail("no wakeup at grant+3", op)
            if out["o_seq_wakeup_valid"] and out["o_seq_wakeup_dest"] != op.dest:
                fail(f"wakeup dest {out['o_seq_wakeup_dest']}, expected {op.dest}", op)
        elif out["o_seq_wakeup_valid"]:
            fail("wakeup with none due", wakeup[0] if wakeup else None)

        if data is not None and data[1]:
            op = data[0]
            if not out["o_seq_data_valid"] and not data[2]:
                fail("no data at grant+4", op)
            if out["o_seq_data_valid"]:
                got = (out["o_seq_data_dest"], out["o_seq_data"], out["o_seq_cmpl_valid"],
                       out["o_seq_cmpl_rob_id"], out["o_seq_cmpl_exc"])
                want = (op.dest, op.value, 1, op.rob_id, 0)
                if got != want:
                    fail(f"data/completion {got}, expected {want}", op)
                self.complete(op, c)
                self.cover[f"result {KIND_NAMES[op.kind]}"] += 1
        elif out["o_seq_data_valid"]:
            fail("data with none due", data[0] if data else None)
        elif out["o_seq_cmpl_valid"]:
            op = next((o for o in fence_or_fault if not o.removed_before(c)), None)
            if op is None:
                fail("completion with none due")
            if op.fault:
                cause = STORE_TO_LOAD_CAUSE[op.cause] if op.kind == LR else op.cause
                want = (op.rob_id, 1, cause, op.va)
            else:
                want = (op.rob_id, 0)
            got = (out["o_seq_cmpl_rob_id"], out["o_seq_cmpl_exc"], out["o_seq_cmpl_cause"],
                   out["o_seq_cmpl_tval"])[:len(want)]
            if got != want:
                fail(f"completion {got}, expected {want}", op)
            htval = op.htval if op.fault and op.cause == GUEST_CAUSE else 0
            if out["o_seq_cmpl_htval"] != htval:
                fail(f"completion htval {out['o_seq_cmpl_htval']:#x}, expected {htval:#x}", op)
            self.complete(op, c)
            self.cover["fault " + KIND_NAMES[op.kind] if op.fault else "fence"] += 1
        for op in fence_or_fault:
            if op.completed_at is None and not op.removed_by(c) and c >= op.ready_at + START_SLACK:
                fail("completion not given when due", op)

    def complete(self, op, c):
        if op.completed_at is not None:
            raise AssertionError(f"cycle {c}: {op.name()} completed twice")
        op.completed_at = c
        op.log.append(f"{c}: completed")
        self.completed.append(op)
        if op is self.head:
            op.pending_clear_at = c + 1
            op.retire_at = c + self.rng.randint(*self.retire_wait)

    async def run_until_idle(self, limit, flush_policy=None):
        for _ in range(limit):
            if self.idle():
                return
            await self.step(flush_policy() if flush_policy else None)
        live = [op for op in self.ops if self.due(op)]
        raise AssertionError(f"watchdog: not idle after {limit} cycles, due: "
                             f"{[(op.name(), op.log[-4:]) for op in live]}")
