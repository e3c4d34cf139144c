import json
import os

from page_tables import build_scenario, space_load, space_store
from tlb_model import (
    EXEC, HFENCE_GVMA, HFENCE_VVMA, MODE_SV39, PAGE_SHIFT, PRIV_M, PRIV_S, PRIV_U, PTE_A,
    PTE_D, PTE_G, PTE_R, PTE_U, PTE_V, PTE_W, PTE_X, READ, REGIME_BARE, REGIME_G, REGIME_M,
    REGIME_SATP, REGIME_VS, SFENCE_VMA, WRITE, fence_request, make_pte,
)

REGIME_NAMES = {REGIME_M: ("m", "bare"), REGIME_BARE: ("bare",), REGIME_SATP: ("satp",),
                REGIME_VS: ("vs",), REGIME_G: ("g",)}


def record_figure(name, value, unit, target=None, met=None):
    """Append one measured figure to figures.json in the run folder and return its line."""
    line = {"test": name, "build": os.environ.get("MFL_BUILD", "large"), "value": value, "unit": unit,
            "target": target, "met": met}
    with open("figures.json", "a") as handle:
        handle.write(json.dumps(line) + "\n")
    verdict = "no target in this build" if met is None else "met" if met else "missed"
    return f"{name}: {value} {unit}" + (f" (target {target}, {verdict})" if target else "")


def scenario(env, modes=(MODE_SV39, MODE_SV39, MODE_SV39), pages=12, faults=True):
    system = build_scenario(env.memory, env.rng, *modes, pages=pages, faults=faults)
    env.system = system
    return system


def context(system, data=("satp", PRIV_S), fetch=("satp", PRIV_S), space=None, sum_bit=0, mxr=0,
            vs_sum=0, vs_mxr=0):
    """A context whose data and fetch sides run in the named regimes ("m", "bare", "satp", "vs", "g")."""
    space = space or system.host
    satp = space.satp
    vsatp = system.vspace.satp

    def side(regime, priv):
        if regime == "m":
            return PRIV_M, 0
        return priv, int(regime in ("vs", "g"))

    data_priv, data_virt = side(*data)
    priv, virt = side(*fetch)
    if "bare" in (data[0], fetch[0]):
        satp = 0
    if "g" in (data[0], fetch[0]):
        vsatp = 0
    return system.context(priv=priv, virt=virt, data_priv=data_priv, data_virt=data_virt, satp=satp,
                          vsatp=vsatp, hgatp=system.guest.hgatp, sum=sum_bit, mxr=mxr, vs_sum=vs_sum,
                          vs_mxr=vs_mxr)


def mappings_for(system, ctx, access):
    regime = ctx.regime(access)
    names = REGIME_NAMES[regime]
    chosen = []
    for mapping in system.mappings:
        if mapping.regime not in names:
            continue
        if mapping.regime == "satp" and mapping.space.satp != ctx.satp:
            continue
        chosen.append(mapping)
    return chosen


def leaf_entry(system, mapping):
    """Where a 4 KiB mapping's leaf PTE is stored, as (store, load, scope, stage)."""
    if mapping.regime in ("satp", "vs"):
        space = mapping.space
        entry = space.tables.pte_address(mapping.va, 0)
        pte = space_load(space, entry)
        scope = space.scope(mapping.va)
        scope.global_map = bool(pte & PTE_G)
        return (lambda value, scope=scope: space_store(space, entry, value, scope),
                lambda: space_load(space, entry), scope, "VS" if space.guest else "S")
    guest = mapping.space
    entry = guest.tables.pte_address(mapping.va, 0)
    scope = guest.g_scope(mapping.va >> PAGE_SHIFT)
    return (lambda value, scope=scope: system.store(entry, value, scope),
            lambda: system.load(entry), scope, "G")


def covering_fences(rng, system, mapping, scope, stage):
    """A random fence that orders a write to this mapping's leaf."""
    va = mapping.va
    if stage == "S":
        choices = [fence_request(SFENCE_VMA, addr=va), fence_request(SFENCE_VMA)]
        if not scope.global_map:
            choices += [fence_request(SFENCE_VMA, addr=va, asid=scope.asid),
                        fence_request(SFENCE_VMA, asid=scope.asid)]
        return rng.choice(choices)
    if stage == "VS":
        vmid = system.guest.vmid
        return rng.choice([fence_request(HFENCE_VVMA, addr=va, vmid=vmid),
                           fence_request(HFENCE_VVMA, vmid=vmid),
                           fence_request(HFENCE_VVMA, addr=va, asid=scope.asid, vmid=vmid),
                           fence_request(HFENCE_VVMA, asid=scope.asid, vmid=vmid)])
    vmid = system.guest.vmid
    return rng.choice([fence_request(HFENCE_GVMA, addr=va >> 2, vmid=vmid),
                       fence_request(HFENCE_GVMA, addr=va >> 2),
                       fence_request(HFENCE_GVMA, vmid=vmid),
                       fence_request(HFENCE_GVMA)])


def random_fence(rng, system):
    vmid = system.guest.vmid
    va = rng.choice(system.mappings).va
    asid = rng.choice([system.host.asid, system.other.asid, system.vspace.asid])
    kind = rng.randrange(3)
    addr = va if kind != HFENCE_GVMA else va >> 2
    fence = fence_request(kind, addr=addr if rng.random() < 0.5 else None,
                          asid=asid if kind != HFENCE_GVMA and rng.random() < 0.5 else None,
                          vmid=vmid if kind == HFENCE_VVMA or rng.random() < 0.5 else None)
    if kind == HFENCE_VVMA:
        fence["vmid_valid"] = True
        fence["vmid"] = vmid
    return fence


def new_leaf(rng, system, old, stage):
    """A changed leaf PTE: moved, invalidated, or with a permission, A or D bit flipped."""
    choice = rng.randrange(6)
    if choice == 0 or not old & PTE_V:
        ppn = system.frames.take_scattered() if stage != "VS" else system.guest.data_pages(1)
        flags = (old & 0x3FF) | PTE_V | PTE_A
        if not flags & (PTE_R | PTE_X):
            flags |= PTE_R
        return make_pte(ppn, flags)
    if choice == 1:
        return old & ~PTE_V
    if choice == 2:
        return old ^ PTE_W if old & PTE_R else old
    if choice == 3:
        return old ^ PTE_D
    if choice == 4:
        return old ^ PTE_A
    return old ^ PTE_U


REGIME_CHOICES = [("satp", PRIV_S), ("satp", PRIV_U), ("vs", PRIV_S), ("vs", PRIV_U), ("g", PRIV_S),
                  ("g", PRIV_U), ("bare", PRIV_S), ("m", PRIV_M)]


class RandomTraffic:
    """Random accesses, context changes, fences and page-table writes on every node of an env."""

    def __init__(self, env, system, new_rate=0.3, context_rate=0.004, write_rate=0.004,
                 fence_rate=0.003, pmp_rate=0.0005, junk_rate=0.05, broadcast_rate=0.0, reset_rate=0.0,
                 stop=None):
        self.env = env
        self.system = system
        self.new_rate = new_rate
        self.context_rate = context_rate
        self.write_rate = write_rate
        self.fence_rate = fence_rate
        self.pmp_rate = pmp_rate
        self.junk_rate = junk_rate
        self.broadcast_rate = broadcast_rate
        self.reset_rate = reset_rate
        self.stop = stop
        self.resets = 0
        self.writes = 0
        self.fences = 0
        for node in env.nodes:
            self.change_context(node)

    def change_context(self, node):
        rng = self.env.rng
        system = self.system
        data = rng.choice(REGIME_CHOICES)
        fetch = rng.choice(REGIME_CHOICES)
        # one satp and one vsatp serve both sides
        if {data[0], fetch[0]} in ({"bare", "satp"}, {"g", "vs"}):
            fetch = data
        space = rng.choice([system.host, system.other])
        ctx = context(system, data, fetch, space, rng.getrandbits(1), rng.getrandbits(1),
                      rng.getrandbits(1), rng.getrandbits(1))
        self.env.set_context(node, ctx)

    def __call__(self, env):
        rng = env.rng
        system = self.system
        if self.stop is not None and env.cycle >= self.stop:
            return
        for node in env.nodes:
            if node.in_reset:
                continue
            if rng.random() < self.context_rate:
                self.change_context(node)
                continue
            for port in node.ports:
                if len(port.live) + len(port.queue) < env.knobs.live_per_port and rng.random() < self.new_rate:
                    access = EXEC if port.fetch else rng.choice([READ, READ, WRITE])
                    choices = mappings_for(system, node.ctx, access)
                    if not choices or rng.random() < self.junk_rate:
                        vpn = rng.getrandbits(52) if rng.random() < 0.5 else rng.getrandbits(27)
                        env.request(node, port.index, vpn, access, "random")
                    else:
                        mapping = rng.choice(choices)
                        env.request(node, port.index, mapping.va >> PAGE_SHIFT, access, mapping.name)
            busy = node.fence is not None or node.fences
            if not busy and rng.random() < self.write_rate:
                self.write_and_fence(node)
            elif not busy and rng.random() < self.fence_rate:
                env.fence(node, random_fence(rng, system), self.broadcast())
                self.fences += 1
            elif not busy and rng.random() < self.pmp_rate:
                self.pmp_change(node)
            if self.reset_rate and rng.random() < self.reset_rate and not self.origin_busy(node):
                env.reset_node(node, rng.randint(2, 12))
                self.resets += 1

    def origin_busy(self, node):
        return node.fence is not None or bool(node.fences)

    def broadcast(self):
        return self.env.nodes_count > 1 and self.env.rng.random() < self.broadcast_rate

    def write_and_fence(self, node):
        env = self.env
        rng = env.rng
        system = self.system
        pages = [m for m in system.mappings if m.name.startswith(("page", "g_page"))]
        mapping = rng.choice(pages)
        store, load, scope, stage = leaf_entry(system, mapping)
        if scope.global_map:
            return
        store(new_leaf(rng, system, load(), stage))
        self.writes += 1
        if rng.random() < 0.9:
            env.fence(node, covering_fences(rng, system, mapping, scope, stage), self.broadcast())
            self.fences += 1

    def pmp_change(self, node):
        env = self.env
        rng = env.rng
        ctx = node.ctx
        cfg = list(ctx.pmpcfg)
        # flip the denied region's permissions, or the catch-all's W
        index = rng.choice([1, 4])
        cfg[index] ^= rng.choice([2, 4]) if index == 4 else 1
        env.set_context(node, ctx.but(pmpcfg=tuple(cfg)))
        env.fence(node, fence_request(SFENCE_VMA), self.broadcast())
        self.fences += 1

