"""Cycle model of one L1 TLB port, from the interface and microarchitecture specifications."""

from dataclasses import dataclass, field, replace
from types import SimpleNamespace

# Package encodings
PRIV_U, PRIV_S, PRIV_M = 0, 1, 3
MODE_BARE, MODE_SV39, MODE_SV48 = 0, 8, 9
REGIME_M, REGIME_BARE, REGIME_SATP, REGIME_VS, REGIME_G = range(5)
ACCESS_READ, ACCESS_WRITE, ACCESS_EXEC = range(3)
FAULT_NONE, FAULT_PAGE, FAULT_GUEST, FAULT_ACCESS = range(4)
FENCE_SFENCE_VMA, FENCE_HFENCE_VVMA, FENCE_HFENCE_GVMA = range(3)
FILL_INSTALL, FILL_FAULT, FILL_RETRY = range(3)

VPN_W = 52
PPN_W = 44
GPA_W = 50
ASID_W = 16
VMID_W = 14
PART_W = 9
MISS_ENTRIES = 4
FAULT_ENTRIES = 4


def pack(fields, values):
    """Packs `values` (a dict) into a word, the first field most significant."""
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values[name]) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


CTX_FIELDS = [("priv", 2), ("virt", 1), ("data_priv", 2), ("data_virt", 1),
              ("satp_mode", 4), ("satp_asid", ASID_W), ("satp_ppn", PPN_W),
              ("vsatp_mode", 4), ("vsatp_asid", ASID_W), ("vsatp_ppn", PPN_W),
              ("hgatp_mode", 4), ("hgatp_vmid", VMID_W), ("hgatp_ppn", PPN_W),
              ("sum", 1), ("mxr", 1), ("vs_sum", 1), ("vs_mxr", 1)]
PERM_FIELDS = [("r", 1), ("w", 1), ("x", 1), ("u", 1), ("d", 1)]
PMP_FIELDS = [("r", 1), ("w", 1), ("x", 1)]
MISS_FIELDS = [("vpn", VPN_W), ("access", 2), ("regime", 3), ("priv", 2),
               ("asid", ASID_W), ("vmid", VMID_W)]
FENCE_FIELDS = [("kind", 2), ("page_valid", 1), ("page", VPN_W), ("asid_valid", 1),
                ("asid", ASID_W), ("vmid_valid", 1), ("vmid", VMID_W)]


@dataclass(frozen=True)
class Perm:
    r: int = 1
    w: int = 1
    x: int = 1
    u: int = 1
    d: int = 1

    def word(self):
        return pack(PERM_FIELDS, self.__dict__)


@dataclass(frozen=True)
class Pmp:
    r: int = 1
    w: int = 1
    x: int = 1

    def word(self):
        return pack(PMP_FIELDS, self.__dict__)


@dataclass(frozen=True)
class Miss:
    vpn: int
    access: int
    regime: int
    priv: int
    asid: int
    vmid: int

    def word(self):
        return pack(MISS_FIELDS, self.__dict__)

    @staticmethod
    def from_word(word):
        return Miss(**unpack(MISS_FIELDS, word))


@dataclass(frozen=True)
class Entry:
    vpn: int
    regime: int
    asid: int
    vmid: int
    global_map: int
    level: int
    leaf_level: int
    ppn: int
    s_perm: Perm
    g_perm: Perm
    pmp: Pmp

    def word(self):
        word = self.vpn
        for value, width in ((self.regime, 3), (self.asid, ASID_W), (self.vmid, VMID_W),
                             (self.global_map, 1), (self.level, 2), (self.leaf_level, 2),
                             (self.ppn, PPN_W), (self.s_perm.word(), 5),
                             (self.g_perm.word(), 5), (self.pmp.word(), 3)):
            word = (word << width) | value
        return word


@dataclass(frozen=True)
class Fault:
    tag: Miss
    kind: int
    gpa: int
    gpa_implicit: int

    def word(self):
        word = self.tag.word()
        for value, width in ((self.kind, 2), (self.gpa, GPA_W), (self.gpa_implicit, 1)):
            word = (word << width) | value
        return word


@dataclass(frozen=True)
class Fence:
    kind: int
    page_valid: int = 0
    page: int = 0
    asid_valid: int = 0
    asid: int = 0
    vmid_valid: int = 0
    vmid: int = 0

    def word(self):
        return pack(FENCE_FIELDS, self.__dict__)


@dataclass
class Context:
    priv: int = PRIV_M
    virt: int = 0
    data_priv: int = PRIV_M
    data_virt: int = 0
    satp_mode: int = MODE_BARE
    satp_asid: int = 0
    satp_ppn: int = 0
    vsatp_mode: int = MODE_BARE
    vsatp_asid: int = 0
    vsatp_ppn: int = 0
    hgatp_mode: int = MODE_BARE
    hgatp_vmid: int = 0
    hgatp_ppn: int = 0
    sum: int = 0
    mxr: int = 0
    vs_sum: int = 0
    vs_mxr: int = 0

    def word(self):
        return pack(CTX_FIELDS, self.__dict__)


@dataclass
class Response:
    hit: int = 0
    ppn: int = 0
    page_fault: int = 0
    access_fault: int = 0
    guest_fault: int = 0
    gpa: int = 0
    gpa_implicit: int = 0


@dataclass
class Inputs:
    req_valid: int = 0
    req_vpn: int = 0
    req_store: int = 0
    ctx: Context = field(default_factory=Context)
    ctx_change: int = 0
    miss_ready: int = 0
    fill_valid: int = 0
    fill_kind: int = FILL_INSTALL
    fill_miss: Miss = Miss(0, 0, 0, 0, 0, 0)
    fill_entry: Entry = None
    fill_fault: Fault = None
    fence_apply: int = 0
    fence: Fence = Fence(FENCE_SFENCE_VMA)


def low_mask(level):
    """Page number bits inside a page of `level`."""
    return (1 << (PART_W * level)) - 1


def access_of(ctx, fetch, store):
    """Regime, privilege, ASID, VMID and access kind of a request."""
    priv = ctx.priv if fetch else ctx.data_priv
    virt = ctx.virt if fetch else ctx.data_virt
    if priv == PRIV_M:
        regime = REGIME_M
    elif not virt:
        regime = REGIME_BARE if ctx.satp_mode == MODE_BARE else REGIME_SATP
    else:
        regime = REGIME_G if ctx.vsatp_mode == MODE_BARE else REGIME_VS
    asid = {REGIME_SATP: ctx.satp_asid, REGIME_VS: ctx.vsatp_asid}.get(regime, 0)
    vmid = ctx.hgatp_vmid if regime in (REGIME_VS, REGIME_G) else 0
    kind = ACCESS_EXEC if fetch else (ACCESS_WRITE if store else ACCESS_READ)
    return regime, priv, asid, vmid, kind


def leaf_allows(perm, kind, user, sum_bit, mxr):
    """The privileged architecture's leaf check of one stage."""
    if user and not perm.u:
        return False
    if not user and perm.u and (kind == ACCESS_EXEC or not sum_bit):
        return False
    if kind == ACCESS_READ:
        return bool(perm.r or (mxr and perm.x))
    if kind == ACCESS_WRITE:
        return bool(perm.w)
    return bool(perm.x)


def evaluate(entry, ctx, regime, priv, kind):
    """One of 'hit', 'page', 'access' or 'miss' for a matching entry."""
    s_stage = regime in (REGIME_SATP, REGIME_VS)
    g_stage = regime in (REGIME_VS, REGIME_G)
    if s_stage:
        sum_bit = ctx.vs_sum if regime == REGIME_VS else ctx.sum
        mxr = (ctx.vs_mxr or ctx.mxr) if regime == REGIME_VS else ctx.mxr
        if not leaf_allows(entry.s_perm, kind, priv == PRIV_U, sum_bit, mxr):
            return "page"
        if kind == ACCESS_WRITE and not entry.s_perm.d:
            return "miss"
    if g_stage:
        if not leaf_allows(entry.g_perm, kind, True, 0, ctx.mxr):
            return "miss"
        if kind == ACCESS_WRITE and not entry.g_perm.d:
            return "miss"
    pmp_ok = {ACCESS_READ: entry.pmp.r, ACCESS_WRITE: entry.pmp.w, ACCESS_EXEC: entry.pmp.x}[kind]
    return "hit" if pmp_ok else "access"


def fence_removes(entry, fence):
    """The fence rules of the interface specification."""
    page_ok = (not fence.page_valid
               or (entry.vpn >> (PART_W * entry.leaf_level)) == (fence.page >> (PART_W * entry.leaf_level)))
    asid_ok = not fence.asid_valid or (not entry.global_map and entry.asid == fence.asid)
    vmid_ok = not fence.vmid_valid or entry.vmid == fence.vmid
    if fence.kind == FENCE_SFENCE_VMA:
        if not fence.page_valid and not fence.asid_valid:
            return True
        return entry.regime == REGIME_SATP and page_ok and asid_ok
    if fence.kind == FENCE_HFENCE_VVMA:
        return entry.regime == REGIME_VS and vmid_ok and page_ok and asid_ok
    return entry.regime in (REGIME_VS, REGIME_G) and vmid_ok


def fault_scope(tag):
    """A fault as the fence rules see it: its page under a 512 GiB leaf, not global."""
    return SimpleNamespace(vpn=tag.vpn, regime=tag.regime, asid=tag.asid, vmid=tag.vmid, global_map=0,
                           leaf_level=3)


def overlaps(old, new):
    """Whether two entries could both match one request."""
    cut = ~low_mask(max(old.level, new.level))
    return ((old.vpn ^ new.vpn) & cut) == 0 and old.regime == new.regime and old.vmid == new.vmid \
        and (old.asid == new.asid or old.global_map or new.global_map)


class L1Model:
    """Entries that never overlap, with first-free then round-robin
    replacement, a fault buffer of
    FAULT_ENTRIES that answers an exact tag once, and a miss queue of
    MISS_ENTRIES that merges equal tags and offers its oldest unsent miss."""

    def __init__(self, entries, fetch):
        self.size = entries
        self.fetch = fetch
        self.entries = [None] * entries
        self.victim = 0
        self.faults = [None] * FAULT_ENTRIES  # (fault, age)
        self.misses = [None] * MISS_ENTRIES  # [miss, sent, age]
        self.age = 0
        self.resp = Response()
        self.events = {}

    def count(self, name):
        self.events[name] = self.events.get(name, 0) + 1

    def offer(self):
        """The miss offered to the L2 in this cycle, or None."""
        waiting = [m for m in self.misses if m is not None and not m[1]]
        if not waiting:
            return None
        return min(waiting, key=lambda m: m[2])[0]

    def step(self, inp):
        """Advances one cycle and returns the response of the next cycle."""
        ctx = inp.ctx
        regime, priv, asid, vmid, kind = access_of(ctx, self.fetch, inp.req_store)
        tag = Miss(inp.req_vpn, kind, regime, priv, asid, vmid)
        resp = Response()
        outcome = None
        fault_used = None

        # Lookup
        if inp.req_valid:
            for entry in self.entries:
                if entry is None:
                    continue
                mask = ~low_mask(entry.level)
                if ((entry.vpn ^ inp.req_vpn) & mask) == 0 and entry.regime == regime \
                        and (entry.global_map or entry.asid == asid) and entry.vmid == vmid:
                    outcome = evaluate(entry, ctx, regime, priv, kind)
                    if outcome == "hit":
                        offset = low_mask(entry.level)
                        resp.hit = 1
                        resp.ppn = (entry.ppn & ~offset) | (inp.req_vpn & offset)
                    elif outcome == "page":
                        resp.page_fault = 1
                    elif outcome == "access":
                        resp.access_fault = 1
                    self.count(f"entry_{outcome}")
                    break
            if outcome in (None, "miss"):
                if not inp.ctx_change:
                    for slot, item in enumerate(self.faults):
                        if item is not None and item[0].tag == tag:
                            fault_used = slot
                            fault = item[0]
                            resp.page_fault = int(fault.kind == FAULT_PAGE)
                            resp.access_fault = int(fault.kind == FAULT_ACCESS)
                            resp.guest_fault = int(fault.kind == FAULT_GUEST)
                            if resp.guest_fault:
                                resp.gpa = fault.gpa
                                resp.gpa_implicit = fault.gpa_implicit
                            self.count("fault_answer")
                            break
                elif any(item is not None and item[0].tag == tag for item in self.faults):
                    self.count("fault_held_by_context_change")
        missed = inp.req_valid and outcome in (None, "miss") and fault_used is None

        # Miss queue: allocate, send and release from this cycle's state
        offered = self.offer()
        new_misses = list(self.misses)
        if offered is not None and inp.miss_ready:
            for slot, item in enumerate(self.misses):
                if item is not None and item[0] == offered:
                    new_misses[slot] = [item[0], True, item[2]]
        if inp.fill_valid:
            fill = inp.fill_miss
            for slot, item in enumerate(self.misses):
                if item is not None and item[1] and (item[0].vpn, item[0].regime, item[0].asid, item[0].vmid) \
                        == (fill.vpn, fill.regime, fill.asid, fill.vmid):
                    new_misses[slot] = None
                    self.count("miss_release")
        if missed:
            if any(item is not None and item[0] == tag for item in self.misses):
                self.count("miss_merge")
            else:
                free = [slot for slot, item in enumerate(self.misses) if item is None]
                if free:
                    self.age += 1
                    new_misses[free[0]] = [tag, False, self.age]
                    self.count("miss_alloc")
                else:
                    self.count("miss_full")
        self.misses = new_misses

        # Fault buffer
        new_faults = list(self.faults)
        if fault_used is not None:
            new_faults[fault_used] = None
        if inp.fill_valid and inp.fill_kind == FILL_FAULT and not inp.ctx_change and not (
                inp.fence_apply and fence_removes(fault_scope(inp.fill_fault.tag), inp.fence)):
            same = [s for s, item in enumerate(self.faults) if item is not None and item[0].tag == inp.fill_fault.tag]
            free = [s for s, item in enumerate(self.faults) if item is None]
            if same:
                target = same[0]
            elif free:
                target = free[0]
            else:
                target = min(range(FAULT_ENTRIES), key=lambda s: self.faults[s][1])
                self.count("fault_replace_oldest")
            self.age += 1
            new_faults[target] = (inp.fill_fault, self.age)
        if inp.fence_apply:
            new_faults = [item if item is None or not fence_removes(fault_scope(item[0].tag), inp.fence)
                          else None for item in new_faults]
        if inp.ctx_change:
            new_faults = [None] * FAULT_ENTRIES
        self.faults = new_faults

        # Entries: fence removal, then install
        new_entries = list(self.entries)
        if inp.fence_apply:
            for slot, entry in enumerate(self.entries):
                if entry is not None and fence_removes(entry, inp.fence):
                    new_entries[slot] = None
                    self.count("fence_remove")
        if inp.fill_valid and inp.fill_kind == FILL_INSTALL:
            if inp.fence_apply and fence_removes(inp.fill_entry, inp.fence):
                self.count("install_fenced")
            else:
                free = [slot for slot, entry in enumerate(self.entries) if entry is None]
                overlap = [slot for slot, entry in enumerate(self.entries)
                           if entry is not None and overlaps(entry, inp.fill_entry)]
                for slot in overlap:
                    new_entries[slot] = None
                if overlap:
                    target = overlap[0]
                    self.count("install_overlap")
                elif free:
                    target = free[0]
                else:
                    target = self.victim
                    self.victim = (self.victim + 1) % self.size
                    self.count("install_replace")
                new_entries[target] = inp.fill_entry
        self.entries = new_entries

        self.resp = resp
        return resp
