import os
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from combined_env import CombinedEnv, TlbFence, leaf  # noqa: E402
from env import AddressPool, Knobs, MemOp, random_mix  # noqa: E402
from env.config import LINE_BYTES, PAGE_BYTES  # noqa: E402
from page_tables import LEAF_RW, build_scenario, context_for  # noqa: E402
from tlb_model import (  # noqa: E402
    HFENCE_GVMA, HFENCE_VVMA, MODE_SV39, MODE_SV48, PAGE_SHIFT, PRIV_S, SFENCE_VMA, PteMemory, Scope,
    fence_request,
)

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_S = 300

# Known issues run on their own, so the main run leaves them out by name
SKIP = set(filter(None, os.environ.get("MFL_COMBINED_SKIP", "").split(",")))


def case(test):
    return cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec", skip=test.__name__ in SKIP)(test)

# Probes read the lines and never write them, because an agent write to a
# page-table line would change a translation behind the reference model.
PROBES = {"probe_rate": 0.02, "probe_write_share": 0.0, "probe_after_reset_rate": 1.0}


def scenario(seed, **options):
    rng = random.Random(seed)
    return rng, build_scenario(PteMemory(), rng, **options)


def mappings(system, regime, space=None):
    return [m for m in system.mappings if m.regime == regime and (space is None or m.space is space)]


def context(system, regime, space=None):
    """S-mode data accesses with SUM and MXR set, so user pages and execute-only pages are reached."""
    probe = mappings(system, regime, space)[0]
    ctx = context_for(system, probe, 0, sum_bit=1, mxr=0)
    return ctx.but(data_priv=PRIV_S)


def pool_of(env, rng, vas, lines_per_page=2):
    kept = env.map_vas(vas)
    good, faulting = [], []
    for va in kept:
        page = va & ~(PAGE_BYTES - 1)
        offsets = rng.sample(range(0, PAGE_BYTES, LINE_BYTES), lines_per_page)
        target = faulting if env.pages.fault(va >> PAGE_SHIFT) else good
        target.extend(page + offset for offset in offsets)
    return AddressPool(good, env.pages, faulting), len(kept), len(vas)


def describe(env, kept=None):
    counters = env.counters
    text = (f"{counters.cycles} cycles, {counters.loads_completed} loads and {counters.stores_completed} "
            f"stores completed, {counters.exceptions} exceptions, {counters.htval_checks} htval checks, "
            f"{counters.replays} replays, {env.answers_checked} DTLB answers checked, {env.pte_served} PTE "
            f"reads served, {env.fences_done} fences, {counters.order_flushes} ordering flushes; "
            f"second agent {env.l2.stats}")
    if kept is not None:
        text += f"; {kept[0]} of {kept[1]} pages in the stream"
    return text


async def start(dut, seed, system, knobs):
    env = CombinedEnv(dut, BUILD, seed, knobs, system, log=dut._log)
    await env.start()
    env.install_tables()
    return env


async def stream(dut, seed, s_mode=MODE_SV39, regime="satp", count=500, pages=12, fences=0.0,
                 vs_mode=MODE_SV39, g_mode=MODE_SV39):
    rng, system = scenario(seed, s_mode=s_mode, vs_mode=vs_mode, g_mode=g_mode, pages=pages)
    env = await start(dut, seed, system, Knobs(**PROBES))
    space = {"satp": system.host, "vs": system.vspace, "g": system.guest}[regime]
    await env.set_context(context(system, regime, space))
    vas = [m.va for m in mappings(system, regime, space)]
    pool, *kept = pool_of(env, rng, vas)
    ops = random_mix(rng, count, pool, fault_rate=0.05)
    if fences:
        ops = with_fences(rng, ops, fences, system, regime)
    results = await env.run_program(ops)
    assert all(result.done for result in results)
    lines = await env.check_physical()
    dut._log.info("%s; %d lines compared", describe(env, kept), lines)
    assert env.answers_checked > 0, "no DTLB answer was checked"
    assert env.pte_served > 0, "no page-table read was served"
    return env


def with_fences(rng, ops, rate, system, regime):
    """Fences of every form the regime allows, between the operations of a stream."""
    out = []
    guest = system.guest
    for op in ops:
        if rng.random() < rate:
            page = rng.choice(ops).addr & ~(PAGE_BYTES - 1)
            if regime == "satp":
                request = rng.choice([fence_request(SFENCE_VMA), fence_request(SFENCE_VMA, addr=page),
                                      fence_request(SFENCE_VMA, asid=system.host.asid),
                                      fence_request(SFENCE_VMA, addr=page, asid=system.host.asid)])
            else:
                request = rng.choice([fence_request(HFENCE_VVMA, vmid=guest.vmid),
                                      fence_request(HFENCE_VVMA, addr=page, vmid=guest.vmid),
                                      fence_request(HFENCE_GVMA),
                                      fence_request(HFENCE_GVMA, vmid=guest.vmid)])
            out.append(TlbFence("fence", 0, 0, request=request))
        out.append(op)
    return out


# STREAMS
@case
async def sv39_stream(dut):
    """Sv39 pages, superpages and fault pages under satp, with read probes."""
    await stream(dut, 301)


@case
async def sv48_stream(dut):
    """The same over Sv48 tables, with a 512 GiB superpage."""
    await stream(dut, 302, s_mode=MODE_SV48)


@case
async def guest_stream(dut):
    """Two-stage translation, Sv39 over Sv39x4, with page, guest-page and access faults."""
    await stream(dut, 303, regime="vs")


@case
async def guest_sv48_stream(dut):
    """Two-stage translation, Sv48 over Sv48x4."""
    await stream(dut, 304, regime="vs", vs_mode=MODE_SV48, g_mode=MODE_SV48)


@case
async def guest_g_only_stream(dut):
    """G-stage translation alone, with vsatp Bare."""
    await stream(dut, 305, regime="g")


@case
async def many_pages(dut):
    """More pages than an L1 TLB holds, so the DTLB misses and refills under load traffic."""
    await stream(dut, 306, pages=48, count=700)


@case
async def fences_in_stream(dut):
    """SFENCE.VMA of every form between loads and stores, each flushing what is younger when done."""
    await stream(dut, 307, fences=0.05)


@case
async def hfences_in_stream(dut):
    """HFENCE.VVMA and HFENCE.GVMA between guest loads and stores."""
    await stream(dut, 308, regime="vs", fences=0.05)


# NEW PTE, FENCE, STORE
async def remap_case(dut, seed, early_sta):
    rng, system = scenario(seed, pages=8, faults=False)
    env = await start(dut, seed, system, Knobs(**PROBES))
    host = system.host
    tables = host.tables

    # The page X, its old and new frames, and a mapping of its leaf table
    x = host.region() + (rng.randrange(1 << 9) << PAGE_SHIFT)
    old = host.backing()
    new = host.backing()
    tables.map(x, old, LEAF_RW)
    entry = tables.pte_address(x, 0)
    table_frame = entry >> PAGE_SHIFT
    window = host.region() + (rng.randrange(1 << 9) << PAGE_SHIFT)
    tables.map(window, table_frame, LEAF_RW)
    env.install_tables()

    await env.set_context(context(system, "satp", host))
    others = [m.va for m in mappings(system, "satp", host)]
    pool, *_ = pool_of(env, rng, others)
    env.map_vas([x, window])

    # Warm the TLB and the L1 with the old frame
    line = x + rng.randrange(0, PAGE_BYTES, LINE_BYTES)
    warm = [MemOp("store", line, 3, data=rng.getrandbits(64)), MemOp("load", line, 3)]
    warm += random_mix(rng, 100, pool)
    warm += [MemOp("load", line + 8, 3)]
    await env.run_program(warm)

    # sd of the new PTE, sfence.vma X, then sd and ld of X
    value = leaf(new)
    system.memory.write(entry, value, Scope("S", host.asid, 0, x >> PAGE_SHIFT))
    env.remap(x)
    assert env.pages.ppn(x >> PAGE_SHIFT) == new
    data = rng.getrandbits(64)
    program = random_mix(rng, 20, pool)
    program += [MemOp("store", window + (entry & (PAGE_BYTES - 1)), 3, data=value)]
    program += [TlbFence("fence", 0, 0, request=fence_request(SFENCE_VMA, addr=x))]
    if early_sta:
        # Loads older than the store keep its STA free to issue at once
        program += [MemOp("store", line, 3, data=data)]
    else:
        program += random_mix(rng, 10, pool) + [MemOp("store", line, 3, data=data)]
    program += [MemOp("load", line, 3), MemOp("load", line + 8, 3)]
    program += random_mix(rng, 40, pool)
    results = await env.run_program(program)
    assert all(result.done for result in results)
    store = results[len(program) - 43]
    assert store.op.addr == line and store.op.is_store
    lines = await env.check_physical()
    dut._log.info("%s; store attempts %d; %d lines compared", describe(env), store.attempts, lines)
    assert env.fences_done == 1


@case
async def new_pte_fence_store(dut):
    """sd of a new PTE for X, sfence.vma X, sd to X right behind the fence: the store reaches the new frame."""
    await remap_case(dut, 311, early_sta=True)


@case
async def new_pte_fence_store_later(dut):
    """The same with other work between the fence and the store."""
    await remap_case(dut, 312, early_sta=False)
