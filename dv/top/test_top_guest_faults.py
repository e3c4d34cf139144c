import os
import random
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "common"))

import cocotb  # noqa: E402

from env import AddressPool, Knobs, LsuEnv, MemOp, random_mix  # noqa: E402
from env.config import (  # noqa: E402
    AMO, AMO_ADD, AMO_SWAP, B_PROBE_INVALIDATE, CAUSE_LOAD_ACCESS, CAUSE_LOAD_GUEST_PAGE, CAUSE_LOAD_MISALIGNED, CAUSE_LOAD_PAGE,
    CAUSE_STORE_ACCESS, CAUSE_STORE_GUEST_PAGE, CAUSE_STORE_MISALIGNED, CAUSE_STORE_PAGE, EXT_SIGN, EXT_ZERO,
    LINE_BYTES, LOAD, LR, PAGE_BYTES, SC, STA, STD,
)
from env.core import WrongPath  # noqa: E402
from env.model import PageMap, RefModel  # noqa: E402
from env.scoreboard import MissingPorts  # noqa: E402
from env.streams import with_atomics  # noqa: E402
from scripted import EAGER, scripted_env  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_MS = 10
BASE = 0x8000_0000
SLOW_LATENCY = 60              # keeps a missing load at the ROB head while atomics behind it translate
NEVER = 1 << 40

# Guest-page fault pages. The accessed-page GPAs have bit 49 set, so that the
# top bit of htval is used, and the page-table entry addresses have bits 11:3
# unlike any VA of the tests, so that a PTE address is not mixed with the VA.
GUEST_PAGE = 0x8_8001
GUEST_PTE = 0x8_8002
GUEST_AND_ACCESS = 0x8_8003
PAGE_AND_GUEST = 0x8_8004
ALL_THREE = 0x8_8005
OTHER_GUEST_PAGE = 0x8_8006
PLAIN_PAGE_FAULT = 0x8_8007
GPA = {
    GUEST_PAGE: ((1 << 49) | (0x1_2345 << 12), False),
    GUEST_PTE: ((1 << 49) | 0x3_7654_3A58, True),
    GUEST_AND_ACCESS: (0x0_2468_A000, False),
    PAGE_AND_GUEST: (0x1_5555_5000, False),
    ALL_THREE: (0x2_0000_0FF8, True),
    OTHER_GUEST_PAGE: ((1 << 49) | (0x3_FFFF << 12), False),
}

# KNOWN ISSUES
# Tests that fail on this release, listed in the README. A pass is reported
# as an error, so the list is kept current.
KNOWN_ISSUES = {}


def known_issue(name):
    return (MissingPorts,) if (name, BUILD) in KNOWN_ISSUES else ()


# PYTEST ENTRY

@pytest.mark.parametrize("build", ("large", "small"))
def test_guest_faults(build):
    import runner
    runner.run("top_guest_faults", "mfl_lsu", "test_top_guest_faults", HERE, build=build)


# OPERATIONS AND HELPERS

def guest_pages():
    pages = PageMap(page_faults={PAGE_AND_GUEST, ALL_THREE, PLAIN_PAGE_FAULT},
                    access_faults={GUEST_AND_ACCESS, ALL_THREE})
    for vpn, (gpa, implicit) in GPA.items():
        pages.guest_fault(vpn, gpa, implicit)
    return pages


def at(vpn, offset):
    return vpn * PAGE_BYTES + offset


def load(address, size=3, ext=EXT_ZERO):
    return MemOp("load", address, size, ext=ext)


def store(address, data, size=3):
    return MemOp("store", address, size, data=data)


def lr(address, size=3):
    return MemOp("lr", address, size, ext=EXT_SIGN)


def sc(address, data, size=3):
    return MemOp("sc", address, size, ext=EXT_SIGN, data=data)


def amo(address, data, size=3, func=AMO_ADD):
    return MemOp("amo", address, size, ext=EXT_SIGN, data=data, func=func)


def make(dut, seed, **changes):
    env, core, recorder = scripted_env(dut, BUILD, seed, EAGER.but(**changes), pages=guest_pages(),
                                       log=dut._log)
    return env, core, recorder


def keep_agent_writes_off(env, lines):
    """Turn the agent's writes to `lines` (PA >> 6) into ProbeInvalidate reads, because the model
    cannot order an AMO's read against an agent write that lands at a time the program does not fix."""
    start = env.l2.access

    def access(c, line, write=None, force=None):
        if line in lines and write is not None:
            return start(c, line, None, B_PROBE_INVALIDATE)
        return start(c, line, write, force)

    env.l2.access = access


def require_guest_ports(env):
    if not env.port.guest:
        raise MissingPorts("the block has no guest-page fault ports (i_tlb_resp_guest_fault, i_tlb_resp_gpa, "
                           "i_tlb_resp_gpa_implicit, o_*_cmpl_htval)")


def pipes(env):
    return range(env.cfg.load_pipes)


def expect_fault(result, cause, pages):
    """The operation took `cause`, and the scoreboard checked its tval and htval against the model."""
    op = result.op
    assert result.cause == cause, f"{op.kind} at {op.addr:#x} took cause {result.cause}, expected {cause}"
    assert result.expect.tval == op.addr
    guest = cause in (CAUSE_LOAD_GUEST_PAGE, CAUSE_STORE_GUEST_PAGE)
    assert (result.expect.htval != 0) == guest and (not guest or result.expect.htval == pages.htval(op.addr))


# EVERY KIND, BOTH FORMS

@cocotb.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms", expect_error=known_issue("guest_fault_each_kind"))
async def guest_fault_each_kind(dut):
    """Loads on every pipe, stores, LR, SC and AMO that take a guest-page fault, on the accessed page
    (htval from the GPA's page and the VA's offset) and on a page-table read (htval from the PTE's
    address alone). Each completes with cause 21 (load, LR) or 23 (store, SC, AMO), the VA as tval
    and the model's htval, and an access to a good page after each completes with htval zero."""
    env, core, recorder = make(dut, 121)
    await env.start()
    require_guest_ports(env)
    pages = env.pages
    good = BASE + 0x10_0000 + 0x5C0
    checks = env.counters.htval_checks
    for vpn in (GUEST_PAGE, GUEST_PTE):
        for offset in (0x000, 0xAB8, 0xFF8):
            address = at(vpn, offset)
            for pipe in pipes(env):
                core.clear_script()
                core.issue(0, LOAD, 0, pipe)
                core.issue(1, LOAD, 1, pipe)
                results = await env.run([load(address), load(good)])
                expect_fault(results[0], CAUSE_LOAD_GUEST_PAGE, pages)
                assert results[1].value == results[1].expect.value

            core.clear_script()
            core.issue(0, STA, 0)
            core.issue(0, STD, 0)
            results = await env.run([store(address + 4, 0x1234_5678, 2), store(good, 0xC0DE)])
            expect_fault(results[0], CAUSE_STORE_GUEST_PAGE, pages)

            for op, cause in ((lr(address), CAUSE_LOAD_GUEST_PAGE), (lr(address + 4, 2), CAUSE_LOAD_GUEST_PAGE),
                              (sc(address, 0x55), CAUSE_STORE_GUEST_PAGE),
                              (amo(address, 3), CAUSE_STORE_GUEST_PAGE),
                              (amo(address + 4, 3, 2, AMO_SWAP), CAUSE_STORE_GUEST_PAGE)):
                core.clear_script()
                results = await env.run([op, load(good)])
                expect_fault(results[0], cause, pages)
                assert results[1].value == results[1].expect.value

    await env.check_memory()
    dut._log.info("%d htval values checked", env.counters.htval_checks - checks)


# PRIORITY WITH PAGE AND ACCESS FAULTS

@cocotb.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms", expect_error=known_issue("guest_fault_priority"))
async def guest_fault_priority(dut):
    """Pages with several faults, whose DTLB answer raises every fault bit. A page fault goes before a
    guest-page fault (htval zero) and a guest-page fault before an access fault, misaligned before
    all, for loads, stores, LR, SC and AMO."""
    env, core, recorder = make(dut, 122, tlb_fault_bits="all")
    await env.start()
    require_guest_ports(env)
    pages = env.pages
    cases = [
        (load(at(PAGE_AND_GUEST, 0x108)), CAUSE_LOAD_PAGE),
        (load(at(GUEST_AND_ACCESS, 0x110), 2), CAUSE_LOAD_GUEST_PAGE),
        (load(at(ALL_THREE, 0x118), 1), CAUSE_LOAD_PAGE),
        (load(at(GUEST_AND_ACCESS, 0x119), 1), CAUSE_LOAD_MISALIGNED),
        (store(at(PAGE_AND_GUEST, 0x208), 1), CAUSE_STORE_PAGE),
        (store(at(GUEST_AND_ACCESS, 0x210), 2, 2), CAUSE_STORE_GUEST_PAGE),
        (store(at(ALL_THREE, 0x218), 3, 0), CAUSE_STORE_PAGE),
        (store(at(GUEST_PAGE, 0x21A), 4, 2), CAUSE_STORE_MISALIGNED),
        (lr(at(GUEST_AND_ACCESS, 0x300)), CAUSE_LOAD_GUEST_PAGE),
        (lr(at(PAGE_AND_GUEST, 0x308)), CAUSE_LOAD_PAGE),
        (sc(at(GUEST_AND_ACCESS, 0x310), 5), CAUSE_STORE_GUEST_PAGE),
        (amo(at(ALL_THREE, 0x318), 6), CAUSE_STORE_PAGE),
        (amo(at(GUEST_AND_ACCESS, 0x320), 7, 2), CAUSE_STORE_GUEST_PAGE),
    ]
    for op, cause in cases:
        core.clear_script()
        if op.is_load:
            core.issue(0, LOAD, 0, env.cfg.load_pipes - 1)
        results = await env.run([op])
        expect_fault(results[0], cause, pages)
    await env.check_memory()


# TWO ATOMICS BOTH FAULTING

async def two_atomics(env, core, first, second, order, case):
    """A missing load, then atomics `first` and `second` behind it, whose addresses are issued in
    `order` ("older first" or "younger first") while the load keeps them from the ROB head."""
    blocker = load(BASE + 0x20_0000 + case * PAGE_BYTES + 0x40 * (case % 64))
    first_at, second_at = (1, 3) if order == "older first" else (3, 1)
    core.clear_script()
    core.issue(0, LOAD, 0)
    core.issue(1, first.uop_kinds[0], first_at)
    core.issue(2, second.uop_kinds[0], second_at)
    for index, op in ((1, first), (2, second)):
        if STD in op.uop_kinds:
            core.issue(index, STD, 1)
    return await env.run([blocker, first, second])


@cocotb.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms", expect_error=known_issue("atomics_both_faulting"))
async def atomics_both_faulting(dut):
    """An older and a younger atomic both fault while a missing load keeps them from the ROB head,
    their addresses translated in either order. The older completes at the head with its own htval
    (zero when its fault is a page fault), the ROB flushes, and the younger, sent again, completes
    with its own."""
    env, core, recorder = make(dut, 123, l2_latency=(SLOW_LATENCY, SLOW_LATENCY))
    await env.start()
    require_guest_ports(env)
    pages = env.pages
    pairs = [
        (amo(at(GUEST_PAGE, 0x40), 1), sc(at(OTHER_GUEST_PAGE, 0x80), 2), CAUSE_STORE_GUEST_PAGE,
         CAUSE_STORE_GUEST_PAGE),
        (lr(at(GUEST_PTE, 0x48)), amo(at(GUEST_PAGE, 0x88), 3, 2), CAUSE_LOAD_GUEST_PAGE, CAUSE_STORE_GUEST_PAGE),
        (sc(at(OTHER_GUEST_PAGE, 0x50), 4), lr(at(GUEST_PTE, 0x90), 2), CAUSE_STORE_GUEST_PAGE,
         CAUSE_LOAD_GUEST_PAGE),
        (amo(at(PLAIN_PAGE_FAULT, 0x58), 5), amo(at(GUEST_PAGE, 0x98), 6), CAUSE_STORE_PAGE,
         CAUSE_STORE_GUEST_PAGE),
        (lr(at(GUEST_PAGE, 0x60)), amo(at(PLAIN_PAGE_FAULT, 0xA0), 7), CAUSE_LOAD_GUEST_PAGE, CAUSE_STORE_PAGE),
    ]
    landed = 0
    for case, (first, second, first_cause, second_cause) in enumerate(pairs):
        for order in ("older first", "younger first"):
            results = await two_atomics(env, core, first, second, order, 2 * case + (order == "younger first"))
            expect_fault(results[1], first_cause, pages)
            expect_fault(results[2], second_cause, pages)
            issued = {index: core.scripted_issue.get((index, results[index].op.uop_kinds[0]))
                      for index in (1, 2)}
            if None in issued.values():
                continue
            first_at, second_at = issued[1][0], issued[2][0]
            in_order = first_at < second_at if order == "older first" else second_at < first_at
            # Both addresses went in while the load still kept the atomics from the head
            if in_order and max(first_at, second_at) + 4 < results[0].data:
                landed += 1
    assert landed == 2 * len(pairs), f"{landed} of {2 * len(pairs)} cases translated both atomics before the head"
    await env.check_memory()


# A FAULTING ATOMIC REMOVED BY A FLUSH

def insert_path(core, after, ops, expects, delay):
    """Send `ops` as a path that the core abandons, once op `after` of the next program is allocated,
    and flush it from its first micro-op `delay` cycles after that micro-op issued. Returns a record
    with the path's micro-ops and the cycle of the flush."""
    path = WrongPath(ops, expects, NEVER, after + 1)
    seen = {"uops": [], "flush": None}
    decide = core.decide

    def decide_and_flush(c, obs, drive):
        if not seen["uops"] and core.wp is None and core.ptr > core.first_slot[after]:
            core.wp = path
        if core.wp is path and path.deadline == NEVER:
            uops = [uop for uop in core.rob if uop.wrong]
            seen["uops"] = uops
            if len(uops) == len(path.slots) and uops[0].issue is not None and c >= uops[0].issue + delay:
                path.deadline = c
                seen["flush"] = c
        decide(c, obs, drive)

    core.decide = decide_and_flush
    return seen


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("faulting_atomic_removed_by_flush"))
async def faulting_atomic_removed_by_flush(dut):
    """A faulting atomic that a flush removes leaves nothing behind for the next one.

    First, an atomic on a path that the core abandons takes a guest-page
    fault behind a missing load and is flushed 1 to 8 cycles after its
    address issued. The atomic that the program then sends in its place
    faults on another GPA and must report that GPA. Second, an atomic
    completes with a guest-page fault at the ROB head and is flushed, and
    the next atomic of the program faults on another GPA.
    """
    env, core, recorder = make(dut, 124, l2_latency=(SLOW_LATENCY, SLOW_LATENCY))
    await env.start()
    require_guest_ports(env)
    pages = env.pages
    removed = 0
    for delay in range(1, 9):
        for kind in ("amo", "lr", "sc"):
            blocker = load(BASE + 0x30_0000 + 0x40 * delay + 0x1000 * ("amo", "lr", "sc").index(kind))
            if kind == "amo":
                abandoned, replacement = amo(at(GUEST_PAGE, 8 * delay), 1), sc(at(OTHER_GUEST_PAGE, 0x100), 2)
            elif kind == "lr":
                abandoned, replacement = lr(at(GUEST_PTE, 8 * delay)), amo(at(GUEST_PAGE, 0x108), 3, 2)
            else:
                abandoned, replacement = sc(at(OTHER_GUEST_PAGE, 8 * delay), 4), lr(at(GUEST_PTE, 0x110), 2)
            path_ops = [abandoned]
            core.clear_script()
            core.issue(0, LOAD, 0)
            seen = insert_path(core, 0, path_ops, RefModel(0, pages).evaluate(path_ops), delay)
            try:
                results = await env.run([blocker, replacement])
            finally:
                del core.decide
            expect_fault(results[1], CAUSE_LOAD_GUEST_PAGE if replacement.kind == "lr" else CAUSE_STORE_GUEST_PAGE,
                         pages)
            # The abandoned atomic translated and was flushed while the load kept it from the head
            uops = seen["uops"]
            if (seen["flush"] is not None and uops and uops[0].cmpl is None
                    and seen["flush"] < results[0].data and uops[0].issue + delay <= seen["flush"]):
                removed += 1
    assert removed == 24, f"{removed} of 24 abandoned atomics were removed while the load kept them from the head"

    # An atomic completes with its fault at the head, and the next one faults elsewhere
    for first, second in ((amo(at(GUEST_PAGE, 0x200), 1), amo(at(OTHER_GUEST_PAGE, 0x208), 2)),
                          (lr(at(GUEST_PTE, 0x210)), sc(at(GUEST_PAGE, 0x218), 3)),
                          (sc(at(OTHER_GUEST_PAGE, 0x220), 4), lr(at(GUEST_PAGE, 0x228), 2))):
        core.clear_script()
        results = await env.run([first, load(BASE + 0x40_0000), second])
        expect_fault(results[0], CAUSE_LOAD_GUEST_PAGE if first.kind == "lr" else CAUSE_STORE_GUEST_PAGE, pages)
        expect_fault(results[2], CAUSE_LOAD_GUEST_PAGE if second.kind == "lr" else CAUSE_STORE_GUEST_PAGE, pages)
    await env.check_memory()


# RANDOM

@cocotb.test(timeout_time=TIMEOUT_MS * 120, timeout_unit="ms", expect_error=known_issue("random_guest_faults"))
async def random_guest_faults(dut):
    """Random loads, stores, FENCE, LR, SC and AMO over eight lines and fault pages of every kind.

    One access in twelve goes to a page with a guest-page fault (on the
    page or on a page-table read), a page fault, an access fault or several
    of them, whose DTLB answer raises every fault bit. Misaligned accesses,
    DTLB misses, flushes, interrupts, mispredicted paths and the second
    agent run throughout, with a reset in mid-traffic. Every completion's
    cause, tval and htval is checked against the model.
    """
    seed = 125
    rng = random.Random(seed)
    pool = AddressPool.small(rng, lines=8, remap=True, faults=True)
    pages = pool.pages
    guest = guest_pages()
    pages.page_faults |= guest.page_faults
    pages.access_faults |= guest.access_faults
    pages.guest_faults.update(guest.guest_faults)
    offset = pool.lines[0] % PAGE_BYTES
    pool.fault_lines += [at(vpn, offset) for vpn in sorted(GPA)]
    atomic_lines = pool.lines[:3]
    knobs = Knobs(probe_rate=0.02, probe_after_reset_rate=1.0, flush_rate=0.004, interrupt_rate=0.01,
                  wrong_path_rate=0.01, tlb_miss_rate=0.05, tlb_fault_bits="all")
    env = LsuEnv(dut, BUILD, seed, knobs, pages=pages, log=dut._log)
    keep_agent_writes_off(env, {pages.translate(line) >> 6 for line in atomic_lines})
    await env.start()
    require_guest_ports(env)

    def program(count):
        plain = random_mix(rng, count, pool, misalign_rate=0.02, fault_rate=0.08)
        return with_atomics(rng, plain, atomic_lines, rate=0.05, fault_lines=pool.fault_lines,
                            misalign_rate=0.03, fault_rate=0.3)

    await env.run(program(400), stop_after=700)
    await env.reset(3)
    results = await env.run(program(1600))
    await env.check_memory()
    assert all(result.done for result in results)
    causes = {}
    for result in results:
        if result.cause is not None:
            key = (result.op.kind, result.cause)
            causes[key] = causes.get(key, 0) + 1
    dut._log.info("causes taken %s, %d htval values checked, %d interrupts", dict(sorted(causes.items())),
                  env.counters.htval_checks, env.counters.interrupts)
    for kind, cause in (("load", CAUSE_LOAD_GUEST_PAGE), ("store", CAUSE_STORE_GUEST_PAGE),
                        ("load", CAUSE_LOAD_PAGE), ("load", CAUSE_LOAD_ACCESS), ("store", CAUSE_STORE_ACCESS)):
        assert causes.get((kind, cause), 0) >= 3, f"only {causes.get((kind, cause), 0)} {kind}s took cause {cause}"
    atomic_guest = sum(count for (kind, cause), count in causes.items()
                       if kind in ("lr", "sc", "amo") and cause in (CAUSE_LOAD_GUEST_PAGE, CAUSE_STORE_GUEST_PAGE))
    assert atomic_guest >= 3, f"only {atomic_guest} atomics took a guest-page fault"


# REFERENCE MODEL, RUN BY PYTEST

def test_model_guest_fault_causes_and_htval():
    """Interface, Guest-page faults: cause 21 for a load or LR, 23 for a store, SC or AMO, tval the
    VA, htval bits 49:2 of the GPA with the VA's offset on the accessed page and of the PTE address
    alone on a page-table read, and zero for every other outcome."""
    pages = guest_pages()
    model = RefModel(seed=9, pages=pages)
    va = at(GUEST_PAGE, 0xAB8)
    expect = model.apply(load(va))
    assert (expect.cause, expect.tval) == (CAUSE_LOAD_GUEST_PAGE, va)
    assert expect.htval == (((1 << 49) | (0x1_2345 << 12) | 0xAB8) >> 2) & ((1 << 48) - 1)
    assert expect.htval >> 47 == 1
    pte = at(GUEST_PTE, 0x010)
    for op, cause in ((store(pte, 1), CAUSE_STORE_GUEST_PAGE), (lr(pte), CAUSE_LOAD_GUEST_PAGE),
                      (sc(pte, 1), CAUSE_STORE_GUEST_PAGE), (amo(pte, 1), CAUSE_STORE_GUEST_PAGE)):
        expect = model.apply(op)
        assert (expect.cause, expect.tval, expect.htval) == (cause, pte, ((1 << 49) | 0x3_7654_3A58) >> 2)
    assert model.apply(load(BASE)).htval == 0
    assert model.apply(load(at(PAGE_AND_GUEST, 8))).htval == 0
    assert model.apply(load(at(GUEST_PAGE, 4), 3)).cause == CAUSE_LOAD_MISALIGNED
    assert model.apply(load(at(GUEST_PAGE, 4), 3)).htval == 0
    assert model.written_lines() == []


def test_model_fault_priority():
    """Interface, DTLB: a page fault before a guest-page fault, and a guest-page fault before an access
    fault."""
    model = RefModel(seed=9, pages=guest_pages())
    assert model.cause(load(at(PAGE_AND_GUEST, 0))) == CAUSE_LOAD_PAGE
    assert model.cause(store(at(GUEST_AND_ACCESS, 0), 1)) == CAUSE_STORE_GUEST_PAGE
    assert model.cause(amo(at(ALL_THREE, 0), 1)) == CAUSE_STORE_PAGE
    assert model.cause(lr(at(GUEST_AND_ACCESS, 0))) == CAUSE_LOAD_GUEST_PAGE


def test_page_map_refuses_a_gpa_with_offset_bits():
    pages = PageMap()
    with pytest.raises(ValueError):
        pages.guest_fault(0x100, 0x1234_5008)
    with pytest.raises(ValueError):
        pages.guest_fault(0x100, 0x1234_5004, implicit=True)


def test_dtlb_answers_every_fault_bit_when_asked():
    """The DTLB model raises one ranked fault bit, or with `tlb_fault_bits` "all" every fault of the
    page, with the GPA and its form."""
    from env.config import BUILDS
    from env.core import Counters
    from env.dtlb import DtlbModel
    from env.ports import Drive, Post

    cfg = BUILDS["small"]
    answers = {}
    for mode in ("ranked", "all"):
        dtlb = DtlbModel(cfg, Knobs(tlb_fault_bits=mode), random.Random(1), guest_pages(), None, Counters())
        post = Post(4, cfg.tlb_ports)
        post.tlb_valid = [1, 1]
        post.tlb_vpn = [ALL_THREE, GUEST_AND_ACCESS]
        dtlb.observe(0, post)
        drive = Drive(cfg.load_pipes, cfg.tlb_ports)
        dtlb.drive(1, drive)
        answers[mode] = [(drive.tlb_page_fault[p], drive.tlb_guest_fault[p], drive.tlb_access_fault[p],
                          drive.tlb_gpa[p], drive.tlb_gpa_implicit[p], drive.tlb_hit[p]) for p in range(2)]
    assert answers["ranked"] == [(1, 0, 0, 0, 0, 0), (0, 1, 0, 0x0_2468_A000, 0, 0)]
    assert answers["all"] == [(1, 1, 1, 0x2_0000_0FF8, 1, 0), (0, 1, 1, 0x0_2468_A000, 0, 0)]


# Keep pytest from collecting the cocotb tests, which the runner starts
for _test in (guest_fault_each_kind, guest_fault_priority, atomics_both_faulting, faulting_atomic_removed_by_flush,
              random_guest_faults):
    _test.__test__ = False
del _test
