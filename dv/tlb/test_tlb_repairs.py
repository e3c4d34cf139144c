import os

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from page_tables import LEAF_RW
from tlb_env import Access, Knobs, TestbenchError, TlbEnv
from tlb_model import (
    EXEC, HFENCE_GVMA, MODE_SV39, MODE_SV48, PAGE_SHIFT, PRIV_M, PRIV_S, PTE_A, PTE_U, PTE_V,
    PTE_X, READ, SFENCE_VMA, WRITE, fence_request, translate,
)
from tlb_stimulus import RandomTraffic, context, mappings_for, scenario

TIMEOUT_MS = 60000
NODE_W = 3       # ring message: kind bit, origin, fence operands
RING_SYNC = 1

# The pytest entry runs this module on the one-node and the four-node wrapper
NODES = int(os.environ.get("MFL_TLB_NODES", "1"))
SKIP = set(filter(None, os.environ.get("MFL_TLB_SKIP", "").split(",")))


def register(nodes, function):
    if nodes != NODES:
        return function
    return cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms", skip=function.__name__ in SKIP)(function)


def one_node(function):
    return register(1, function)


def four_nodes(function):
    return register(4, function)


async def make(dut, seed, name, modes=(MODE_SV39, MODE_SV39, MODE_SV39), knobs=None, faults=True):
    env = TlbEnv(dut, seed, nodes=NODES, knobs=knobs)
    env.test_name = name
    system = scenario(env, modes, faults=faults)
    await env.start()
    return env, system


async def answered(env, items, limit, what):
    if not await env.run(limit, until=lambda: all(item.done for item in items)):
        late = [item for item in items if not item.done]
        raise TestbenchError(f"{env.test_name}: {what}: {len(late)} accesses unanswered after {limit} cycles, "
                             f"first va {late[0].vpn << PAGE_SHIFT:#x} ({late[0].name})")


async def fence_done(env, node, fence, limit=1000):
    item = env.fence(node, fence)
    if not await env.run(limit, until=lambda: item["done"] is not None):
        raise TestbenchError(f"{env.test_name}: local fence not done after {limit} cycles")


# CORE RESET OF ANY LENGTH

async def resets_in_steady_context(dut, seed, name, resets):
    """Traffic under one guest context (satp Bare, vsatp Sv48, hgatp Sv48x4) with core resets of the
    given lengths, each followed by an access on every port in its first cycle after."""
    knobs = Knobs(request_rate=1.0, pte_long_rate=0.0)
    env, system = await make(dut, seed, name, (MODE_SV48, MODE_SV48, MODE_SV48), knobs)
    node = env.nodes[0]
    traffic = RandomTraffic(env, system, new_rate=0.5, context_rate=0.0, write_rate=0.0, fence_rate=0.0,
                            pmp_rate=0.0)
    ctx = context(system, ("vs", PRIV_S), ("bare", PRIV_S))
    env.set_context(node, ctx)
    env.hooks.append(traffic)

    for cycles, cluster in resets:
        await env.run(150)
        env.reset_node(node, cycles)
        if cluster:
            env.reset_ring(cycles)
        await env.run(cycles)

        # an access on every port in the first cycle after, next to what is left
        first = env.cycle + 1
        items = []
        for port in node.ports:
            access = EXEC if port.fetch else env.rng.choice([READ, WRITE])
            mapping = env.rng.choice(mappings_for(system, ctx, access))
            item = Access(mapping.va >> PAGE_SHIFT, access, "after reset", first_cycle=first)
            port.live.append(item)
            items.append(item)
        await env.run(1)
        if node.in_reset:
            raise TestbenchError(f"{name}: reset still active in cycle {env.cycle}")
        await answered(env, items, 800, f"reset of {cycles} cycles{' with the cluster' if cluster else ''}")
        sent = {port for cycle, port, _, _ in node.answers if cycle == first + 1}
        if len(sent) != len(node.ports):
            raise TestbenchError(f"{name}: ports {sorted(sent)} only sent a request in the first cycle after")

    env.hooks.remove(traffic)
    dut._log.info("%s: %d resets, answers checked %d", name, len(resets), env.checked)


@one_node
async def core_reset_of_one_cycle(dut):
    """A core reset of exactly one cycle under traffic, three times."""
    await resets_in_steady_context(dut, 111, "core_reset_of_one_cycle", [(1, False)] * 3)


@one_node
async def core_and_cluster_reset_of_one_cycle(dut):
    """Core and cluster reset together for exactly one cycle under traffic, three times."""
    await resets_in_steady_context(dut, 112, "core_and_cluster_reset_of_one_cycle", [(1, True)] * 3)


@one_node
async def core_resets_of_two_cycles_and_more(dut):
    """Core resets of 2, 3 and 9 cycles, alone and with the cluster reset, under traffic."""
    await resets_in_steady_context(dut, 113, "core_resets_of_two_cycles_and_more",
                                   [(2, False), (2, True), (3, False), (3, True), (9, False), (9, True)])


# SUM AND MXR CHANGED DURING A WALK

WALK_KNOBS = dict(request_rate=1.0, pte_latency=(25, 25), pte_long_rate=0.0, pte_ready_rate=1.0)
CHANGE_OFFSETS = (3, 30, 58)   # cycles from the walk's first PTE request


async def change_during_walk(env, page, before, after, access=READ):
    """Access `page` under `before`, switch to `after` while its walk runs, and check that the access
    ends with the answer of `after`, once for each offset of the change."""
    node = env.nodes[0]
    vpn = page >> PAGE_SHIFT
    old, _ = translate(env.memory, before, page, access)
    new, _ = translate(env.memory, after, page, access)
    if old == new:
        raise TestbenchError(f"{env.test_name}: va {page:#x} gives {new} in both contexts")

    for offset in CHANGE_OFFSETS:
        env.set_context(node, before)
        await fence_done(env, node, fence_request(SFENCE_VMA))
        start = env.cycle + 1
        state = {"walk": None, "change": None}

        def change(env):
            if state["walk"] is None:
                reads = [cycle for cycle, kind, _, _ in node.pte_log if kind == "req" and cycle >= start]
                if reads:
                    state["walk"] = reads[0]
            elif state["change"] is None and env.cycle >= state["walk"] + offset:
                env.set_context(node, after)
                state["change"] = env.cycle

        env.hooks.append(change)
        item = env.request(node, 0, vpn, access, f"change {offset} cycles into the walk")
        await answered(env, [item], 600, f"va {page:#x}")
        env.hooks.remove(change)

        pulses = [cycle for cycle in node.refills["data"] if cycle >= start]
        if state["change"] is None or not pulses or pulses[0] <= state["change"]:
            raise TestbenchError(f"{env.test_name}: the context change in cycle {state['change']} did not come "
                                 f"during the walk (refill pulses {pulses[:2]})")
        answer = item.answers[-1][1]
        if answer != new:
            raise TestbenchError(f"{env.test_name}: va {page:#x}, change {offset} cycles into the walk: "
                                 f"answered {answer}, the current context gives {new}")


def s_context(system, **bits):
    return system.context(priv=PRIV_S, data_priv=PRIV_S, satp=system.host.satp, hgatp=system.guest.hgatp,
                          **bits)


def vs_context(system, vsatp=None, **bits):
    return system.context(priv=PRIV_M, data_priv=PRIV_S, data_virt=1, satp=system.host.satp,
                          vsatp=system.vspace.satp if vsatp is None else vsatp, hgatp=system.guest.hgatp,
                          **bits)


def vs_page(system, flags):
    space = system.vspace
    va = space.region() + (system.rng.randrange(1 << 9) << PAGE_SHIFT)
    space.tables.map(va, space.guest.data_pages(1), flags)
    return va


EXECUTE_ONLY = PTE_V | PTE_X | PTE_A


@one_node
async def s_mode_sum_set_during_walk(dut):
    """S-mode load of a U page (VPN 0x40201) under Sv39 with SUM 0, SUM set while its walk runs."""
    env, system = await make(dut, 121, "s_mode_sum_set_during_walk", knobs=Knobs(**WALK_KNOBS))
    page = 0x40201 << PAGE_SHIFT
    system.host.tables.map(page, system.frames.take(), LEAF_RW | PTE_U)
    await change_during_walk(env, page, s_context(system, sum=0), s_context(system, sum=1))


@one_node
async def s_mode_mxr_set_during_walk(dut):
    """S-mode load of an execute-only page with MXR 0, MXR set while its walk runs."""
    env, system = await make(dut, 122, "s_mode_mxr_set_during_walk", knobs=Knobs(**WALK_KNOBS))
    space = system.host
    page = space.region() + (env.rng.randrange(1 << 9) << PAGE_SHIFT)
    space.tables.map(page, system.frames.take(), EXECUTE_ONLY)
    await change_during_walk(env, page, s_context(system, mxr=0), s_context(system, mxr=1))


@one_node
async def g_stage_mxr_set_during_walk(dut):
    """Guest load with vsatp Bare of a page whose G-stage leaf is execute-only, mstatus.MXR set while its walk runs."""
    env, system = await make(dut, 126, "g_stage_mxr_set_during_walk", knobs=Knobs(**WALK_KNOBS))
    page = system.guest.data_pages(1, flags=EXECUTE_ONLY | PTE_U) << PAGE_SHIFT
    await change_during_walk(env, page, vs_context(system, vsatp=0), vs_context(system, vsatp=0, mxr=1))


@one_node
async def vs_stage_mxr_set_during_walk(dut):
    """Guest load of a VS-stage execute-only leaf, vsstatus.MXR set while its walk runs."""
    env, system = await make(dut, 123, "vs_stage_mxr_set_during_walk", knobs=Knobs(**WALK_KNOBS))
    page = vs_page(system, EXECUTE_ONLY)
    await change_during_walk(env, page, vs_context(system), vs_context(system, vs_mxr=1))


@one_node
async def vs_leaf_with_mstatus_mxr_set_during_walk(dut):
    """Guest load of a VS-stage execute-only leaf, mstatus.MXR set while its walk runs."""
    env, system = await make(dut, 127, "vs_leaf_with_mstatus_mxr_set_during_walk", knobs=Knobs(**WALK_KNOBS))
    page = vs_page(system, EXECUTE_ONLY)
    await change_during_walk(env, page, vs_context(system), vs_context(system, mxr=1))


@one_node
async def vs_stage_sum_set_during_walk(dut):
    """Guest S-mode load of a VS-stage U page, vsstatus.SUM set while its walk runs."""
    env, system = await make(dut, 124, "vs_stage_sum_set_during_walk", knobs=Knobs(**WALK_KNOBS))
    page = vs_page(system, LEAF_RW | PTE_U)
    await change_during_walk(env, page, vs_context(system), vs_context(system, vs_sum=1))


@one_node
async def sum_and_mxr_cleared_during_walk(dut):
    """The reverse changes: SUM and MXR cleared while the walk of a page they allow runs, so the access faults."""
    env, system = await make(dut, 125, "sum_and_mxr_cleared_during_walk", knobs=Knobs(**WALK_KNOBS))
    space = system.host
    user = space.region() + (env.rng.randrange(1 << 9) << PAGE_SHIFT)
    space.tables.map(user, system.frames.take(), LEAF_RW | PTE_U)
    await change_during_walk(env, user, s_context(system, sum=1), s_context(system, sum=0))
    execute = vs_page(system, EXECUTE_ONLY)
    await change_during_walk(env, execute, vs_context(system, vs_mxr=1), vs_context(system))


# FENCE DONE AGAINST THE RING INPUT

@one_node
async def fence_done_after_sync_returns(dut):
    """One node with its ring output fed back. A broadcast's done pulse must come from flops, so it can
    only follow a cycle in which the node took its own SYNC from the ring input."""
    knobs = Knobs(pte_long_rate=0.0)
    env, system = await make(dut, 131, "fence_done_after_sync_returns", knobs=knobs)
    node = env.nodes[0]
    tlb = dut.g_node[0].u_tlb
    origin_lsb = len(tlb.o_ring_msg) - 1 - NODE_W
    syncs = []

    def watch_ring(env):
        # outputs of this cycle, settled since the rising edge
        msg = int(tlb.o_ring_msg.value)
        if int(tlb.o_ring_valid.value) and int(tlb.o_ring_ready.value) and msg >> (origin_lsb + NODE_W) == RING_SYNC \
                and (msg >> origin_lsb) & ((1 << NODE_W) - 1) == node.index:
            syncs.append(env.cycle)

    env.hooks.append(watch_ring)
    traffic = RandomTraffic(env, system, new_rate=0.3, write_rate=0.0, fence_rate=0.0, pmp_rate=0.0)

    # Every other broadcast starts with the TLB idle, so that its own application ends before the SYNC is back
    busy = [fence_request(SFENCE_VMA, asid=system.host.asid), fence_request(HFENCE_GVMA)]
    quiet = [fence_request(SFENCE_VMA), fence_request(SFENCE_VMA, addr=system.mappings[0].va)]
    last_sync = []
    for number in range(12):
        if number % 2:
            env.hooks.append(traffic)
            await env.run(env.rng.randint(20, 60))
            fence = busy[number // 2 % 2]
        else:
            await answered(env, [item for port in node.ports for item in port.live + port.queue], 1000, "traffic")
            await env.run(env.rng.randint(2, 6))
            fence = quiet[number // 2 % 2]
        item = env.fence(node, fence, broadcast=True)
        if not await env.run(1000, until=lambda: item["done"] is not None):
            raise TestbenchError(f"broadcast {number} not done")
        if traffic in env.hooks:
            env.hooks.remove(traffic)
        own = [cycle for cycle in syncs if item["accept"] <= cycle <= item["done"]]
        if len(own) != 1:
            raise TestbenchError(f"broadcast {number}: own SYNC taken in cycles {own} between acceptance "
                                 f"{item['accept']} and done {item['done']}")
        if own[0] >= item["done"]:
            raise TestbenchError(f"broadcast {number}: o_fence_done in cycle {item['done']}, the cycle in which "
                                 f"the ring input carried the node's own SYNC")
        last_sync.append(item["done"] - own[0])
    dut._log.info("done pulse cycles after the SYNC was taken: %s", last_sync)
    if min(last_sync) > 2:
        raise TestbenchError(f"no broadcast ended with its SYNC: {last_sync}")


async def perturb(env, handles, outputs, before):
    """Drive `handles` to random values and back within the cycle. Returns the outputs that moved and
    those that stayed moved after the restore."""
    held = [handle.value for handle in handles]
    await Timer(1, "ps")
    for handle, value in zip(handles, held):
        flipped = int(value) ^ ((1 << len(handle)) - 1)
        handle.value = Immediate(flipped if env.cycle % 2 else env.rng.getrandbits(len(handle)))
    await ReadOnly()
    moved = [handle._name for handle, value in zip(outputs, before) if str(handle.value) != value]
    await Timer(1, "ps")
    for handle, value in zip(handles, held):
        handle.value = Immediate(value)
    await ReadOnly()
    kept = [handle._name for handle, value in zip(outputs, before) if str(handle.value) != value]
    return moved, kept


async def hold_outputs_against_inputs(dut, env, seen):
    """After each rising edge, drive every input of the wrapper to new values (every bit flipped, or
    random) and back within the cycle. No output may move, since every output comes from flops and the
    ring input is not touched. The resets are left alone, because the handshakes of a block in reset
    must refuse a transfer in the reset's first cycle. The first few cycles in which an output moves
    are traced to the inputs one at a time."""
    inputs = sorted((handle for handle in dut if handle._name.startswith("i_") and handle._name != "i_clk"
                     and not handle._name.endswith("rst_n")), key=lambda handle: handle._name)
    outputs = sorted((handle for handle in dut if handle._name.startswith("o_")), key=lambda handle: handle._name)
    while True:
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        before = [str(handle.value) for handle in outputs]
        moved, kept = await perturb(env, inputs, outputs, before)
        seen["cycles"] += 1
        if not moved and not kept:
            continue
        causes = {}
        if len(seen["moved"]) < 4:
            for handle in inputs:
                single, stayed = await perturb(env, [handle], outputs, before)
                if single or stayed:
                    causes[handle._name] = (single, stayed)
        seen["moved"].append((env.cycle, moved, kept, causes))


@one_node
async def outputs_hold_when_inputs_change_within_a_cycle(dut):
    """Random traffic, context changes, fences, broadcasts and core resets on one node, with every input
    changed and restored between the rising and the falling edge of each cycle."""
    knobs = Knobs(pte_long_rate=0.0)
    env, system = await make(dut, 132, "outputs_hold_when_inputs_change_within_a_cycle", knobs=knobs)
    traffic = RandomTraffic(env, system, new_rate=0.4, context_rate=0.0, write_rate=0.004, fence_rate=0.004,
                            broadcast_rate=0.5, reset_rate=0.003)
    traffic.broadcast = lambda: env.rng.random() < traffic.broadcast_rate
    env.hooks.append(traffic)
    seen = {"cycles": 0, "moved": []}
    probe = cocotb.start_soon(hold_outputs_against_inputs(dut, env, seen))
    await env.run(1500)
    probe.cancel()
    dut._log.info("cycles probed %d, fences %d, resets %d, answers checked %d", seen["cycles"], traffic.fences,
                  traffic.resets, env.checked)
    for cycle, moved, kept, causes in seen["moved"][:4]:
        dut._log.info("cycle %d: moved %s, still moved after the restore %s, by input: %s", cycle, moved, kept,
                      causes)
    if seen["moved"]:
        cycle, moved, kept, causes = seen["moved"][0]
        raise TestbenchError(f"{len(seen['moved'])} cycles with an output that followed the inputs within the "
                             f"cycle, first in cycle {cycle}: {', '.join(moved)}"
                             + "".join(f"; {name} moves {', '.join(single)}" for name, (single, _) in causes.items()))
    if seen["cycles"] < 1400:
        raise TestbenchError(f"only {seen['cycles']} cycles probed")


# ORIGIN CORE RESET DURING ITS OWN BROADCAST

# Reset points: the origin's fence (an ASID fence, a fence of everything, or a fence of everything
# requested while the origin applies another node's ASID fence), cycles from its acceptance to the
# reset (from its request for "behind"), the cycles from the acceptance of the origin's next broadcast
# to a second reset, whether the other nodes then sweep too, and whether the other nodes answer the
# drain of the reset broadcast 120 to 160 cycles late. A late drain holds the SYNC away from the
# origin, so that the later points still fall inside the broadcast however fast the sweeps are.
RESET_POINTS = [("asid", 0, None, False, False), ("asid", 2, None, True, False), ("asid", 7, None, False, False),
                ("asid", 20, 0, True, True), ("asid", 60, 30, False, True), ("asid", 100, 20, True, True),
                ("all", 0, None, False, False), ("all", 1, 0, True, False), ("all", 3, None, False, False),
                ("all", 6, 10, True, False), ("all", 12, None, False, True), ("behind", 1, None, True, False),
                ("behind", 8, 0, False, True), ("behind", 30, None, True, True)]
QUICK_DRAIN = (0, 4)
LATE_DRAIN = (120, 160)
BROADCAST_BOUND = 1750    # five broadcasts of 350 cycles, the abandoned one included
ACCESS_BOUND = 600        # from the end of the last broadcast, with no fence and no context change after it


@four_nodes
async def origin_core_reset_at_points_of_own_broadcast(dut):
    """The origin's core reset alone at points of its own broadcast, then a broadcast from every node,
    the origin's in its first cycle after. Every later broadcast must end within its bound, and then
    every access within its own."""
    knobs = Knobs(drain_delay=QUICK_DRAIN, pte_long_rate=0.0)
    env, system = await make(dut, 141, "origin_core_reset_at_points_of_own_broadcast", knobs=knobs)
    traffic = RandomTraffic(env, system, new_rate=0.4, context_rate=0.0, write_rate=0.0, fence_rate=0.0,
                            pmp_rate=0.0)
    env.hooks.append(traffic)
    quiet = {"since": None}

    def bound_accesses(env):
        if quiet["since"] is None:
            return
        for node in env.nodes:
            for port in node.ports:
                for item in port.live:
                    if env.cycle - max(item.first_cycle, quiet["since"]) > ACCESS_BOUND:
                        raise TestbenchError(
                            f"{env.test_name} cycle {env.cycle}: node {node.index} port {port.index} "
                            f"{('read', 'write', 'exec')[item.access]} va {item.vpn << PAGE_SHIFT:#x} ({item.name}) "
                            f"sent first in cycle {item.first_cycle}, unanswered {ACCESS_BOUND} cycles after the "
                            f"broadcasts ended in cycle {quiet['since']}, {len(item.answers)} misses")

    async def reset_origin(origin, item, what):
        if item["done"] is not None:
            raise TestbenchError(f"{what}: the broadcast of node {origin.index} was done before the reset")
        env.reset_node(origin, env.rng.randint(1, 10))
        await env.run(origin.reset_until - env.cycle)

    env.hooks.append(bound_accesses)
    await env.run(200)
    sweep = fence_request(SFENCE_VMA, asid=system.host.asid)
    everything = fence_request(SFENCE_VMA)
    light = [everything, fence_request(SFENCE_VMA, addr=system.mappings[0].va)]
    for number, (kind, point, again, heavy, late) in enumerate(RESET_POINTS):
        origin = env.nodes[number % NODES]
        what = f"{kind} broadcast of node {origin.index}, reset after {point} cycles"
        quiet["since"] = None
        traffic.context_rate = 0.004
        knobs.drain_delay = LATE_DRAIN if late else QUICK_DRAIN
        if kind == "behind":
            first = env.fence(env.nodes[(number + 1) % NODES], sweep, broadcast=True)
            if not await env.run(1000, until=lambda: first["accept"] is not None):
                raise TestbenchError(f"{what}: the sweep ahead not accepted")
            await env.run(6)
            item = env.fence(origin, everything, broadcast=True)
            await env.run(1 + point)
        else:
            first = None
            item = env.fence(origin, sweep if kind == "asid" else everything, broadcast=True)
            if not await env.run(1000, until=lambda: item["accept"] is not None):
                raise TestbenchError(f"{what}: not accepted")
            await env.run(point)
        lost = [item]
        await reset_origin(origin, item, what)
        knobs.drain_delay = QUICK_DRAIN

        # a broadcast from every node, the origin's in its first cycle after the reset
        if heavy:
            items = [env.fence(node, fence_request(HFENCE_GVMA) if node is origin else sweep, broadcast=True)
                     for node in env.nodes]
        else:
            items = [env.fence(node, light[(number + node.index) % 2], broadcast=True) for node in env.nodes]
        if again is not None:
            mine = items[origin.index]
            if not await env.run(1000, until=lambda: mine["accept"] is not None):
                raise TestbenchError(f"{what}: the next broadcast not accepted")
            await env.run(again)
            lost.append(mine)
            await reset_origin(origin, mine, what + ", then again")
            items[origin.index] = env.fence(origin, everything, broadcast=True)
        waited = items + ([first] if first else [])
        if not await env.run(BROADCAST_BOUND, until=lambda: all(item["done"] is not None for item in waited)):
            late = [node.index for node, item in zip(env.nodes, items) if item["done"] is None]
            raise TestbenchError(f"{what}: broadcasts of nodes {late} not done {BROADCAST_BOUND} cycles after "
                                 "the reset")
        if any(item["done"] is not None for item in lost):
            raise TestbenchError(f"{what}: a broadcast reported done across the origin's reset")

        # no fence and no context change for a while, so that every access must be answered
        traffic.context_rate = 0.0
        quiet["since"] = env.cycle
        waiting = [item for node in env.nodes for port in node.ports for item in port.live + port.queue]
        await answered(env, waiting, ACCESS_BOUND + 50, "accesses after the broadcasts")
        dut._log.info("%s: later broadcasts took %s cycles, accesses done %d cycles after them", what,
                      [item["done"] - item["request"] for item in items], env.cycle - quiet["since"])
    dut._log.info("answers checked %d", env.checked)


# RING OUTPUT AGAINST THE RING INPUT

@four_nodes
async def ring_messages_leave_after_the_cycle_they_arrive(dut):
    """Broadcasts from every node with drains of up to 20 cycles. A stop that passes a message on must
    send it in a later cycle than the one in which it took it, because o_ring_valid and o_ring_msg come
    from flops."""
    knobs = Knobs(drain_delay=(0, 20))
    env, system = await make(dut, 151, "ring_messages_leave_after_the_cycle_they_arrive", knobs=knobs)
    stops = [dut.g_node[index].u_tlb for index in range(NODES)]
    origin_lsb = len(stops[0].o_ring_msg) - 1 - NODE_W
    taken = [[] for _ in range(NODES)]    # (cycle, message) taken and not yet passed on
    passed = []

    def origin(message):
        return (message >> origin_lsb) & ((1 << NODE_W) - 1)

    def watch(env):
        for index, stop in enumerate(stops):
            if int(stop.i_ring_valid.value) and int(stop.o_ring_ready.value):
                message = int(stop.i_ring_msg.value)
                if origin(message) != index:
                    taken[index].append((env.cycle, message))
            if int(stop.o_ring_valid.value) and int(stop.i_ring_ready.value):
                message = int(stop.o_ring_msg.value)
                if origin(message) == index:
                    continue
                entry = next((entry for entry in taken[index] if entry[1] == message), None)
                if entry is None:
                    raise TestbenchError(f"cycle {env.cycle}: node {index} sent a message of node {origin(message)} "
                                         "that it never took")
                if entry[0] >= env.cycle:
                    raise TestbenchError(f"cycle {env.cycle}: node {index} sent a message of node {origin(message)} "
                                         "in the cycle in which it took it")
                taken[index].remove(entry)
                passed.append(env.cycle - entry[0])

    # Fences of everything and of one page, which sweep no L2, so that messages keep moving
    fences = [fence_request(SFENCE_VMA), fence_request(SFENCE_VMA, addr=system.mappings[0].va)]

    def keep_busy(env):
        for node in env.nodes:
            if not node.fences and node.fence is None and env.rng.random() < 0.05:
                env.fence(node, env.rng.choice(fences), broadcast=True)

    env.hooks += [watch, keep_busy]
    traffic = RandomTraffic(env, system, new_rate=0.3, context_rate=0.0, write_rate=0.0, fence_rate=0.0,
                            pmp_rate=0.0)
    env.hooks.append(traffic)
    await env.run(1200)
    dut._log.info("messages passed on %d, cycles from taking to sending: min %s, max %s", len(passed),
                  min(passed, default=None), max(passed, default=None))
    if len(passed) < 40:
        raise TestbenchError(f"only {len(passed)} messages passed on")
