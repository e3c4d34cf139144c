"""Cycle model of the load queue, written from the unit contract."""

from collections import Counter
from dataclasses import dataclass, field

# Encodings of mfl_pkg
UOP_LOAD, UOP_STA, UOP_STD, UOP_LR, UOP_SC, UOP_AMO, UOP_FENCE = range(7)
LD_DONE, LD_FAULT, LD_SLEEP, LD_REPLAY = range(4)
(WAIT_NONE, WAIT_STD, WAIT_SQ_DRAIN, WAIT_TLB, WAIT_MISS, WAIT_MSHR,
 WAIT_MSHR_ANY, WAIT_BARRIER) = range(8)
MISS_PRESENT, MISS_MSHR, MISS_FULL = range(3)

ALLOC_LANES = 4
RETIRE_LANES = 4
VA_W = 64
PPN_W = 44
L1D_SETS = 64


class ModelError(AssertionError):
    """The stimulus broke a rule of the interface."""


def clog2(value):
    return (value - 1).bit_length()


@dataclass(frozen=True)
class Config:
    pipes: int
    lq: int
    sq: int
    mshrs: int
    rob_w: int = 9
    preg_w: int = 8

    @property
    def lq_idx_w(self):
        return clog2(self.lq)

    @property
    def sq_idx_w(self):
        return clog2(self.sq)

    @property
    def mshr_idx_w(self):
        return clog2(self.mshrs)


CONFIGS = {
    "large": Config(pipes=2, lq=64, sq=48, mshrs=16),
    "small": Config(pipes=1, lq=16, sq=12, mshrs=4),
}


def older(a, b, idx_w):
    """Queue pointer a is older than b: {wrap, index} rule of the conventions."""
    wrap_a, idx_a = a >> idx_w, a & ((1 << idx_w) - 1)
    wrap_b, idx_b = b >> idx_w, b & ((1 << idx_w) - 1)
    return idx_a < idx_b if wrap_a == wrap_b else idx_a > idx_b


def before_snapshot(entry, snapshot, idx_w):
    """SQ entry pointer allocated before a load's SQ snapshot. An entry a whole
    lap behind has the snapshot's index and the other wrap (SQ full)."""
    wrap_e, idx_e = entry >> idx_w, entry & ((1 << idx_w) - 1)
    wrap_s, idx_s = snapshot >> idx_w, snapshot & ((1 << idx_w) - 1)
    return idx_e < idx_s if wrap_e == wrap_s else idx_e >= idx_s


def same_or_younger(rob, flush, rob_w):
    """ROB id rule of the conventions for a flush."""
    idx_w = rob_w - 1
    wrap_r, idx_r = rob >> idx_w, rob & ((1 << idx_w) - 1)
    wrap_f, idx_f = flush >> idx_w, flush & ((1 << idx_w) - 1)
    return idx_r >= idx_f if wrap_r == wrap_f else idx_r < idx_f


def byte_mask(offset, size):
    return ((1, 3, 0xF, 0xFF)[size] << offset) & 0xFF


def ssit_index(pc):
    """Store-set table index of a PC, as ssit_index in mfl_pkg."""
    return ((pc >> 1) ^ (pc >> 11)) & 0x3FF


@dataclass
class Entry:
    rob: int
    kind: int
    ptr: int
    sq_ptr: int
    state: str = "unissued"
    executed: bool = False
    updated: bool = False
    va: int = 0
    size: int = 0
    ext: int = 0
    dest: int = 0
    translated: int = 0
    ppn: int = 0
    mask: int = 0
    fwd_valid: int = 0
    fwd_sq_ptr: int = 0
    wait: int = WAIT_NONE
    wait_sq_ptr: int = 0
    mshr: int = 0
    ssit: int = 0
    pending: bool = False
    predicted: bool = False
    early_sent: bool = False  # the oldest load has asked for its line before its own miss
    store_ptr: int = 0
    mark: bool = False

    @property
    def dword(self):
        return (self.ppn << 9) | ((self.va >> 3) & 0x1FF)

    @property
    def line(self):
        return (self.ppn << 6) | ((self.va >> 6) & 0x3F)


@dataclass
class Update:
    idx: int
    outcome: int
    wait: int = WAIT_NONE
    wait_sq_ptr: int = 0
    va: int = 0
    size: int = 3
    ext: int = 0
    dest: int = 0
    translated: int = 1
    ppn: int = 0
    mask: int = 0xFF
    fwd_valid: int = 0
    fwd_sq_ptr: int = 0


@dataclass
class Search:
    dword: int
    mask: int
    sq_ptr: int
    lq_ptr: int
    rob: int
    ssit: int = 0


@dataclass
class Prediction:
    lq_ptr: int
    store_valid: int = 0
    sq_ptr: int = 0


@dataclass
class Inputs:
    """Everything the queue samples in one cycle."""
    cfg: Config
    rst_n: int = 1
    alloc_valid: list = field(default_factory=lambda: [0] * ALLOC_LANES)
    alloc_ptr: list = field(default_factory=lambda: [0] * ALLOC_LANES)
    alloc_sq_ptr: list = field(default_factory=lambda: [0] * ALLOC_LANES)
    alloc_kind: list = field(default_factory=lambda: [UOP_STD] * ALLOC_LANES)
    alloc_rob: list = field(default_factory=lambda: [0] * ALLOC_LANES)
    alloc_pc: list = field(default_factory=lambda: [0] * ALLOC_LANES)
    alloc_hold: list = field(default_factory=lambda: [0] * ALLOC_LANES)
    preds: list = field(default_factory=lambda: [None] * ALLOC_LANES)
    sq_st_ready: int = 0
    line_event: tuple = None  # (line, invalid)
    retire_valid: list = field(default_factory=lambda: [0] * RETIRE_LANES)
    retire_kind: list = field(default_factory=lambda: [UOP_STD] * RETIRE_LANES)
    retire_rob: list = field(default_factory=lambda: [0] * RETIRE_LANES)
    flush_valid: int = 0
    flush_rob: int = 0
    rd_idx: list = None
    issue_valid: list = None
    issue_idx: list = None
    updates: list = None
    search: Search = None
    left: tuple = None  # (dword, mask, sq_ptr, ssit) of a store leaving the SQ
    sq_data_valid: int = 0
    sq_head_ptr: int = 0
    tlb_refill: int = 0
    mshr_busy: int = 0
    miss_req_ready: int = 0
    miss_resp: tuple = None  # (idx, status, mshr)
    sq_barrier_valid: int = 0
    sq_barrier_ptr: int = 0
    seq_slot_req: int = 0

    def __post_init__(self):
        if self.rd_idx is None:
            self.rd_idx = [0] * self.cfg.pipes
        if self.issue_valid is None:
            self.issue_valid = [0] * self.cfg.pipes
        if self.issue_idx is None:
            self.issue_idx = [0] * self.cfg.pipes
        if self.updates is None:
            self.updates = [None] * self.cfg.pipes


class LoadQueueModel:
    def __init__(self, cfg):
        self.cfg = cfg
        self.events = Counter()
        self.reset()

    # STATE
    def reset(self):
        cfg = self.cfg
        self.entries = [None] * cfg.lq
        self.head = 0
        self.tail = 0
        self.free = cfg.lq
        self.replay = [None] * cfg.pipes
        self.grant = False
        self.miss_req = None
        self.mshr_busy_prev = 0
        self.hold = 0
        self.event_line = None
        self.checks = []
        self.matches = set()
        self.oldest = None
        self.oldest_wait = None  # (line, asleep, mshr) of the oldest load waiting for its line
        self.oldest_ask_soon = False  # that load is woken, in a pass or asking
        self.oldest_seen = None  # last cycle's oldest pointer
        self.oldest_asked = False  # the oldest load has asked with its flag
        self.oldest_now = None  # this cycle's oldest pointer, for the wake levels
        self.unasked_now = False

    @property
    def ptr_mod(self):
        return 2 * self.cfg.lq

    @property
    def occupancy(self):
        return (self.tail - self.head) % self.ptr_mod

    def age_order(self):
        """Entry indices from the oldest to the youngest."""
        return [(self.head + k) % self.cfg.lq for k in range(self.occupancy)]

    def registered(self):
        return {
            "tail": self.tail,
            "free": self.free,
            "hold": self.hold,
            "oldest": self.oldest,
            "oldest_wait": self.oldest_wait,
            "replay_valid": [int(r is not None) for r in self.replay],
            "replay_idx": list(self.replay),
            "replay_page": [None if r is None or self.entries[r] is None
                            else (self.entries[r].translated, self.entries[r].ppn)
                            for r in self.replay],
            "issue_ready": [int(r is None and not (pipe == 0 and self.grant))
                            for pipe, r in enumerate(self.replay)],
            "grant": int(self.grant),
            "miss": self.miss_req,
        }

    def _killed(self, inp, rob):
        return bool(inp.flush_valid) and same_or_younger(rob, inp.flush_rob, self.cfg.rob_w)

    def _store_left(self, wait_ptr, head_ptr):
        # The store has left when it is no longer at or after the head. When
        # the head is exactly one SQ size past it, index and wrap alone would
        # read as the same slot, and only this reading lets the load wake.
        idx_w = self.cfg.sq_idx_w
        at_or_after = wait_ptr == head_ptr or older(head_ptr, wait_ptr, idx_w)
        return not at_or_after

    def _sq_data_valid(self, inp, ptr):
        idx = ptr & ((1 << self.cfg.sq_idx_w) - 1)
        return idx < self.cfg.sq and (inp.sq_data_valid >> idx) & 1

    def behind_barrier(self, inp, entry):
        """An older FENCE, AMO, LR or SC is pending: the barrier pointer is
        older than the load's SQ snapshot."""
        return bool(inp.sq_barrier_valid) and before_snapshot(inp.sq_barrier_ptr, entry.sq_ptr,
                                                              self.cfg.sq_idx_w)

    # SQ SLOTS
    def _sq_idx(self, ptr):
        return ptr & ((1 << self.cfg.sq_idx_w) - 1)

    def _sq_pos(self, ptr):
        """Position of a pointer on the doubled SQ ring, 0 .. 2 * SQ - 1."""
        return (ptr >> self.cfg.sq_idx_w) * self.cfg.sq + self._sq_idx(ptr)

    def _sq_span(self, first, last):
        return (self._sq_pos(last) - self._sq_pos(first)) % (2 * self.cfg.sq)

    def _search_older(self, search, entry):
        """The resolving store is older than the load."""
        return entry.ptr == search.lq_ptr or older(search.lq_ptr, entry.ptr, self.cfg.lq_idx_w)

    # COMBINATIONAL OUTPUTS
    def read_port(self, inp, idx):
        entry = self.entries[idx]
        if entry is None:
            return {}
        out = {"rob_id": entry.rob, "ptr": entry.ptr, "snapshot": entry.sq_ptr}
        if entry.updated:
            out.update(va=entry.va, size=entry.size, ext=entry.ext, dest=entry.dest,
                       translated=entry.translated, ppn=entry.ppn)
        return out

    def store_violation(self, inp):
        """Oldest executed younger load that the resolving store overlaps."""
        search = inp.search
        if search is None:
            return None
        cfg = self.cfg
        span = (search.lq_ptr - self.head) % self.ptr_mod
        if span > self.occupancy:
            raise ModelError(f"search LQ pointer {search.lq_ptr:#x} outside the queue")
        younger = [(search.lq_ptr + k) % cfg.lq
                   for k in range((self.tail - search.lq_ptr) % self.ptr_mod)]
        found = None
        for idx in younger:
            entry = self.entries[idx]
            if not entry.executed:
                continue
            if entry.dword != search.dword or not entry.mask & search.mask:
                continue
            if entry.fwd_valid and older(search.sq_ptr, entry.fwd_sq_ptr, cfg.sq_idx_w):
                self.events["fwd_excluded"] += 1
                continue
            found = entry
            break
        if found is None:
            return None
        if self._killed(inp, search.rob) or self._killed(inp, found.rob):
            self.events["violation_dropped"] += 1
            return None
        self.events["violation"] += 1
        if found is not self.entries[younger[0]]:
            self.events["violation_not_first"] += 1
        return found

    def load_load_violation(self, inp):
        """Oldest marked load found by last cycle's compare, if still in the queue."""
        for idx in self.age_order():
            if idx in self.matches:
                entry = self.entries[idx]
                if self._killed(inp, entry.rob):
                    self.events["load_load_dropped"] += 1
                    return None
                self.events["load_load"] += 1
                return entry
        return None

    def violation(self, inp):
        """The request of this cycle: the older of the two checks' loads."""
        store = self.store_violation(inp)
        load = self.load_load_violation(inp)
        if store is not None and load is not None:
            self.events["both_checks"] += 1
            if older(load.rob, store.rob, self.cfg.rob_w - 1):
                self.events["load_load_wins"] += 1
                store = None
        if store is not None:
            return {"valid": 1, "rob": store.rob, "train": 1, "load_ssit": store.ssit,
                    "store_ssit": inp.search.ssit}
        if load is not None:
            return {"valid": 1, "rob": load.rob, "train": 0}
        return {"valid": 0, "train": 0}

    def next_miss_request(self, inp):
        """The request registered for the next cycle, from this cycle's entries.

        The entry accepted in this cycle is skipped, a killed pick leaves the
        register empty, and the oldest flag compares with this cycle's oldest
        unfinished load.
        """
        accepted = self.miss_req["idx"] if self.miss_req and inp.miss_req_ready else None
        order = self.age_order()
        open_entries = [idx for idx in order if self.entries[idx].state != "completed"]
        waiting = [idx for idx in order
                   if self.entries[idx].state == "needs_request" or self._early_candidate(idx)]
        # While the oldest load with a known line is woken, in a pass or
        # asking, younger candidates of its set are not sent.
        if self.oldest_ask_soon:
            kept_set = self.oldest_wait[0] % L1D_SETS
            kept = [idx for idx in waiting if idx != self.oldest % self.cfg.lq
                    and self.entries[idx].line % L1D_SETS == kept_set]
            if kept:
                self.events["miss_kept_for_oldest_set"] += 1
            waiting = [idx for idx in waiting if idx not in kept]
        if waiting and waiting[0] == accepted:
            waiting = waiting[1:]
            if waiting:
                self.events["miss_second_pick"] += 1
        if not waiting:
            return None
        idx = waiting[0]
        entry = self.entries[idx]
        if self._killed(inp, entry.rob):
            self.events["miss_pick_killed"] += 1
            return None
        return {"idx": idx, "line": entry.line, "oldest": int(idx == open_entries[0])}

    def _early_candidate(self, idx):
        """The previous cycle's oldest unfinished load asks for its line once
        per pass while it sleeps on a store's drain, and, unless it is held,
        from a page replay or a wake from that sleep until the replay's update."""
        entry = self.entries[idx]
        if self.oldest is None or idx != self.oldest % self.cfg.lq or entry.early_sent:
            return False
        if entry.wait != WAIT_SQ_DRAIN:
            return False
        if entry.state == "sleeping":
            return True
        return (entry.state in ("eligible", "in_pipe") and bool(entry.translated)
                and not (self.hold >> idx) & 1)

    def replay_pick(self, inp):
        picks = []
        for idx in self.age_order():
            entry = self.entries[idx]
            if entry.state != "eligible":
                continue
            if (self.hold >> idx) & 1:
                self.events["pick_skips_held"] += 1
                continue
            if self._killed(inp, entry.rob):
                self.events["pick_skips_killed"] += 1
                continue
            picks.append(idx)
            if len(picks) == self.cfg.pipes:
                break
        return picks

    # CLOCK EDGE
    def clock(self, inp):
        if not inp.rst_n:
            self.reset()
            return
        cfg = self.cfg
        miss_next = self.next_miss_request(inp)
        # Last cycle's invalidation of the previous oldest load's line lets it ask again
        lost = None
        if self.event_line is not None and self.oldest is not None:
            lost = self.oldest % cfg.lq
            if self.entries[lost] is None or self.entries[lost].line != self.event_line:
                lost = None
        picks = self.replay_pick(inp)
        # The sequencer's slot takes pipe 0 ahead of any replay, never twice running
        grant_next = bool(inp.seq_slot_req) and not self.grant
        if grant_next:
            self.events["slot_grant"] += 1
            if len(picks) == cfg.pipes:
                self.events["replay_behind_slot"] += 1
            picks = [None] + picks[:cfg.pipes - 1]
        elif inp.seq_slot_req:
            self.events["slot_refused_after_grant"] += 1
        killed = {idx for idx in self.age_order() if self._killed(inp, self.entries[idx].rob)}
        start_state = {idx: self.entries[idx].state for idx in self.age_order()}
        order_next = self._ordering_next(inp)
        pred_hits = self._prediction_hits(inp)
        open_entries = [idx for idx in self.age_order() if self.entries[idx].state != "completed"]
        self.oldest_now, self.unasked_now = self.oldest, self._oldest_unasked()
        if self.miss_req and inp.miss_req_ready and self.miss_req["oldest"]:
            self.oldest_asked = True
        elif self._oldest_changed():
            self.oldest_asked = False
        self.oldest_seen = self.oldest
        first_early = bool(open_entries) and self._early_candidate(open_entries[0])
        # A flush that kills the oldest open entry leaves no oldest load named
        live = bool(open_entries) and open_entries[0] not in killed
        self.oldest = self.entries[open_entries[0]].ptr if live else None
        self.oldest_wait = None
        self.oldest_ask_soon = False
        if live:
            first_idx = open_entries[0]
            first = self.entries[first_idx]
            if first.state != "unissued" and first.translated \
                    and not (self.hold >> first_idx) & 1:
                answer = inp.miss_resp
                if first.state == "awaiting_answer" and answer is not None \
                        and answer[0] == first_idx and answer[1] == MISS_MSHR:
                    self.oldest_wait = (first.line, True, answer[2])
                else:
                    self.oldest_wait = (first.line,
                                        first.state == "sleeping" and first.wait == WAIT_MSHR,
                                        first.mshr)
                self.oldest_ask_soon = (first.state in ("eligible", "in_pipe", "needs_request")
                                        or first_early)

        # Retire
        rank = 0
        for lane in range(RETIRE_LANES):
            if not inp.retire_valid[lane] or inp.retire_kind[lane] != UOP_LOAD:
                if inp.retire_valid[lane] and inp.retire_kind[lane] == UOP_LR:
                    self.events["lr_retire_ignored"] += 1
                continue
            if rank >= self.occupancy:
                raise ModelError("retire of an empty queue")
            idx = (self.head + rank) % cfg.lq
            entry = self.entries[idx]
            if entry.state != "completed" or entry.rob != inp.retire_rob[lane] \
                    or entry.kind != inp.retire_kind[lane] or idx in killed:
                raise ModelError(f"retire lane {lane} does not match the head entry {idx}")
            self.entries[idx] = None
            rank += 1
            self.events["retire"] += 1
        self.head = (self.head + rank) % self.ptr_mod

        # Flush: the removed entries form the young end of the queue
        if inp.flush_valid:
            order = self.age_order()
            cut = next((k for k, idx in enumerate(order) if idx in killed), None)
            if cut is not None:
                if any(idx not in killed for idx in order[cut:]):
                    raise ModelError("flush leaves a younger entry behind")
                for idx in order[cut:]:
                    self.entries[idx] = None
                self.tail = (self.head + cut) % self.ptr_mod
                self.events["flush_removes"] += 1

        # Allocation
        allocated = set()
        rank = 0
        for lane in range(ALLOC_LANES):
            if not inp.alloc_valid[lane]:
                continue
            if inp.flush_valid:
                raise ModelError("allocation in a flush cycle")
            ptr = (self.tail + rank) % self.ptr_mod
            if inp.alloc_ptr[lane] != ptr or inp.alloc_kind[lane] != UOP_LOAD:
                raise ModelError(f"allocation lane {lane} is not the next tail entry")
            idx = ptr % cfg.lq
            if self.entries[idx] is not None:
                raise ModelError("allocation into a valid entry")
            self.entries[idx] = Entry(rob=inp.alloc_rob[lane], kind=inp.alloc_kind[lane],
                                      ptr=ptr, sq_ptr=inp.alloc_sq_ptr[lane],
                                      ssit=ssit_index(inp.alloc_pc[lane]),
                                      pending=bool(inp.alloc_hold[lane]))
            allocated.add(idx)
            rank += 1
        if rank > self.free:
            raise ModelError("allocation past the free count")
        self.tail = (self.tail + rank) % self.ptr_mod

        # E2 updates
        seen = set()
        for upd in inp.updates:
            if upd is None:
                continue
            if upd.idx in seen:
                raise ModelError("two updates to one entry")
            seen.add(upd.idx)
            if upd.idx in killed:
                self.events["update_killed"] += 1
                continue
            entry = self.entries[upd.idx]
            if entry is None or start_state.get(upd.idx) not in ("unissued", "in_pipe"):
                raise ModelError(f"update to entry {upd.idx} that is not in a pipe")
            self._apply_update(inp, entry, upd)

        # Miss answer
        if inp.miss_resp is not None:
            idx, status, mshr = inp.miss_resp
            entry = self.entries[idx]
            if entry is None or idx in killed or start_state.get(idx) != "awaiting_answer":
                self.events["answer_ignored"] += 1
                if entry is not None and idx not in killed:
                    self.events["answer_to_reused_entry"] += 1
            elif status == MISS_PRESENT:
                entry.state = "eligible"
                self.events["answer_present"] += 1
            elif status == MISS_MSHR:
                entry.state, entry.wait, entry.mshr = "sleeping", WAIT_MSHR, mshr
                self.events["answer_mshr"] += 1
            elif status == MISS_FULL:
                entry.wait = WAIT_MSHR_ANY
                entry.state = "needs_request" if self._mshr_released(inp) else "sleeping"
                self.events["answer_full"] += 1
                if entry.state == "needs_request":
                    self.events["answer_full_released"] += 1
            else:
                raise ModelError("unknown miss status")

        # Miss request handshake: a request for an entry killed in this
        # cycle still goes out, and its answer is dropped later
        if lost is not None and self.entries[lost] is not None:
            if self.entries[lost].early_sent:
                self.events["early_rearmed"] += 1
            self.entries[lost].early_sent = False
        miss = self.miss_req
        if miss is not None and inp.miss_req_ready:
            self.events["miss_accept"] += 1
            if miss["oldest"]:
                self.events["miss_accept_oldest"] += 1
            if miss["idx"] in killed:
                self.events["miss_accept_killed"] += 1
            elif start_state.get(miss["idx"]) == "needs_request":
                self.entries[miss["idx"]].state = "awaiting_answer"
            elif miss["idx"] in seen:
                # The update of a new pass clears the mark in the same cycle
                self.events["early_request_at_update"] += 1
            else:
                self.entries[miss["idx"]].early_sent = True
                self.events["early_request"] += 1
        self.miss_req = miss_next

        # Replay pick
        for idx in picks:
            if idx is not None:
                self.entries[idx].state = "in_pipe"
        self.replay = picks + [None] * (cfg.pipes - len(picks))
        self.grant = grant_next
        if len([idx for idx in picks if idx is not None]) == 2:
            self.events["two_picks"] += 1

        # Wake levels of entries that slept through this cycle
        for idx, state in start_state.items():
            entry = self.entries[idx]
            if state != "sleeping" or entry is None or entry.state != "sleeping":
                continue
            self._wake(inp, entry)

        self._apply_holds_and_marks(inp, allocated, pred_hits, order_next)
        self.mshr_busy_prev = inp.mshr_busy

        self.free = cfg.lq - self.occupancy
        if not self.free:
            self.events["full"] += 1

    def _upd_line(self, upd):
        return (upd.ppn << 6) | ((upd.va >> 6) & 0x3F)

    def _ordering_next(self, inp):
        """Marks, load-load matches and delivering loads for the next cycle,
        from this cycle's entries."""
        cfg = self.cfg
        done = {upd.idx: upd for upd in inp.updates if upd is not None and upd.outcome == LD_DONE}
        marks = set()
        matches = set()
        for idx in self.age_order():
            entry = self.entries[idx]
            marked = entry.mark
            if self.event_line is not None:
                if entry.executed and entry.line == self.event_line:
                    marked = True
                    self.events["mark_executed"] += 1
                if idx in done and self._upd_line(done[idx]) == self.event_line:
                    marked = True
                    self.events["mark_in_e2"] += 1
            if marked:
                marks.add(idx)
            if entry.executed and entry.mark and any(
                    line == entry.line and older(ptr, entry.ptr, cfg.lq_idx_w)
                    for line, ptr in self.checks):
                matches.add(idx)
        checks = [(self._upd_line(upd), self.entries[idx].ptr) for idx, upd in done.items()]
        event = None
        if inp.line_event is not None and inp.line_event[1]:
            event = inp.line_event[0]
        return marks, matches, checks, event

    def _prediction_hits(self, inp):
        """Predictions that name an allocated entry by its pointer."""
        hits = {}
        for pred in inp.preds:
            if pred is None:
                continue
            idx = pred.lq_ptr % self.cfg.lq
            entry = self.entries[idx]
            if entry is not None and entry.ptr == pred.lq_ptr:
                hits[idx] = pred
            else:
                self.events["prediction_ignored"] += 1
        return hits

    def _apply_holds_and_marks(self, inp, allocated, pred_hits, order_next):
        marks, self.matches, self.checks, self.event_line = order_next
        cfg = self.cfg
        hold = 0
        for idx in self.age_order():
            entry = self.entries[idx]
            if idx not in allocated:
                entry.mark = idx in marks
                if idx in pred_hits:
                    pred = pred_hits[idx]
                    entry.pending = False
                    entry.predicted = bool(pred.store_valid)
                    entry.store_ptr = pred.sq_ptr
                    self.events["prediction"] += 1
                if inp.flush_valid and entry.pending:
                    entry.pending = False
                    self.events["pending_flushed"] += 1
            store_waits = False
            if entry.predicted:
                # At or after the head and before the load's own position
                head = inp.sq_head_ptr
                in_sq = self._sq_span(head, entry.store_ptr) < self._sq_span(head, entry.sq_ptr)
                ready = (inp.sq_st_ready >> self._sq_idx(entry.store_ptr)) & 1
                store_waits = in_sq and not ready
                if in_sq and not ready:
                    self.events["hold_on_store"] += 1
            behind = self.behind_barrier(inp, entry)
            if behind:
                self.events["hold_on_barrier"] += 1
            if entry.pending or store_waits or behind:
                hold |= 1 << idx
        self.hold = hold

    def _apply_update(self, inp, entry, upd):
        # The pipe checks the barrier after a fault and before every other outcome
        behind = self.behind_barrier(inp, entry)
        barrier_sleep = upd.outcome == LD_SLEEP and upd.wait == WAIT_BARRIER
        if barrier_sleep != (behind and upd.outcome != LD_FAULT):
            raise ModelError(f"update of entry {entry.ptr:#x} ignores the barrier rule")
        if barrier_sleep:
            self.events["barrier_sleep"] += 1
        entry.updated = True
        entry.va, entry.size, entry.ext = upd.va, upd.size, upd.ext
        entry.dest, entry.translated, entry.ppn = upd.dest, upd.translated, upd.ppn
        entry.mask, entry.fwd_valid, entry.fwd_sq_ptr = upd.mask, upd.fwd_valid, upd.fwd_sq_ptr
        entry.executed = upd.outcome == LD_DONE
        entry.early_sent = False
        if upd.outcome in (LD_DONE, LD_FAULT):
            entry.state = "completed"
        elif upd.outcome == LD_REPLAY:
            # A lost read grant, or a selected store on another page, which the
            # next pass leaves out by its page number
            entry.state = "eligible"
            entry.wait = upd.wait
            if upd.wait == WAIT_SQ_DRAIN:
                self.events["page_replay"] += 1
        else:
            entry.wait, entry.wait_sq_ptr = upd.wait, upd.wait_sq_ptr
            if upd.wait == WAIT_TLB and inp.tlb_refill:
                entry.state = "eligible"
                self.events["tlb_refill_in_update_cycle"] += 1
            elif upd.wait in (WAIT_MISS, WAIT_MSHR):
                # An update names no MSHR, so a WAIT_MSHR load asks again.
                entry.state = "needs_request"
            elif upd.wait == WAIT_MSHR_ANY and self._mshr_released(inp):
                entry.state = "needs_request"
                self.events["mshr_release_in_update_cycle"] += 1
            elif upd.wait in (WAIT_STD, WAIT_SQ_DRAIN, WAIT_TLB, WAIT_MSHR_ANY, WAIT_BARRIER):
                entry.state = "sleeping"
                if self._level(inp, entry):
                    self.events["level_true_at_sleep"] += 1
            else:
                raise ModelError("sleep without a reason")

    def _level(self, inp, entry):
        gone = self._store_left(entry.wait_sq_ptr, inp.sq_head_ptr)
        if entry.wait == WAIT_STD:
            return gone or self._sq_data_valid(inp, entry.wait_sq_ptr)
        if entry.wait == WAIT_SQ_DRAIN:
            return gone
        if entry.wait == WAIT_TLB:
            return bool(inp.tlb_refill)
        if entry.wait == WAIT_MSHR:
            return not (inp.mshr_busy >> entry.mshr) & 1
        if entry.wait == WAIT_MSHR_ANY:
            # A load refused while younger asks again once as the oldest
            oldest = self.oldest_now
            oldest_entry = None if oldest is None else self.entries[oldest % self.cfg.lq]
            return self._mshr_released(inp) or (self.unasked_now and oldest_entry is entry)
        if entry.wait == WAIT_BARRIER:
            return not self.behind_barrier(inp, entry)
        raise ModelError("sleeping entry without a reason")

    def _oldest_changed(self):
        return self.oldest_seen is None or self.oldest_seen != self.oldest

    def _oldest_unasked(self):
        return self.oldest is not None and (self._oldest_changed() or not self.oldest_asked)

    def _mshr_released(self, inp):
        """Some MSHR's busy bit falls in this cycle, or no MSHR is busy."""
        return bool(self.mshr_busy_prev & ~inp.mshr_busy) or inp.mshr_busy == 0

    def _wake(self, inp, entry):
        if not self._level(inp, entry):
            return
        self.events[f"wake_{entry.wait}"] += 1
        if entry.wait == WAIT_MSHR_ANY:
            entry.state = "needs_request"
        else:
            entry.state = "eligible"
