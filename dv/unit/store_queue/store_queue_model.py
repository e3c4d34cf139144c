"""Cycle model of the store queue at its ports."""

from dataclasses import dataclass

LOAD, STA, STD, LR, SC, AMO, FENCE = range(7)
STA_OK, STA_FAULT, STA_TLB_MISS = range(3)
ALLOC_LANES = 4
RETIRE_LANES = 4
MASK64 = (1 << 64) - 1
PAGE_DWORD_BITS = 9
PAGE_OFFSET_BITS = 12
PAGE_HINT_MASK = 0xFF  # low VPN bits the SQ keeps with an address
SSIT_ENTRIES = 1024
ENTRY_KINDS = (STA, AMO, SC, LR, FENCE)  # kinds that take an SQ entry
SEQ_KINDS = (LR, SC, AMO, FENCE)  # run by the sequencer at the ROB head
NO_STD_KINDS = (LR, FENCE)


def ssit_index(pc):
    """PC[10:1] xor PC[20:11], the store-set hash of the package."""
    return ((pc >> 1) ^ (pc >> 11)) & (SSIT_ENTRIES - 1)


class ModelError(AssertionError):
    """The stimulus broke a rule of the port contract."""


def idle_inputs(pipes):
    """Inputs of a cycle in which nothing happens."""
    return {
        "alloc_valid": [0] * ALLOC_LANES,
        "alloc_ptr": [0] * ALLOC_LANES,
        "alloc_lq_ptr": [0] * ALLOC_LANES,
        "alloc_kind": [LOAD] * ALLOC_LANES,
        "alloc_rob_id": [0] * ALLOC_LANES,
        "alloc_pc": [0] * ALLOC_LANES,
        "std_alloc_valid": [0] * ALLOC_LANES,
        "std_alloc_ptr": [0] * ALLOC_LANES,
        "link_valid": [0] * ALLOC_LANES,
        "link_sq_ptr": [0] * ALLOC_LANES,
        "link_prev_valid": [0] * ALLOC_LANES,
        "link_prev_sq_ptr": [0] * ALLOC_LANES,
        "retire_valid": [0] * RETIRE_LANES,
        "retire_kind": [LOAD] * RETIRE_LANES,
        "retire_rob_id": [0] * RETIRE_LANES,
        "flush_valid": 0,
        "flush_rob_id": 0,
        "sta_valid": 0,
        "sta_idx": 0,
        "sta_status": STA_OK,
        "sta_va": 0,
        "sta_size": 0,
        "sta_dword": 0,
        "sta_mask": 0,
        "sta_cause": 0,
        "sta_amo_func": 0,
        "sta_dest": 0,
        "sta_issue_sq_idx": 0,
        "seq_done": 0,
        "tlb_refill": 0,
        "std_valid": 0,
        "std_idx": 0,
        "std_data": 0,
        "filter_valid": [0] * pipes,
        "filter_ppn": [0] * pipes,
        "search_valid": [0] * pipes,
        "search_offset": [0] * pipes,
        "search_mask": [0] * pipes,
        "search_sq_ptr": [0] * pipes,
        "drain_ready": 0,
    }


@dataclass
class Slot:
    """One SQ entry. Fields other than the flags keep their value after the
    entry leaves, as the data-valid bit and the data do at the ports."""

    pos: int = -1
    kind: int = STA
    sta_rob_id: int = 0
    std_rob_id: int = None
    lq_ptr: int = 0
    sta_retired: bool = False
    std_retired: bool = False
    addr_valid: bool = False
    dword: int = 0
    mask: int = 0
    byte_offset: int = 0
    fault: bool = False
    cause: int = 0
    pending: bool = False
    amo_func: int = 0
    dest: int = 0
    tlb: str = "none"  # none, wait (no refill yet), ready (refill seen), flight
    va: int = 0
    page_hint: int = 0  # low VPN bits of the last address write
    size: int = 0
    data_valid: bool = False
    data: int = 0
    ssit_idx: int = 0
    link: int = None  # position of the older store of the set
    addr_chain: bool = False  # own address and every linked older one
    ready: bool = True


@dataclass
class Forward:
    pos: int
    ptr: int
    cover: bool
    alone: bool  # no other older store matched


@dataclass
class Replay:
    idx: int
    va: int
    size: int
    rob_id: int
    kind: int
    amo_func: int
    dest: int


@dataclass
class Barrier:
    valid: bool
    ptr: int


class StoreQueueModel:
    """Positions are absolute counts of allocations, so age is plain integer
    order. Pointers are formed only at the ports."""

    def __init__(self, entries, pipes, rob_id_w):
        self.n = entries
        self.pipes = pipes
        self.rob_id_w = rob_id_w
        self.idx_w = (entries - 1).bit_length()
        self.slots = [Slot() for _ in range(entries)]
        self.removed = []
        self.left = None
        self.reset()

    # RESET
    def reset(self):
        self.head = 0
        self.tail = 0
        self.free = self.n
        for slot in self.slots:
            slot.pos = -1
            slot.sta_retired = False
            slot.std_retired = False
            slot.addr_valid = False
            slot.fault = False
            slot.tlb = "none"
            slot.data_valid = False
            slot.std_rob_id = None
            slot.link = None
            slot.addr_chain = False
            slot.ready = True
            slot.pending = False
        self.forward = [None] * self.pipes
        self.on_page = [None] * self.pipes
        self.replay = None
        self.barrier = Barrier(False, None)
        self.barrier_behind = Barrier(False, None)

    # POINTERS
    def ptr(self, pos):
        return (((pos // self.n) & 1) << self.idx_w) | (pos % self.n)

    def pos_of_ptr(self, ptr):
        """Position that the pointer names, taken within two laps of the head."""
        wrap = ptr >> self.idx_w
        idx = ptr & ((1 << self.idx_w) - 1)
        if idx >= self.n:
            raise ModelError(f"pointer {ptr:#x} has index {idx} past the queue")
        base = self.head - (self.head % (2 * self.n))
        pos = base + wrap * self.n + idx
        if pos < self.head:
            pos += 2 * self.n
        return pos

    def pos_before(self, ptr, pos):
        """Nearest position older than pos that the pointer names."""
        lin = ((ptr >> self.idx_w) & 1) * self.n + (ptr & ((1 << self.idx_w) - 1))
        here = ((pos // self.n) & 1) * self.n + pos % self.n
        distance = (here - lin) % (2 * self.n)
        if distance == 0:
            raise ModelError(f"link pointer {ptr:#x} names the linking store itself")
        return pos - distance

    def slot_at(self, pos):
        return self.slots[pos % self.n]

    def in_queue(self):
        return range(self.head, self.tail)

    def same_or_younger(self, rob_id, flush_rob_id):
        top = self.rob_id_w - 1
        index_mask = (1 << top) - 1
        if (rob_id >> top) == (flush_rob_id >> top):
            return (rob_id & index_mask) >= (flush_rob_id & index_mask)
        return (rob_id & index_mask) < (flush_rob_id & index_mask)

    # QUERIES FOR THE TESTBENCH
    def committed(self, pos):
        slot = self.slot_at(pos)
        return slot.sta_retired and slot.std_retired

    def head_slot(self):
        if self.head == self.tail:
            return None
        return self.slot_at(self.head)

    def oldest_pending(self, skip=0):
        """Oldest FENCE, AMO, LR or SC entry not yet completed, after leaving
        out the skip oldest ones."""
        pending = [pos for pos in self.in_queue() if self.slot_at(pos).pending]
        if len(pending) > skip:
            return Barrier(True, self.ptr(pending[skip]))
        return Barrier(False, None)

    def head_drains(self):
        slot = self.head_slot()
        return (slot is not None and self.committed(self.head) and slot.kind == STA
                and not slot.fault)

    def committed_empty(self):
        slot = self.head_slot()
        return slot is None or not self.committed(self.head)

    def drains_now(self, pos, inputs):
        """The store at pos is the head and leaves to the store buffer this cycle."""
        return pos == self.head and self.head_drains() and inputs["drain_ready"]

    @staticmethod
    def lane_data(data, byte_offset):
        return (data << (8 * byte_offset)) & MASK64

    # OUTPUTS OF THE CURRENT CYCLE
    def outputs(self, inputs):
        """Expected outputs for the cycle, with None for fields that carry no
        meaning in it."""
        out = {
            "tail_ptr": self.ptr(self.tail),
            "free": self.free,
            "head_ptr": self.ptr(self.head),
            "data_valid": sum(int(s.data_valid) << i for i, s in enumerate(self.slots)),
            "st_ready": sum(int(s.ready) << i for i, s in enumerate(self.slots)),
        }
        slot = self.head_slot()
        committed = slot is not None and self.committed(self.head)
        out["committed_empty"] = int(not committed)
        drains = self.head_drains()
        out["drain_valid"] = int(drains)
        out["drain_dword"] = slot.dword if drains else None
        out["drain_mask"] = slot.mask if drains else None
        out["drain_data"] = self.lane_data(slot.data, slot.byte_offset) if drains else None

        replay = self.replay
        out["sta_replay_valid"] = int(replay is not None)
        out["sta_issue_ready"] = int(replay is None)
        out["sta_replay_idx"] = replay.idx if replay else None
        out["sta_replay_va"] = replay.va if replay else None
        out["sta_replay_size"] = replay.size if replay else None
        out["sta_replay_rob_id"] = replay.rob_id if replay else None
        out["sta_replay_kind"] = replay.kind if replay else None
        out["sta_replay_amo_func"] = replay.amo_func if replay else None
        out["sta_replay_dest"] = replay.dest if replay else None

        # The scheduler issues only allocated entries, so the kind is checked
        # for those alone.
        issue_pos = self.pos_in_queue(inputs["sta_issue_sq_idx"])
        out["sta_issue_kind"] = (self.slot_at(issue_pos).kind if issue_pos is not None
                                 else None)

        done = (inputs["seq_done"] and self.barrier.valid and
                self.barrier.ptr == self.ptr(self.head))
        barrier = self.barrier_behind if done else self.barrier
        out["sq_barrier_valid"] = int(barrier.valid)
        out["sq_barrier_ptr"] = barrier.ptr
        out.update(self.head_view())

        if inputs["sta_valid"]:
            sta_slot = self.slots[inputs["sta_idx"]]
            out["sta_lq_ptr"] = sta_slot.lq_ptr
            out["sta_ptr"] = self.ptr(sta_slot.pos)
            out["sta_ssit_idx"] = sta_slot.ssit_idx
        else:
            out["sta_lq_ptr"] = None
            out["sta_ptr"] = None
            out["sta_ssit_idx"] = None

        fields = ("fwd_sq_ptr", "fwd_cover", "fwd_alone", "fwd_data_valid", "fwd_ppn",
                  "fwd_page_hint", "fwd_data")
        out["fwd_hit"] = []
        for name in fields:
            out[name] = []
        for fwd in self.forward:
            out["fwd_hit"].append(int(fwd is not None))
            if fwd is None:
                for name in fields:
                    out[name].append(None)
                continue
            fslot = self.slot_at(fwd.pos)
            out["fwd_sq_ptr"].append(fwd.ptr)
            out["fwd_cover"].append(int(fwd.cover))
            out["fwd_alone"].append(int(fwd.alone))
            out["fwd_page_hint"].append(fslot.page_hint)
            out["fwd_data_valid"].append(int(fslot.data_valid))
            out["fwd_ppn"].append(fslot.dword >> PAGE_DWORD_BITS)
            out["fwd_data"].append(self.lane_data(fslot.data, fslot.byte_offset)
                                   if fslot.data_valid else None)
        return out

    def pos_in_queue(self, idx):
        for pos in self.in_queue():
            if pos % self.n == idx:
                return pos
        return None

    def head_view(self):
        """The head entry as the sequencer sees it. Address fields carry
        meaning once the address is written, data once the STD is."""
        names = ("kind", "rob_id", "pending", "addr_valid", "fault", "cause", "va", "dword",
                 "size", "amo_func", "dest", "data_valid", "data")
        out = {"sq_head_" + name: None for name in names}
        slot = self.head_slot()
        out["sq_head_valid"] = int(slot is not None)
        if slot is None:
            return out
        written = slot.addr_valid or slot.fault
        out["sq_head_kind"] = slot.kind
        out["sq_head_rob_id"] = slot.sta_rob_id
        out["sq_head_pending"] = int(slot.pending)
        out["sq_head_addr_valid"] = int(written)
        out["sq_head_fault"] = int(slot.fault)
        out["sq_head_data_valid"] = int(slot.data_valid)
        if slot.fault:
            out["sq_head_cause"] = slot.cause
            out["sq_head_va"] = slot.va
        elif slot.addr_valid:
            # Only the page offset of a translated address is kept.
            out["sq_head_va"] = ((slot.dword & ((1 << PAGE_DWORD_BITS) - 1)) << 3) \
                | slot.byte_offset
            out["sq_head_dword"] = slot.dword
        if written and slot.kind in (LR, SC, AMO):
            out["sq_head_size"] = slot.size
            out["sq_head_dest"] = slot.dest
            if slot.kind == AMO:
                out["sq_head_amo_func"] = slot.amo_func
        if slot.data_valid:
            out["sq_head_data"] = slot.data
        return out

    # SEARCH
    def search(self, inputs, pipe):
        snapshot = self.pos_of_ptr(inputs["search_sq_ptr"][pipe])
        if not self.head <= snapshot <= self.tail:
            raise ModelError(f"pipe {pipe} snapshot {snapshot} outside "
                             f"[{self.head}, {self.tail}]")
        load_mask = inputs["search_mask"][pipe]
        best = None
        candidates = 0
        for pos in range(self.head, snapshot):
            slot = self.slot_at(pos)
            if slot.kind != STA or slot.fault:
                continue
            written = (inputs["sta_valid"] and inputs["sta_idx"] == pos % self.n
                       and inputs["sta_status"] == STA_OK)
            if written:
                offset = inputs["sta_dword"] & ((1 << PAGE_DWORD_BITS) - 1)
                mask = inputs["sta_mask"]
            elif slot.addr_valid:
                if self.on_page[pipe] is not None and pos % self.n not in self.on_page[pipe]:
                    continue
                offset = slot.dword & ((1 << PAGE_DWORD_BITS) - 1)
                mask = slot.mask
            else:
                continue
            if offset == inputs["search_offset"][pipe] and mask & load_mask:
                best = Forward(pos, self.ptr(pos), (mask & load_mask) == load_mask, False)
                candidates += 1
        if best is not None:
            best.alone = candidates == 1
        return best

    def page_filter(self, inputs, pipe):
        """Slots that the next cycle's search of a filtered pipe may select:
        stored addresses on the filter's page and the slot written now."""
        if not inputs["filter_valid"][pipe]:
            return None
        slots = {idx for idx, slot in enumerate(self.slots)
                 if slot.addr_valid and slot.dword >> PAGE_DWORD_BITS == inputs["filter_ppn"][pipe]}
        if inputs["sta_valid"]:
            slots.add(inputs["sta_idx"])
        return slots

    # CLOCK EDGE
    def step(self, inputs):
        """Advance one clock edge with i_rst_n high."""
        n = self.n

        forward = [self.search(inputs, p) if inputs["search_valid"][p] else None
                   for p in range(self.pipes)]
        on_page = [self.page_filter(inputs, p) for p in range(self.pipes)]
        # The barrier output follows the pending bits of this cycle one cycle
        # later, without an entry completed now. In the cycle in which the
        # entry that it names completes, the output shows instead the pending
        # entry behind it, taken from the pending bits and allocation of the
        # cycle before.
        barrier = self.oldest_pending(skip=1 if inputs["seq_done"] else 0)
        behind = self.oldest_pending(skip=1)

        # Flush uses the state before this cycle's retire.
        removed = []
        if inputs["flush_valid"]:
            if any(inputs["alloc_valid"]) or any(inputs["std_alloc_valid"]):
                raise ModelError("allocation in a flush cycle")
            for pos in self.in_queue():
                slot = self.slot_at(pos)
                if not self.committed(pos) and self.same_or_younger(
                        slot.sta_rob_id, inputs["flush_rob_id"]):
                    removed.append(pos)
            if removed and removed != list(range(removed[0], self.tail)):
                raise ModelError(f"flush removes {removed}, not a run ending at the tail")
            for pos in self.in_queue():
                slot = self.slot_at(pos)
                if (pos not in removed and slot.std_rob_id is not None and not slot.std_retired
                        and self.same_or_younger(slot.std_rob_id, inputs["flush_rob_id"])):
                    raise ModelError(f"flush removes the STD of position {pos} but keeps its STA")
        self.removed = removed

        # Readiness from the state before this cycle and this cycle's writes. A
        # link resolves once its store has left or is ready in address.
        head_before = self.head
        chain_next = {}
        for pos in self.in_queue():
            slot = self.slot_at(pos)
            sta_here = inputs["sta_valid"] and inputs["sta_idx"] == pos % n
            addr = slot.addr_valid or slot.fault or (
                sta_here and inputs["sta_status"] in (STA_OK, STA_FAULT))
            data = slot.data_valid or (inputs["std_valid"] and inputs["std_idx"] == pos % n)
            linked = (slot.link is None or slot.link < head_before
                      or self.slot_at(slot.link).addr_chain)
            chain_next[pos] = (addr and linked, addr and linked and data)

        # Replay pick from the state before this cycle.
        replay = None
        ready = [pos for pos in self.in_queue() if self.slot_at(pos).tlb == "ready"]
        if ready:
            slot = self.slot_at(ready[0])
            slot.tlb = "flight"
            if ready[0] not in removed:
                replay = Replay(ready[0] % n, slot.va, slot.size, slot.sta_rob_id, slot.kind,
                                slot.amo_func, slot.dest)

        # Completion by the sequencer names the head.
        if inputs["seq_done"]:
            slot = self.head_slot()
            if slot is None or not slot.pending:
                raise ModelError("sequencer completion without a pending head entry")
            slot.pending = False

        # Head leaves.
        self.left = None
        slot = self.head_slot()
        if slot is not None and self.committed(self.head):
            if not self.head_drains() or inputs["drain_ready"]:
                self.left = self.head

        # Retire.
        for lane in range(RETIRE_LANES):
            if not inputs["retire_valid"][lane]:
                continue
            kind = inputs["retire_kind"][lane]
            rob_id = inputs["retire_rob_id"][lane]
            if kind in ENTRY_KINDS:
                pos = next((p for p in self.in_queue() if not self.slot_at(p).sta_retired), None)
                if pos is None or self.slot_at(pos).sta_rob_id != rob_id \
                        or self.slot_at(pos).kind != kind:
                    raise ModelError(f"retire lane {lane} STA rob {rob_id} does not match")
                if pos in removed:
                    raise ModelError(f"retire lane {lane} retires a flushed STA")
                if self.slot_at(pos).pending:
                    raise ModelError(f"retire lane {lane} retires a micro-op not yet completed")
                self.slot_at(pos).sta_retired = True
            elif kind == STD:
                pos = next((p for p in self.in_queue() if not self.slot_at(p).std_retired), None)
                if pos is None or self.slot_at(pos).std_rob_id != rob_id \
                        or not self.slot_at(pos).sta_retired:
                    raise ModelError(f"retire lane {lane} STD rob {rob_id} does not match")
                self.slot_at(pos).std_retired = True

        # STA and STD writes and the refill.
        if inputs["tlb_refill"]:
            for slot in self.slots:
                if slot.tlb == "wait":
                    slot.tlb = "ready"
        if inputs["sta_valid"]:
            slot = self.slots[inputs["sta_idx"]]
            if not self.head <= slot.pos < self.tail or slot.addr_valid or slot.fault \
                    or slot.tlb in ("wait", "ready") or slot.kind == FENCE:
                raise ModelError(f"STA write to entry {inputs['sta_idx']} that is not waiting")
            status = inputs["sta_status"]
            slot.tlb = "none"
            slot.page_hint = (inputs["sta_va"] >> PAGE_OFFSET_BITS) & PAGE_HINT_MASK
            slot.size = inputs["sta_size"]
            slot.amo_func = inputs["sta_amo_func"]
            slot.dest = inputs["sta_dest"]
            if status == STA_OK:
                slot.addr_valid = True
                slot.dword = inputs["sta_dword"]
                slot.mask = inputs["sta_mask"]
                slot.byte_offset = inputs["sta_va"] & 7
            elif status == STA_FAULT:
                slot.fault = True
                slot.cause = inputs["sta_cause"]
                slot.va = inputs["sta_va"]
            else:
                slot.va = inputs["sta_va"]
                slot.tlb = "ready" if inputs["tlb_refill"] else "wait"
        if inputs["std_valid"]:
            slot = self.slots[inputs["std_idx"]]
            if not self.head <= slot.pos < self.tail or slot.std_rob_id is None \
                    or slot.data_valid:
                raise ModelError(f"STD write to entry {inputs['std_idx']} that is not waiting")
            slot.data_valid = True
            slot.data = inputs["std_data"]

        # Links arrive for stores allocated two cycles ago.
        links = []
        for lane in range(ALLOC_LANES):
            if not inputs["link_valid"][lane]:
                continue
            pos = self.pos_of_ptr(inputs["link_sq_ptr"][lane])
            if not self.head <= pos < self.tail or self.slot_at(pos).kind != STA:
                raise ModelError(f"link lane {lane} names no STA in the queue")
            prev = None
            if inputs["link_prev_valid"][lane]:
                prev = self.pos_before(inputs["link_prev_sq_ptr"][lane], pos)
            links.append((pos, prev))

        # Flush moves the tail back; the head entry is committed and stays.
        if removed:
            self.tail = removed[0]
            for pos in removed:
                self.slot_at(pos).tlb = "none"
                self.slot_at(pos).pending = False

        for pos, prev in links:
            self.slot_at(pos).link = prev
        for slot in self.slots:
            slot.addr_chain = False
            slot.ready = True
        for pos, (chain, ready) in chain_next.items():
            if pos != self.left and pos not in removed:
                self.slot_at(pos).addr_chain = chain
                self.slot_at(pos).ready = ready

        # Allocation.
        if self.left is not None:
            self.head += 1
        tail_before = self.tail
        count = 0
        for lane in range(ALLOC_LANES):
            if not inputs["alloc_valid"][lane]:
                continue
            if count >= self.free:
                raise ModelError("allocation past the free count")
            pos = self.tail + count
            if inputs["alloc_ptr"][lane] != self.ptr(pos):
                raise ModelError(f"alloc lane {lane} pointer does not follow the tail")
            slot = self.slot_at(pos)
            slot.pos = pos
            slot.kind = inputs["alloc_kind"][lane]
            if slot.kind not in ENTRY_KINDS:
                raise ModelError(f"alloc lane {lane} of kind {slot.kind} takes an SQ entry")
            slot.sta_rob_id = inputs["alloc_rob_id"][lane]
            slot.std_rob_id = None
            slot.lq_ptr = inputs["alloc_lq_ptr"][lane]
            slot.sta_retired = False
            slot.std_retired = slot.kind in NO_STD_KINDS
            slot.pending = slot.kind in SEQ_KINDS
            slot.addr_valid = slot.fault = slot.data_valid = False
            slot.tlb = "none"
            slot.ssit_idx = ssit_index(inputs["alloc_pc"][lane])
            slot.link = None
            slot.addr_chain = slot.ready = False
            count += 1
        self.tail += count
        for lane in range(ALLOC_LANES):
            if inputs["std_alloc_valid"][lane]:
                pos = self.pos_of_ptr(inputs["std_alloc_ptr"][lane])
                if not self.head <= pos < self.tail or self.slot_at(pos).kind in NO_STD_KINDS:
                    raise ModelError(f"STD alloc lane {lane} names no store, SC or AMO")
                self.slot_at(pos).std_rob_id = inputs["alloc_rob_id"][lane]

        if not behind.valid:
            first = next((pos for pos in range(tail_before, self.tail)
                          if self.slot_at(pos).kind in SEQ_KINDS), None)
            if first is not None:
                behind = Barrier(True, self.ptr(first))

        self.free = n - (self.tail - self.head)
        self.forward = forward
        self.on_page = on_page
        self.replay = replay
        self.barrier = barrier
        self.barrier_behind = behind
