"""L1 TLB unit tests. Every cycle is compared with the reference model."""

import hashlib
import json
import os
import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from tlb_l1_model import (ACCESS_EXEC, ACCESS_READ, ACCESS_WRITE, FAULT_ACCESS, FAULT_GUEST,
                          FAULT_PAGE, FENCE_HFENCE_GVMA, FENCE_HFENCE_VVMA, FENCE_SFENCE_VMA,
                          FILL_FAULT, FILL_INSTALL, FILL_RETRY, MODE_BARE, MODE_SV39, MODE_SV48,
                          PPN_W, PRIV_M, PRIV_S, PRIV_U, REGIME_BARE, REGIME_G, REGIME_M,
                          REGIME_SATP, REGIME_VS, Context, Entry, Fault, Fence, Inputs, L1Model,
                          Miss, Perm, Pmp, access_of, low_mask)

PARAMETERS = json.loads(os.environ["TLB_L1_PARAMETERS"])
ENTRIES = PARAMETERS["ENTRIES"]
FETCH = PARAMETERS["FETCH"]
CLOCK_NS = 10

ASIDS = [0x0001, 0x0002, 0x8003]
VMIDS = [0x0005, 0x0006]


def digest(*values):
    """A stable hash of the values, so that the page tables never change."""
    text = ",".join(str(v) for v in values).encode()
    return int.from_bytes(hashlib.sha256(text).digest()[:8], "little")


def leaf_perm(seed, user_pages):
    bits = digest("perm", *seed)
    r = (bits >> 0) & 1
    w = ((bits >> 1) & 1) and r
    x = (bits >> 2) & 1
    if not (r or x):
        r = 1
    u = (bits >> 3) & 1 if user_pages is None else user_pages
    d = (bits >> 4) & 3 != 0
    return Perm(r=int(r), w=int(w), x=int(x), u=int(u), d=int(d))


def translation(miss):
    """The entry the walk installs for `miss`, from fixed page tables.

    Global pages map alike in every ASID, and the pieces of a superpage agree,
    so that entries which match one request never disagree."""
    vpn = miss.vpn
    regime = miss.regime
    if regime in (REGIME_M, REGIME_BARE):
        pmp = digest("pmp", regime == REGIME_M, vpn) & 7
        return Entry(vpn=vpn, regime=regime, asid=0, vmid=0, global_map=0, level=0, leaf_level=0,
                     ppn=vpn & ((1 << PPN_W) - 1), s_perm=Perm(), g_perm=Perm(),
                     pmp=Pmp(r=pmp & 1, w=(pmp >> 1) & 1, x=(pmp >> 2) & 1))
    global_map = regime != REGIME_G and digest("global", regime, miss.vmid, vpn >> 27) % 4 == 0
    asid = 0 if global_map or regime == REGIME_G else miss.asid
    space = (regime, asid, miss.vmid)
    leaf_level = digest("level", *space, vpn >> 27) % 3
    region = vpn >> (9 * leaf_level)
    level = leaf_level
    if regime == REGIME_VS and leaf_level > 0 and digest("split", *space, region) % 2:
        level = 0
    base = digest("ppn", *space, region) & ((1 << (PPN_W - 9 * leaf_level)) - 1)
    ppn = (base << (9 * leaf_level)) | (vpn & low_mask(leaf_level))
    s_perm = Perm() if regime == REGIME_G else leaf_perm((*space, region), None)
    g_perm = Perm() if regime == REGIME_SATP else leaf_perm(("g", miss.vmid, region), 1)
    pmp = digest("pmp", *space, region) % 8
    pmp = Pmp(r=1, w=1, x=1) if pmp < 5 else Pmp(r=pmp & 1, w=(pmp >> 1) & 1, x=1)
    cut = ~low_mask(level)
    return Entry(vpn=vpn & cut, regime=regime, asid=miss.asid, vmid=miss.vmid,
                 global_map=int(global_map), level=level, leaf_level=leaf_level,
                 ppn=ppn & cut & ((1 << PPN_W) - 1), s_perm=s_perm, g_perm=g_perm, pmp=pmp)


def random_context(rng):
    ctx = Context()
    ctx.priv = rng.choice([PRIV_U, PRIV_S, PRIV_M])
    ctx.virt = int(ctx.priv != PRIV_M and rng.random() < 0.4)
    ctx.data_priv = ctx.priv if rng.random() < 0.8 else rng.choice([PRIV_U, PRIV_S, PRIV_M])
    ctx.data_virt = ctx.virt if ctx.data_priv != PRIV_M else 0
    if ctx.data_priv != PRIV_M and rng.random() < 0.1:
        ctx.data_virt = 1
    ctx.satp_mode = rng.choice([MODE_BARE, MODE_SV39, MODE_SV48, MODE_SV39])
    ctx.satp_asid = rng.choice(ASIDS)
    ctx.satp_ppn = rng.getrandbits(PPN_W)
    ctx.vsatp_mode = rng.choice([MODE_BARE, MODE_SV39, MODE_SV48])
    ctx.vsatp_asid = rng.choice(ASIDS)
    ctx.vsatp_ppn = rng.getrandbits(PPN_W)
    ctx.hgatp_mode = rng.choice([MODE_BARE, MODE_SV39, MODE_SV48])
    ctx.hgatp_vmid = rng.choice(VMIDS)
    ctx.hgatp_ppn = rng.getrandbits(PPN_W)
    ctx.sum, ctx.mxr, ctx.vs_sum, ctx.vs_mxr = (rng.getrandbits(1) for _ in range(4))
    return ctx


class Harness:
    """Drives the ports and compares every cycle with the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = L1Model(ENTRIES, FETCH)
        # A few 1 GiB regions, each with a few 2 MiB regions and pages
        self.pages = []
        for giga in range(3):
            top = self.rng.getrandbits(16) << 27
            for mega in range(3):
                for page in range(3):
                    self.pages.append(top | (self.rng.getrandbits(9) << 18) | (mega << 9) | self.rng.getrandbits(9))
        self.ctx = Context()
        self.checks = 0
        self.pending = []  # misses sent to the L2 and not answered

    def drive(self, inp):
        dut = self.dut
        dut.i_req_valid.value = inp.req_valid
        dut.i_req_vpn.value = inp.req_vpn
        dut.i_req_store.value = inp.req_store
        dut.i_ctx.value = inp.ctx.word()
        dut.i_ctx_change.value = inp.ctx_change
        dut.i_miss_ready.value = inp.miss_ready
        dut.i_fill_valid.value = inp.fill_valid
        dut.i_fill_kind.value = inp.fill_kind
        dut.i_fill_miss.value = inp.fill_miss.word()
        dut.i_fill_entry.value = inp.fill_entry.word() if inp.fill_entry else 0
        dut.i_fill_fault.value = inp.fill_fault.word() if inp.fill_fault else 0
        dut.i_fence_apply.value = inp.fence_apply
        dut.i_fence.value = inp.fence.word()

    def check(self):
        dut = self.dut
        resp = self.model.resp
        got = (int(dut.o_resp_hit.value), int(dut.o_resp_page_fault.value),
               int(dut.o_resp_access_fault.value), int(dut.o_resp_guest_fault.value))
        want = (resp.hit, resp.page_fault, resp.access_fault, resp.guest_fault)
        assert got == want, f"answer {got}, model {want}"
        if resp.hit:
            assert int(dut.o_resp_ppn.value) == resp.ppn, \
                f"ppn {int(dut.o_resp_ppn.value):x}, model {resp.ppn:x}"
        if resp.guest_fault:
            assert int(dut.o_resp_gpa.value) == resp.gpa
            assert int(dut.o_resp_gpa_implicit.value) == resp.gpa_implicit
        offer = self.model.offer()
        assert int(dut.o_miss_valid.value) == int(offer is not None), "miss offer valid"
        if offer is not None:
            got_miss = Miss.from_word(int(dut.o_miss.value))
            assert got_miss == offer, f"miss {got_miss}, model {offer}"
        self.checks += 1

    async def cycle(self, inp):
        self.drive(inp)
        await ReadOnly()
        self.check()
        offer = self.model.offer()
        if offer is not None and inp.miss_ready:
            self.pending.append(offer)
        self.model.step(inp)
        await RisingEdge(self.dut.i_clk)

    async def reset(self):
        self.drive(Inputs())
        self.dut.i_rst_n.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    def request(self, inp, vpn=None, store=None):
        inp.req_valid = 1
        inp.req_vpn = vpn if vpn is not None else self.rng.choice(self.pages)
        inp.req_store = 0 if FETCH else (store if store is not None else int(self.rng.random() < 0.3))

    def fill(self, inp, miss, kind=None):
        """A fill answering `miss` with the fixed page tables, or with a fault."""
        kind = kind if kind is not None else self.rng.choice(
            [FILL_INSTALL] * 6 + [FILL_FAULT] * 2 + [FILL_RETRY])
        inp.fill_valid = 1
        inp.fill_kind = kind
        inp.fill_miss = miss
        inp.fill_entry = translation(miss)
        fault_kind = self.rng.choice([FAULT_PAGE, FAULT_GUEST, FAULT_ACCESS])
        inp.fill_fault = Fault(tag=miss, kind=fault_kind, gpa=self.rng.getrandbits(50),
                               gpa_implicit=self.rng.getrandbits(1))

    def random_fence(self):
        kind = self.rng.choice([FENCE_SFENCE_VMA, FENCE_HFENCE_VVMA, FENCE_HFENCE_GVMA])
        page_valid = int(self.rng.random() < 0.6)
        page = self.rng.choice(self.pages)
        # An address inside the page's 2 MiB or 1 GiB region
        if self.rng.random() < 0.4:
            page ^= self.rng.getrandbits(9 * self.rng.choice([1, 2]))
        return Fence(kind=kind, page_valid=page_valid, page=page,
                     asid_valid=int(kind != FENCE_HFENCE_GVMA and self.rng.random() < 0.5),
                     asid=self.rng.choice(ASIDS),
                     vmid_valid=int(kind == FENCE_HFENCE_VVMA or self.rng.random() < 0.5),
                     vmid=self.rng.choice(VMIDS))


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
    harness = Harness(dut, seed)
    await harness.reset()
    return harness


@cocotb.test()
async def test_random(dut):
    """Random lookups, fills, faults, fences and context changes."""
    harness = await start(dut, 1)
    rng = harness.rng
    harness.ctx = random_context(rng)
    for cycle in range(12000):
        inp = Inputs(ctx=harness.ctx)
        if rng.random() < 0.01:
            harness.ctx = random_context(rng)
            inp.ctx = harness.ctx
            inp.ctx_change = 1
        elif rng.random() < 0.01:
            # SUM or MXR alone
            harness.ctx.sum ^= 1
            harness.ctx.vs_mxr ^= 1
            inp.ctx_change = 1
        if rng.random() < 0.7:
            harness.request(inp)
        inp.miss_ready = int(rng.random() < 0.6)
        if harness.pending and rng.random() < 0.3:
            miss = harness.pending.pop(rng.randrange(len(harness.pending)))
            harness.fill(inp, miss)
        elif rng.random() < 0.02:
            # A fill for a miss of another port or access
            regime, priv, asid, vmid, kind = access_of(harness.ctx, FETCH, rng.getrandbits(1))
            harness.fill(inp, Miss(rng.choice(harness.pages), kind, regime, priv, asid, vmid))
        if rng.random() < 0.01:
            inp.fence_apply = 1
            inp.fence = harness.random_fence()
        await harness.cycle(inp)
    events = harness.model.events
    dut._log.info(f"{harness.checks} cycles checked, events {sorted(events.items())}")
    for name in ("entry_hit", "entry_page", "entry_access", "entry_miss", "fault_answer",
                 "miss_merge", "miss_alloc", "miss_full", "miss_release", "fence_remove",
                 "install_replace"):
        assert events.get(name, 0) > 0, f"random test never reached {name}"


def vs_context(vmid=VMIDS[0], asid=ASIDS[0]):
    return Context(priv=PRIV_S, virt=1, data_priv=PRIV_S, data_virt=1, satp_mode=MODE_SV39,
                   satp_asid=ASIDS[1], vsatp_mode=MODE_SV39, vsatp_asid=asid,
                   hgatp_mode=MODE_SV39, hgatp_vmid=vmid)


async def install_and_check(harness, ctx, vpn, store=0, entry=None):
    """Misses `vpn`, answers the miss with `entry` (or the page tables) and looks it up again."""
    inp = Inputs(ctx=ctx)
    harness.request(inp, vpn, store)
    await harness.cycle(inp)
    for _ in range(3):
        await harness.cycle(Inputs(ctx=ctx, miss_ready=1))
    assert harness.pending, "the miss was never offered"
    miss = harness.pending.pop(0)
    inp = Inputs(ctx=ctx)
    harness.fill(inp, miss, FILL_INSTALL)
    if entry is not None:
        inp.fill_entry = entry
    await harness.cycle(inp)
    inp = Inputs(ctx=ctx)
    harness.request(inp, vpn, store)
    await harness.cycle(inp)
    await harness.cycle(Inputs(ctx=ctx))
    return miss


@cocotb.test()
async def test_split_superpage_fence(dut):
    """A 4 KiB piece of a 2 MiB VS leaf is removed by a fence on any address of the leaf."""
    harness = await start(dut, 2)
    ctx = vs_context()
    base = 0x12345 << 18 | 0x10 << 9
    vpn = base | 0x1A3
    _, priv, asid, vmid, kind = access_of(ctx, FETCH, 0)
    piece = Entry(vpn=vpn, regime=REGIME_VS, asid=asid, vmid=vmid, global_map=0, level=0,
                  leaf_level=1, ppn=0xABCDE000 | 0x1A3, s_perm=Perm(u=0), g_perm=Perm(),
                  pmp=Pmp())
    await install_and_check(harness, ctx, vpn, entry=piece)
    assert harness.model.events.get("entry_hit", 0) == 1
    inp = Inputs(ctx=ctx)
    harness.request(inp, vpn, 0)
    await harness.cycle(inp)
    await harness.cycle(Inputs(ctx=ctx))
    # An address elsewhere in the 2 MiB leaf, in the same guest
    inp = Inputs(ctx=ctx, fence_apply=1,
                 fence=Fence(kind=FENCE_HFENCE_VVMA, page_valid=1, page=base | 0x007,
                             vmid_valid=1, vmid=vmid))
    await harness.cycle(inp)
    inp = Inputs(ctx=ctx)
    harness.request(inp, vpn, 0)
    await harness.cycle(inp)
    await harness.cycle(Inputs(ctx=ctx))
    assert harness.model.events.get("fence_remove", 0) == 1
    assert harness.model.events.get("entry_hit", 0) == 2


@cocotb.test()
async def test_regime_change_without_fence(dut):
    """An M-mode identity entry never serves S-mode after mret, nor Bare after Sv39."""
    harness = await start(dut, 3)

    def entry_answers():
        return sum(n for name, n in harness.model.events.items() if name.startswith("entry_"))

    ctx = Context(priv=PRIV_M, data_priv=PRIV_M, satp_mode=MODE_BARE)
    vpn = 0x80123
    await install_and_check(harness, ctx, vpn)
    assert entry_answers() == 1
    s_ctx = Context(priv=PRIV_S, data_priv=PRIV_S, satp_mode=MODE_BARE)
    inp = Inputs(ctx=s_ctx, ctx_change=1)
    harness.request(inp, vpn, 0)
    await harness.cycle(inp)
    await harness.cycle(Inputs(ctx=s_ctx))
    assert entry_answers() == 1
    sv39 = Context(priv=PRIV_S, data_priv=PRIV_S, satp_mode=MODE_SV39, satp_asid=ASIDS[0])
    await install_and_check(harness, s_ctx, vpn)
    assert entry_answers() == 2
    inp = Inputs(ctx=sv39, ctx_change=1)
    harness.request(inp, vpn, 0)
    await harness.cycle(inp)
    await harness.cycle(Inputs(ctx=sv39))
    assert entry_answers() == 2


@cocotb.test()
async def test_fault_buffer_tags(dut):
    """A buffered fault answers only its own tag, once, and a context change clears it."""
    harness = await start(dut, 4)
    ctx = vs_context()
    vpn = harness.pages[0]
    store = 0 if FETCH else 1
    inp = Inputs(ctx=ctx)
    harness.request(inp, vpn, store)
    await harness.cycle(inp)
    for _ in range(3):
        await harness.cycle(Inputs(ctx=ctx, miss_ready=1))
    miss = harness.pending.pop(0)
    inp = Inputs(ctx=ctx)
    harness.fill(inp, miss, FILL_FAULT)
    inp.fill_fault = Fault(tag=miss, kind=FAULT_GUEST, gpa=0x3_1234_5000, gpa_implicit=0)
    await harness.cycle(inp)
    # Another regime, then a load if the fault was a store's: both miss
    host = Context(priv=PRIV_S, data_priv=PRIV_S, satp_mode=MODE_SV39, satp_asid=ASIDS[0])
    inp = Inputs(ctx=host, ctx_change=0)
    harness.request(inp, vpn, store)
    await harness.cycle(inp)
    if not FETCH:
        inp = Inputs(ctx=ctx)
        harness.request(inp, vpn, 0)
        await harness.cycle(inp)
    # The same tag: answered once
    for _ in range(2):
        inp = Inputs(ctx=ctx)
        harness.request(inp, vpn, store)
        await harness.cycle(inp)
    await harness.cycle(Inputs(ctx=ctx))
    assert harness.model.events.get("fault_answer", 0) == 1
    # A new fault, then a context change before the access comes back
    inp = Inputs(ctx=ctx)
    harness.fill(inp, miss, FILL_FAULT)
    await harness.cycle(inp)
    ctx2 = vs_context()
    ctx2.vs_sum = 1
    inp = Inputs(ctx=ctx2, ctx_change=1)
    harness.request(inp, vpn, store)
    await harness.cycle(inp)
    inp = Inputs(ctx=ctx2)
    harness.request(inp, vpn, store)
    await harness.cycle(inp)
    await harness.cycle(Inputs(ctx=ctx2))
    assert harness.model.events.get("fault_answer", 0) == 1


@cocotb.test()
async def test_meeting_cases(dut):
    """A lookup in the cycle of a fence apply, a fill in the cycle of a fence
    apply, and a lookup in the cycle of a fill to its page."""
    harness = await start(dut, 5)
    ctx = Context(priv=PRIV_S, data_priv=PRIV_S, satp_mode=MODE_SV48, satp_asid=ASIDS[0])
    vpn = harness.pages[4]
    miss = await install_and_check(harness, ctx, vpn)
    everything = Fence(kind=FENCE_SFENCE_VMA)
    inp = Inputs(ctx=ctx, fence_apply=1, fence=everything)
    harness.request(inp, vpn, 0)
    await harness.cycle(inp)
    inp = Inputs(ctx=ctx)
    harness.fill(inp, miss, FILL_INSTALL)
    inp.fence_apply = 1
    inp.fence = everything
    await harness.cycle(inp)
    assert harness.model.events.get("install_fenced", 0) == 1
    inp = Inputs(ctx=ctx)
    harness.request(inp, vpn, 0)
    await harness.cycle(inp)
    for _ in range(3):
        await harness.cycle(Inputs(ctx=ctx, miss_ready=1))
    miss = harness.pending.pop(0)
    inp = Inputs(ctx=ctx)
    harness.fill(inp, miss, FILL_INSTALL)
    harness.request(inp, vpn, 0)
    await harness.cycle(inp)
    inp = Inputs(ctx=ctx)
    harness.request(inp, vpn, 0)
    await harness.cycle(inp)
    await harness.cycle(Inputs(ctx=ctx))


@cocotb.test()
async def test_dirty_bit_seen(dut):
    """A store to an entry with D clear walks, and the walk's new entry with D
    set replaces the old one, so the store then hits."""
    if FETCH:
        return
    harness = await start(dut, 6)
    ctx = Context(priv=PRIV_S, data_priv=PRIV_S, satp_mode=MODE_SV39, satp_asid=ASIDS[0])
    vpn = harness.pages[7]
    _, priv, asid, vmid, _ = access_of(ctx, FETCH, 0)
    clean = Entry(vpn=vpn, regime=REGIME_SATP, asid=asid, vmid=0, global_map=0, level=0,
                  leaf_level=0, ppn=0x5_5000, s_perm=Perm(u=0, d=0), g_perm=Perm(), pmp=Pmp())
    # More entries after it, so that a duplicate would land at a higher index
    await install_and_check(harness, ctx, vpn, store=0, entry=clean)
    for step in range(1, 5):
        await install_and_check(harness, ctx, vpn + step, store=0,
                                entry=replace(clean, vpn=vpn + step, ppn=0x6_6000 + step))
    await install_and_check(harness, ctx, vpn, store=1, entry=replace(clean, s_perm=Perm(u=0, d=1)))
    assert harness.model.events.get("install_overlap", 0) == 1
    inp = Inputs(ctx=ctx)
    harness.request(inp, vpn, 1)
    await harness.cycle(inp)
    assert harness.model.resp.hit == 1
    await harness.cycle(Inputs(ctx=ctx))
