from dataclasses import dataclass, replace

MASK64 = (1 << 64) - 1
PAGE_SHIFT = 12
PA_W = 56
GPA_W = 50
VPN_W = 52
PPN_W = 44
ASID_W = 16
VMID_W = 14
PMP_ENTRIES = 16

# PRIVILEGE AND MODES
PRIV_U = 0
PRIV_S = 1
PRIV_M = 3
MODE_BARE = 0
MODE_SV39 = 8
MODE_SV48 = 9

# REGIMES
REGIME_M = 0
REGIME_BARE = 1
REGIME_SATP = 2
REGIME_VS = 3
REGIME_G = 4

# ACCESS KINDS
READ = 0
WRITE = 1
EXEC = 2

# FENCE KINDS
SFENCE_VMA = 0
HFENCE_VVMA = 1
HFENCE_GVMA = 2

# PTE BITS
PTE_V = 1 << 0
PTE_R = 1 << 1
PTE_W = 1 << 2
PTE_X = 1 << 3
PTE_U = 1 << 4
PTE_G = 1 << 5
PTE_A = 1 << 6
PTE_D = 1 << 7
PTE_PPN_SHIFT = 10
PTE_RESERVED = ((1 << 7) - 1) << 54
PTE_PBMT = 3 << 61
PTE_N = 1 << 63

# PMP CONFIGURATION
PMP_R = 1 << 0
PMP_W = 1 << 1
PMP_X = 1 << 2
PMP_OFF = 0
PMP_TOR = 1
PMP_NA4 = 2
PMP_NAPOT = 3
PMP_L = 1 << 7
PMP_G = 10

LEVELS = {MODE_SV39: 3, MODE_SV48: 4}
VA_BITS = {MODE_SV39: 39, MODE_SV48: 48}
GPA_BITS = {MODE_SV39: 41, MODE_SV48: 50}


def pte_ppn(pte):
    return (pte >> PTE_PPN_SHIFT) & ((1 << PPN_W) - 1)


def make_pte(ppn, flags):
    return (ppn << PTE_PPN_SHIFT) | flags


def satp_value(mode, asid, ppn):
    return (mode << 60) | (asid << 44) | ppn


def hgatp_value(mode, vmid, ppn):
    return (mode << 60) | (vmid << 44) | ppn


def satp_fields(value):
    return (value >> 60) & 0xF, (value >> 44) & 0xFFFF, value & ((1 << PPN_W) - 1)


def hgatp_fields(value):
    return (value >> 60) & 0xF, (value >> 44) & ((1 << VMID_W) - 1), value & ((1 << PPN_W) - 1)


@dataclass(frozen=True)
class Answer:
    """Outcome of one access: a hit with its PPN, or one fault kind."""

    kind: str                 # "hit", "page", "access" or "guest"
    ppn: int = 0
    gpa: int = 0
    gpa_implicit: bool = False

    def __str__(self):
        if self.kind == "hit":
            return f"hit ppn {self.ppn:#x}"
        if self.kind == "guest":
            return f"guest fault gpa {self.gpa:#x}{' implicit' if self.gpa_implicit else ''}"
        return f"{self.kind} fault"


@dataclass(frozen=True)
class Context:
    """The context inputs of the block, as the CSR file drives them."""

    priv: int = PRIV_M
    virt: int = 0
    data_priv: int = PRIV_M
    data_virt: int = 0
    satp: int = 0
    vsatp: int = 0
    hgatp: int = 0
    sum: int = 0
    mxr: int = 0
    vs_sum: int = 0
    vs_mxr: int = 0
    pmpcfg: tuple = (0,) * PMP_ENTRIES
    pmpaddr: tuple = (0,) * PMP_ENTRIES

    def but(self, **changes):
        return replace(self, **changes)

    def access_mode(self, access):
        if access == EXEC:
            return self.priv, self.virt if self.priv != PRIV_M else 0
        return self.data_priv, self.data_virt if self.data_priv != PRIV_M else 0

    def regime(self, access):
        priv, virt = self.access_mode(access)
        if priv == PRIV_M:
            return REGIME_M
        if not virt:
            return REGIME_BARE if satp_fields(self.satp)[0] == MODE_BARE else REGIME_SATP
        return REGIME_G if satp_fields(self.vsatp)[0] == MODE_BARE else REGIME_VS


# PMP

def pmp_check(cfg, addr, pa, access, m_mode):
    """PMP permission of one access to the 4 KiB page holding `pa`."""
    word = pa >> 2
    for index in range(PMP_ENTRIES):
        mode = (cfg[index] >> 3) & 3
        if mode == PMP_OFF or mode == PMP_NA4:
            continue
        if mode == PMP_TOR:
            # pmpaddr[G-1:0] read as zero at this granularity
            top = addr[index] & ~((1 << PMP_G) - 1)
            bottom = addr[index - 1] & ~((1 << PMP_G) - 1) if index else 0
            matched = bottom <= word < top
        else:
            # pmpaddr[G-2:0] read as ones at this granularity
            value = addr[index] | ((1 << (PMP_G - 1)) - 1)
            ones = 0
            while (value >> ones) & 1:
                ones += 1
            size = ones + 1
            matched = (word >> size) == (value >> size)
        if not matched:
            continue
        if m_mode and not cfg[index] & PMP_L:
            return True
        return bool(cfg[index] & (PMP_R, PMP_W, PMP_X)[access])
    return m_mode


# CHOICES OVER STALE STATE

class Chooser:
    """Replays one path through the choice points of a translation.

    The TLB may answer from a PTE value or PMP setting that a later write
    replaced, until a fence orders that write. Every such choice point is
    enumerated, so a translation gives the set of answers the block may give.
    """

    def __init__(self, path):
        self.path = path
        self.position = 0
        self.widths = []

    def choose(self, count):
        if self.position < len(self.path):
            pick = self.path[self.position]
        else:
            pick = 0
            self.path.append(0)
        self.widths.append(count)
        self.position += 1
        return pick

    def next_path(self):
        path = self.path[:self.position]
        while path:
            if path[-1] + 1 < self.widths[len(path) - 1]:
                path[-1] += 1
                return path
            path.pop()
        return None


class Fault(Exception):
    def __init__(self, answer):
        super().__init__(str(answer))
        self.answer = answer


# TRANSLATION

class Walk:
    """One translation under one path of choices."""

    def __init__(self, memory, ctx, pmp_alternatives, chooser):
        self.memory = memory
        self.ctx = ctx
        self.chooser = chooser
        pmp = pmp_alternatives[chooser.choose(len(pmp_alternatives))] if len(pmp_alternatives) > 1 \
            else pmp_alternatives[0]
        self.pmpcfg, self.pmpaddr = pmp
        self.reads = []

    def pmp(self, pa, access, m_mode):
        if not pmp_check(self.pmpcfg, self.pmpaddr, pa, access, m_mode):
            raise Fault(Answer("access"))

    def read_pte(self, pa):
        self.pmp(pa, READ, False)
        alternatives = self.memory.alternatives(pa)
        value, error = alternatives[self.chooser.choose(len(alternatives))] if len(alternatives) > 1 \
            else alternatives[0]
        self.reads.append(pa)
        if error:
            raise Fault(Answer("access"))
        return value

    def stage(self, root_ppn, mode, address, access, user, sum_bit, mxr, fault, g_stage, translate_pte):
        """Walk one stage. Returns the output address of `address`."""
        levels = LEVELS[mode]
        table = root_ppn << PAGE_SHIFT
        for level in range(levels - 1, -1, -1):
            width = 9 + (2 if g_stage and level == levels - 1 else 0)
            index = (address >> (PAGE_SHIFT + 9 * level)) & ((1 << width) - 1)
            pte_address = translate_pte(table + index * 8)
            pte = self.read_pte(pte_address)
            if not pte & PTE_V or (pte & PTE_W and not pte & PTE_R):
                raise fault
            if pte & (PTE_RESERVED | PTE_PBMT | PTE_N):
                raise fault
            if not pte & (PTE_R | PTE_X):
                table = pte_ppn(pte) << PAGE_SHIFT
                continue

            # leaf permissions
            if access == EXEC:
                allowed = pte & PTE_X and (bool(pte & PTE_U) == user)
            else:
                readable = pte & PTE_R or (mxr and pte & PTE_X)
                allowed = (pte & PTE_W) if access == WRITE else readable
                if pte & PTE_U:
                    allowed = allowed and (user or sum_bit)
                else:
                    allowed = allowed and not user
            if not allowed:
                raise fault
            ppn = pte_ppn(pte)
            low = (1 << (9 * level)) - 1
            if ppn & low:
                raise fault
            if not pte & PTE_A or (access == WRITE and not pte & PTE_D):
                raise fault
            page = (address >> PAGE_SHIFT) & low
            return ((ppn | page) << PAGE_SHIFT) | (address & ((1 << PAGE_SHIFT) - 1))
        raise fault

    def g_stage(self, gpa, access, implicit):
        """G-stage translation of a guest physical address."""
        mode, _, root = hgatp_fields(self.ctx.hgatp)
        fault = Fault(Answer("guest", gpa=gpa if implicit else gpa & ~0xFFF, gpa_implicit=implicit))
        if mode == MODE_BARE:
            if gpa >> PA_W:
                raise Fault(Answer("access"))
            return gpa
        if gpa >> GPA_BITS[mode]:
            raise fault
        return self.stage(root & ~3, mode, gpa, access, True, False, self.ctx.mxr, fault, True,
                          lambda address: address)

    def run(self, va, access):
        ctx = self.ctx
        regime = ctx.regime(access)
        priv, _ = ctx.access_mode(access)
        user = priv == PRIV_U
        if regime in (REGIME_M, REGIME_BARE):
            if va >> PA_W:
                raise Fault(Answer("access"))
            pa = va
        elif regime == REGIME_SATP:
            mode, _, root = satp_fields(ctx.satp)
            fault = Fault(Answer("page"))
            if not canonical(va, mode):
                raise fault
            pa = self.stage(root, mode, va, access, user, ctx.sum, ctx.mxr, fault, False,
                            lambda address: address)
        elif regime == REGIME_G:
            pa = self.g_stage(va, access, False)
        else:
            mode, _, root = satp_fields(ctx.vsatp)
            fault = Fault(Answer("page"))
            if not canonical(va, mode):
                raise fault
            gpa = self.stage(root, mode, va, access, user, ctx.vs_sum, ctx.vs_mxr or ctx.mxr, fault,
                             False, lambda address: self.g_stage(address, READ, True))
            pa = self.g_stage(gpa, access, False)
        self.pmp(pa, access, regime == REGIME_M)
        return Answer("hit", pa >> PAGE_SHIFT)


def canonical(va, mode):
    bits = VA_BITS[mode]
    top = va >> (bits - 1)
    return top == 0 or top == (1 << (64 - bits + 1)) - 1


def translate_all(memory, ctx, va, access, pmp_alternatives=None):
    """Every answer that the block may give for one access."""
    if pmp_alternatives is None:
        pmp_alternatives = [(ctx.pmpcfg, ctx.pmpaddr)]
    answers = set()
    path = []
    while path is not None:
        chooser = Chooser(path)
        walk = Walk(memory, ctx, pmp_alternatives, chooser)
        try:
            answers.add(walk.run(va & MASK64, access))
        except Fault as fault:
            answers.add(fault.answer)
        path = chooser.next_path()
    return answers


def translate(memory, ctx, va, access):
    """The single answer with the current page tables and PMP."""
    walk = Walk(memory.current(), ctx, [(ctx.pmpcfg, ctx.pmpaddr)], Chooser([]))
    try:
        return walk.run(va & MASK64, access), walk.reads
    except Fault as fault:
        return fault.answer, walk.reads


# PTE MEMORY WITH STALE VALUES

@dataclass
class Scope:
    """What a fence must cover to order one page-table write.

    `stage` is "S", "VS" or "G". A leaf write of a 4 KiB page names its page
    (VPN, or GPA page for the G stage), a non-leaf write names none and needs
    a fence without an address.
    """

    stage: str
    asid: int = 0
    vmid: int = 0
    page: int = None
    global_map: bool = False
    pages: int = 1           # pages of a superpage leaf


def fence_covers(fence, scope):
    kind = fence["kind"]
    everything = kind == SFENCE_VMA and not fence["addr_valid"] and not fence["asid_valid"]
    if scope.stage == "PMP":
        return everything
    if everything and scope.stage == "S":
        return True
    if scope.stage == "S" and kind != SFENCE_VMA:
        return False
    if scope.stage == "VS":
        if kind != HFENCE_VVMA or fence["vmid"] != scope.vmid:
            return False
    if scope.stage == "G":
        if kind != HFENCE_GVMA:
            return False
        if fence["vmid_valid"] and fence["vmid"] != scope.vmid:
            return False
        if fence["addr_valid"]:
            return scope.page is not None and 0 <= (fence["addr"] >> 10) - scope.page < scope.pages
        return True
    if fence["addr_valid"]:
        page = (fence["addr"] >> PAGE_SHIFT) & ((1 << VPN_W) - 1)
        if scope.page is None or not 0 <= page - scope.page < scope.pages:
            return False
    if fence["asid_valid"]:
        if scope.global_map or fence["asid"] != scope.asid:
            return False
    return True


class PteMemory:
    """Doublewords of page tables with read errors, and per node the values that no fence has ordered yet."""

    def __init__(self, nodes=1):
        self.nodes = nodes
        self.words = {}
        self.errors = set()
        self.stale = {}                            # address: [(value, error, scope, nodes, serial)]
        self.pmp_stale = [[] for _ in range(nodes)]  # per node: [(cfg, addr, scope, serial)]
        self.version = 0
        self.serial = 0                            # counts writes, so a fence orders only older ones

    def read(self, pa):
        return self.words.get(pa & ~7, 0)

    def alternatives(self, pa, node=0):
        pa &= ~7
        now = (self.words.get(pa, 0), pa in self.errors)
        choices = [now]
        for value, error, _, nodes, _ in self.stale.get(pa, []):
            if node in nodes and (value, error) not in choices:
                choices.append((value, error))
        return choices

    def write(self, pa, value, scope=None):
        """Store a PTE. With a scope, the old value stays visible until a fence covers it."""
        pa &= ~7
        self.serial += 1
        if scope is not None:
            old = (self.words.get(pa, 0), pa in self.errors, scope, set(range(self.nodes)), self.serial)
            self.stale.setdefault(pa, []).append(old)
        self.words[pa] = value & MASK64
        self.version += 1

    def set_error(self, pa, error=True):
        pa &= ~7
        if error:
            self.errors.add(pa)
        else:
            self.errors.discard(pa)
        self.version += 1

    def change_pmp(self, node, old_cfg, old_addr):
        self.serial += 1
        self.pmp_stale[node].append((old_cfg, old_addr, Scope("PMP"), self.serial))
        self.version += 1

    def fence_done(self, fence, nodes, serial=None):
        """A fence has completed on `nodes`: drop the old values it orders there, those of writes
        up to `serial` (the writes made before it was accepted)."""
        if serial is None:
            serial = self.serial
        for pa in list(self.stale):
            kept = []
            for value, error, scope, live, written in self.stale[pa]:
                if written <= serial and (fence is None or fence_covers(fence, scope)):
                    live = live - set(nodes)
                if live:
                    kept.append((value, error, scope, live, written))
            if kept:
                self.stale[pa] = kept
            else:
                del self.stale[pa]
        for node in nodes:
            self.pmp_stale[node] = [item for item in self.pmp_stale[node]
                                    if not (item[3] <= serial and (fence is None or fence_covers(fence, item[2])))]
        self.version += 1

    def emptied(self, node):
        """The node's TLBs were reset and hold nothing old."""
        self.fence_done(None, [node])

    def view(self, node):
        return NodeView(self, node)

    def current(self):
        return CurrentView(self)


class NodeView:
    def __init__(self, memory, node):
        self.memory = memory
        self.node = node

    def alternatives(self, pa):
        return self.memory.alternatives(pa, self.node)


class CurrentView:
    def __init__(self, memory):
        self.memory = memory

    def alternatives(self, pa):
        pa &= ~7
        return [(self.memory.words.get(pa, 0), pa in self.memory.errors)]


class Expectation:
    """Cached sets of the answers one node may give, rebuilt when memory or PMP changes."""

    def __init__(self, memory, node=0):
        self.memory = memory
        self.node = node
        self.cache = {}
        self.version = None

    def allowed(self, ctx, vpn, access):
        if self.version != self.memory.version:
            self.cache.clear()
            self.version = self.memory.version
        key = (ctx, vpn, access)
        answers = self.cache.get(key)
        if answers is None:
            pmp = [(ctx.pmpcfg, ctx.pmpaddr)]
            pmp += [(cfg, addr) for cfg, addr, _, _ in self.memory.pmp_stale[self.node]]
            answers = translate_all(self.memory.view(self.node), ctx, vpn << PAGE_SHIFT, access, pmp)
            answers = {normal(answer) for answer in answers}
            self.cache[key] = answers
        return answers


def normal(answer):
    """An answer as the ports can show it (GPA of 50 bits)."""
    if answer.kind == "guest":
        return Answer("guest", gpa=answer.gpa & ((1 << GPA_W) - 1), gpa_implicit=answer.gpa_implicit)
    return answer


def fence_request(kind, addr=None, asid=None, vmid=None):
    return {
        "kind": kind,
        "addr_valid": addr is not None,
        "addr": addr or 0,
        "asid_valid": asid is not None,
        "asid": asid or 0,
        "vmid_valid": vmid is not None,
        "vmid": vmid or 0,
    }

