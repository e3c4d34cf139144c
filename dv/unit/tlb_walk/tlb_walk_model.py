"""Translation function of the walker, written from the privileged architecture.

Sv39 and Sv48, VS stage over Sv39x4 and Sv48x4, G stage only, Bare and
M-mode, PMP at 4 KiB granularity, Svade, no Svnapot and no Svpbmt.
"""

from dataclasses import dataclass, field

# Regimes, accesses, fault kinds and modes, as the package encodes them
REGIME_M, REGIME_BARE, REGIME_SATP, REGIME_VS, REGIME_G = range(5)
READ, WRITE, EXEC = range(3)
FAULT_NONE, FAULT_PAGE, FAULT_GUEST, FAULT_ACCESS = range(4)
PRIV_U, PRIV_S, PRIV_M = 0, 1, 3
MODE_BARE, MODE_SV39, MODE_SV48 = 0, 8, 9

PA_W = 56
GPA_W = 50
PPN_W = 44
PMP_ENTRIES = 16
PMP_G = 10

PTE_V, PTE_R, PTE_W, PTE_X, PTE_U, PTE_G, PTE_A, PTE_D = (1 << bit for bit in range(8))


class Fault(Exception):
    def __init__(self, kind, gpa=0, implicit=False):
        super().__init__(kind)
        self.kind = kind
        self.gpa = gpa & ((1 << GPA_W) - 1)
        self.implicit = implicit


@dataclass
class Context:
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


@dataclass
class Pmp:
    cfg: list = field(default_factory=lambda: [0] * PMP_ENTRIES)
    addr: list = field(default_factory=lambda: [0] * PMP_ENTRIES)

    def ranges(self):
        """(index, first page, end page, cfg) of every entry that matches something."""
        result = []
        for index in range(PMP_ENTRIES):
            mode = (self.cfg[index] >> 3) & 3
            if mode == 1:
                low = 0 if index == 0 else self.addr[index - 1] >> (PMP_G)
                high = self.addr[index] >> PMP_G
                result.append((index, low, high, self.cfg[index]))
            elif mode == 3:
                value = self.addr[index] | ((1 << (PMP_G - 1)) - 1)
                ones = 0
                while ones < 54 and (value >> ones) & 1:
                    ones += 1
                size_bytes = 1 << (ones + 3)
                base = (value & ~((1 << ones) - 1)) << 2
                result.append((index, base >> 12, (base + size_bytes) >> 12, self.cfg[index]))
        return result

    def check(self, page, m_mode):
        """(r, w, x) of one 4 KiB page."""
        for _, low, high, cfg in self.ranges():
            if low <= page < high:
                if m_mode and not (cfg >> 7) & 1:
                    return (1, 1, 1)
                return (cfg & 1, (cfg >> 1) & 1, (cfg >> 2) & 1)
        return (1, 1, 1) if m_mode else (0, 0, 0)

    def splits(self, page, level):
        """A region begins or ends strictly inside the superpage of `page`."""
        if level == 0:
            return False
        size = 1 << (9 * level)
        first = page & ~(size - 1)
        end = first + size
        for _, low, high, _ in self.ranges():
            if first < low < end or first < high < end:
                return True
        return False


@dataclass
class Miss:
    vpn: int
    access: int
    regime: int
    priv: int
    asid: int = 0
    vmid: int = 0


@dataclass
class Entry:
    vpn: int
    regime: int
    asid: int
    vmid: int
    global_map: int
    level: int
    leaf_level: int
    ppn: int
    s_perm: tuple
    g_perm: tuple
    pmp: tuple


ALL_PERM = (1, 1, 1, 1, 1)


class Contexts:
    """Walk contexts in use. A new walk takes the lowest free context, whose number
    tags its PTE reads, and the context is free again once the L2 has taken the
    walk's result."""

    def __init__(self, count):
        self.count = count
        self.busy = set()

    def accept(self):
        free = [index for index in range(self.count) if index not in self.busy]
        assert free, "a walk accepted with every context in use"
        self.busy.add(free[0])
        return free[0]

    def release(self, index):
        self.busy.remove(index)


class WalkCache:
    """Pointers to page tables of one stage, in `entries` entries replaced round-robin.

    An entry maps the page-number bits above a table's level to that table's
    page. Its tag is the regime, mode, ASID and VMID in the S and VS cache, and
    the mode and VMID in the G cache. An S or VS entry also keeps the G bits of
    the pointers above the table. A lookup gives the deepest table held."""

    def __init__(self, entries):
        self.entries = [None] * entries
        self.victim = 0

    def install(self, tag, level, vpn, table, global_map):
        self.entries[self.victim] = (tag, level, vpn >> (9 * (level + 1)), table, global_map)
        self.victim = (self.victim + 1) % len(self.entries)

    def lookup(self, tag, vpn):
        """(level, table, G bits above it) of the deepest table held, or None."""
        found = None
        for entry in self.entries:
            if entry is None:
                continue
            entry_tag, level, prefix, table, global_map = entry
            if entry_tag == tag and prefix == vpn >> (9 * (level + 1)):
                if found is None or level < found[0]:
                    found = (level, table, global_map)
        return found


class GStageTlb:
    """G-stage leaves with their VMID, guest physical page, level, physical page and R, W, X, U
    and D bits, in `entries` entries replaced round-robin."""

    def __init__(self, entries):
        self.entries = [None] * entries
        self.victim = 0

    def install(self, vmid, gppn, level, ppn, perm):
        self.entries[self.victim] = (vmid, level, gppn >> (9 * level), ppn, perm)
        self.victim = (self.victim + 1) % len(self.entries)

    def lookup(self, vmid, gppn):
        """(physical page, level, permissions) of the leaf held for the guest page, or None."""
        for entry in self.entries:
            if entry is not None:
                entry_vmid, level, prefix, ppn, perm = entry
                if entry_vmid == vmid and prefix == gppn >> (9 * level):
                    low = (1 << (9 * level)) - 1
                    return (ppn & ~low) | (gppn & low), level, perm
        return None


class WalkCaches:
    """The S and VS walk cache, the G walk cache and the G-stage TLB of the walker.

    A walk looks up the S or VS cache at its start, and every guest physical
    address it reads or ends at in the G-stage TLB and then the G cache. A
    G-stage TLB hit serves only an access that its leaf allows."""

    def __init__(self, cache_entries, gtlb_entries):
        self.s = WalkCache(cache_entries)
        self.g = WalkCache(cache_entries)
        self.gtlb = GStageTlb(gtlb_entries)


def g_allowed(perm, kind, mxr):
    """A G-stage leaf's R, W, X, U and D allow the access (A and alignment aside)."""
    r, w, x, u, d = perm
    return u and {READ: r or (x and mxr), WRITE: w and d, EXEC: x}[kind]


def pte_perm(pte):
    return (int(bool(pte & PTE_R)), int(bool(pte & PTE_W)), int(bool(pte & PTE_X)),
            int(bool(pte & PTE_U)), int(bool(pte & PTE_D)))


def pte_reserved(pte):
    """V clear, W without R, bits 60:54, PBMT or N."""
    if not pte & PTE_V:
        return True
    if (pte & PTE_W) and not (pte & PTE_R):
        return True
    return (pte >> 54) & 0x3FF != 0


class Walker:
    """Translation function over a physical memory of 8-byte words.

    With `caches` (WalkCaches) the walk reads only what the walker's caches
    leave it to read, and installs what it reads, so `addresses` are the PTE
    reads of a walk that starts after the previous one has ended."""

    def __init__(self, memory, errors, pmp, ctx, caches=None):
        self.memory = memory
        self.errors = errors
        self.pmp = pmp
        self.ctx = ctx
        self.caches = caches
        self.reads = 0
        self.addresses = []

    def read_pte(self, pa):
        if not self.pmp.check(pa >> 12, m_mode=False)[0]:
            raise Fault(FAULT_ACCESS)
        if pa in self.errors:
            raise Fault(FAULT_ACCESS)
        self.reads += 1
        self.addresses.append(pa)
        return self.memory.get(pa, 0)

    def g_translate(self, gpa, access, implicit):
        """(physical page, leaf level, leaf permissions) of a guest physical address."""
        ctx = self.ctx
        if ctx.hgatp_mode == MODE_BARE:
            if gpa >> PA_W:
                raise Fault(FAULT_ACCESS)
            return gpa >> 12, 3, ALL_PERM
        fault_gpa = gpa if implicit else gpa & ~0xFFF
        levels = 4 if ctx.hgatp_mode == MODE_SV48 else 3
        width = 50 if levels == 4 else 41
        if gpa >> width:
            raise Fault(FAULT_GUEST, fault_gpa, implicit)
        kind = READ if implicit else access
        caches = self.caches
        if caches is not None:
            hit = caches.gtlb.lookup(ctx.hgatp_vmid, gpa >> 12)
            if hit is not None and g_allowed(hit[2], kind, ctx.mxr):
                return hit
        table = ctx.hgatp_ppn & ~3
        level = levels - 1
        tag = (ctx.hgatp_mode, ctx.hgatp_vmid)
        if caches is not None:
            cached = caches.g.lookup(tag, gpa >> 12)
            if cached is not None:
                level, table, _ = cached
        while True:
            index_bits = 11 if level == levels - 1 else 9
            index = (gpa >> (12 + 9 * level)) & ((1 << index_bits) - 1)
            pte = self.read_pte(table * 4096 + index * 8)
            if pte_reserved(pte):
                raise Fault(FAULT_GUEST, fault_gpa, implicit)
            if pte & (PTE_R | PTE_X):
                break
            if level == 0:
                raise Fault(FAULT_GUEST, fault_gpa, implicit)
            level -= 1
            table = (pte >> 10) & ((1 << PPN_W) - 1)
            if caches is not None:
                caches.g.install(tag, level, gpa >> 12, table, 0)
        ppn = (pte >> 10) & ((1 << PPN_W) - 1)
        low = (1 << (9 * level)) - 1
        if caches is not None and pte & PTE_U and pte & PTE_A and not ppn & low:
            caches.gtlb.install(ctx.hgatp_vmid, gpa >> 12, level, ppn, pte_perm(pte))
        allowed = g_allowed(pte_perm(pte), kind, ctx.mxr)
        if not (pte & PTE_U) or not allowed or not (pte & PTE_A) or ppn & low:
            raise Fault(FAULT_GUEST, fault_gpa, implicit)
        return (ppn & ~low) | ((gpa >> 12) & low), level, pte_perm(pte)

    def translate(self, miss):
        """An Entry, or raises Fault."""
        ctx = self.ctx
        vpn = miss.vpn
        s_perm = g_perm = ALL_PERM
        global_map = 0
        if miss.regime in (REGIME_M, REGIME_BARE):
            if vpn >> PPN_W:
                raise Fault(FAULT_ACCESS)
            page, s_level, g_level, leaf_level = vpn, 0, 0, 0
        elif miss.regime == REGIME_G:
            gpa = vpn << 12
            if ctx.hgatp_mode != MODE_BARE and vpn >> PPN_W:
                raise Fault(FAULT_GUEST, gpa, False)
            page, g_level, g_perm = self.g_translate(gpa, miss.access, implicit=False)
            s_level = 3
            leaf_level = g_level
        else:
            virt = miss.regime == REGIME_VS
            mode = ctx.vsatp_mode if virt else ctx.satp_mode
            root = ctx.vsatp_ppn if virt else ctx.satp_ppn
            sum_bit = ctx.vs_sum if virt else ctx.sum
            mxr = ctx.mxr or (virt and ctx.vs_mxr)
            levels = 4 if mode == MODE_SV48 else 3
            va_bits = 12 + 9 * levels
            top = vpn >> (va_bits - 13)
            if top not in (0, (1 << (64 - va_bits + 1)) - 1):
                raise Fault(FAULT_PAGE)
            table = root
            level = levels - 1
            tag = (miss.regime, mode, miss.asid, miss.vmid)
            if self.caches is not None:
                cached = self.caches.s.lookup(tag, vpn)
                if cached is not None:
                    level, table, global_map = cached
            while True:
                address = table * 4096 + ((vpn >> (9 * level)) & 0x1FF) * 8
                if virt:
                    pa_page, _, _ = self.g_translate(address, READ, implicit=True)
                    address = pa_page * 4096 + (address & 0xFFF)
                pte = self.read_pte(address)
                if pte_reserved(pte):
                    raise Fault(FAULT_PAGE)
                if pte & (PTE_R | PTE_X):
                    break
                if level == 0:
                    raise Fault(FAULT_PAGE)
                global_map |= int(bool(pte & PTE_G))
                level -= 1
                table = (pte >> 10) & ((1 << PPN_W) - 1)
                if self.caches is not None:
                    self.caches.s.install(tag, level, vpn, table, global_map)
            global_map |= int(bool(pte & PTE_G))
            ppn = (pte >> 10) & ((1 << PPN_W) - 1)
            low = (1 << (9 * level)) - 1
            allowed = {
                READ: pte & PTE_R or (pte & PTE_X and mxr),
                WRITE: pte & PTE_W and pte & PTE_D,
                EXEC: pte & PTE_X,
            }[miss.access]
            if miss.priv == PRIV_U:
                priv_ok = pte & PTE_U
            elif miss.access == EXEC:
                priv_ok = not pte & PTE_U
            else:
                priv_ok = not pte & PTE_U or sum_bit
            if not allowed or not priv_ok or not pte & PTE_A or ppn & low:
                raise Fault(FAULT_PAGE)
            s_perm = pte_perm(pte)
            s_level = leaf_level = level
            page = (ppn & ~low) | (vpn & low)
            g_level = 3
            if virt:
                page, g_level, g_perm = self.g_translate(page << 12, miss.access, implicit=False)
        pmp = self.pmp.check(page, m_mode=miss.regime == REGIME_M)
        if not pmp[{READ: 0, WRITE: 1, EXEC: 2}[miss.access]]:
            raise Fault(FAULT_ACCESS)
        level = min(s_level, g_level)
        if self.pmp.splits(page, level):
            level = 0
        return Entry(vpn=vpn & ~((1 << (9 * level)) - 1), regime=miss.regime, asid=miss.asid,
                     vmid=miss.vmid, global_map=global_map, level=level, leaf_level=leaf_level,
                     ppn=page, s_perm=s_perm, g_perm=g_perm, pmp=pmp)
