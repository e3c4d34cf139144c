import os

import cocotb

from page_tables import (
    G_FAULTS, S_FAULTS, DENIED_BASE, LEAF_RWX, PMP_NAPOT, context_for, napot, space_load, space_store,
)
from tlb_env import Knobs, TestbenchError, TlbEnv
from tlb_model import (
    EXEC, HFENCE_GVMA, HFENCE_VVMA, MODE_SV39, MODE_SV48, PAGE_SHIFT, PRIV_M, PRIV_S, PTE_G, PTE_U,
    PTE_V, READ, SFENCE_VMA, WRITE, PteMemory, Scope, fence_request, make_pte, translate,
)
from tlb_stimulus import RandomTraffic, context, covering_fences, leaf_entry, record_figure, scenario

TIMEOUT_MS = 60000
WALK_LATENCY = 10


# The pytest entry runs the known issues on their own
SKIP = set(filter(None, os.environ.get("MFL_TLB_SKIP", "").split(",")))


def test(function):
    return cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms", skip=function.__name__ in SKIP)(function)


async def make(dut, seed, modes=(MODE_SV39, MODE_SV39, MODE_SV39), knobs=None, pages=12, faults=True,
               name=""):
    env = TlbEnv(dut, seed, knobs=knobs)
    env.test_name = name
    system = scenario(env, modes, pages=pages, faults=faults)
    await env.start()
    return env, system


async def settle(env, node=None, limit=4000):
    """Run until every queued access is answered and every fence is done."""
    nodes = [node] if node else env.nodes
    if not await env.run(limit, until=lambda: all(env.idle(n) for n in nodes)):
        raise TestbenchError(f"{env.test_name}: not idle after {limit} cycles")


async def access(env, vpn, kind, port=None, node=None, name="", once=False):
    """One access, sent again after each miss until it is answered. Returns the answer."""
    node = node or env.nodes[0]
    if port is None:
        port = env.cfg["data_ports"] if kind == EXEC else 0
    item = env.request(node, port, vpn, kind, name, once)
    if not await env.run(4000, until=lambda: item.done):
        raise TestbenchError(f"{env.test_name}: va {vpn << 12:#x} unanswered")
    return item.answers[-1][1] if item.answers else None


async def switch(env, ctx, node=None):
    node = node or env.nodes[0]
    env.set_context(node, ctx)
    await env.run(1)


def expect(env, answer, kind, what):
    if answer is None or answer.kind != kind:
        raise TestbenchError(f"{env.test_name} seed {env.seed}: {what}: {answer} instead of {kind}")


def hit_pages(system, regime, space=None):
    """Ordinary pages and superpages of a regime that S-mode reads with a hit."""
    return [m for m in system.mappings if m.regime == regime and m.expect == "hit" and m.priv == PRIV_S
            and m.name.startswith(("page", "superpage")) and (space is None or m.space is space)]


def by_name(system, name, regime=None):
    for mapping in system.mappings:
        if mapping.name == name and (regime is None or mapping.regime == regime):
            return mapping
    raise KeyError(name)


# EVERY MODE, STAGE AND FAULT KIND

@test
async def every_mode_stage_and_fault_kind(dut):
    """Each mapping of four mode sets, from its own context: hits, superpages and every fault placed."""
    env = TlbEnv(dut, 11)
    env.test_name = "every_mode_stage_and_fault_kind"
    await env.start()
    seen = set()
    for modes in [(MODE_SV39, MODE_SV39, MODE_SV39), (MODE_SV48, MODE_SV48, MODE_SV48),
                  (MODE_SV39, MODE_SV48, MODE_SV48), (MODE_SV48, MODE_SV39, MODE_SV39)]:
        # each mode set gets fresh tables in a fresh memory, after a core reset
        env.replace_memory(PteMemory())
        env.reset_node(env.nodes[0], 3)
        await env.run(4)
        system = scenario(env, modes)
        groups = {}
        for mapping in system.mappings:
            ctx = context_for(system, mapping, mapping.access, fetch=mapping.access == EXEC)
            groups.setdefault(ctx, []).append(mapping)
        for ctx, mappings in groups.items():
            await switch(env, ctx)
            items = []
            for index, mapping in enumerate(mappings):
                port = env.cfg["data_ports"] if mapping.access == EXEC else index % env.cfg["data_ports"]
                items.append((mapping, env.request(env.nodes[0], port, mapping.va >> PAGE_SHIFT,
                                                   mapping.access, mapping.name)))
            await settle(env)
            for mapping, item in items:
                answer = item.answers[-1][1]
                expect(env, answer, mapping.expect, f"{mapping.name} ({mapping.regime})")
                seen.add((mapping.name, answer.kind))
    names = {name for name, _ in seen}
    missing = (set(S_FAULTS) | set(G_FAULTS)) - names
    if missing:
        raise TestbenchError(f"fault cases never accessed: {sorted(missing)}")
    dut._log.info("mappings answered: %d distinct names and kinds, %d answers checked", len(seen),
                  env.checked)


@test
async def fault_rank(dut):
    """Two faults on one walk: the earlier step in walk order decides."""
    env, system = await make(dut, 21, name="fault_rank", faults=False)
    guest = system.guest
    vspace = system.vspace
    host = system.host
    cases = []

    # VS leaf without A over an invalid G leaf: page fault before the G stage
    va = vspace.region() + (5 << PAGE_SHIFT)
    gpa = guest.data_pages(1, flags=(LEAF_RWX | PTE_U) & ~PTE_V)
    vspace.tables.map(va, gpa, LEAF_RWX & ~(1 << 6))
    cases.append(("vs_page_before_guest", "vs", va, READ, "page"))

    # invalid G leaf under a VS table page, and a leaf that would fault: implicit guest fault first
    va = vspace.region() + (6 << PAGE_SHIFT)
    vspace.tables.map(va, guest.data_pages(1), LEAF_RWX & ~(1 << 6))
    entry = vspace.tables.pte_address(va, 0)
    g_entry = guest.tables.pte_address(entry, 0)
    system.store(g_entry, system.load(g_entry) & ~PTE_V)
    cases.append(("implicit_guest_before_vs_leaf", "vs", va, READ, "guest"))

    # G fault on the final page and the page in a PMP-denied frame: guest fault before PMP
    va = vspace.region() + (7 << PAGE_SHIFT)
    gpa = guest.data_pages(1, flags=LEAF_RWX)
    guest.tables.map(gpa << PAGE_SHIFT, (DENIED_BASE >> PAGE_SHIFT) + 5, LEAF_RWX)
    vspace.tables.map(va, gpa, LEAF_RWX)
    cases.append(("guest_before_pmp", "vs", va, READ, "guest"))

    # store to a page with D clear in a PMP-denied frame: page fault before PMP
    va = host.region() + (8 << PAGE_SHIFT)
    host.tables.map(va, (DENIED_BASE >> PAGE_SHIFT) + 6, LEAF_RWX & ~(1 << 7))
    cases.append(("page_before_pmp", "satp", va, WRITE, "page"))

    # PTE read error on a table whose leaf would fault: access fault first
    va = host.region() + (9 << PAGE_SHIFT)
    host.tables.map(va, system.frames.take(), LEAF_RWX & ~(1 << 6))
    system.memory.set_error(host.tables.pte_address(va, 0))
    cases.append(("pte_error_before_leaf", "satp", va, READ, "access"))

    # G-stage PTE read error under a VS table page: access fault, not guest
    va = vspace.region() + (10 << PAGE_SHIFT)
    vspace.tables.map(va, guest.data_pages(1), LEAF_RWX)
    entry = vspace.tables.pte_address(va, 0)
    system.memory.set_error(guest.tables.pte_address(entry, 0))
    cases.append(("g_pte_error_on_vs_table", "vs", va, READ, "access"))

    for name, regime, va, kind, wanted in cases:
        ctx = context(system, (regime, PRIV_S), ("m", PRIV_M))
        model, _ = translate(env.memory, ctx, va, kind)
        expect(env, model, wanted, f"model for {name}")
        await switch(env, ctx)
        expect(env, await access(env, va >> PAGE_SHIFT, kind, name=name), wanted, name)


# RANDOM TRAFFIC

@test
async def random_traffic(dut):
    """Random contexts, accesses on every port, PTE writes with their fences, PMP changes, random fences."""
    env, system = await make(dut, 31, (MODE_SV39, MODE_SV48, MODE_SV39), name="random_traffic")
    traffic = RandomTraffic(env, system, write_rate=0.004, fence_rate=0.003, stop=env.cycle + 6000)
    env.hooks.append(traffic)
    await env.run(6000)
    await settle(env)
    dut._log.info("random_traffic: %d answers checked, %d writes, %d fences", env.checked, traffic.writes,
                  traffic.fences)
    if env.checked < 2000:
        raise TestbenchError(f"random_traffic: only {env.checked} answers checked")


@test
async def fences_race_lookups_fills_and_walks(dut):
    """Fences of every kind and scope at a high rate against lookups, fills and walks, with slow memory."""
    knobs = Knobs(pte_latency=(1, 30), pte_long_rate=0.1)
    env, system = await make(dut, 41, (MODE_SV48, MODE_SV39, MODE_SV48), knobs=knobs,
                             name="fences_race_lookups_fills_and_walks")
    traffic = RandomTraffic(env, system, new_rate=0.5, write_rate=0.03, fence_rate=0.03,
                            stop=env.cycle + 5000)
    env.hooks.append(traffic)
    await env.run(5000)
    await settle(env)
    done = [fence for fence in env.nodes[0].fence_log if fence.get("done")]
    kinds = {(f["fence"]["kind"], f["fence"]["addr_valid"], f["fence"]["asid_valid"]) for f in done}
    dut._log.info("fences done: %d, kinds and scopes: %d, answers checked %d", len(done), len(kinds),
                  env.checked)
    if len(done) < 40:
        raise TestbenchError(f"only {len(done)} fences completed")


@test
async def fences_race_at_answer_limit(dut):
    """The fence race at the fence and write rates under which every access is answered in both builds."""
    knobs = Knobs(pte_latency=(1, 30), pte_long_rate=0.1)
    env, system = await make(dut, 42, (MODE_SV48, MODE_SV39, MODE_SV48), knobs=knobs,
                             name="fences_race_at_answer_limit")
    traffic = RandomTraffic(env, system, new_rate=0.5, write_rate=0.004, fence_rate=0.004,
                            stop=env.cycle + 5000)
    env.hooks.append(traffic)
    await env.run(5000)
    await settle(env)
    done = [fence for fence in env.nodes[0].fence_log if fence.get("done")]
    dut._log.info("fences done: %d, answers checked %d", len(done), env.checked)
    if len(done) < 20:
        raise TestbenchError(f"only {len(done)} fences completed")


# RESETS

@test
async def core_reset_mid_traffic(dut):
    """Core resets at random points of random traffic, each followed by an access in its first cycle."""
    env, system = await make(dut, 51, name="core_reset_mid_traffic")
    traffic = RandomTraffic(env, system, new_rate=0.6, write_rate=0.01, fence_rate=0.01)
    env.hooks.append(traffic)
    node = env.nodes[0]
    for _ in range(8):
        await env.run(env.rng.randint(100, 400))
        env.reset_node(node, env.rng.randint(2, 10))
        await env.run(node.reset_until - env.cycle)
        # the first cycle after reset: an access on every port and a fence
        mapping = env.rng.choice(system.mappings)
        for port in node.ports:
            env.request(node, port.index, mapping.va >> PAGE_SHIFT, EXEC if port.fetch else READ, "after reset")
        env.fence(node, fence_request(SFENCE_VMA, asid=system.host.asid))
    env.hooks.remove(traffic)
    await settle(env)
    lost = [fence for fence in node.fence_log if "lost" in fence]
    dut._log.info("resets done, fences cleared by reset: %d, answers checked %d", len(lost), env.checked)


@test
async def ring_reset_alone(dut):
    """Cluster reset of the ring stop alone under local traffic, and a broadcast fence in its first cycle after."""
    env, system = await make(dut, 52, name="ring_reset_alone")
    node = env.nodes[0]
    traffic = RandomTraffic(env, system, new_rate=0.6, write_rate=0.0, fence_rate=0.0)
    env.hooks.append(traffic)
    for _ in range(3):
        await env.run(200)
        env.reset_ring(env.rng.randint(2, 8))
        await env.run(env.ring_reset_until - env.cycle)
        item = env.fence(node, fence_request(SFENCE_VMA), broadcast=True)
        if not await env.run(2000, until=lambda: item["done"] is not None):
            raise TestbenchError("broadcast after the cluster reset not done")
    env.hooks.remove(traffic)
    await settle(env)
    done = [fence for fence in node.fence_log if fence.get("done") and fence["broadcast"]]
    if len(done) != 3:
        raise TestbenchError(f"ring_reset_alone: {len(done)} of 3 broadcasts done")


# PLAN FINDINGS T1 TO T10

@test
async def mret_to_s_misses_m_mode_entry(dut):
    """T1: an M-mode identity entry of a page that PMP denies to S must not serve S after mret."""
    env, system = await make(dut, 61, name="mret_to_s_misses_m_mode_entry", faults=False)
    vpn = (DENIED_BASE >> PAGE_SHIFT) + 3
    m_ctx = context(system, ("m", PRIV_M), ("m", PRIV_M), space=system.host)
    await switch(env, m_ctx.but(satp=0))
    expect(env, await access(env, vpn, READ), "hit", "M-mode load")
    expect(env, await access(env, vpn, EXEC), "hit", "M-mode fetch")
    await switch(env, context(system, ("bare", PRIV_S), ("bare", PRIV_S)))
    expect(env, await access(env, vpn, READ), "access", "S-mode load after mret")
    expect(env, await access(env, vpn, EXEC), "access", "S-mode fetch after mret")


@test
async def satp_bare_to_sv39_without_fence(dut):
    """T1: S-mode with satp Bare, then Sv39 with no fence: the identity entries must not hit."""
    env, system = await make(dut, 62, name="satp_bare_to_sv39_without_fence", faults=False)
    page = by_name(system, "page0", "satp")
    host = system.host
    host.tables.map(page.va, system.frames.take(), LEAF_RWX)
    vpn = page.va >> PAGE_SHIFT
    await switch(env, context(system, ("bare", PRIV_S), ("bare", PRIV_S)))
    bare = await access(env, vpn, READ)
    expect(env, bare, "hit", "Bare load")
    await access(env, vpn, EXEC)
    await switch(env, context(system, ("satp", PRIV_S), ("satp", PRIV_S), space=host))
    mapped = await access(env, vpn, READ)
    expect(env, mapped, "hit", "Sv39 load")
    if mapped.ppn == bare.ppn:
        raise TestbenchError("Sv39 load answered with the identity PPN")
    expect(env, await access(env, vpn, EXEC), "hit", "Sv39 fetch")


@test
async def vsatp_bare_to_sv39_without_fence(dut):
    """T1: a guest with vsatp Bare, then vsatp Sv39 with no fence: G-only entries must not hit."""
    env, system = await make(dut, 63, name="vsatp_bare_to_sv39_without_fence", faults=False)
    guest = system.guest
    vspace = system.vspace
    va = guest.gpa_region() + (3 << PAGE_SHIFT)
    guest.tables.map(va, system.frames.take(), LEAF_RWX | PTE_U)
    vspace.tables.map(va, guest.data_pages(1), LEAF_RWX)
    vpn = va >> PAGE_SHIFT
    await switch(env, context(system, ("g", PRIV_S), ("g", PRIV_S)))
    g_only = await access(env, vpn, READ)
    expect(env, g_only, "hit", "G-only load")
    expect(env, await access(env, vpn, EXEC), "hit", "G-only fetch")
    await switch(env, context(system, ("vs", PRIV_S), ("vs", PRIV_S)))
    nested = await access(env, vpn, READ)
    expect(env, nested, "hit", "VS load")
    if nested.ppn == g_only.ppn:
        raise TestbenchError("VS load answered with the G-only PPN")


async def superpage_fence_case(env, system, regime, va, remap):
    """Access pieces of a superpage, change its leaf, fence its base address, and access them again."""
    ctx = context(system, (regime, PRIV_S), (regime, PRIV_S))
    await switch(env, ctx)
    pieces = [va, va + (1 << PAGE_SHIFT), va + (77 << PAGE_SHIFT), va + (511 << PAGE_SHIFT)]
    before = [await access(env, piece >> PAGE_SHIFT, READ) for piece in pieces]
    fence = remap()
    env.fence(env.nodes[0], fence)
    await settle(env)
    after = [await access(env, piece >> PAGE_SHIFT, READ) for piece in pieces]
    for piece, old, new in zip(pieces, before, after):
        if old == new and old.kind == "hit":
            raise TestbenchError(f"{env.test_name}: {piece:#x} kept {old} after the fence")


@test
async def split_superpage_address_fence(dut):
    """T2: 2 MiB VS pages over 4 KiB G pages, and a superpage crossed by a PMP boundary, fenced by base."""
    env, system = await make(dut, 64, name="split_superpage_address_fence", faults=False)
    guest = system.guest
    vspace = system.vspace
    host = system.host

    # VS 2 MiB over G 4 KiB
    va = vspace.region() + (3 << (PAGE_SHIFT + 9))
    vspace.tables.map(va, guest.data_pages(1 << 9, 1 << 9), LEAF_RWX, 1)
    entry = vspace.tables.pte_address(va, 1)

    def remap_vs():
        scope = Scope("VS", vspace.asid, guest.vmid, va >> PAGE_SHIFT, pages=1 << 9)
        space_store(vspace, entry, make_pte(guest.data_pages(1 << 9, 1 << 9), LEAF_RWX), scope)
        return fence_request(HFENCE_VVMA, addr=va, asid=vspace.asid, vmid=guest.vmid)

    await superpage_fence_case(env, system, "vs", va, remap_vs)

    # S 2 MiB page with a PMP-denied 4 KiB page inside
    va = host.region() + (5 << (PAGE_SHIFT + 9))
    base = system.frames.take(1 << 10, 1 << 9)
    base = (base + (1 << 9) - 1) >> 9 << 9
    host.tables.map(va, base, LEAF_RWX, 1)
    entry = host.tables.pte_address(va, 1)
    cfg = list(system.pmpcfg)
    addr = list(system.pmpaddr)
    cfg[2] = PMP_NAPOT << 3
    addr[2] = napot((base + 200) << PAGE_SHIFT, 1 << PAGE_SHIFT)
    system.pmpcfg, system.pmpaddr = tuple(cfg), tuple(addr)

    def remap_s():
        scope = Scope("S", host.asid, 0, va >> PAGE_SHIFT, pages=1 << 9)
        new = system.frames.take(1 << 10, 1 << 9)
        new = (new + (1 << 9) - 1) >> 9 << 9
        host.system.store(entry, make_pte(new, LEAF_RWX), scope)
        return fence_request(SFENCE_VMA, addr=va, asid=host.asid)

    ctx = context(system, ("satp", PRIV_S), ("satp", PRIV_S), space=host)
    await switch(env, ctx)
    env.fence(env.nodes[0], fence_request(SFENCE_VMA))
    await settle(env)
    expect(env, await access(env, (va >> PAGE_SHIFT) + 200, READ), "access", "PMP-denied piece")
    await superpage_fence_case(env, system, "satp", va, remap_s)


@test
async def fence_against_lookup_and_last_pte(dut):
    """T3: a fence whose arrival is swept against an L2 lookup and against a walk's last PTE response."""
    knobs = Knobs(pte_ready_rate=1.0, pte_latency=(WALK_LATENCY, WALK_LATENCY), pte_long_rate=0.0,
                  request_rate=1.0)
    env, system = await make(dut, 65, knobs=knobs, name="fence_against_lookup_and_last_pte", faults=False)
    node = env.nodes[0]
    host = system.host
    ctx = context(system, ("satp", PRIV_S), ("satp", PRIV_S), space=host)
    await switch(env, ctx)
    pages = [m for m in hit_pages(system, "satp", host) if m.name.startswith("page")]

    # against an L2 lookup: the page sits in the L2, port 1 misses in its L1
    for offset in range(8):
        mapping = pages[offset % len(pages)]
        vpn = mapping.va >> PAGE_SHIFT
        await access(env, vpn, READ, port=0)
        store, load, scope, stage = leaf_entry(system, mapping)
        env.request(node, 1, vpn, READ, "lookup")
        await env.run(offset)
        store(make_pte(system.frames.take(), LEAF_RWX | (load() & (PTE_U | PTE_G))))
        env.fence(node, covering_fences(env.rng, system, mapping, scope, stage))
        await settle(env)
        await access(env, vpn, READ, port=1)
        await access(env, vpn, READ, port=2 % env.cfg["data_ports"])

    # against a walk's last PTE read: the leaf changes and its fence arrives around the response
    for offset in range(WALK_LATENCY + 4):
        mapping = pages[offset % len(pages)]
        vpn = mapping.va >> PAGE_SHIFT
        env.fence(node, fence_request(SFENCE_VMA))
        await settle(env)
        store, load, scope, stage = leaf_entry(system, mapping)
        leaf = host.tables.pte_address(mapping.va, 0)
        marker = len(node.pte_log)
        env.request(node, 0, vpn, READ, "walk")
        found = await env.run(500, until=lambda: any(kind == "req" and address == leaf
                                                     for _, kind, _, address in node.pte_log[marker:]))
        if not found:
            raise TestbenchError(f"walk of {mapping.va:#x} never read its leaf")
        await env.run(offset)
        store(make_pte(system.frames.take(), LEAF_RWX | (load() & (PTE_U | PTE_G))))
        env.fence(node, covering_fences(env.rng, system, mapping, scope, stage))
        await settle(env)
        for port in range(env.cfg["data_ports"]):
            await access(env, vpn, READ, port=port)


@test
async def fence_sweep_over_shared_walks_and_full_miss_table(dut):
    """Fill pipeline cases: more missed pages than walks, two ports waiting for one walk, and a fence
    swept over them after their leaves change; every answer after the done pulse is the new one."""
    knobs = Knobs(pte_ready_rate=1.0, pte_latency=(6, 6), pte_long_rate=0.0, request_rate=1.0, live_per_port=4)
    env, system = await make(dut, 71, knobs=knobs, name="fence_sweep_over_shared_walks_and_full_miss_table",
                             pages=16, faults=False)
    node = env.nodes[0]
    host = system.host
    await switch(env, context(system, ("satp", PRIV_S), ("satp", PRIV_S), space=host))
    pages = [m for m in hit_pages(system, "satp", host) if m.name.startswith("page")]
    data_ports = env.cfg["data_ports"]
    for offset in range(0, 40, 3):
        env.fence(node, fence_request(SFENCE_VMA))
        await settle(env)
        chosen = env.rng.sample(pages, min(len(pages), env.cfg["walks"] + 3))
        for index, mapping in enumerate(chosen):
            vpn = mapping.va >> PAGE_SHIFT
            env.request(node, index % data_ports, vpn, READ, "busy")
            if index == 0:
                env.request(node, (index + 1) % data_ports, vpn, READ, "shared")
        await env.run(offset)
        victim = chosen[offset % len(chosen)]
        store, load, scope, stage = leaf_entry(system, victim)
        store(make_pte(system.frames.take(), LEAF_RWX | (load() & PTE_G)))
        env.fence(node, covering_fences(env.rng, system, victim, scope, stage))
        await settle(env)
        for port in range(data_ports):
            await access(env, victim.va >> PAGE_SHIFT, READ, port=port)


@test
async def stale_translation_until_fence_done(dut):
    """T4 at the TLB's ports: before the done pulse either mapping may answer, after it only the new one."""
    env, system = await make(dut, 66, name="stale_translation_until_fence_done", faults=False)
    node = env.nodes[0]
    host = system.host
    await switch(env, context(system, ("satp", PRIV_S), ("satp", PRIV_S), space=host))
    mapping = by_name(system, "page1", "satp")
    vpn = mapping.va >> PAGE_SHIFT
    store, load, scope, stage = leaf_entry(system, mapping)
    old = await access(env, vpn, WRITE)
    new_ppn = system.frames.take()
    store(make_pte(new_ppn, LEAF_RWX))
    fence = env.fence(node, fence_request(SFENCE_VMA, addr=mapping.va))
    answers = []
    while fence["done"] is None:
        answers.append(await access(env, vpn, WRITE))
    after = await access(env, vpn, WRITE)
    if after != type(after)("hit", new_ppn):
        raise TestbenchError(f"after the fence: {after}, expected ppn {new_ppn:#x}")
    dut._log.info("before done: %s, old %s", sorted({str(a) for a in answers}), old)


@test
async def flushed_guest_fault_not_served_to_host(dut):
    """T5: a guest fault left by a flushed access must not answer a host access to the same VA."""
    env, system = await make(dut, 67, name="flushed_guest_fault_not_served_to_host")
    mapping = by_name(system, "g_invalid_leaf")
    vpn = mapping.va >> PAGE_SHIFT
    await switch(env, context(system, ("vs", PRIV_S), ("vs", PRIV_S)))
    env.request(env.nodes[0], 0, vpn, READ, "wrong path", once=True)
    await env.run(400)
    try:
        system.host.tables.map(mapping.va, system.frames.take(), LEAF_RWX)
    except ValueError:
        pass
    ctx = context(system, ("satp", PRIV_S), ("satp", PRIV_S), space=system.host)
    await switch(env, ctx)
    model, _ = translate(env.memory, ctx, mapping.va, READ)
    expect(env, await access(env, vpn, READ), model.kind, "host load after the flushed guest fault")


@test
async def fault_then_new_mapping_and_fence(dut):
    """T5: a buffered page fault must not survive a new mapping and its fence."""
    env, system = await make(dut, 68, name="fault_then_new_mapping_and_fence")
    mapping = by_name(system, "invalid_leaf", "satp")
    space = mapping.space
    vpn = mapping.va >> PAGE_SHIFT
    await switch(env, context(system, ("satp", PRIV_S), ("satp", PRIV_S), space=space))
    env.request(env.nodes[0], 0, vpn, READ, "wrong path", once=True)
    await env.run(400)
    entry = space.tables.pte_address(mapping.va, 0)
    space_store(space, entry, space_load(space, entry) | PTE_V, space.scope(mapping.va))
    env.fence(env.nodes[0], fence_request(SFENCE_VMA, addr=mapping.va, asid=space.asid))
    await settle(env)
    expect(env, await access(env, vpn, READ), "hit", "load after the new mapping and fence")


@test
async def store_fault_not_served_to_load(dut):
    """T5: a buffered store fault must not answer an LR or load to the same page."""
    env, system = await make(dut, 69, name="store_fault_not_served_to_load", faults=False)
    host = system.host
    va = host.region() + (9 << PAGE_SHIFT)
    host.tables.map(va, system.frames.take(), (LEAF_RWX & ~(1 << 2)))
    await switch(env, context(system, ("satp", PRIV_S), ("satp", PRIV_S), space=host))
    env.request(env.nodes[0], 0, va >> PAGE_SHIFT, WRITE, "wrong path", once=True)
    await env.run(400)
    expect(env, await access(env, va >> PAGE_SHIFT, READ), "hit", "load after the store fault")
    expect(env, await access(env, va >> PAGE_SHIFT, WRITE), "page", "store")


@test
async def guest_store_to_g_read_only_page_after_load(dut):
    """T9: a load installs a page whose G-stage leaf has W clear, then a store takes the guest fault with its GPA."""
    env, system = await make(dut, 70, name="guest_store_to_g_read_only_page_after_load")
    mapping = by_name(system, "g_read_only_store")
    vpn = mapping.va >> PAGE_SHIFT
    await switch(env, context(system, ("vs", PRIV_S), ("vs", PRIV_S)))
    expect(env, await access(env, vpn, READ), "hit", "load")
    expect(env, await access(env, vpn, READ, port=0), "hit", "load again")
    answer = await access(env, vpn, WRITE, port=0)
    expect(env, answer, "guest", "store")
    if answer.gpa_implicit or answer.gpa & 0xFFF:
        raise TestbenchError(f"store fault GPA {answer}")


# MEASURED TARGETS

def fixed_memory():
    return Knobs(pte_ready_rate=1.0, pte_latency=(WALK_LATENCY, WALK_LATENCY), pte_long_rate=0.0,
                 request_rate=1.0)


@test
async def l1_hit_next_cycle(dut):
    """A request to an installed page is answered with a hit in the next cycle, on every port."""
    env, system = await make(dut, 81, knobs=fixed_memory(), name="l1_hit_next_cycle", faults=False)
    await switch(env, context(system, ("satp", PRIV_S), ("satp", PRIV_S), space=system.host))
    pages = hit_pages(system, "satp", system.host)[:6]
    node = env.nodes[0]
    for mapping in pages:
        for port in node.ports:
            kind = EXEC if port.fetch else READ
            answer = await access(env, mapping.va >> PAGE_SHIFT, kind, port=port.index)
            if answer is None or answer.kind == "page":
                continue
            item = env.request(node, port.index, mapping.va >> PAGE_SHIFT, kind, "hit")
            await env.run(2)
            if len(item.answers) != 1 or item.answers[0][1].kind != "hit":
                raise TestbenchError(f"port {port.index}: installed page not a hit in the next cycle")
    dut._log.info(record_figure("l1_hit_next_cycle", 1, "cycle", "1 cycle", True))


@test
async def l2_hit_refill_by_fifth_cycle(dut):
    """An L1 miss that hits in the L2 pulses the refill by the fifth cycle after the miss answer.

    The page is walked from port 0, then pushed out of every L1 by 40 other pages, so that port 1
    misses in its L1 and finds the page in the L2.
    """
    knobs = fixed_memory()
    knobs.live_per_port = 4
    env, system = await make(dut, 82, knobs=knobs, name="l2_hit_refill_by_fifth_cycle", faults=False,
                             pages=64)
    await switch(env, context(system, ("satp", PRIV_S), ("satp", PRIV_S), space=system.host))
    node = env.nodes[0]
    pages = [m for m in hit_pages(system, "satp", system.host) if m.name.startswith("page")]
    figures = []
    for mapping in pages[:3]:
        vpn = mapping.va >> PAGE_SHIFT
        await access(env, vpn, READ, port=0)
        for other in [m for m in pages if m is not mapping][:40]:
            env.request(node, 0, other.va >> PAGE_SHIFT, READ, "evict")
        await settle(env)
        await env.run(4)
        item = env.request(node, 1, vpn, READ, "l2 hit")
        await env.run(2)
        if not item.answers or item.answers[0][1] is not None:
            continue
        miss = item.answers[0][0]
        pulse = await env.run(20, until=lambda: node.refills["data"] and node.refills["data"][-1] >= miss)
        if not pulse:
            raise TestbenchError("no refill pulse within 20 cycles of an L1 miss on a page the L2 holds")
        figures.append(node.refills["data"][-1] - miss)
        await settle(env)
        if item.answers[-1][1] is None or item.answers[-1][1].kind != "hit":
            raise TestbenchError(f"port 1 after the refill: {item.answers[-1][1]}")
    if len(figures) < 2:
        raise TestbenchError(f"only {len(figures)} of 3 pages left every L1 after 40 other pages")
    worst = max(figures)
    met = worst <= 5
    dut._log.info(record_figure("l2_hit_refill_by_fifth_cycle", worst, "cycles after the miss answer",
                                "5", met))
    if not met:
        raise TestbenchError(f"L2 hit refill {worst} cycles after the miss answer")


def walk_figures(node, start_log, miss_cycle, refill):
    log = node.pte_log[start_log:]
    requests = [(cycle, tag, address) for cycle, kind, tag, address in log if kind == "req"]
    responses = [(cycle, tag, address) for cycle, kind, tag, address in log if kind == "resp"]
    gaps = []
    for index in range(1, len(requests)):
        previous = [cycle for cycle, _, _ in responses if cycle < requests[index][0]]
        if previous:
            gaps.append(requests[index][0] - previous[-1])
    if not requests or not responses:
        raise TestbenchError("the walk read no PTE")
    memory = sum(response[0] - request[0] for request, response in zip(requests, responses))
    total = refill - miss_cycle
    return len(requests), gaps, refill - responses[-1][0], (total - memory) / max(1, len(requests))


def hit_page(system, regime, space=None):
    """The first ordinary page of a regime that its own privilege reads with a hit."""
    for mapping in system.mappings:
        if mapping.regime == regime and mapping.name.startswith("page") and mapping.expect == "hit" \
                and (space is None or mapping.space is space):
            return mapping
    raise KeyError(regime)


async def measure_walk(env, name, regime, mapping):
    node = env.nodes[0]
    env.fence(node, fence_request(SFENCE_VMA))
    env.fence(node, fence_request(HFENCE_GVMA))
    await settle(env)
    await switch(env, context(env.system, (regime, mapping.priv), (regime, mapping.priv)))
    start = len(node.pte_log)
    item = env.request(node, 0, mapping.va >> PAGE_SHIFT, READ, name)
    await env.run(2)
    miss = item.answers[0][0]
    if not await env.run(2000, until=lambda: node.refills["data"] and node.refills["data"][-1] > miss):
        raise TestbenchError(f"{name}: no refill")
    refill = node.refills["data"][-1]
    reads, gaps, last, per_read = walk_figures(node, start, miss, refill)
    await settle(env)
    return reads, gaps, last, per_read


@test
async def walk_overhead_native(dut):
    """Cold Sv48 walk: cycles between a PTE response and the next request, and from the last one to the pulse."""
    env, system = await make(dut, 83, (MODE_SV48, MODE_SV48, MODE_SV48), knobs=fixed_memory(),
                             name="walk_overhead_native", faults=False)
    mapping = hit_page(system, "satp", system.host)
    reads, gaps, last, per_read = await measure_walk(env, "walk_overhead_native", "satp", mapping)
    worst = max(gaps + [last])
    met = worst <= 3
    dut._log.info(record_figure("walk_overhead_native", worst, f"cycles, worst of {max(gaps)} from a response to "
                                f"the next request and {last} from the last response to the pulse ({reads} reads, "
                                f"{per_read:.2f} cycles per read from the miss answer to the pulse)", "3", met))
    if not met:
        raise TestbenchError(f"native walk: {reads} reads, gaps {gaps}, last response to pulse {last}")


@test
async def walk_overhead_nested(dut):
    """Cold Sv48 over Sv48x4 walk of 24 PTE reads: the same overhead figures as the native walk."""
    env, system = await make(dut, 84, (MODE_SV48, MODE_SV48, MODE_SV48), knobs=fixed_memory(),
                             name="walk_overhead_nested", faults=False)
    mapping = hit_page(system, "vs")
    reads, gaps, last, per_read = await measure_walk(env, "walk_overhead_nested", "vs", mapping)
    worst = max(gaps + [last])
    met = worst <= 3
    dut._log.info(record_figure("walk_overhead_nested", worst, f"cycles, worst of {max(gaps)} from a response to "
                                f"the next request and {last} from the last response to the pulse ({reads} reads, "
                                f"{per_read:.2f} cycles per read from the miss answer to the pulse)", "3", met))
    if not met:
        raise TestbenchError(f"nested walk: {reads} reads, gaps {gaps}, last response to pulse {last}")


@test
async def four_walks_hits_under_misses(dut):
    """Misses to distinct cold pages on every port keep the walks in flight while an installed page hits."""
    knobs = Knobs(pte_ready_rate=1.0, pte_latency=(40, 40), pte_long_rate=0.0, request_rate=1.0,
                  live_per_port=4)
    env, system = await make(dut, 85, knobs=knobs, name="four_walks_hits_under_misses", pages=24,
                             faults=False)
    node = env.nodes[0]
    await switch(env, context(system, ("satp", PRIV_S), ("satp", PRIV_S), space=system.host))
    pages = hit_pages(system, "satp", system.host)
    hot = pages[0]
    await access(env, hot.va >> PAGE_SHIFT, READ, port=0)
    cold = pages[1:1 + 8]
    data_ports = env.cfg["data_ports"]
    for index, mapping in enumerate(cold):
        env.request(node, 1 + index % (data_ports - 1), mapping.va >> PAGE_SHIFT, READ, "cold")
    most = 0
    hits = 0
    hot_items = []
    while not all(not port.live and not port.queue for port in node.ports[1:data_ports]):
        item = env.request(node, 0, hot.va >> PAGE_SHIFT, READ, "hot")
        hot_items.append(item)
        await env.run(2)
        most = max(most, len(node.pte_outstanding))
        if len(node.pte_outstanding) and item.answers and item.answers[0][1] is not None:
            hits += 1
        if env.cycle > 5000:
            raise TestbenchError("cold misses not answered")
    target = env.cfg["walks"]
    met = most >= target and hits > 0
    dut._log.info(record_figure("four_walks_hits_under_misses", most, f"PTE reads in flight, {hits} hits "
                                "while reads were outstanding", str(target), met))
    if not met:
        raise TestbenchError(f"{most} PTE reads in flight at most, {hits} hits under misses")


@test
async def local_fence_latency(dut):
    """Every fence kind and scope after filling the L2, from request to done (large build target 300 cycles)."""
    env, system = await make(dut, 86, knobs=fixed_memory(), name="local_fence_latency", pages=24)
    node = env.nodes[0]
    traffic = RandomTraffic(env, system, new_rate=0.8, write_rate=0.0, fence_rate=0.0, context_rate=0.01)
    env.hooks.append(traffic)
    await env.run(1500)
    env.hooks.remove(traffic)
    await settle(env)
    host = system.host
    vmid = system.guest.vmid
    va = by_name(system, "page0", "satp").va
    fences = [fence_request(SFENCE_VMA), fence_request(SFENCE_VMA, addr=va),
              fence_request(SFENCE_VMA, asid=host.asid), fence_request(SFENCE_VMA, addr=va, asid=host.asid),
              fence_request(HFENCE_VVMA, vmid=vmid), fence_request(HFENCE_VVMA, addr=va, vmid=vmid),
              fence_request(HFENCE_VVMA, asid=system.vspace.asid, vmid=vmid),
              fence_request(HFENCE_GVMA), fence_request(HFENCE_GVMA, vmid=vmid),
              fence_request(HFENCE_GVMA, addr=va >> 2, vmid=vmid)]
    worst = 0
    for fence in fences:
        env.hooks.append(traffic)
        await env.run(200)
        env.hooks.remove(traffic)
        item = env.fence(node, fence)
        await env.run(2000, until=lambda: item["done"] is not None)
        if item["done"] is None:
            raise TestbenchError(f"fence {fence} not done")
        worst = max(worst, item["done"] - item["request"])
    met = worst <= 300 if env.build == "large" else None
    dut._log.info(record_figure("local_fence_latency", worst, "cycles, worst of ten kinds and scopes",
                                "300 (large build)", met))
    if met is False:
        raise TestbenchError(f"local fence took {worst} cycles")
