import os

import cocotb

from page_tables import LEAF_RWX, AddressSpace, Guest, space_store
from tlb_env import Knobs, TestbenchError, TlbEnv
from tlb_model import (
    HFENCE_GVMA, HFENCE_VVMA, MODE_SV39, PAGE_SHIFT, PRIV_S, READ, SFENCE_VMA, fence_request,
    make_pte,
)
from tlb_stimulus import RandomTraffic, context, record_figure, scenario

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
    traffic = RandomTraffic(env, system, new_rate=0.3, write_rate=0.0008, fence_rate=0.0005,
                            broadcast_rate=0.8, reset_rate=0.0005, stop=env.cycle + 5000)
    env.hooks.append(traffic)
    await env.run(5000)
    await settle(env)
    broadcasts = sum(1 for node in env.nodes for fence in node.fence_log
                     if fence.get("done") and fence["broadcast"])
    drains = sum(len(node.drain_log) for node in env.nodes)
    dut._log.info("broadcasts done %d, drains %d, resets %d, answers checked %d", broadcasts, drains,
                  traffic.resets, env.checked)
    if broadcasts < 8:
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

