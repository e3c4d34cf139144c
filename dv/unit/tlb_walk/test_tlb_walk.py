"""Walker unit tests. Every result is compared with the translation function of the model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from tlb_walk_model import (EXEC, FAULT_ACCESS, FAULT_GUEST, FAULT_NONE, FAULT_PAGE, MODE_BARE,
                            MODE_SV39, MODE_SV48, PRIV_M, PRIV_S, PRIV_U, PTE_A, PTE_D, PTE_G,
                            PTE_R, PTE_U, PTE_V, PTE_W, PTE_X, READ, REGIME_BARE, REGIME_G,
                            REGIME_M, REGIME_SATP, REGIME_VS, WRITE, Context, Contexts, Fault,
                            Miss, Pmp, WalkCaches, Walker)

BUILD = os.environ.get("MFL_BUILD", "large")
WALKS = 4 if BUILD == "large" else 2
WALK_CACHE_ENTRIES = 16 if BUILD == "large" else 8
GTLB_ENTRIES = 16 if BUILD == "large" else 8
CLOCK_NS = 10
WATCHDOG = 20000

# Packed layouts of the package types, most significant field first
MISS_FIELDS = [("vpn", 52), ("access", 2), ("regime", 3), ("priv", 2), ("asid", 16), ("vmid", 14)]
CTX_FIELDS = [("priv", 2), ("virt", 1), ("data_priv", 2), ("data_virt", 1), ("satp_mode", 4),
              ("satp_asid", 16), ("satp_ppn", 44), ("vsatp_mode", 4), ("vsatp_asid", 16),
              ("vsatp_ppn", 44), ("hgatp_mode", 4), ("hgatp_vmid", 14), ("hgatp_ppn", 44),
              ("sum", 1), ("mxr", 1), ("vs_sum", 1), ("vs_mxr", 1)]
ENTRY_FIELDS = [("vpn", 52), ("regime", 3), ("asid", 16), ("vmid", 14), ("global_map", 1),
                ("level", 2), ("leaf_level", 2), ("ppn", 44), ("s_perm", 5), ("g_perm", 5),
                ("pmp", 3)]
FENCE_FIELDS = [("kind", 2), ("page_valid", 1), ("page", 52), ("asid_valid", 1), ("asid", 16),
                ("vmid_valid", 1), ("vmid", 14)]
SFENCE, HFENCE_VVMA, HFENCE_GVMA = range(3)


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def perm_bits(perm):
    word = 0
    for bit in perm:
        word = (word << 1) | bit
    return word


def pack_pmp(pmp):
    word = 0
    for index in reversed(range(16)):
        word = (word << 8) | pmp.cfg[index]
    for index in reversed(range(16)):
        word = (word << 54) | pmp.addr[index]
    return word


class PageTables:
    """Physical memory with page tables built on it."""

    def __init__(self, rng):
        self.rng = rng
        self.memory = {}
        self.errors = set()
        self.next_page = 0x80000

    def alloc(self, pages=1):
        page = self.next_page
        self.next_page += pages
        return page

    def write(self, pa, value):
        self.memory[pa] = value

    def map(self, root, levels, vpn, level, pte, root_index_bits=9, translate=None):
        """Writes the tables down to `level` and the leaf `pte`. `translate`
        maps a guest table page to the physical page it is stored in."""
        table = root
        for step in range(levels - 1, level, -1):
            bits = root_index_bits if step == levels - 1 else 9
            index = (vpn >> (9 * step)) & ((1 << bits) - 1)
            address = self.address(table, index, translate)
            current = self.memory.get(address, 0)
            if current & PTE_V and not current & (PTE_R | PTE_X) and not current >> 54:
                table = (current >> 10) & ((1 << 44) - 1)
                continue
            if current & PTE_V:
                return False
            new_table = translate.new_table() if translate else self.alloc()
            flags = PTE_V | (PTE_G if self.rng.random() < 0.05 else 0)
            self.write(address, (new_table << 10) | flags)
            table = new_table
        bits = root_index_bits if level == levels - 1 else 9
        address = self.address(table, (vpn >> (9 * level)) & ((1 << bits) - 1), translate)
        self.write(address, pte)
        return True

    def address(self, table, index, translate):
        if translate:
            return translate.physical(table) * 4096 + index * 8
        return table * 4096 + index * 8


class GuestSpace:
    """Guest physical pages for VS-stage tables, mapped by the G stage with 4 KiB leaves."""

    def __init__(self, tables, g_root, g_levels, stride=1):
        self.tables = tables
        self.g_root = g_root
        self.g_levels = g_levels
        self.stride = stride
        self.next_guest = 0x4000
        self.mapping = {}

    def new_table(self):
        guest = self.next_guest
        self.next_guest += self.stride
        physical = self.tables.alloc()
        self.mapping[guest] = physical
        self.tables.map(self.g_root, self.g_levels, guest, 0,
                        (physical << 10) | PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D,
                        root_index_bits=11)
        return guest

    def physical(self, guest):
        return self.mapping[guest]


def leaf_pte(rng, ppn, level, bad_rate):
    flags = PTE_V | PTE_A | PTE_D | rng.choice([PTE_R, PTE_R | PTE_W, PTE_R | PTE_X,
                                                PTE_X, PTE_R | PTE_W | PTE_X])
    flags |= rng.choice([0, PTE_U])
    flags |= PTE_G if rng.random() < 0.1 else 0
    ppn &= ~((1 << (9 * level)) - 1)
    pte = (ppn << 10) | flags
    if rng.random() < bad_rate:
        kind = rng.randrange(8)
        if kind == 0:
            pte &= ~PTE_V
        elif kind == 1:
            pte = (pte & ~(PTE_R | PTE_X)) | PTE_W
        elif kind == 2:
            pte |= 1 << rng.randrange(54, 64)
        elif kind == 3:
            pte &= ~PTE_A
        elif kind == 4:
            pte &= ~PTE_D
        elif kind == 5 and level:
            pte |= 1 << (10 + rng.randrange(9 * level))
        elif kind == 6:
            pte ^= PTE_U
        else:
            pte &= ~(PTE_R | PTE_W | PTE_X)
    return pte


class Harness:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.tables = PageTables(rng)
        self.pmp = Pmp()
        self.ctx = Context()
        self.pending = []  # walks to send: (id, miss)
        self.outstanding = {}  # id -> (miss, expected or None when the result may be marked)
        self.responses = []  # (ready cycle, tag, data, error)
        self.held = set()  # tags whose responses wait
        self.requests_in_flight = 0
        self.latency = (1, 12)
        self.req_ready_rate = 0.8
        self.done_ready_rate = 0.8
        self.out_of_order = True
        self.results = []
        self.checks = 0
        self.free_ids = list(range(4))
        self.mark_pulse = False
        self.apply_pulse = False
        self.ctx_pulse = False
        self.must_mark = set()  # walks in flight at a context change
        self.fence = {}
        self.trace = []
        self.max_in_flight = 0

    async def start(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        self.idle_inputs()
        self.apply_context()
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def idle_inputs(self):
        dut = self.dut
        dut.i_walk_valid.value = 0
        dut.i_walk_id.value = 0
        dut.i_walk_miss.value = 0
        dut.i_done_ready.value = 0
        dut.i_pte_req_ready.value = 0
        dut.i_pte_resp_valid.value = 0
        dut.i_pte_resp_tag.value = 0
        dut.i_pte_resp_data.value = 0
        dut.i_pte_resp_error.value = 0
        dut.i_fence_mark.value = 0
        dut.i_fence_apply.value = 0
        dut.i_fence.value = 0
        dut.i_ctx_change.value = 0

    def apply_context(self):
        ctx = self.ctx
        self.dut.i_ctx.value = pack(CTX_FIELDS, {
            "priv": PRIV_S, "data_priv": PRIV_S, "satp_mode": ctx.satp_mode,
            "satp_asid": ctx.satp_asid, "satp_ppn": ctx.satp_ppn, "vsatp_mode": ctx.vsatp_mode,
            "vsatp_asid": ctx.vsatp_asid, "vsatp_ppn": ctx.vsatp_ppn,
            "hgatp_mode": ctx.hgatp_mode, "hgatp_vmid": ctx.hgatp_vmid,
            "hgatp_ppn": ctx.hgatp_ppn, "sum": ctx.sum, "mxr": ctx.mxr, "vs_sum": ctx.vs_sum,
            "vs_mxr": ctx.vs_mxr})
        self.dut.i_pmp.value = pack_pmp(self.pmp)

    def model(self):
        return Walker(self.tables.memory, self.tables.errors, self.pmp, self.ctx)

    def expect(self, miss):
        try:
            return ("entry", self.model().translate(miss))
        except Fault as fault:
            return ("fault", fault)

    def send(self, miss, may_be_marked=False):
        self.pending.append((miss, may_be_marked))

    async def step(self):
        """One cycle: sample the outputs, drive the inputs for the next edge."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG, "cycle watchdog: walks did not finish"

        # Results
        done_ready = self.rng.random() < self.done_ready_rate
        if dut.o_done_valid.value and done_ready:
            self.take_result()
        dut.i_done_ready.value = int(done_ready)

        # PTE requests
        req_ready = self.rng.random() < self.req_ready_rate
        if dut.o_pte_req_valid.value and req_ready:
            address = int(dut.o_pte_req_addr.value)
            tag = int(dut.o_pte_req_tag.value)
            assert address % 8 == 0
            latency = self.rng.randint(*self.latency)
            data = self.tables.memory.get(address, 0)
            self.responses.append((self.cycle + latency, tag, data, address in self.tables.errors))
            self.trace.append((self.cycle, "req", tag, address))
        dut.i_pte_req_ready.value = int(req_ready)

        # One response a cycle, in any order among those due
        due = [r for r in self.responses if r[0] <= self.cycle and r[1] not in self.held]
        if due:
            chosen = self.rng.choice(due) if self.out_of_order else min(due)
            self.responses.remove(chosen)
            _, tag, data, error = chosen
            dut.i_pte_resp_valid.value = 1
            dut.i_pte_resp_tag.value = tag
            dut.i_pte_resp_data.value = data
            dut.i_pte_resp_error.value = int(error)
            self.trace.append((self.cycle, "resp", tag, data))
        else:
            dut.i_pte_resp_valid.value = 0

        # Walk requests
        if self.pending and self.free_ids and dut.o_walk_ready.value:
            self.drive_walk()
        else:
            dut.i_walk_valid.value = 0
        self.max_in_flight = max(self.max_in_flight, len(self.outstanding))

        # Fences
        dut.i_fence_mark.value = int(self.mark_pulse)
        dut.i_fence_apply.value = int(self.apply_pulse)
        dut.i_fence.value = pack(FENCE_FIELDS, self.fence)
        if self.mark_pulse:
            for walk_id, record in self.outstanding.items():
                self.outstanding[walk_id] = (record[0], record[1], True, record[3])
        self.mark_pulse = False
        self.apply_pulse = False

        # Context change, seen with the new context in the same cycle
        dut.i_ctx_change.value = int(self.ctx_pulse)
        if self.ctx_pulse:
            self.must_mark.update(self.outstanding)
        self.ctx_pulse = False

    def drive_walk(self):
        """Drives the first pending walk, which the next edge accepts."""
        dut = self.dut
        miss, may_be_marked = self.pending.pop(0)
        walk_id = self.free_ids.pop(0)
        dut.i_walk_valid.value = 1
        dut.i_walk_id.value = walk_id
        dut.i_walk_miss.value = pack(MISS_FIELDS, miss.__dict__)
        expected = self.expect(miss)
        self.outstanding[walk_id] = (miss, expected, may_be_marked or self.mark_pulse, self.cycle)
        self.trace.append((self.cycle, "walk", walk_id, hex(miss.vpn)))

    def take_result(self):
        dut = self.dut
        walk_id = int(dut.o_done_id.value)
        assert walk_id in self.outstanding, f"result for walk {walk_id}, which is not in flight"
        miss, expected, may_be_marked, start = self.outstanding.pop(walk_id)
        self.free_ids.append(walk_id)
        marked = int(dut.o_done_marked.value)
        fault = int(dut.o_done_fault.value)
        self.results.append((miss, marked, fault, self.cycle - start))
        if walk_id in self.must_mark:
            self.must_mark.discard(walk_id)
            assert marked, f"walk {walk_id} ({miss}) in flight at a context change or at a " \
                "fence that names it returned unmarked"
            return
        if marked:
            assert may_be_marked, f"walk {walk_id} ({miss}) returned marked without a mark"
            return
        self.checks += 1
        kind, value = expected
        where = f"walk {walk_id} vpn {miss.vpn:#x} {miss}"
        if kind == "fault":
            assert fault == value.kind, f"{where}: fault {fault}, expected {value.kind}"
            if value.kind == FAULT_GUEST:
                assert int(dut.o_done_gpa.value) == value.gpa, \
                    f"{where}: gpa {int(dut.o_done_gpa.value):#x}, expected {value.gpa:#x}"
                assert int(dut.o_done_gpa_implicit.value) == int(value.implicit), \
                    f"{where}: gpa_implicit, expected {value.implicit}"
            return
        assert fault == FAULT_NONE, f"{where}: fault {fault}, expected the entry {value}"
        got = unpack(ENTRY_FIELDS, int(dut.o_done_entry.value))
        want = dict(value.__dict__)
        want["s_perm"] = perm_bits(value.s_perm)
        want["g_perm"] = perm_bits(value.g_perm)
        want["pmp"] = perm_bits(value.pmp)
        for name, _ in ENTRY_FIELDS:
            assert got[name] == want[name], \
                f"{where}: entry {name} {got[name]:#x}, expected {want[name]:#x}"

    async def drain(self):
        while self.pending or self.outstanding:
            await self.step()
        for _ in range(3):
            await self.step()
        assert not self.dut.o_done_valid.value
        assert not self.dut.o_pte_req_valid.value
        assert not self.responses


def open_pmp(pmp, rng, boundaries=True):
    """Entry 15 allows everything. A few TOR regions below it restrict data pages."""
    pmp.cfg = [0] * 16
    pmp.addr = [0] * 16
    pmp.cfg[15] = 0x1F  # NAPOT RWX
    pmp.addr[15] = (1 << 54) - 1
    if boundaries:
        # Read-only pages and a no-access page inside 2 MiB superpages of the data region
        base = 0x100000
        pmp.addr[0] = (base + 0x203) << 10
        pmp.cfg[1] = 0x08 | 0x1  # TOR, R
        pmp.addr[1] = (base + 0x205) << 10
        pmp.cfg[2] = 0x08  # TOR, no access
        pmp.addr[2] = (base + 0x206) << 10
        pmp.cfg[3] = 0x18 | 0x7  # NAPOT 8 KiB, RWX
        pmp.addr[3] = ((base + 0x408) << 10) | 0x1FF | (1 << 9)


def random_access(rng):
    return rng.choice([READ, READ, WRITE, EXEC])


def build_native(h, mode, count, bad_rate):
    """A root and `count` random mappings. Returns VPNs worth walking."""
    rng = h.rng
    levels = 4 if mode == MODE_SV48 else 3
    root = h.tables.alloc()
    vpns = []
    for _ in range(count):
        level = rng.choice([0, 0, 0, 1, 1, 2] + ([3] if levels == 4 else []))
        vpn = rng.getrandbits(9 * levels)
        if vpn >> (9 * levels - 1):
            vpn |= ((1 << 52) - 1) ^ ((1 << (9 * levels)) - 1)  # sign-extend
        ppn = rng.choice([0x100000 + rng.getrandbits(12), rng.getrandbits(30) << 9])
        if h.tables.map(root, levels, vpn, level, leaf_pte(rng, ppn, level, bad_rate)):
            vpns.append(vpn)
            vpns.append(vpn ^ rng.getrandbits(9 * level) if level else vpn ^ 1)
    for _ in range(count // 4):
        vpns.append(rng.getrandbits(52))  # mostly not canonical
        vpns.append(rng.getrandbits(9 * levels))
    return root, vpns


def build_guest(h, vs_mode, g_mode, count, bad_rate):
    """VS tables in guest physical pages, final guest pages mapped by G leaves of
    every size. Returns the VS root (a guest page), the G root and VPNs."""
    rng = h.rng
    g_levels = 4 if g_mode == MODE_SV48 else 3
    h.tables.next_page += -h.tables.next_page % 4
    g_root = h.tables.alloc(4)
    guest = GuestSpace(h.tables, g_root, g_levels)
    vs_root = guest.new_table()
    vs_levels = 4 if vs_mode == MODE_SV48 else 3
    vpns = []
    for _ in range(count):
        level = rng.choice([0, 0, 1, 2] + ([3] if vs_levels == 4 else []))
        vpn = rng.getrandbits(9 * vs_levels - 1)
        gppn = (0x200000 + rng.getrandbits(20)) & ~((1 << (9 * level)) - 1)
        if vs_mode is not None:
            if not h.tables.map(vs_root, vs_levels, vpn, level, leaf_pte(rng, gppn, level, bad_rate),
                                translate=guest):
                continue
            page_gppn = gppn | (vpn & ((1 << (9 * level)) - 1))
        else:
            page_gppn = gppn
            vpn = gppn
        g_level = rng.choice([0, 0, 1, 2])
        ppn = (0x100000 + rng.getrandbits(14)) if g_level == 0 else rng.getrandbits(26) << 18
        h.tables.map(g_root, g_levels, page_gppn, g_level,
                     leaf_pte(rng, ppn, g_level, bad_rate) | PTE_U, root_index_bits=11)
        vpns.append(vpn)
        vpns.append(vpn ^ 1)
    for _ in range(count // 4):
        vpns.append(rng.getrandbits(52 if vs_mode is None else 9 * vs_levels))
    return vs_root, g_root, vpns


async def run_walks(h, misses):
    for miss in misses:
        h.send(miss)
    await h.drain()


@cocotb.test()
async def test_native(dut):
    """Sv39 and Sv48 walks against random tables, with faults of every kind."""
    rng = random.Random(11)
    h = Harness(dut, rng)
    await h.start()
    for mode in (MODE_SV39, MODE_SV48):
        open_pmp(h.pmp, rng)
        root, vpns = build_native(h, mode, 60, bad_rate=0.25)
        h.ctx = Context(satp_mode=mode, satp_asid=5, satp_ppn=root, sum=rng.randrange(2),
                        mxr=rng.randrange(2))
        # A few PTE reads fail, and a few PTE pages are outside PMP
        for address in rng.sample(sorted(h.tables.memory), 4):
            h.tables.errors.add(address)
        h.apply_context()
        misses = []
        for _ in range(3):
            for vpn in vpns:
                misses.append(Miss(vpn=vpn, access=random_access(rng), regime=REGIME_SATP,
                                   priv=rng.choice([PRIV_S, PRIV_U]), asid=5))
        await run_walks(h, misses)
        h.tables.errors.clear()
    faults = {kind: sum(1 for r in h.results if r[2] == kind) for kind in range(4)}
    dut._log.info(f"native: {h.checks} results checked, by fault kind {faults}")
    assert faults[FAULT_NONE] > 50 and faults[FAULT_PAGE] > 50 and faults[FAULT_ACCESS] > 3


@cocotb.test()
async def test_nested(dut):
    """VS stage over Sv39x4 and Sv48x4, G stage only, and VS over a Bare hgatp."""
    rng = random.Random(12)
    h = Harness(dut, rng)
    await h.start()
    for vs_mode, g_mode in ((MODE_SV39, MODE_SV39), (MODE_SV48, MODE_SV48),
                            (MODE_SV39, MODE_SV48), (None, MODE_SV39), (None, MODE_SV48)):
        open_pmp(h.pmp, rng)
        vs_root, g_root, vpns = build_guest(h, vs_mode, g_mode, 40, bad_rate=0.1)
        vmid = rng.getrandbits(14)
        h.ctx = Context(vsatp_mode=vs_mode or MODE_BARE, vsatp_asid=9, vsatp_ppn=vs_root,
                        hgatp_mode=g_mode, hgatp_vmid=vmid, hgatp_ppn=g_root,
                        vs_sum=rng.randrange(2), vs_mxr=rng.randrange(2), mxr=rng.randrange(2))
        h.apply_context()
        regime = REGIME_VS if vs_mode else REGIME_G
        misses = [Miss(vpn=vpn, access=random_access(rng), regime=regime,
                       priv=rng.choice([PRIV_S, PRIV_U]), asid=9 if vs_mode else 0, vmid=vmid)
                  for vpn in vpns * 2]
        await run_walks(h, misses)
    # VS over a Bare G stage: the VS tables are read at their guest physical address
    root, vpns = build_native(h, MODE_SV39, 30, bad_rate=0.2)
    h.ctx = Context(vsatp_mode=MODE_SV39, vsatp_asid=3, vsatp_ppn=root, hgatp_mode=MODE_BARE,
                    hgatp_vmid=2)
    h.apply_context()
    await run_walks(h, [Miss(vpn=vpn, access=random_access(rng), regime=REGIME_VS, priv=PRIV_S,
                             asid=3, vmid=2) for vpn in vpns])
    # A VS root beyond the guest physical width of Sv39x4 faults on its first read
    h.ctx = Context(vsatp_mode=MODE_SV39, vsatp_asid=3, vsatp_ppn=(1 << 29) | 0x55,
                    hgatp_mode=MODE_SV39, hgatp_vmid=2, hgatp_ppn=g_root)
    h.apply_context()
    wide = [Miss(vpn=rng.getrandbits(26), access=READ, regime=REGIME_VS, priv=PRIV_S, asid=3,
                 vmid=2) for _ in range(4)]
    assert all(h.expect(miss)[1].kind == FAULT_GUEST for miss in wide)
    await run_walks(h, wide)
    faults = {kind: sum(1 for r in h.results if r[2] == kind) for kind in range(4)}
    dut._log.info(f"nested: {h.checks} results checked, by fault kind {faults}")
    assert faults[FAULT_NONE] > 50 and faults[FAULT_GUEST] > 20 and faults[FAULT_PAGE] > 20


@cocotb.test()
async def test_bare_and_pmp(dut):
    """Bare and M-mode fills, PMP on the final page, PMP boundaries inside superpages."""
    rng = random.Random(13)
    h = Harness(dut, rng)
    await h.start()
    open_pmp(h.pmp, rng)
    h.pmp.cfg[4] = 0x80 | 0x08 | 0x1  # locked TOR, R only, binds M-mode
    h.pmp.addr[4] = 0x100800 << 10
    root, _ = build_native(h, MODE_SV39, 0, bad_rate=0)
    # Superpages over the PMP boundaries of open_pmp, and one clear of them
    base = 0x100000
    vpns = []
    for index, ppn in enumerate((base, base + 0x400, 0x40000, base + 0x200)):
        vpn = 0x1000 * (index + 1)
        level = 1
        h.tables.map(root, 3, vpn, level, (ppn << 10) | PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
        vpns += [vpn, vpn + 3, vpn + 0x1FF]
    h.ctx = Context(satp_mode=MODE_SV39, satp_asid=1, satp_ppn=root)
    h.apply_context()
    misses = []
    for vpn in vpns:
        for access in (READ, WRITE):
            misses.append(Miss(vpn=vpn, access=access, regime=REGIME_SATP, priv=PRIV_S, asid=1))
    for _ in range(80):
        page = rng.choice([base + rng.randrange(0x1000), rng.getrandbits(44), rng.getrandbits(52),
                           0x100800 + rng.randrange(-2, 2)])
        regime = rng.choice([REGIME_M, REGIME_BARE])
        misses.append(Miss(vpn=page, access=random_access(rng), regime=regime,
                           priv=PRIV_M if regime == REGIME_M else PRIV_S))
    await run_walks(h, misses)
    levels = [value.level for _, (kind, value) in
              ((m, h.expect(m)) for m in misses[:len(vpns) * 2]) if kind == "entry"]
    dut._log.info(f"bare and PMP: {h.checks} results checked, superpage levels {levels}")
    assert 0 in levels and 1 in levels


@cocotb.test()
async def test_fence_and_mark(dut):
    """Marks against walks in flight, and fences against cached non-leaf entries."""
    rng = random.Random(14)
    h = Harness(dut, rng)
    await h.start()
    open_pmp(h.pmp, rng, boundaries=False)
    root, vpns = build_native(h, MODE_SV48, 40, bad_rate=0.1)
    vs_root, g_root, gvpns = build_guest(h, MODE_SV39, MODE_SV48, 30, bad_rate=0.1)
    h.ctx = Context(satp_mode=MODE_SV48, satp_asid=7, satp_ppn=root, vsatp_mode=MODE_SV39,
                    vsatp_asid=4, vsatp_ppn=vs_root, hgatp_mode=MODE_SV48, hgatp_vmid=6,
                    hgatp_ppn=g_root)
    h.apply_context()

    def native(vpn):
        return Miss(vpn=vpn, access=READ, regime=REGIME_SATP, priv=PRIV_S, asid=7)

    def guest(vpn):
        return Miss(vpn=vpn, access=READ, regime=REGIME_VS, priv=PRIV_S, asid=4, vmid=6)

    fences = [
        {"kind": SFENCE},
        {"kind": SFENCE, "asid_valid": 1, "asid": 7},
        {"kind": HFENCE_VVMA, "vmid_valid": 1, "vmid": 6},
        {"kind": HFENCE_VVMA, "vmid_valid": 1, "vmid": 6, "asid_valid": 1, "asid": 4},
        {"kind": HFENCE_GVMA, "vmid_valid": 1, "vmid": 6},
        {"kind": HFENCE_GVMA},
    ]
    def named(miss, fence):
        asid_ok = not fence.get("asid_valid") or miss.asid == fence["asid"]
        vmid_ok = not fence.get("vmid_valid") or miss.vmid == fence["vmid"]
        if fence["kind"] == HFENCE_GVMA:
            return miss.regime in (REGIME_VS, REGIME_G) and vmid_ok
        if fence["kind"] == HFENCE_VVMA:
            return miss.regime == REGIME_VS and vmid_ok and asid_ok
        return not fence.get("asid_valid") or (miss.regime == REGIME_SATP and asid_ok)

    for round_index in range(24):
        # Walks in flight, then a mark at a random point, then the application
        for vpn in rng.sample(vpns, 8):
            h.send(native(vpn), may_be_marked=True)
        for vpn in rng.sample(gvpns, 8):
            h.send(guest(vpn), may_be_marked=True)
        for _ in range(rng.randrange(1, 40)):
            await h.step()
        fence = fences[round_index % len(fences)]
        h.fence = fence
        h.mark_pulse = True
        await h.step()
        # Every walk still in flight at the mark's edge that the fence names
        h.must_mark.update(walk_id for walk_id, record in h.outstanding.items()
                           if named(record[0], fence))
        # Page tables change under the fence: rewrite non-leaf and leaf PTEs
        guest_fence = fence["kind"] != SFENCE or "asid_valid" not in fence
        native_fence = fence["kind"] == SFENCE
        if native_fence:
            rebuilt_root, vpns = build_native(h, MODE_SV48, 40, bad_rate=0.1)
            for index in range(512):
                h.tables.write(root * 4096 + index * 8,
                               h.tables.memory.get(rebuilt_root * 4096 + index * 8, 0))
        if guest_fence and fence["kind"] != HFENCE_VVMA:
            # Move every G-stage leaf of a data page to another physical page
            for address, pte in list(h.tables.memory.items()):
                if pte & PTE_U and pte & PTE_V and (pte >> 10) >= 0x100000 and \
                        (pte >> 10) < 0x104000:
                    h.tables.write(address, pte ^ (0x2000 << 10))
        for _ in range(rng.randrange(1, 6)):
            await h.step()
        h.apply_pulse = True
        await h.step()
        await h.drain()
        # After the fence every walk sees the tables as written
        misses = [native(vpn) for vpn in rng.sample(vpns, 12)]
        misses += [guest(vpn) for vpn in rng.sample(gvpns, 12)]
        await run_walks(h, misses)
    marked = sum(1 for r in h.results if r[1])
    dut._log.info(f"fence and mark: {h.checks} results checked, {marked} marked")
    assert marked > 20


@cocotb.test()
async def test_stale_context(dut):
    """A miss whose ASID or regime no longer matches the context is returned marked."""
    rng = random.Random(15)
    h = Harness(dut, rng)
    await h.start()
    open_pmp(h.pmp, rng, boundaries=False)
    root, vpns = build_native(h, MODE_SV39, 10, bad_rate=0)
    h.ctx = Context(satp_mode=MODE_SV39, satp_asid=2, satp_ppn=root)
    h.apply_context()
    misses = [Miss(vpn=vpn, access=READ, regime=REGIME_SATP, priv=PRIV_S, asid=3) for vpn in vpns]
    misses += [Miss(vpn=vpn, access=READ, regime=REGIME_VS, priv=PRIV_S, asid=2) for vpn in vpns]
    for miss in misses:
        h.send(miss, may_be_marked=True)
    await h.drain()
    assert all(r[1] for r in h.results), "a stale miss returned a result"


@cocotb.test()
async def test_context_change(dut):
    """SUM, MXR and PMP changes with walks in flight. Each walk in flight at a change
    returns marked, and each later walk is checked under the new context."""
    rng = random.Random(19)
    h = Harness(dut, rng)
    await h.start()
    open_pmp(h.pmp, rng)
    root, vpns = build_native(h, MODE_SV39, 40, bad_rate=0.3)
    vs_root, g_root, gvpns = build_guest(h, MODE_SV39, MODE_SV39, 20, bad_rate=0.3)
    h.ctx = Context(satp_mode=MODE_SV39, satp_asid=3, satp_ppn=root, vsatp_mode=MODE_SV39,
                    vsatp_asid=4, vsatp_ppn=vs_root, hgatp_mode=MODE_SV39, hgatp_vmid=5,
                    hgatp_ppn=g_root)
    h.apply_context()
    h.latency = (8, 25)
    changes = 0
    for round_index in range(10):
        for vpn in rng.sample(vpns, 6):
            h.send(Miss(vpn=vpn, access=random_access(rng), regime=REGIME_SATP,
                        priv=rng.choice([PRIV_S, PRIV_U]), asid=3))
        for vpn in rng.sample(gvpns, 4):
            h.send(Miss(vpn=vpn, access=random_access(rng), regime=REGIME_VS,
                        priv=rng.choice([PRIV_S, PRIV_U]), asid=4, vmid=5))
        for _ in range(rng.randrange(10, 60)):
            await h.step()
        field = ("sum", "mxr", "vs_sum", "vs_mxr", "pmp")[round_index % 5]
        if field == "pmp":
            open_pmp(h.pmp, rng, boundaries=round_index // 5 % 2 == 1)
        else:
            setattr(h.ctx, field, 1 - getattr(h.ctx, field))
        h.apply_context()
        if h.outstanding:
            changes += 1
        h.ctx_pulse = True
        await h.step()
        await h.drain()
    marked = sum(1 for r in h.results if r[1])
    dut._log.info(f"context change: {changes} changes with walks in flight, {marked} marked, "
                  f"{h.checks} results checked")
    assert changes >= 8 and marked >= changes and not h.must_mark


async def measure(h, miss, latency):
    """Cycles from a walk's acceptance to its result, PTE reads, and the largest gap
    from a response to the next request of the walk."""
    h.latency = (latency, latency)
    h.req_ready_rate = 1.0
    h.done_ready_rate = 1.0
    h.trace = []
    start_results = len(h.results)
    h.send(miss)
    await h.drain()
    _, marked, fault, cycles = h.results[start_results]
    assert not marked and fault == FAULT_NONE
    reads = [t for t in h.trace if t[1] == "req"]
    responses = [t for t in h.trace if t[1] == "resp"]
    gaps = [reads[i + 1][0] - responses[i][0] for i in range(len(reads) - 1)]
    accept = next(t[0] for t in h.trace if t[1] == "walk")
    first = reads[0][0] - accept
    last = cycles - (responses[-1][0] - accept)
    return cycles, len(reads), max(gaps), first, last


@cocotb.test()
async def test_walk_overhead(dut):
    """Cycles per PTE read beyond the memory latency, native and nested, cold caches."""
    rng = random.Random(16)
    h = Harness(dut, rng)
    await h.start()
    open_pmp(h.pmp, rng, boundaries=False)
    latency = 20
    root = h.tables.alloc()
    vpn = 0x123456789 & ((1 << 36) - 1)
    h.tables.map(root, 4, vpn, 0, (0x100123 << 10) | PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
    h.ctx = Context(satp_mode=MODE_SV48, satp_asid=1, satp_ppn=root)
    h.apply_context()
    native = await measure(h, Miss(vpn=vpn, access=READ, regime=REGIME_SATP, priv=PRIV_S,
                                   asid=1), latency)

    # Sv48 over Sv48x4 with every G-stage leaf at 4 KiB: 24 reads
    # VS tables 512 GiB apart in guest physical space, so no G-stage table is shared
    h.tables.next_page += -h.tables.next_page % 4
    g_root = h.tables.alloc(4)
    guest = GuestSpace(h.tables, g_root, 4, stride=1 << 27)
    vs_root = guest.new_table()
    final_gppn = (7 << 27) | 0x300
    h.tables.map(vs_root, 4, vpn, 0, (final_gppn << 10) | PTE_V | PTE_R | PTE_A | PTE_D,
                 translate=guest)
    h.tables.map(g_root, 4, final_gppn, 0, (0x100777 << 10) | PTE_V | PTE_R | PTE_U | PTE_A,
                 root_index_bits=11)
    h.ctx = Context(vsatp_mode=MODE_SV48, vsatp_asid=1, vsatp_ppn=vs_root,
                    hgatp_mode=MODE_SV48, hgatp_vmid=1, hgatp_ppn=g_root)
    h.apply_context()
    # Invalidate every walk cache and G-stage TLB entry so that the walk is cold
    h.fence = {"kind": SFENCE}
    h.apply_pulse = True
    await h.step()
    nested = await measure(h, Miss(vpn=vpn, access=READ, regime=REGIME_VS, priv=PRIV_S, asid=1,
                                   vmid=1), latency)
    for name, (cycles, reads, gap, first, last) in (("native Sv48", native),
                                                     ("nested Sv48 over Sv48x4", nested)):
        overhead = (cycles - reads * latency) / reads
        dut._log.info(f"{name}: {reads} PTE reads, {cycles} cycles at latency {latency}, "
                      f"{overhead:.2f} cycles per read beyond the latency, largest response to "
                      f"request gap {gap}, first request {first} cycles after acceptance, "
                      f"result {last} cycles after the last response")
        assert gap <= 3, f"{name}: {gap} cycles from a response to the next request"
        assert last <= 3, f"{name}: result {last} cycles after the last response"
    assert native[1] == 4 and nested[1] == 24


@cocotb.test()
async def test_walks_in_flight(dut):
    """Every context walks at once under a slow memory."""
    rng = random.Random(17)
    h = Harness(dut, rng)
    await h.start()
    open_pmp(h.pmp, rng, boundaries=False)
    root, vpns = build_native(h, MODE_SV39, 40, bad_rate=0)
    h.ctx = Context(satp_mode=MODE_SV39, satp_asid=1, satp_ppn=root)
    h.apply_context()
    h.latency = (30, 40)
    h.req_ready_rate = 1.0
    h.done_ready_rate = 1.0
    peak = 0
    for vpn in vpns[:24]:
        h.send(Miss(vpn=vpn, access=READ, regime=REGIME_SATP, priv=PRIV_S, asid=1))
    while h.pending or h.outstanding:
        await h.step()
        peak = max(peak, len(h.responses))
    await h.drain()
    dut._log.info(f"walks in flight: {peak} PTE reads outstanding at once, {WALKS} contexts")
    assert peak == WALKS


@cocotb.test()
async def test_reset_mid_walk(dut):
    """A reset with walks in flight leaves nothing behind, and a walk in the first cycle
    after it is served."""
    rng = random.Random(18)
    h = Harness(dut, rng)
    await h.start()
    open_pmp(h.pmp, rng, boundaries=False)
    root, vpns = build_native(h, MODE_SV48, 20, bad_rate=0.1)
    h.ctx = Context(satp_mode=MODE_SV48, satp_asid=1, satp_ppn=root)
    h.apply_context()
    for vpn in vpns[:10]:
        h.send(Miss(vpn=vpn, access=READ, regime=REGIME_SATP, priv=PRIV_S, asid=1))
    for _ in range(25):
        await h.step()
    dut.i_rst_n.value = 0
    await FallingEdge(dut.i_clk)
    for _ in range(2):
        # A stray response and walk request in reset are dropped
        dut.i_pte_resp_valid.value = 1
        dut.i_walk_valid.value = 1
        await FallingEdge(dut.i_clk)
        assert not dut.o_done_valid.value and not dut.o_pte_req_valid.value
        assert not dut.o_walk_ready.value
    # Everything in flight is lost with the reset
    h.pending.clear()
    h.outstanding.clear()
    h.responses.clear()
    h.free_ids = list(range(4))
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    dut.i_pte_resp_valid.value = 0
    # A walk in the first cycle after the reset
    for vpn in vpns:
        h.send(Miss(vpn=vpn, access=READ, regime=REGIME_SATP, priv=PRIV_S, asid=1))
    h.drive_walk()
    await h.drain()
    dut._log.info(f"reset: {h.checks} results checked")
    assert h.checks >= len(vpns)



def repoint(h, root, levels, vpn, top_bits, physical, new_table):
    """Copies the table that holds the 4 KiB leaf of `vpn` to a new table with the
    leaf's PPN changed, and points the parent PTE at the copy. A walk that still
    uses a cached pointer to the old table finds the old leaf."""
    memory = h.tables.memory
    table = root
    parent = None
    for level in range(levels - 1, 0, -1):
        bits = top_bits if level == levels - 1 else 9
        parent = physical(table) * 4096 + ((vpn >> (9 * level)) & ((1 << bits) - 1)) * 8
        table = (memory[parent] >> 10) & ((1 << 44) - 1)
    copy = new_table()
    for index in range(512):
        value = memory.get(physical(table) * 4096 + index * 8)
        if value is not None:
            memory[physical(copy) * 4096 + index * 8] = value
    leaf = physical(copy) * 4096 + (vpn & 0x1FF) * 8
    memory[leaf] ^= 1 << 13
    memory[parent] = (copy << 10) | (memory[parent] & 0x3FF)


@cocotb.test()
async def test_fence_directed(dut):
    """Each fence kind against the walk cache or G-stage TLB entry that it must remove."""
    rng = random.Random(19)
    h = Harness(dut, rng)
    await h.start()
    open_pmp(h.pmp, rng, boundaries=False)
    h.done_ready_rate = 1.0
    native_root = h.tables.alloc()
    native_vpn = 0x1234567
    h.tables.map(native_root, 3, native_vpn, 0,
                 (0x100010 << 10) | PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
    h.tables.next_page += -h.tables.next_page % 4
    g_root = h.tables.alloc(4)
    guest = GuestSpace(h.tables, g_root, 3)
    vs_root = guest.new_table()
    guest_vpn = 0x2345678
    final_gppn = 0x1ABCDE
    h.tables.map(vs_root, 3, guest_vpn, 0, (final_gppn << 10) | PTE_V | PTE_R | PTE_A | PTE_D,
                 translate=guest)
    h.tables.map(g_root, 3, final_gppn, 0, (0x100020 << 10) | PTE_V | PTE_R | PTE_U | PTE_A,
                 root_index_bits=11)
    h.ctx = Context(satp_mode=MODE_SV39, satp_asid=7, satp_ppn=native_root,
                    vsatp_mode=MODE_SV39, vsatp_asid=4, vsatp_ppn=vs_root,
                    hgatp_mode=MODE_SV39, hgatp_vmid=6, hgatp_ppn=g_root)
    h.apply_context()
    native = Miss(vpn=native_vpn, access=READ, regime=REGIME_SATP, priv=PRIV_S, asid=7)
    nested = Miss(vpn=guest_vpn, access=READ, regime=REGIME_VS, priv=PRIV_S, asid=4, vmid=6)

    def change_g_leaf():
        address = None
        table = g_root
        for level in (2, 1, 0):
            bits = 11 if level == 2 else 9
            address = table * 4096 + ((final_gppn >> (9 * level)) & ((1 << bits) - 1)) * 8
            table = (h.tables.memory[address] >> 10) & ((1 << 44) - 1)
        h.tables.memory[address] ^= 1 << 14

    def change_g_pointer():
        repoint(h, g_root, 3, final_gppn, 11, lambda page: page, h.tables.alloc)

    def change_vs_pointer():
        repoint(h, vs_root, 3, guest_vpn, 9, guest.physical, guest.new_table)

    def change_native_pointer():
        repoint(h, native_root, 3, native_vpn, 9, lambda page: page, h.tables.alloc)

    # The last field names the regimes whose walks the fence marks
    cases = [
        ("HFENCE.GVMA of the page", {"kind": HFENCE_GVMA, "page_valid": 1, "page": final_gppn,
                                     "vmid_valid": 1, "vmid": 6}, [change_g_leaf], {REGIME_VS}),
        ("HFENCE.GVMA of the VMID", {"kind": HFENCE_GVMA, "vmid_valid": 1, "vmid": 6},
         [change_g_pointer], {REGIME_VS}),
        ("HFENCE.GVMA of every VMID", {"kind": HFENCE_GVMA}, [change_g_leaf, change_g_pointer],
         {REGIME_VS}),
        ("HFENCE.VVMA of the VMID", {"kind": HFENCE_VVMA, "vmid_valid": 1, "vmid": 6},
         [change_vs_pointer], {REGIME_VS}),
        ("HFENCE.VVMA of the ASID", {"kind": HFENCE_VVMA, "vmid_valid": 1, "vmid": 6,
                                     "asid_valid": 1, "asid": 4}, [change_vs_pointer], {REGIME_VS}),
        ("SFENCE.VMA of the ASID", {"kind": SFENCE, "asid_valid": 1, "asid": 7},
         [change_native_pointer], {REGIME_SATP}),
        ("SFENCE.VMA of everything", {"kind": SFENCE},
         [change_native_pointer, change_g_pointer, change_vs_pointer], {REGIME_SATP, REGIME_VS}),
    ]
    await run_walks(h, [native, nested, native, nested])
    for name, fence, changes, scope in cases:
        before = {miss.regime: h.expect(miss) for miss in (native, nested)}
        h.fence = fence
        h.mark_pulse = True
        await h.step()
        for change in changes:
            change()
        # Walks that start before the fence is applied return marked when the
        # fence names them, and the others are checked against the new tables
        first = len(h.results)
        h.send(native, may_be_marked=True)
        h.send(nested, may_be_marked=True)
        while h.pending:
            await h.step()
        h.apply_pulse = True
        await h.step()
        await h.drain()
        assert len(h.results) == first + 2, f"{name}: {len(h.results) - first} results"
        for miss, marked, _, _ in h.results[first:]:
            assert marked == (miss.regime in scope), \
                f"{name}: a walk of regime {miss.regime} started between the mark and the " \
                f"application returned {'marked' if marked else 'unmarked'}"
        after = {miss.regime: h.expect(miss) for miss in (native, nested)}
        assert before != after, f"{name}: the page-table change does not show in the model"
        checks = h.checks
        await run_walks(h, [native, nested, native, nested])
        assert h.checks == checks + 4
        dut._log.info(f"{name}: walks after the fence see the new tables")


@cocotb.test()
async def test_fence_scope(dut):
    """A mark drops the walks in flight that its fence names and no others."""
    rng = random.Random(23)
    h = Harness(dut, rng)
    await h.start()
    open_pmp(h.pmp, rng, boundaries=False)
    root, vpns = build_native(h, MODE_SV39, 6, bad_rate=0)
    vs_root, g_root, gvpns = build_guest(h, MODE_SV39, MODE_SV39, 6, bad_rate=0)
    h.ctx = Context(satp_mode=MODE_SV39, satp_asid=7, satp_ppn=root, vsatp_mode=MODE_SV39,
                    vsatp_asid=4, vsatp_ppn=vs_root, hgatp_mode=MODE_SV39, hgatp_vmid=6,
                    hgatp_ppn=g_root)
    h.apply_context()
    h.done_ready_rate = 1.0
    h.req_ready_rate = 1.0
    h.latency = (30, 30)
    native = Miss(vpn=vpns[0], access=READ, regime=REGIME_SATP, priv=PRIV_S, asid=7)
    nested = Miss(vpn=gvpns[0], access=READ, regime=REGIME_VS, priv=PRIV_S, asid=4, vmid=6)
    far_page = native.vpn ^ (1 << 40)  # another 512 GiB region
    cases = [
        ("SFENCE.VMA of the ASID", {"kind": SFENCE, "asid_valid": 1, "asid": 7}, {REGIME_SATP}),
        ("SFENCE.VMA of another ASID", {"kind": SFENCE, "asid_valid": 1, "asid": 9}, set()),
        ("SFENCE.VMA of the page", {"kind": SFENCE, "page_valid": 1, "page": native.vpn},
         {REGIME_SATP}),
        ("SFENCE.VMA of a far page", {"kind": SFENCE, "page_valid": 1, "page": far_page}, set()),
        ("HFENCE.VVMA of another ASID", {"kind": HFENCE_VVMA, "vmid_valid": 1, "vmid": 6,
                                         "asid_valid": 1, "asid": 5}, set()),
        ("HFENCE.VVMA of the VMID", {"kind": HFENCE_VVMA, "vmid_valid": 1, "vmid": 6},
         {REGIME_VS}),
        ("HFENCE.GVMA of another VMID", {"kind": HFENCE_GVMA, "vmid_valid": 1, "vmid": 2}, set()),
        ("HFENCE.GVMA of the VMID", {"kind": HFENCE_GVMA, "vmid_valid": 1, "vmid": 6},
         {REGIME_VS}),
        ("SFENCE.VMA of everything", {"kind": SFENCE}, {REGIME_SATP, REGIME_VS}),
    ]
    for name, fence, scope in cases:
        # Both walks wait for their first PTE when the mark comes
        first = len(h.results)
        h.send(native, may_be_marked=True)
        h.send(nested, may_be_marked=True)
        for _ in range(8):
            await h.step()
        assert len(h.outstanding) == 2 and not h.results[first:]
        h.fence = fence
        h.mark_pulse = True
        await h.step()
        await h.step()
        h.apply_pulse = True
        await h.step()
        await h.drain()
        assert len(h.results) == first + 2, f"{name}: {len(h.results) - first} results"
        for miss, marked, _, _ in h.results[first:]:
            assert marked == (miss.regime in scope), \
                f"{name}: the walk of regime {miss.regime} in flight at the mark returned " \
                f"{'marked' if marked else 'unmarked'}"
    dut._log.info(f"fence scope: {h.checks} results checked")


# CONTEXTS AND WALK CACHES

@cocotb.test()
async def test_lowest_free_context(dut):
    """Walks are held in their contexts and released in random groups. Each new walk must take the
    lowest free context, which tags its first PTE read. Walk ids go out in descending order, so
    the context is not the L2's walk id."""
    rng = random.Random(24)
    h = Harness(dut, rng)
    await h.start()
    open_pmp(h.pmp, rng, boundaries=False)
    root = h.tables.alloc()
    vpns = [0x10000 * (index + 1) + index for index in range(8)]
    for index, vpn in enumerate(vpns):
        h.tables.map(root, 3, vpn, 0,
                     ((0x100100 + index) << 10) | PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
    h.ctx = Context(satp_mode=MODE_SV39, satp_asid=1, satp_ppn=root)
    h.apply_context()
    h.free_ids = list(reversed(range(WALKS)))
    h.held = set(range(WALKS))
    h.done_ready_rate = 1.0
    contexts = Contexts(WALKS)
    context_of = {}  # walk id -> context
    accepted = 0

    async def start_walk():
        nonlocal accepted
        walk_id = h.free_ids[0]
        expected = contexts.accept()
        first = len(h.trace)
        h.send(Miss(vpn=vpns[accepted % len(vpns)], access=READ, regime=REGIME_SATP,
                    priv=PRIV_S, asid=1))
        accepted += 1
        reads = []
        for _ in range(30):
            await h.step()
            reads = [t for t in h.trace[first:] if t[1] == "req"]
            if reads:
                break
        assert reads, f"walk {walk_id} made no PTE read"
        tag = reads[0][2]
        assert tag == expected, (
            f"walk {walk_id} took context {tag} with contexts {sorted(contexts.busy - {expected})} "
            f"in use, expected the lowest free context {expected}")
        context_of[walk_id] = tag

    async def release(tags):
        ids = [walk_id for walk_id, tag in context_of.items() if tag in tags]
        h.held -= tags
        while any(walk_id in h.outstanding for walk_id in ids):
            await h.step()
        for walk_id in ids:
            contexts.release(context_of.pop(walk_id))
        h.held |= tags
        for _ in range(3):
            await h.step()

    for _ in range(WALKS):
        await start_walk()
    for _ in range(8):
        tags = set(rng.sample(range(WALKS), rng.randrange(1, WALKS + 1)))
        await release(tags)
        for _ in range(len(tags)):
            await start_walk()
    h.held.clear()
    await h.drain()
    dut._log.info(f"lowest free context: {accepted} walks accepted, {h.checks} results checked")
    assert h.checks == accepted


async def walk_alone(h, caches, miss, name):
    """One walk with no other in flight. Its PTE reads must be the model's under the model's
    caches. Returns their count."""
    model = Walker(h.tables.memory, h.tables.errors, h.pmp, h.ctx, caches)
    try:
        model.translate(miss)
    except Fault:
        pass
    first = len(h.trace)
    h.send(miss)
    await h.drain()
    reads = [t[3] for t in h.trace[first:] if t[1] == "req"]
    assert reads == model.addresses, (
        f"{name}: PTE reads {[hex(a) for a in reads]}, the model's caches give "
        f"{[hex(a) for a in model.addresses]}")
    return len(reads)


async def switch_context(h, ctx):
    h.ctx = ctx
    h.apply_context()
    h.ctx_pulse = True
    await h.step()


@cocotb.test()
async def test_walk_cache_reads(dut):
    """Sv48 walks one at a time, in two ASIDs, over pages that share tables at every level and
    past the cache's capacity. Every PTE address read is compared with the model's walk, which
    starts at the deepest table that the model's walk cache holds."""
    rng = random.Random(25)
    h = Harness(dut, rng)
    await h.start()
    open_pmp(h.pmp, rng, boundaries=False)
    base = 0x2468ACE13  # canonical under Sv48
    pages = {
        "page": (base, 0),
        "same 2 MiB": (base ^ 1, 0),
        "same 1 GiB": (base ^ (1 << 9), 0),
        "same 512 GiB": (base ^ (1 << 18), 0),
        "2 MiB leaf": ((base ^ (2 << 9)) & ~0x1FF, 1),
        "1 GiB leaf": ((base ^ (2 << 18)) & ~0x3FFFF, 2),
    }
    for index in range(1, 7):
        pages[f"far {index}"] = (base ^ (index << 27), 0)
    roots = {}
    for asid in (1, 2):
        roots[asid] = h.tables.alloc()
        for index, (vpn, level) in enumerate(pages.values()):
            ppn = (0x40000 * asid + index) << 18
            assert h.tables.map(roots[asid], 4, vpn, level,
                                (ppn << 10) | PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
    caches = WalkCaches(WALK_CACHE_ENTRIES, GTLB_ENTRIES)
    counts = []

    async def walk(name, asid):
        vpn, level = pages[name]
        miss = Miss(vpn=vpn | 5 if level else vpn, access=READ, regime=REGIME_SATP, priv=PRIV_S,
                    asid=asid)
        counts.append((await walk_alone(h, caches, miss, f"ASID {asid}, {name}"), 4 - level))

    def context(asid):
        return Context(satp_mode=MODE_SV48, satp_asid=asid, satp_ppn=roots[asid])

    await switch_context(h, context(1))
    for name in ("page", "page", "same 2 MiB", "same 1 GiB", "2 MiB leaf", "same 512 GiB",
                 "1 GiB leaf"):
        await walk(name, 1)
    await switch_context(h, context(2))
    for name in ("same 2 MiB", "page", "1 GiB leaf"):
        await walk(name, 2)
    await switch_context(h, context(1))
    await walk("page", 1)
    for index in range(1, 7):
        await walk(f"far {index}", 1)
        for name in ("page", "same 1 GiB", "same 512 GiB"):
            await walk(name, 1)
    await switch_context(h, context(2))
    for name in ("page", "far 1"):
        await walk(name, 2)
    shortened = sum(1 for reads, full in counts if reads < full)
    dut._log.info(f"walk cache: {h.checks} results checked, {shortened} walks shortened by the "
                  f"cache of {WALK_CACHE_ENTRIES} entries, PTE reads by walk "
                  f"{[reads for reads, _ in counts]}")
    assert shortened >= 10


@cocotb.test()
async def test_g_stage_cache_reads(dut):
    """Sv39 over Sv39x4 walks one at a time, then G-only walks, and walks of a second VMID over the
    same G-stage tables. Every PTE address read is compared with the model's walk under the
    model's VS and G walk caches and G-stage TLB, past the capacity of each."""
    rng = random.Random(26)
    h = Harness(dut, rng)
    await h.start()
    open_pmp(h.pmp, rng, boundaries=False)
    h.tables.next_page += -h.tables.next_page % 4
    g_root = h.tables.alloc(4)
    guest = GuestSpace(h.tables, g_root, 3)
    vs_root = guest.new_table()
    base = 0x2468ACE  # canonical under Sv39
    pages = {"page": base, "same 2 MiB": base ^ 1, "same 1 GiB": base ^ (1 << 9),
             "2 MiB G leaf": base ^ (2 << 9), "2 MiB G leaf, next": base ^ (2 << 9) ^ 3}
    for index in range(1, 7):
        pages[f"far {index}"] = base ^ (index << 18)
    final = {}
    for index, (name, vpn) in enumerate(pages.items()):
        if name.startswith("2 MiB G leaf"):
            gppn = 0x3000200 | (vpn & 0x1FF)
        else:
            gppn = 0x3100000 + 0x10 * index
        final[name] = gppn
        assert h.tables.map(vs_root, 3, vpn, 0, (gppn << 10) | PTE_V | PTE_R | PTE_A | PTE_D,
                            translate=guest)
    user = PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D
    assert h.tables.map(g_root, 3, 0x3000200, 1, (0x1A00000 << 10) | user, root_index_bits=11)
    for name, gppn in final.items():
        if not name.startswith("2 MiB G leaf"):
            assert h.tables.map(g_root, 3, gppn, 0, ((0x100400 + (gppn & 0xFFF)) << 10) | user,
                                root_index_bits=11)
    caches = WalkCaches(WALK_CACHE_ENTRIES, GTLB_ENTRIES)
    counts = []

    def context(vs_mode, vmid):
        return Context(vsatp_mode=vs_mode, vsatp_asid=4, vsatp_ppn=vs_root, hgatp_mode=MODE_SV39,
                       hgatp_vmid=vmid, hgatp_ppn=g_root)

    async def nested(name, vmid=6):
        miss = Miss(vpn=pages[name], access=READ, regime=REGIME_VS, priv=PRIV_S, asid=4,
                    vmid=vmid)
        counts.append(await walk_alone(h, caches, miss, f"VMID {vmid}, {name}"))

    async def g_only(name, vmid=6):
        miss = Miss(vpn=final[name], access=READ, regime=REGIME_G, priv=PRIV_S, vmid=vmid)
        counts.append(await walk_alone(h, caches, miss, f"VMID {vmid}, G only, {name}"))

    await switch_context(h, context(MODE_SV39, 6))
    for name in ("page", "page", "same 2 MiB", "same 1 GiB", "2 MiB G leaf",
                 "2 MiB G leaf, next"):
        await nested(name)
    await switch_context(h, context(MODE_BARE, 6))
    for name in ("page", "same 1 GiB", "2 MiB G leaf, next", "far 1"):
        await g_only(name)
    await switch_context(h, context(MODE_SV39, 6))
    for index in range(1, 7):
        await nested(f"far {index}")
        await nested("page")
    await switch_context(h, context(MODE_SV39, 7))
    for name in ("page", "same 2 MiB"):
        await nested(name, vmid=7)
    await switch_context(h, context(MODE_SV39, 6))
    for name in ("same 1 GiB", "far 6"):
        await nested(name)
    gtlb_hits = sum(1 for reads in counts if reads == 0)
    dut._log.info(f"G-stage caches: {h.checks} results checked, {WALK_CACHE_ENTRIES} cache and "
                  f"{GTLB_ENTRIES} G-stage TLB entries, PTE reads by walk {counts}")
    assert gtlb_hits >= 2 and max(counts) >= 10 and min(counts[1:6]) < 4
