from collections import deque

from .config import AMO, FENCE, LOAD, LR, MASK64, SC, STA, STD

KIND_NAMES = {LOAD: "LOAD", STA: "STA", STD: "STD", LR: "LR", SC: "SC", AMO: "AMO", FENCE: "FENCE"}
SQ_KINDS = (STA, LR, SC, AMO, FENCE)     # take an SQ entry
SEQ_KINDS = (LR, SC, AMO, FENCE)         # run in the sequencer
ADDRESS_KINDS = (STA, LR, SC, AMO)       # issue on the STA port
RESULT_KINDS = (LR, SC, AMO)             # return a value on load pipe 0
DATA_KINDS = (STA, SC, AMO)              # followed by an STD

# Cycles in a row that store-set training may hold both free counts at zero
TRAINING_STALL = 3


class Uop:
    """One allocation of a micro-op. A flush ends it, and a re-send is a new Uop."""

    __slots__ = (
        "index", "op", "expect", "kind", "seq", "rob", "wrong", "lq", "sq", "dest", "partner",
        "alloc", "ready_at", "issue", "pipe", "wakeups", "cancels", "avail", "data", "value",
        "cmpl", "cause", "tval", "retire", "removed", "held", "head", "performed", "cancelled",
    )

    def __init__(self, index, op, expect, kind, seq, rob_ids, wrong=False):
        self.index = index
        self.op = op
        self.expect = expect
        self.kind = kind
        self.seq = seq
        self.rob = seq % rob_ids
        self.wrong = wrong
        self.lq = None
        self.sq = None
        self.dest = None
        self.partner = None
        self.alloc = None
        self.ready_at = None
        self.issue = None
        self.pipe = None
        self.wakeups = []
        self.cancels = []
        self.avail = None
        self.data = None
        self.value = None
        self.cmpl = None
        self.cause = None
        self.tval = None
        self.retire = None
        self.removed = None
        self.held = 0
        self.head = None          # first cycle at the ROB head
        self.performed = None     # cycle of o_seq_perform_valid
        self.cancelled = None     # cycle of o_seq_perform_valid with a flush that removed it

    def __repr__(self):
        where = "wrong path" if self.wrong else f"op {self.index}"
        return (f"{KIND_NAMES[self.kind]} rob {self.rob:#x} ({where}, {self.op.kind} "
                f"va {self.op.addr:#x} size {1 << self.op.size})")


class OpResult:
    """What happened to one operation of a program, from its last allocation.

    Cycle stamps are None when the event did not happen. `wakeups` and
    `cancels` list every pass of a load, so replays show as extra wakeups.
    For a store, `issue`, `complete` and `retire` belong to the STA and the
    `std_` fields to the STD, and so for an SC or AMO and its STD.
    `performed` is the cycle an AMO or SC announced its write. `attempts`
    counts allocations, which flushes repeat. `cause` is the exception
    taken, after which the operation was skipped. `held` counts the cycles a
    load was ready to issue but had its hold bit set.
    """

    __slots__ = (
        "op", "expect", "attempts", "alloc", "issue", "wakeups", "cancels", "data", "complete",
        "retire", "std_issue", "std_complete", "std_retire", "value", "cause", "pipe", "held",
        "performed",
    )

    def __init__(self, op, expect):
        self.op = op
        self.expect = expect
        self.attempts = 0
        self.alloc = None
        self.issue = None
        self.wakeups = []
        self.cancels = []
        self.data = None
        self.complete = None
        self.retire = None
        self.std_issue = None
        self.std_complete = None
        self.std_retire = None
        self.value = None
        self.cause = None
        self.pipe = None
        self.held = 0
        self.performed = None

    @property
    def done(self):
        if self.cause is not None:
            return True
        if STD not in self.op.uop_kinds:
            return self.retire is not None
        return self.retire is not None and self.std_retire is not None

    @property
    def load_to_use(self):
        """Issue to data, in cycles, for a load that delivered."""
        if self.data is None or self.issue is None:
            return None
        return self.data - self.issue


class Counters:
    """Event counts of an environment since it was built."""

    def __init__(self):
        self.cycles = 0
        self.loads_completed = 0
        self.stores_completed = 0
        self.loads_retired = 0
        self.stores_committed = 0
        self.order_flushes = 0
        self.flushes_injected = 0
        self.wrong_paths = 0
        self.exceptions = 0
        self.replays = 0
        self.allocs_dropped = 0
        self.issued_in_flush = 0
        self.tlb_misses = 0
        self.l2_reads = 0
        self.l2_upgrades = 0
        self.l2_writebacks = 0
        self.held_load_cycles = 0
        self.alloc_stall_cycles = 0
        self.longest_alloc_stall = 0
        self.atomics_completed = 0
        self.sc_failures = 0
        self.interrupts = 0
        self.htval_checks = 0

    def as_dict(self):
        return dict(vars(self))


class WrongPath:
    def __init__(self, ops, expects, deadline, index):
        self.ops = ops
        self.expects = expects
        self.index = index            # program position of the branch
        self.slots = [(k, kind) for k, op in enumerate(ops) for kind in op.uop_kinds]
        self.ptr = 0
        self.start_seq = None
        self.deadline = deadline
        self.closed = False


class CoreStub:
    """Rename, scheduler and ROB around the block.

    It allocates a program's micro-ops in order, issues them out of order as
    their operands, the readies and the hold bits allow, retires them in
    order after their completion, and flushes for exceptions, ordering-flush
    requests, injected partial flushes and mispredicted paths. After a flush
    it sends the removed micro-ops again, and after an exception it skips the
    faulting operation.
    """

    def __init__(self, cfg, knobs, rng, sb, counters, make_wrong_path=None):
        self.cfg = cfg
        self.knobs = knobs
        self.rng = rng
        self.sb = sb
        self.counters = counters
        self.make_wrong_path = make_wrong_path
        self.reset()
        self.load_program([], [], [])

    # PROGRAM AND RESET
    def reset(self):
        self.next_seq = 0
        self.rob = deque()
        self.by_rob = {}
        self.by_dest = {}
        self.free_dests = deque(range(1 << self.cfg.preg_w))
        self.waiting = []
        self.stores = []
        self.lq_live = 0
        self.sq_live = 0
        self.order = None
        self.order_due = None
        self.wp = None
        self.plan = None
        self.last_progress = 0
        self.hold_now = 0
        self.stall_run = 0
        self.now = 0
        # Test hooks: nothing at or after retire_barrier retires, no load at
        # or after load_barrier issues, and flush_request (seq, reason) joins
        # the flush candidates once.
        self.retire_barrier = None
        self.load_barrier = None
        self.flush_request = None

    def load_program(self, ops, expects, results):
        self.ops = ops
        self.expects = expects
        self.results = results
        self.slots = []
        self.first_slot = []
        for i, op in enumerate(ops):
            self.first_slot.append(len(self.slots))
            self.slots.extend((i, kind) for kind in op.uop_kinds)
        self.ptr = 0
        self.live_of = {}
        self.stores = [u for u in self.stores if u.retire is None]

    def done(self):
        return (self.ptr >= len(self.slots) and not self.rob and self.wp is None
                and self.order is None)

    @property
    def oldest_seq(self):
        return self.rob[0].seq if self.rob else self.next_seq

    # DECISIONS OF ONE CYCLE
    def decide(self, c, obs, drive):
        rng = self.rng
        knobs = self.knobs
        self.now = c
        self.hold_now = obs.lq_hold
        self._allocation_stall(c, obs)

        if self.order is not None and self.order_due is None:
            self.order_due = c + rng.randint(*knobs.order_flush_delay)

        # Retire candidates
        retiring = []
        limit = rng.randint(1, knobs.retire_width) if rng.random() < knobs.retire_rate else 0
        order_seq = self.order.seq if self.order is not None else None
        head = None
        # A completion is written into the ROB in its cycle and retired from the next
        for uop in self.rob:
            if (len(retiring) >= limit or uop.cmpl is None or uop.cmpl >= c or uop.cause is not None
                    or uop.wrong):
                head = uop
                break
            if order_seq is not None and uop.seq >= order_seq:
                head = uop
                break
            if self.retire_barrier is not None and uop.seq >= self.retire_barrier:
                head = uop
                break
            retiring.append(uop)

        # Flush: the oldest of the reasons that are due
        candidates = []
        if (head is not None and head.cmpl is not None and head.cmpl < c and head.cause is not None
                and not head.wrong and (order_seq is None or head.seq < order_seq)):
            candidates.append((head.seq, "exception", head))
        if self.order is not None and c >= self.order_due:
            candidates.append((self.order.seq, "order", self.order))
        if self.wp is not None and c >= self.wp.deadline:
            start = self.wp.start_seq if self.wp.start_seq is not None else self.next_seq
            candidates.append((start, "wrong path", None))
        if knobs.flush_rate and rng.random() < knobs.flush_rate:
            point = rng.randint(self.oldest_seq, self.next_seq)
            if self._flush_point_ok(point):
                candidates.append((point, "injected", None))
        if knobs.interrupt_rate and self.rob and rng.random() < knobs.interrupt_rate:
            point = self.interrupt_point()
            if point is not None:
                candidates.append((point, "interrupt", None))
        if self.flush_request is not None:
            candidates.append((*self.flush_request, None))
            self.flush_request = None
        flush = min(candidates, key=lambda item: item[0]) if candidates else None
        if flush is not None:
            retiring = [u for u in retiring if u.seq < flush[0]]

        # Allocation group, dropped by the block when it meets a flush
        group = []
        if flush is None or rng.random() < knobs.alloc_in_flush_rate:
            group = self._build_group(c, obs, flush is not None)

        # Issue
        picks = self._pick_issue(c, obs, flush[0] if flush else None)

        self.plan = (retiring, flush, group, picks)
        self._drive(drive, retiring, flush, group, picks)

    def _allocation_stall(self, c, obs):
        # Both counts at zero while the LQ has unused entries can only be training
        if obs.lq_free == 0 and obs.sq_free == 0 and self.lq_live < self.cfg.lq_entries:
            self.stall_run += 1
            self.counters.alloc_stall_cycles += 1
            self.counters.longest_alloc_stall = max(self.counters.longest_alloc_stall, self.stall_run)
            if self.stall_run > TRAINING_STALL:
                self.sb.fail(c, f"both free counts read zero for {self.stall_run} cycles in a row with "
                                f"{self.lq_live} of {self.cfg.lq_entries} LQ entries in use")
        else:
            self.stall_run = 0

    def _flush_point_ok(self, point):
        for uop in self.rob:
            if uop.kind in DATA_KINDS and uop.partner is None and point > uop.seq:
                return False
            if uop.kind == STD and uop.partner.seq < point <= uop.seq:
                return False
            # From the cycle after its announcement an AMO or SC must retire
            if uop.performed is not None and point <= uop.seq:
                return False
        return True

    def interrupt_point(self):
        """Where an interrupt taken now flushes from: the ROB head, or the micro-op after an AMO or
        SC that has announced its write, which must retire first."""
        head = self.rob[0]
        if head.wrong:
            return None
        point = head.seq
        if head.performed is not None:
            if head.partner is None:
                return None
            point = head.partner.seq + 1
        return point if self._flush_point_ok(point) else None

    def _next_slot(self, offset):
        """The micro-op `offset` places after the allocation pointer, or None."""
        if self.wp is not None:
            if self.wp.closed:
                return None
            k = self.wp.ptr + offset
            if k >= len(self.wp.slots):
                return None
            index, kind = self.wp.slots[k]
            return (True, index, kind)
        k = self.ptr + offset
        if k >= len(self.slots):
            return None
        index, kind = self.slots[k]
        return (False, index, kind)

    def _build_group(self, c, obs, flushing):
        knobs = self.knobs
        rng = self.rng
        if rng.random() >= knobs.alloc_rate:
            return []
        if (self.wp is None and not flushing and knobs.wrong_path_rate and self.make_wrong_path
                and self.ptr < len(self.slots) and self.slots[self.ptr][1] != STD
                and rng.random() < knobs.wrong_path_rate):
            index = self.slots[self.ptr][0]
            ops, expects = self.make_wrong_path(index)
            self.wp = WrongPath(ops, expects, c + rng.randint(*knobs.wrong_path_resolve), index)
            self.counters.wrong_paths += 1
        width = rng.randint(1, knobs.alloc_width)
        lq_budget = obs.lq_free
        sq_budget = obs.sq_free
        seq = self.next_seq
        oldest = self.oldest_seq
        group = []
        split = None
        while True:
            if len(group) >= width and group[-1][2] in DATA_KINDS and split is None:
                split = self._split_store()
            if len(group) >= width and (group[-1][2] not in DATA_KINDS or split or len(group) >= 4):
                break
            slot = self._next_slot(len(group))
            if slot is None:
                break
            wrong, index, kind = slot
            if kind == LOAD:
                if lq_budget == 0:
                    break
            elif kind in SQ_KINDS:
                if sq_budget == 0:
                    break
            gap = 0 if kind == STD else rng.randint(*knobs.rob_gap)
            if seq + gap - oldest >= knobs.rob_window:
                break
            if kind == LOAD:
                lq_budget -= 1
            elif kind in SQ_KINDS:
                sq_budget -= 1
            group.append((wrong, index, kind, seq + gap))
            seq += gap + 1
        # The interface lets a store's STD start the next group. Without a
        # split the store waits for the next group whole.
        if group and group[-1][2] in DATA_KINDS and not split:
            group.pop()
        return group

    def _split_store(self):
        rate = self.knobs.store_split_rate
        if rate <= 0.0 or rate >= 1.0:
            return rate >= 1.0
        return self.rng.random() < rate

    def _eligible(self, uop, c):
        if c < uop.ready_at:
            return False
        op = uop.op
        dep = op.dep if uop.kind != STD else op.data_dep
        if dep is None or uop.wrong:
            return True
        producer = self.live_of.get(dep)
        if producer is None:
            return True
        return producer.avail is not None and c >= producer.avail

    def _pick_issue(self, c, obs, flush_seq):
        rng = self.rng
        knobs = self.knobs
        loads, stas, stds = [], [], []
        for uop in self.waiting:
            if not self._eligible(uop, c):
                continue
            if flush_seq is not None and uop.seq >= flush_seq and rng.random() >= knobs.issue_in_flush_rate:
                continue
            if uop.kind == LOAD:
                if self.load_barrier is not None and uop.seq >= self.load_barrier:
                    continue
                if (obs.lq_hold >> uop.lq) & 1:
                    uop.held += 1
                    self.counters.held_load_cycles += 1
                else:
                    loads.append(uop)
            elif uop.kind in ADDRESS_KINDS:
                stas.append(uop)
            else:
                stds.append(uop)

        def choose(pool, oldest_first_rate=knobs.oldest_first_rate):
            if not pool or rng.random() >= knobs.issue_rate:
                return None
            if rng.random() < oldest_first_rate:
                pick = min(pool, key=lambda u: u.seq)
            else:
                pick = rng.choice(pool)
            pool.remove(pick)
            return pick

        load_oldest_first = knobs.oldest_first_rate if knobs.load_oldest_first_rate is None \
            else knobs.load_oldest_first_rate
        load_picks = []
        for pipe in range(self.cfg.load_pipes):
            load_picks.append(choose(loads, load_oldest_first) if obs.ld_ready[pipe] else None)
        sta = choose(stas) if obs.sta_ready else None
        std = choose(stds) if obs.std_ready else None
        return load_picks, sta, std

    def _drive(self, drive, retiring, flush, group, picks):
        for lane, uop in enumerate(retiring):
            drive.retire_valid[lane] = 1
            drive.retire_kind[lane] = uop.kind
            drive.retire_rob[lane] = uop.rob
        if flush is not None:
            for uop in self.rob:
                if uop.performed is not None and uop.seq >= flush[0]:
                    self.sb.fail(self.now, f"the core stub flushes from seq {flush[0]} ({flush[1]}), which removes "
                                           f"{uop} announced at cycle {uop.performed}")
            drive.flush_valid = 1
            drive.flush_rob = flush[0] % self.cfg.rob_ids
        if self.rob:
            drive.head_valid = 1
            drive.head_rob = self.rob[0].rob
            if self.rob[0].head is None:
                self.rob[0].head = self.now
        for lane, (wrong, index, kind, seq) in enumerate(group):
            source = self.wp.ops if wrong else self.ops
            drive.alloc_valid[lane] = 1
            drive.alloc_kind[lane] = kind
            drive.alloc_rob[lane] = seq % self.cfg.rob_ids
            drive.alloc_pc[lane] = source[index].pc
        load_picks, sta, std = picks
        for pipe, uop in enumerate(load_picks):
            if uop is None:
                continue
            op = uop.op
            drive.ld_valid[pipe] = 1
            drive.ld_lq_idx[pipe] = uop.lq
            drive.ld_rob[pipe] = uop.rob
            drive.ld_base[pipe] = op.base
            drive.ld_imm[pipe] = op.imm & 0xFFF
            drive.ld_size[pipe] = op.size
            drive.ld_ext[pipe] = op.ext
            drive.ld_dest[pipe] = uop.dest
        if sta is not None:
            op = sta.op
            drive.sta_valid = 1
            drive.sta_sq_idx = sta.sq
            drive.sta_rob = sta.rob
            drive.sta_base = op.base
            drive.sta_imm = op.imm & 0xFFF
            drive.sta_size = op.size
            drive.sta_amo_func = op.func if sta.kind == AMO else 0
            drive.sta_dest = sta.dest if sta.kind in RESULT_KINDS else 0
        if std is not None:
            drive.std_valid = 1
            drive.std_sq_idx = std.sq
            drive.std_rob = std.rob
            if std.partner.kind == STA:
                drive.std_data = std.expect.data & MASK64
            else:
                drive.std_data = std.op.data & MASK64

    # BOOKKEEPING AT THE END OF THE CYCLE
    def commit(self, c, post):
        retiring, flush, group, picks = self.plan
        self.plan = None
        sb = self.sb
        sb.perform(c, post, self, flush)

        for uop in retiring:
            self._retire(c, uop)

        load_picks, sta, std = picks
        for pipe, uop in enumerate(load_picks):
            if uop is not None:
                self._issue(c, uop, pipe, flush)
        for uop in (sta, std):
            if uop is not None:
                self._issue(c, uop, None, flush)

        if flush is None:
            self._allocate(c, group, post)
        elif group:
            self.counters.allocs_dropped += 1

        if flush is not None:
            self._flush(c, *flush)
        sb.end_cycle(c, self, flush is not None)

    def _retire(self, c, uop):
        self.rob.popleft()
        del self.by_rob[uop.rob]
        uop.retire = c
        self.last_progress = c
        result = self.results[uop.index]
        if uop.kind == LOAD:
            self.sb.retiring_load(c, uop)
            self.counters.replays += max(0, len(uop.wakeups) - 1)
            self.lq_live -= 1
            del self.by_dest[uop.dest]
            self.free_dests.append(uop.dest)
            self.counters.loads_retired += 1
            self._record(result, uop)
            result.retire = c
            if self.live_of.get(uop.index) is uop:
                del self.live_of[uop.index]
        elif uop.kind == STA:
            self._record(result, uop)
            result.retire = c
        elif uop.kind == STD:
            self.sq_live -= 1
            result.std_issue = uop.issue
            result.std_complete = uop.cmpl
            result.std_retire = c
            if uop.partner.kind == STA:
                self.counters.stores_committed += 1
        else:
            if uop.kind in (LR, FENCE):
                self.sq_live -= 1
            if uop.kind in RESULT_KINDS:
                del self.by_dest[uop.dest]
                self.free_dests.append(uop.dest)
            self._record(result, uop)
            result.performed = uop.performed
            result.retire = c

    def _record(self, result, uop):
        result.alloc = uop.alloc
        result.issue = uop.issue
        result.wakeups = list(uop.wakeups)
        result.cancels = list(uop.cancels)
        result.data = uop.data
        result.complete = uop.cmpl
        result.value = uop.value
        result.pipe = uop.pipe
        result.held = uop.held

    def _issue(self, c, uop, pipe, flush):
        if flush is not None and uop.seq >= flush[0]:
            self.counters.issued_in_flush += 1
        if uop.kind == LOAD and (self.hold_now >> uop.lq) & 1:
            self.sb.fail(c, f"{uop} issued while its hold bit is set")
        self.waiting.remove(uop)
        uop.issue = c
        uop.pipe = pipe
        self.sb.issued(c, uop)

    def _allocate(self, c, group, post):
        knobs = self.knobs
        rng = self.rng
        sta_of_lane = None
        for lane, (wrong, index, kind, seq) in enumerate(group):
            if wrong:
                op = self.wp.ops[index]
                expect = self.wp.expects[index]
            else:
                op = self.ops[index]
                expect = self.expects[index]
            uop = Uop(index, op, expect, kind, seq, self.cfg.rob_ids, wrong)
            uop.alloc = c
            if kind == LOAD:
                uop.lq = post.alloc_lq_idx[lane]
                uop.dest = self.free_dests.popleft()
                self.by_dest[uop.dest] = uop
                self.lq_live += 1
                delay = knobs.issue_delay
            elif kind == STD:
                uop.sq = post.alloc_sq_idx[lane]
                uop.partner = sta_of_lane if sta_of_lane is not None else self.rob[-1]
                uop.partner.partner = uop
                delay = knobs.std_delay
            else:
                uop.sq = post.alloc_sq_idx[lane]
                self.sq_live += 1
                if kind == STA:
                    self.stores.append(uop)
                if kind in DATA_KINDS:
                    sta_of_lane = uop
                if kind in RESULT_KINDS:
                    uop.dest = self.free_dests.popleft()
                    self.by_dest[uop.dest] = uop
                delay = knobs.sta_delay if kind == STA and knobs.sta_delay is not None else knobs.issue_delay
            uop.ready_at = c + max(1, rng.randint(*delay))
            self.sb.allocated(c, uop, self)
            self.rob.append(uop)
            self.by_rob[uop.rob] = uop
            if kind != FENCE:
                self.waiting.append(uop)
            if wrong:
                if self.wp.start_seq is None:
                    self.wp.start_seq = seq
                self.wp.ptr += 1
            else:
                self.ptr += 1
                if kind == LOAD:
                    self.live_of[index] = uop
                result = self.results[index]
                if kind != STD:
                    result.attempts += 1
            self.next_seq = seq + 1
        if group:
            self.last_progress = c

    def _flush(self, c, seq, reason, subject):
        counters = self.counters
        if reason == "order":
            counters.order_flushes += 1
        elif reason == "exception":
            counters.exceptions += 1
        elif reason == "injected":
            counters.flushes_injected += 1
        elif reason == "interrupt":
            counters.interrupts += 1
        self.last_progress = c

        first_slot = None
        while self.rob and self.rob[-1].seq >= seq:
            uop = self.rob.pop()
            self._remove(c, uop)
            if not uop.wrong:
                slot = self.first_slot[uop.index] + (1 if uop.kind == STD else 0)
                first_slot = slot if first_slot is None else min(first_slot, slot)
        self.stores = [u for u in self.stores if u.removed is None]
        self.next_seq = seq

        if reason == "exception":
            uop = subject
            result = self.results[uop.index]
            self._record(result, uop)
            result.cause = uop.cause
            first_slot = self.first_slot[uop.index] + len(uop.op.uop_kinds)
        if first_slot is not None:
            self.ptr = first_slot
        if self.order is not None and seq <= self.order.seq:
            self.order = None
            self.order_due = None
        # A flush inside the mispredicted path ends its allocation, and one at
        # or before its start ends it. An episode with nothing allocated yet
        # ends too, because its values were computed for the old branch point.
        if self.wp is not None:
            if self.wp.start_seq is None or seq <= self.wp.start_seq:
                self.wp = None
            else:
                self.wp.closed = True

    def _remove(self, c, uop):
        uop.removed = c
        del self.by_rob[uop.rob]
        if uop.issue is None and uop.kind != FENCE:
            self.waiting.remove(uop)
        if uop.kind == LOAD:
            self.lq_live -= 1
            del self.by_dest[uop.dest]
            self.free_dests.append(uop.dest)
            if len(uop.wakeups) > 1:
                self.counters.replays += len(uop.wakeups) - 1
        elif uop.kind in SQ_KINDS:
            self.sq_live -= 1
            if uop.kind in RESULT_KINDS:
                del self.by_dest[uop.dest]
                self.free_dests.append(uop.dest)
            self.sb.removed(c, uop)
        if uop.kind == LOAD and not uop.wrong and self.live_of.get(uop.index) is uop:
            del self.live_of[uop.index]
