from dataclasses import dataclass

from tlb_model import (
    EXEC, GPA_BITS, LEVELS, MODE_SV39, MODE_SV48, PAGE_SHIFT, PMP_ENTRIES, PMP_L,
    PMP_NA4, PMP_NAPOT, PMP_R, PMP_TOR, PMP_W, PMP_X, PRIV_M, PRIV_S, PRIV_U, PTE_A, PTE_D,
    PTE_G, PTE_N, PTE_PBMT, PTE_R, PTE_U, PTE_V, PTE_W, PTE_X, READ, WRITE, Context, Scope,
    hgatp_value, make_pte, pte_ppn, satp_value,
)

LEAF_RW = PTE_V | PTE_R | PTE_W | PTE_A | PTE_D
LEAF_RWX = LEAF_RW | PTE_X
TABLE = PTE_V

# Physical layout: frames for tables and pages are allocated upwards from
# FRAME_BASE, inside the PMP region that S and U may use. DENIED_BASE is a
# 64 KiB region that PMP denies to S and U (PTE reads and pages placed there
# take access faults), and M_LOCKED_BASE a locked region that M may only read.
FRAME_BASE = 0x8000_0000
DENIED_BASE = 0x7000_0000
M_LOCKED_BASE = 0x7100_0000
PMP_TOP = 0x40_0000_0000

# Fault cases that a table can hold on purpose, with the answer kind they give
S_FAULTS = {
    "invalid_leaf": "page",
    "invalid_table": "page",
    "write_no_read": "page",
    "reserved_bits": "page",
    "n_bit": "page",
    "pbmt_bits": "page",
    "misaligned_superpage": "page",
    "accessed_clear": "page",
    "dirty_clear_store": "page",
    "no_leaf": "page",
    "user_page_from_supervisor": "page",
    "supervisor_page_from_user": "page",
    "exec_without_x": "page",
    "non_canonical": "page",
    "pte_in_denied_region": "access",
    "pte_read_error": "access",
    "page_in_denied_region": "access",
}

G_FAULTS = {
    "g_invalid_leaf": "guest",
    "g_no_user": "guest",
    "g_read_only_store": "guest",
    "g_dirty_clear_store": "guest",
    "g_table_page_invalid": "guest",
    "g_pte_read_error": "access",
    "g_gpa_out_of_range": "guest",
    "g_pte_in_denied_region": "access",
}


class Frames:
    """Physical page allocator."""

    def __init__(self, rng, base=FRAME_BASE):
        self.rng = rng
        self.next = base >> PAGE_SHIFT

    def take(self, count=1, align=1):
        self.next = (self.next + align - 1) // align * align
        first = self.next
        self.next += count
        return first

    def take_scattered(self):
        # Leave random holes so that tables and pages spread over L2 sets
        self.next += self.rng.randrange(4)
        return self.take()


class Tables:
    """One page-table tree of the S, VS or G stage.

    Table addresses are in the stage's input space of its tables: physical
    for S and G, guest physical for VS. `store` writes a PTE at such an
    address and `new_table` returns the page number of a zeroed table.
    """

    def __init__(self, stage, mode, new_table, store, load):
        self.stage = stage
        self.mode = mode
        self.levels = LEVELS[mode]
        self.new_table = new_table
        self.store = store
        self.load = load
        self.root = new_table(root=True)

    def index(self, address, level):
        width = 9 + (2 if self.stage == "G" and level == self.levels - 1 else 0)
        return (address >> (PAGE_SHIFT + 9 * level)) & ((1 << width) - 1)

    def pte_address(self, address, level):
        """Address of the PTE at `level` for `address`, creating the tables above it."""
        table = self.root
        for current in range(self.levels - 1, level, -1):
            entry = (table << PAGE_SHIFT) + self.index(address, current) * 8
            pte = self.load(entry)
            if pte & PTE_V and pte & (PTE_R | PTE_X):
                raise ValueError(f"{self.stage} table: {address:#x} lies under a leaf")
            if not pte & PTE_V:
                child = self.new_table(root=False)
                self.store(entry, make_pte(child, TABLE))
                table = child
            else:
                table = pte_ppn(pte)
        return (table << PAGE_SHIFT) + self.index(address, level) * 8

    def map(self, address, ppn, flags, level=0):
        entry = self.pte_address(address, level)
        self.store(entry, make_pte(ppn, flags))
        return entry

    def write(self, address, level, value, scope=None):
        entry = self.pte_address(address, level)
        self.store(entry, value, scope)
        return entry


@dataclass
class Mapping:
    """One page that tests access: where it is, what it is, and what should happen."""

    name: str
    regime: str          # "satp", "vs", "g", "bare" or "m"
    space: object        # the AddressSpace or Guest it belongs to
    va: int
    access: int = READ
    expect: str = "hit"  # the answer kind the generator intended
    priv: int = PRIV_S


class AddressSpace:
    """An S-stage address space (satp) or a guest's VS-stage one (vsatp)."""

    def __init__(self, system, mode, asid, guest=None):
        self.system = system
        self.mode = mode
        self.asid = asid
        self.guest = guest
        self.next_region = 1
        stage = "VS" if guest else "S"
        if guest:
            self.tables = Tables(stage, mode, guest.new_table_page, guest.store_guest, guest.load_guest)
        else:
            self.tables = Tables(stage, mode, system.new_table, system.store, system.load)

    @property
    def satp(self):
        return satp_value(self.mode, self.asid, self.tables.root)

    def region(self):
        """VA base of a region of its own root entry, so a fault placed in it hurts nothing else."""
        top = LEVELS[self.mode] - 1
        base = self.next_region << (PAGE_SHIFT + 9 * top)
        self.next_region += 1
        return base

    def scope(self, va, level=0):
        stage = "VS" if self.guest else "S"
        vmid = self.guest.vmid if self.guest else 0
        return Scope(stage, self.asid, vmid, (va >> PAGE_SHIFT) if level == 0 else None)

    def backing(self, pages=1, align=1):
        """Output page numbers for data pages: PA for S, GPA (mapped in G) for VS."""
        if self.guest:
            return self.guest.data_pages(pages, align)
        return self.system.frames.take(pages, align)


class Guest:
    """A virtual machine: its G-stage tables and guest physical memory."""

    def __init__(self, system, mode, vmid):
        self.system = system
        self.mode = mode
        self.vmid = vmid
        self.map_of = {}          # GPA page: PA page, for the VS tables
        self.next_gpa = 1 << 18   # GPA page of the next guest page (1 GiB)
        self.tables = Tables("G", mode, self._g_table, system.store, system.load)
        self.next_region = 2

    @property
    def hgatp(self):
        return hgatp_value(self.mode, self.vmid, self.tables.root)

    def _g_table(self, root):
        if root:
            return self.system.frames.take(4, 4)
        return self.system.new_table(root=False)

    def gpa_region(self):
        """A 1 GiB GPA region far above the guest pages."""
        base = (128 + self.next_region) << 30
        self.next_region += 1
        return base

    def new_table_page(self, root):
        gpa_page = self.next_gpa
        self.next_gpa += 1
        frame = self.system.new_table(root=False)
        self.map_of[gpa_page] = frame
        self.tables.map(gpa_page << PAGE_SHIFT, frame, LEAF_RW | PTE_U)
        return gpa_page

    def store_guest(self, gpa, value, scope=None):
        self.system.store((self.map_of[gpa >> PAGE_SHIFT] << PAGE_SHIFT) | (gpa & 0xFFF), value, scope)

    def load_guest(self, gpa):
        return self.system.load((self.map_of[gpa >> PAGE_SHIFT] << PAGE_SHIFT) | (gpa & 0xFFF))

    def data_pages(self, pages=1, align=1, flags=LEAF_RWX | PTE_U):
        self.next_gpa = (self.next_gpa + align - 1) // align * align
        first = self.next_gpa
        self.next_gpa += pages
        for page in range(first, first + pages):
            self.tables.map(page << PAGE_SHIFT, self.system.frames.take_scattered(), flags)
        return first

    def super_gpa(self, level):
        """A GPA superpage backed by a G-stage leaf of the same size."""
        align = 1 << (9 * level)
        self.next_gpa = (self.next_gpa + align - 1) // align * align
        first = self.next_gpa
        self.next_gpa += align
        self.tables.map(first << PAGE_SHIFT, super_ppn(self.system.rng, level), LEAF_RWX | PTE_U, level)
        return first

    def g_scope(self, gpa_page):
        return Scope("G", 0, self.vmid, gpa_page)


class System:
    """Physical memory of page tables, PMP settings and every address space of a test."""

    def __init__(self, memory, rng):
        self.memory = memory
        self.rng = rng
        self.frames = Frames(rng)
        self.mappings = []
        self.pmpcfg, self.pmpaddr = default_pmp()

    def new_table(self, root=False):
        return self.frames.take_scattered()

    def store(self, pa, value, scope=None):
        self.memory.write(pa, value, scope)

    def load(self, pa):
        return self.memory.read(pa)

    def context(self, **fields):
        return Context(pmpcfg=self.pmpcfg, pmpaddr=self.pmpaddr, **fields)


# PMP

def napot(base, size):
    return (base >> 2) | ((size >> 3) - 1)


def default_pmp():
    """Entries by priority: a locked M region, a denied region, an NA4 entry, TOR and a catch-all NAPOT."""
    cfg = [0] * PMP_ENTRIES
    addr = [0] * PMP_ENTRIES
    cfg[0] = (PMP_NAPOT << 3) | PMP_L | PMP_R
    addr[0] = napot(M_LOCKED_BASE, 0x1_0000)
    cfg[1] = (PMP_NAPOT << 3)
    addr[1] = napot(DENIED_BASE, 0x1_0000)
    cfg[2] = (PMP_NA4 << 3)                     # not selectable at G = 10, so OFF
    addr[2] = FRAME_BASE >> 2
    addr[3] = FRAME_BASE >> 2
    cfg[4] = (PMP_TOR << 3) | PMP_R | PMP_W | PMP_X
    addr[4] = PMP_TOP >> 2
    cfg[5] = (PMP_NAPOT << 3) | PMP_R | PMP_X
    addr[5] = napot(0, 1 << 54)
    return tuple(cfg), tuple(addr)


# SCENARIO

def super_ppn(rng, level):
    """A random aligned output page for a superpage, inside the TOR region below PMP_TOP."""
    if level >= 3:
        return 0
    if level == 2:
        return rng.randrange(4, 200) << 18
    return rng.randrange(4 << 9, 200 << 9) << 9


def set_flags(pte, clear=0, set_=0):
    return (pte & ~clear) | set_


def build_scenario(memory, rng, s_mode=MODE_SV39, vs_mode=MODE_SV39, g_mode=MODE_SV39,
                   pages=12, faults=True):
    """Address spaces with random pages, superpages and every fault kind, and their mappings."""
    system = System(memory, rng)
    host = AddressSpace(system, s_mode, asid=rng.randrange(1, 1 << 16))
    other = AddressSpace(system, MODE_SV48 if s_mode == MODE_SV39 else MODE_SV39,
                         asid=(host.asid + rng.randrange(1, 1 << 15)) % (1 << 16) or 1)
    guest = Guest(system, g_mode, vmid=rng.randrange(1, 1 << 14))
    vspace = AddressSpace(system, vs_mode, asid=rng.randrange(1, 1 << 16), guest=guest)
    system.host, system.other, system.guest, system.vspace = host, other, guest, vspace
    for space in (host, other, vspace):
        fill_space(system, space, rng, pages, faults)
    fill_g_only(system, guest, rng, pages, faults)
    fill_bare(system, rng)
    return system


def add(system, name, regime, space, va, access=READ, expect="hit", priv=PRIV_S):
    system.mappings.append(Mapping(name, regime, space, va, access, expect, priv))


def fill_space(system, space, rng, pages, faults):
    regime = "vs" if space.guest else "satp"
    tables = space.tables

    # ordinary 4 KiB pages, some user, some global, some read-only or execute-only
    base = space.region()
    for number in range(pages):
        va = base + (rng.randrange(1 << 18) << PAGE_SHIFT)
        flags = rng.choice([LEAF_RWX, LEAF_RW, PTE_V | PTE_R | PTE_A, PTE_V | PTE_X | PTE_A, LEAF_RWX])
        user = rng.random() < 0.5
        if user:
            flags |= PTE_U
        # A global page must read the same in every address space, so it is
        # mirrored into the other S space, below that space's own regions.
        shared = space is system.host and space.mode == MODE_SV39 and not user and rng.random() < 0.3
        if shared:
            flags |= PTE_G
        ppn = space.backing()
        tables.map(va, ppn, flags)
        if shared:
            system.other.tables.map(va, ppn, flags)
        add(system, f"page{number}", regime, space, va, priv=PRIV_U if user else PRIV_S,
            expect="hit" if flags & PTE_R else "page")

    # superpages of every size the mode has
    for level in range(1, LEVELS[space.mode]):
        if space.guest and level > 2:
            break
        region = space.region()
        top = LEVELS[space.mode] - 1
        va = region if level == top else region + (rng.randrange(1 << 9) << (PAGE_SHIFT + 9 * level))
        ppn = space.guest.super_gpa(level) if space.guest else super_ppn(rng, level)
        tables.map(va, ppn, LEAF_RWX, level)
        inside = va + (rng.randrange(1 << 9) << (PAGE_SHIFT + 9 * (level - 1)))
        add(system, f"superpage{level}", regime, space, inside)
        add(system, f"superpage{level}_base", regime, space, va)

    if not faults:
        return

    # fault cases, one region each
    def case(name, access=READ, priv=PRIV_S, flags=LEAF_RWX):
        va = space.region() + (rng.randrange(1 << 9) << PAGE_SHIFT)
        tables.map(va, space.backing(), flags)
        add(system, name, regime, space, va, access, S_FAULTS[name], priv)
        return va

    va = case("invalid_leaf", flags=LEAF_RWX & ~PTE_V)
    va = case("write_no_read", access=WRITE, flags=(LEAF_RWX & ~PTE_R))
    case("reserved_bits", flags=LEAF_RWX | (1 << 55))
    case("n_bit", flags=LEAF_RWX | PTE_N)
    case("pbmt_bits", flags=LEAF_RWX | PTE_PBMT)
    case("accessed_clear", flags=LEAF_RWX & ~PTE_A)
    case("dirty_clear_store", access=WRITE, flags=LEAF_RWX & ~PTE_D)
    case("user_page_from_supervisor", access=EXEC, flags=LEAF_RWX | PTE_U)
    case("supervisor_page_from_user", priv=PRIV_U)
    case("exec_without_x", access=EXEC, flags=LEAF_RW)

    # table entry with V clear
    va = case("invalid_table")
    entry = tables.pte_address(va, 1)
    space_store(space, entry, set_flags(space_load(space, entry), clear=PTE_V))

    # misaligned 2 MiB superpage
    va = space.region() + (rng.randrange(1 << 9) << (PAGE_SHIFT + 9))
    tables.map(va, super_ppn(rng, 1) + 1, LEAF_RWX, 1)
    add(system, "misaligned_superpage", regime, space, va, READ, "page")

    # a non-leaf at level 0
    va = case("no_leaf")
    entry = tables.pte_address(va, 0)
    space_store(space, entry, make_pte(pte_ppn(space_load(space, entry)), TABLE))

    # non-canonical address in the mode
    bits = {MODE_SV39: 39, MODE_SV48: 48}[space.mode]
    add(system, "non_canonical", regime, space, (1 << (bits + 1)) | (0x5 << PAGE_SHIFT), READ, "page")

    # accessed page in a PMP-denied frame
    region = space.region()
    va = region + (rng.randrange(1 << 9) << PAGE_SHIFT)
    if space.guest:
        gpa = space.guest.data_pages(1)
        space.guest.tables.map(gpa << PAGE_SHIFT, (DENIED_BASE >> PAGE_SHIFT) + 1, LEAF_RWX | PTE_U)
        tables.map(va, gpa, LEAF_RWX)
    else:
        tables.map(va, (DENIED_BASE >> PAGE_SHIFT) + 1, LEAF_RWX)
    add(system, "page_in_denied_region", regime, space, va, READ, "access")

    if not space.guest:
        # a level-1 table placed in the denied region, and a PTE whose read fails
        region = space.region()
        va = region + (rng.randrange(1 << 9) << PAGE_SHIFT)
        denied = (DENIED_BASE >> PAGE_SHIFT) + 2 + space.next_region % 8
        top = tables.levels - 1
        tables.store((tables.root << PAGE_SHIFT) + tables.index(va, top) * 8, make_pte(denied, TABLE))
        add(system, "pte_in_denied_region", regime, space, va, READ, "access")

        va = case("pte_read_error")
        system.memory.set_error(tables.pte_address(va, 0))
    else:
        va = case("pte_read_error")
        entry = tables.pte_address(va, 0)
        guest = space.guest
        system.memory.set_error((guest.map_of[entry >> PAGE_SHIFT] << PAGE_SHIFT) | (entry & 0xFFF))

        # guest faults met by a VS walk
        fill_nested_faults(system, space, rng)


def space_store(space, address, value, scope=None):
    if space.guest:
        space.guest.store_guest(address, value, scope)
    else:
        space.system.store(address, value, scope)


def space_load(space, address):
    return space.guest.load_guest(address) if space.guest else space.system.load(address)


def fill_nested_faults(system, space, rng):
    guest = space.guest
    tables = space.tables

    def vs_page(name, g_flags, access=READ, kind="guest"):
        va = space.region() + (rng.randrange(1 << 9) << PAGE_SHIFT)
        gpa = guest.data_pages(1, flags=g_flags)
        tables.map(va, gpa, LEAF_RWX)
        add(system, name, "vs", space, va, access, kind)
        return va, gpa

    vs_page("g_invalid_leaf", (LEAF_RWX | PTE_U) & ~PTE_V)
    vs_page("g_no_user", LEAF_RWX)
    vs_page("g_read_only_store", PTE_V | PTE_R | PTE_X | PTE_A | PTE_U | PTE_D, access=WRITE)
    vs_page("g_read_only_load", PTE_V | PTE_R | PTE_X | PTE_A | PTE_U | PTE_D, access=READ, kind="hit")
    vs_page("g_dirty_clear_store", (LEAF_RWX | PTE_U) & ~PTE_D, access=WRITE)

    # a VS table page whose G-stage leaf is invalid: an implicit guest fault
    va = space.region() + (rng.randrange(1 << 9) << PAGE_SHIFT)
    tables.map(va, guest.data_pages(1), LEAF_RWX)
    entry = tables.pte_address(va, 0)
    g_entry = guest.tables.pte_address(entry, 0)
    system.store(g_entry, set_flags(system.load(g_entry), clear=PTE_V))
    add(system, "g_table_page_invalid", "vs", space, va, READ, "guest")

    # a VS table page that G maps into the PMP-denied region
    va = space.region() + (rng.randrange(1 << 9) << PAGE_SHIFT)
    tables.map(va, guest.data_pages(1), LEAF_RWX)
    entry = tables.pte_address(va, 0)
    g_entry = guest.tables.pte_address(entry, 0)
    system.store(g_entry, make_pte((DENIED_BASE >> PAGE_SHIFT) + 12, LEAF_RW | PTE_U))
    add(system, "g_pte_in_denied_region", "vs", space, va, READ, "access")

    # a G-stage PTE whose read fails
    va = space.region() + (rng.randrange(1 << 9) << PAGE_SHIFT)
    gpa = guest.data_pages(1)
    tables.map(va, gpa, LEAF_RWX)
    system.memory.set_error(guest.tables.pte_address(gpa << PAGE_SHIFT, 0))
    add(system, "g_pte_read_error", "vs", space, va, READ, "access")

    # a VS leaf whose GPA is past the G-stage width
    va = space.region() + (rng.randrange(1 << 9) << PAGE_SHIFT)
    tables.map(va, 1 << (GPA_BITS[guest.mode] - PAGE_SHIFT), LEAF_RWX)
    add(system, "g_gpa_out_of_range", "vs", space, va, READ, "guest")

    # a 2 MiB VS page over 4 KiB G pages
    region = space.region()
    va = region + (rng.randrange(1 << 9) << (PAGE_SHIFT + 9))
    gpa = guest.data_pages(1 << 9, 1 << 9)
    tables.map(va, gpa, LEAF_RWX, 1)
    add(system, "split_superpage", "vs", space, va + (rng.randrange(1, 1 << 9) << PAGE_SHIFT))
    add(system, "split_superpage_base", "vs", space, va)


def fill_g_only(system, guest, rng, pages, faults):
    """Guest pages used with vsatp Bare (G-stage only)."""
    for number in range(pages // 2):
        gpa = guest.data_pages(1)
        add(system, f"g_page{number}", "g", guest, gpa << PAGE_SHIFT, priv=rng.choice([PRIV_S, PRIV_U]))
    region = guest.gpa_region()
    guest.tables.map(region, super_ppn(rng, 1), LEAF_RWX | PTE_U, 1)
    add(system, "g_superpage", "g", guest, region + (rng.randrange(1 << 9) << PAGE_SHIFT))
    if faults:
        gpa = guest.data_pages(1, flags=LEAF_RWX)
        add(system, "g_only_no_user", "g", guest, gpa << PAGE_SHIFT, READ, "guest")
        add(system, "g_only_out_of_range", "g", guest, 1 << GPA_BITS[guest.mode], READ, "guest")


def fill_bare(system, rng):
    for number in range(4):
        pa = system.frames.take() << PAGE_SHIFT
        add(system, f"bare{number}", "bare", None, pa)
        add(system, f"m{number}", "m", None, pa, priv=PRIV_M)
    add(system, "bare_denied", "bare", None, DENIED_BASE + 0x3000, READ, "access")
    add(system, "m_denied_region", "m", None, DENIED_BASE + 0x3000, READ, "hit", PRIV_M)
    add(system, "m_locked_store", "m", None, M_LOCKED_BASE + 0x1000, WRITE, "access", PRIV_M)
    add(system, "bare_too_wide", "bare", None, 1 << 60, READ, "access")


def context_for(system, mapping, access, fetch=False, sum_bit=0, mxr=0):
    """The context in which `mapping` is accessed from its intended privilege."""
    priv = mapping.priv
    virt = 0
    satp = vsatp = 0
    hgatp = system.guest.hgatp
    if mapping.regime == "m":
        priv = PRIV_M
    elif mapping.regime == "satp":
        satp = mapping.space.satp
    elif mapping.regime == "vs":
        virt = 1
        vsatp = mapping.space.satp
        satp = system.host.satp
    elif mapping.regime == "g":
        virt = 1
        satp = system.host.satp
    if not fetch:
        return system.context(priv=PRIV_M, data_priv=priv, data_virt=virt, satp=satp, vsatp=vsatp,
                              hgatp=hgatp, sum=sum_bit, mxr=mxr, vs_sum=sum_bit, vs_mxr=mxr)
    return system.context(priv=priv, virt=virt, data_priv=PRIV_M, satp=satp, vsatp=vsatp,
                          hgatp=hgatp, sum=sum_bit, mxr=mxr, vs_sum=sum_bit, vs_mxr=mxr)

