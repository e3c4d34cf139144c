import os

import cocotb

from page_tables import LEAF_RWX, AddressSpace, Guest, space_store
from tlb_env import Knobs, TestbenchError, TlbEnv
from tlb_model import (
    HFENCE_GVMA, HFENCE_VVMA, MODE_SV39, PAGE_SHIFT, PRIV_S, PTE_G, PTE_U, READ, SFENCE_VMA,
    fence_request, make_pte,
)
from tlb_stimulus import RandomTraffic, context, leaf_entry, record_figure, scenario

NODES = 4
TIMEOUT_MS = 60000


# The pytest entry runs the known issues on their own
SKIP = set(filter(None, os.environ.get("MFL_TLB_SKIP", "").split(",")))


def test(function):
    return cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms", skip=function.__name__ in SKIP)(function)


async def make(dut, seed, name, knobs=None, modes=(MODE_SV39, MODE_SV39, MODE_SV39), faults=True):
    env = TlbEnv(dut, seed, nodes=NODES, knobs=knobs)
    env.test_name = name
    system = scenario(env, modes, faults=faults)
    await env.start()
    return env, system


async def settle(env, limit=6000):
    if not await env.run(limit, until=lambda: all(env.idle(node) for node in env.nodes)):
        raise TestbenchError(f"{env.test_name}: not idle after {limit} cycles")


async def access(env, node, vpn, kind=READ, port=0):
    item = env.request(node, port, vpn, kind)
    if not await env.run(4000, until=lambda: item.done):
        raise TestbenchError(f"{env.test_name}: node {node.index} va {vpn << 12:#x} unanswered")
    return item.answers[-1][1]


@test
async def ring_random_broadcasts(dut):
    """Concurrent broadcasts from every node with page-table writes, random drains and node resets."""
    knobs = Knobs(drain_delay=(0, 60))
    env, system = await make(dut, 91, "ring_random_broadcasts", knobs)
    traffic = RandomTraffic(env, system, new_rate=0.3, write_rate=0.01, fence_rate=0.01,
                            broadcast_rate=0.8, reset_rate=0.0005, stop=env.cycle + 5000)
    env.hooks.append(traffic)
    await env.run(5000)
    await settle(env)
    broadcasts = sum(1 for node in env.nodes for fence in node.fence_log
                     if fence.get("done") and fence["broadcast"])
    drains = sum(len(node.drain_log) for node in env.nodes)
    dut._log.info("broadcasts done %d, drains %d, resets %d, answers checked %d", broadcasts, drains,
                  traffic.resets, env.checked)
    if broadcasts < 20:
        raise TestbenchError(f"only {broadcasts} broadcasts completed")


@test
async def broadcast_vvma_reaches_origin_guest(dut):
    """T8: guests of different VMIDs on different nodes; an HFENCE.VVMA of the origin's guest reaches its pages elsewhere."""
    env, system = await make(dut, 92, "broadcast_vvma_reaches_origin_guest", faults=False)
    guest = system.guest
    vspace = system.vspace
    other_guest = Guest(system, guest.mode, vmid=(guest.vmid + 1) % (1 << 14))
    other_space = AddressSpace(system, vspace.mode, vspace.asid, guest=other_guest)

    # one VA in both guests, same ASID, different pages
    va = max(vspace.next_region, other_space.next_region) << 30
    vspace.next_region = other_space.next_region = (va >> 30) + 1
    vspace.tables.map(va, guest.data_pages(1), LEAF_RWX)
    other_space.tables.map(va, other_guest.data_pages(1), LEAF_RWX)
    vpn = va >> PAGE_SHIFT
    own = context(system, ("vs", PRIV_S), ("vs", PRIV_S))
    other = own.but(vsatp=other_space.satp, hgatp=other_guest.hgatp)
    for node, ctx in zip(env.nodes, [own, other, own, other]):
        env.set_context(node, ctx)
    await env.run(2)
    for node in env.nodes:
        await access(env, node, vpn)

    # node 0 remaps the page of its guest and broadcasts the fence of that guest
    entry = vspace.tables.pte_address(va, 0)
    space_store(vspace, entry, make_pte(guest.data_pages(1), LEAF_RWX), vspace.scope(va))
    fence = env.fence(env.nodes[0], fence_request(HFENCE_VVMA, addr=va, asid=vspace.asid, vmid=guest.vmid),
                      broadcast=True)
    await settle(env)
    if fence["done"] is None:
        raise TestbenchError("broadcast not done")
    for node in env.nodes:
        await access(env, node, vpn)


@test
async def node_reset_mid_broadcast(dut):
    """T10: a node's core reset while broadcasts are on the ring; every broadcast still completes. Then a cluster reset."""
    env, system = await make(dut, 93, "node_reset_mid_broadcast")
    traffic = RandomTraffic(env, system, new_rate=0.4, write_rate=0.0, fence_rate=0.0)
    env.hooks.append(traffic)
    await env.run(300)
    for round_number in range(6):
        origin = env.nodes[round_number % NODES]
        victim = env.nodes[(round_number + 1 + round_number // NODES) % NODES]
        kind = [SFENCE_VMA, HFENCE_GVMA, HFENCE_VVMA][round_number % 3]
        fence = fence_request(kind, vmid=system.guest.vmid if kind == HFENCE_VVMA else None)
        item = env.fence(origin, fence, broadcast=True)
        await env.run(env.rng.randint(1, 12))
        env.reset_node(victim, env.rng.randint(3, 40))
        if not await env.run(3000, until=lambda: item["done"] is not None):
            raise TestbenchError(f"broadcast from node {origin.index} not done with node {victim.index} reset")
        await env.run(env.rng.randint(0, 20))

    # a cluster reset in mid-broadcast, then a broadcast and an access on every node in its first cycle after
    env.fence(env.nodes[1], fence_request(SFENCE_VMA), broadcast=True)
    await env.run(6)
    cycles = env.rng.randint(3, 10)
    env.reset_ring(cycles)
    for node in env.nodes:
        env.reset_node(node, cycles)
    await env.run(env.ring_reset_until - env.cycle)
    after = env.fence(env.nodes[2], fence_request(SFENCE_VMA), broadcast=True)
    vpn = system.mappings[0].va >> PAGE_SHIFT
    for node in env.nodes:
        env.request(node, 0, vpn, READ, "after cluster reset")
    if not await env.run(3000, until=lambda: after["done"] is not None):
        raise TestbenchError("broadcast after the cluster reset not done")
    env.hooks.remove(traffic)
    await settle(env)


@test
async def origin_reset_mid_own_broadcast(dut):
    """A node reset while its own broadcast is on the ring: that fence never reports done, and the
    node's next broadcast, sent in the first cycle after the reset, and everyone else's complete."""
    env, system = await make(dut, 95, "origin_reset_mid_own_broadcast")
    traffic = RandomTraffic(env, system, new_rate=0.4, write_rate=0.0, fence_rate=0.0)
    env.hooks.append(traffic)
    await env.run(200)
    for round_number in range(4):
        origin = env.nodes[round_number % NODES]
        env.fence(origin, fence_request(SFENCE_VMA), broadcast=True)
        await env.run(env.rng.randint(1, 8))
        env.reset_node(origin, env.rng.randint(2, 10))
        await env.run(origin.reset_until - env.cycle)
        again = env.fence(origin, fence_request(HFENCE_GVMA), broadcast=True)
        others = [env.fence(node, fence_request(SFENCE_VMA, asid=system.host.asid), broadcast=True)
                  for node in env.nodes if node is not origin]
        items = [again] + others
        if not await env.run(4000, until=lambda: all(item["done"] is not None for item in items)):
            raise TestbenchError(f"broadcasts after the reset of node {origin.index} not all done")
    env.hooks.remove(traffic)
    await settle(env)


@test
async def broadcast_fence_latency(dut):
    """Broadcast fences of every kind on four nodes with full L2s and drains answered at once (target 350 cycles)."""
    knobs = Knobs(drain_delay=(0, 0), pte_latency=(4, 4), pte_long_rate=0.0, pte_ready_rate=1.0)
    env, system = await make(dut, 94, "broadcast_fence_latency", knobs)
    traffic = RandomTraffic(env, system, new_rate=0.8, write_rate=0.0, fence_rate=0.0, context_rate=0.01)
    vmid = system.guest.vmid
    host = system.host
    va = system.mappings[0].va
    fences = [fence_request(SFENCE_VMA), fence_request(SFENCE_VMA, asid=host.asid),
              fence_request(SFENCE_VMA, addr=va, asid=host.asid), fence_request(HFENCE_VVMA, vmid=vmid),
              fence_request(HFENCE_GVMA), fence_request(HFENCE_GVMA, vmid=vmid)]
    worst = 0
    for number, fence in enumerate(fences):
        env.hooks.append(traffic)
        await env.run(600 if number == 0 else 200)
        env.hooks.remove(traffic)
        item = env.fence(env.nodes[number % NODES], fence, broadcast=True)
        if not await env.run(2000, until=lambda: item["done"] is not None):
            raise TestbenchError(f"broadcast {fence} not done")
        worst = max(worst, item["done"] - item["request"])
    await settle(env)
    met = worst <= 350
    dut._log.info(record_figure("broadcast_fence_latency", worst, "cycles, worst of six kinds and scopes",
                                "350", met))
    if not met:
        raise TestbenchError(f"broadcast fence took {worst} cycles")



# RING MODEL COUNTEREXAMPLES

async def broadcasts_done(env, items, limit=4000, what="broadcasts"):
    if not await env.run(limit, until=lambda: all(item["done"] is not None for item in items)):
        raise TestbenchError(f"{env.test_name}: {what} not all done after {limit} cycles")


def remap(system, mapping):
    """Give a 4 KiB host page a new frame and return the fence that orders the write."""
    store, load, _, _ = leaf_entry(system, mapping)
    store(make_pte(system.frames.take(), LEAF_RWX | (load() & (PTE_U | PTE_G))))
    return fence_request(SFENCE_VMA, addr=mapping.va)


def host_pages(system):
    """Non-global 4 KiB host pages that S-mode reads with a hit."""
    return [m for m in system.mappings if m.regime == "satp" and m.expect == "hit" and m.priv == PRIV_S
            and m.name.startswith("page") and m.space is system.host
            and not leaf_entry(system, m)[2].global_map]


async def host_context(env, system):
    for node in env.nodes:
        env.set_context(node, context(system, ("satp", PRIV_S), ("satp", PRIV_S), space=system.host))
    await env.run(2)


@test
async def node_held_in_reset_during_broadcasts(dut):
    """A node held in core reset while every other node broadcasts; the broadcasts finish before it leaves reset."""
    env, system = await make(dut, 101, "node_held_in_reset_during_broadcasts")
    await env.run(50)
    held = env.nodes[2]
    env.reset_node(held, 2500)
    await env.run(2)
    items = [env.fence(node, fence_request(SFENCE_VMA), broadcast=True) for node in env.nodes if node is not held]
    items += [env.fence(node, fence_request(HFENCE_GVMA), broadcast=True) for node in env.nodes if node is not held]
    # The limit ends before the reset does, so a ring that waits for the held node fails here
    await broadcasts_done(env, items, 2400)
    await settle(env)


@test
async def node_reset_with_sync_parked(dut):
    """A node's core reset while it holds a slow drain, so the origin's SYNC is parked there."""
    knobs = Knobs(drain_delay=(150, 150))
    env, system = await make(dut, 102, "node_reset_with_sync_parked", knobs)
    await env.run(50)
    for round_number in range(3):
        origin = env.nodes[round_number]
        victim = env.nodes[(round_number + 2) % NODES]
        item = env.fence(origin, fence_request(SFENCE_VMA), broadcast=True)
        if not await env.run(1000, until=lambda: victim.drain_state == "high"):
            raise TestbenchError(f"node {victim.index} never saw a drain request")
        await env.run(env.rng.randint(5, 40))
        env.reset_node(victim, env.rng.randint(3, 20))
        await broadcasts_done(env, [item], what=f"broadcast of node {origin.index}")
        await settle(env)


@test
async def late_drain_against_earlier_translation(dut):
    """Node 1 translates a page, node 0 remaps it and broadcasts, node 1 answers its drain late. The fence
    is done only after that drain, and node 1 then sees only the new mapping."""
    knobs = Knobs(drain_delay=(120, 200))
    env, system = await make(dut, 103, "late_drain_against_earlier_translation", knobs, faults=False)
    await host_context(env, system)
    for mapping in host_pages(system)[:3]:
        vpn = mapping.va >> PAGE_SHIFT
        for node in env.nodes:
            await access(env, node, vpn)
        item = env.fence(env.nodes[0], remap(system, mapping), broadcast=True)
        await broadcasts_done(env, [item])
        if not any(item["accept"] < cycle <= item["done"] for cycle in env.nodes[1].drain_log):
            raise TestbenchError("broadcast done without node 1's drain")
        for node in env.nodes:
            await access(env, node, vpn)


@test
async def origin_sweep_ends_after_sync_returns(dut):
    """An ASID fence that sweeps the origin's full L2 while drains elsewhere are answered at once, so
    the SYNC returns before the sweep ends. The origin must not answer with the old page after done."""
    knobs = Knobs(drain_delay=(0, 0))
    env, system = await make(dut, 104, "origin_sweep_ends_after_sync_returns", knobs, faults=False)
    await host_context(env, system)
    origin = env.nodes[1]
    pages = host_pages(system)
    for mapping in pages:
        await access(env, origin, mapping.va >> PAGE_SHIFT)
    for mapping in pages[:3]:
        remap(system, mapping)
        fence = fence_request(SFENCE_VMA, asid=system.host.asid)
        item = env.fence(origin, fence, broadcast=True)
        await broadcasts_done(env, [item])
        await access(env, origin, mapping.va >> PAGE_SHIFT)


@test
async def injection_under_through_traffic(dut):
    """Nodes 0 and 1 broadcast back to back; node 2, downstream of both, injects broadcasts under
    their through traffic and each must finish."""
    knobs = Knobs(drain_delay=(0, 4))
    env, system = await make(dut, 105, "injection_under_through_traffic", knobs)
    busy = [env.nodes[0], env.nodes[1]]
    injector = env.nodes[2]

    def keep_busy(env):
        for node in busy:
            if not node.fences and node.fence is None:
                env.fence(node, fence_request(SFENCE_VMA), broadcast=True)

    env.hooks.append(keep_busy)
    await env.run(100)
    for _ in range(4):
        item = env.fence(injector, fence_request(HFENCE_GVMA), broadcast=True)
        await broadcasts_done(env, [item], 3000, "injected broadcast")
    env.hooks.remove(keep_busy)
    await settle(env)


@test
async def two_nodes_broadcast_with_drains(dut):
    """Two nodes broadcast in the same cycle, each with its own drain pending on the other."""
    knobs = Knobs(drain_delay=(10, 60))
    env, system = await make(dut, 106, "two_nodes_broadcast_with_drains", knobs)
    traffic = RandomTraffic(env, system, new_rate=0.4, write_rate=0.0, fence_rate=0.0)
    env.hooks.append(traffic)
    await env.run(200)
    for first, second in ((0, 2), (1, 2), (3, 0), (1, 3)):
        items = [env.fence(env.nodes[first], fence_request(SFENCE_VMA), broadcast=True),
                 env.fence(env.nodes[second], fence_request(HFENCE_GVMA), broadcast=True)]
        await broadcasts_done(env, items)
    env.hooks.remove(traffic)
    await settle(env)


@test
async def every_node_broadcasts_at_once(dut):
    """Every node requests a broadcast in the same cycle, four rounds, so the ring carries all origins' messages."""
    env, system = await make(dut, 107, "every_node_broadcasts_at_once")
    await env.run(50)
    kinds = [SFENCE_VMA, HFENCE_GVMA, HFENCE_VVMA, SFENCE_VMA]
    for round_number in range(4):
        items = [env.fence(node, fence_request(kinds[(round_number + node.index) % 4],
                                               vmid=system.guest.vmid if kinds[(round_number + node.index) % 4]
                                               == HFENCE_VVMA else None), broadcast=True)
                 for node in env.nodes]
        await broadcasts_done(env, items)
    await settle(env)
