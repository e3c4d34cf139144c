import os
import random
from dataclasses import dataclass, field

from cocotb import start_soon
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from tlb_model import (
    GPA_W, WRITE, Answer, Context, Expectation, PteMemory, fence_request, satp_fields,
)

CLOCK_PS = 2500
VPN_W = 52
PPN_W = 44
PA_W = 56
TAG_W = 2
PMPADDR_W = 54

BUILDS = {
    "large": {"data_ports": 3, "l1_entries": 32, "l2_sets": 256, "walks": 4},
    "small": {"data_ports": 2, "l1_entries": 16, "l2_sets": 128, "walks": 2},
}

WATCHDOG = 3000          # cycles an access may stay unanswered
FENCE_WATCHDOG = 3000    # cycles from a fence request to its done


class TestbenchError(AssertionError):
    pass


def build_name():
    return os.environ.get("MFL_BUILD", "large")


@dataclass
class Knobs:
    """Random behaviour of the agents around the block."""

    request_rate: float = 0.6       # chance a port with work sends a request in a cycle
    pte_ready_rate: float = 0.8     # PTE request backpressure
    pte_latency: tuple = (1, 12)    # response delay, cycles
    pte_long_rate: float = 0.05     # chance of a long delay
    pte_long_latency: tuple = (40, 120)
    drain_delay: tuple = (0, 30)
    live_per_port: int = 2          # accesses a port works on at once


@dataclass
class Access:
    vpn: int
    access: int
    name: str = ""
    first_cycle: int = 0
    miss_cycle: int = None
    waiting: bool = False      # missed, waits for a refill pulse
    answers: list = field(default_factory=list)
    done: bool = False
    once: bool = False         # sent once and dropped after its answer, as by a flushed access
    inflight: bool = False


class Bus:
    """Packed vectors of the wrapper, read and written per node and lane."""

    def __init__(self, dut, nodes):
        self.dut = dut
        self.nodes = nodes
        self.handles = {}
        self.inputs = {}
        self.dirty = set()

    def handle(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, name)
        return handle

    def read(self, name):
        return int(self.handle(name)._handle.get_signal_val_binstr(), 2)

    def field(self, name, node, width, lane=0, lanes=1):
        word = self.read(name)
        shift = (node * lanes + lane) * width
        return (word >> shift) & ((1 << width) - 1)

    def put(self, name, node, width, value, lane=0, lanes=1):
        word = self.inputs.get(name, 0)
        shift = (node * lanes + lane) * width
        mask = ((1 << width) - 1) << shift
        word = (word & ~mask) | ((value << shift) & mask)
        if self.inputs.get(name) != word:
            self.inputs[name] = word
            self.dirty.add(name)

    def flush(self):
        for name in self.dirty:
            self.handle(name).value = self.inputs[name]
        self.dirty.clear()


class Port:
    def __init__(self, index, fetch):
        self.index = index
        self.fetch = fetch
        self.live = []
        self.sent = None         # (access, ctx, cycle, in reset)
        self.queue = []          # accesses a test asks for, in order


class Node:
    def __init__(self, env, index):
        self.env = env
        self.index = index
        cfg = env.cfg
        self.ports = [Port(port, False) for port in range(cfg["data_ports"])] + \
            [Port(cfg["data_ports"], True)]
        self.ctx = Context()
        self.ctx_cycle = -1
        self.expect = Expectation(env.memory, index)
        self.in_reset = True
        self.reset_until = None
        self.reset_end = None
        self.fences = []             # waiting to be sent: (fence, broadcast)
        self.fence = None            # the one being sent or in progress
        self.fence_log = []
        self.drain_state = "idle"
        self.drain_due = None
        self.drain_answered = None
        self.drain_log = []
        self.reset_start = 0
        self.pte_ready = 0
        self.pte_outstanding = {}    # tag: (address, due cycle)
        self.pte_log = []            # (cycle, "req" or "resp", tag, address)
        self.refills = {"data": [], "fetch": []}
        self.answers = []            # (cycle, port, vpn, answer)


class TlbEnv:
    """Drives every port of mfl_tlb_cluster and checks every answer against the model."""

    def __init__(self, dut, seed, nodes=1, knobs=None, memory=None):
        self.dut = dut
        self.build = build_name()
        self.cfg = BUILDS[self.build]
        self.seed = seed
        self.rng = random.Random(seed)
        self.nodes_count = nodes
        self.knobs = knobs or Knobs()
        self.memory = memory or PteMemory(nodes)
        self.bus = Bus(dut, nodes)
        self.nodes = [Node(self, index) for index in range(nodes)]
        self.cycle = 0
        self.driving = False
        self.hooks = []
        self.test_name = ""
        self.checked = 0

        width = len(dut.i_data_req_valid)
        if width != nodes * self.cfg["data_ports"]:
            raise TestbenchError(f"i_data_req_valid is {width} bits, expected {nodes} x {self.cfg['data_ports']}")

    # RUNNING

    async def start(self, reset_cycles=4):
        # Both resets are low before the first rising edge
        self.dut.i_rst_n.value = 0
        self.dut.i_ring_rst_n.value = 0
        start_soon(Clock(self.dut.i_clk, CLOCK_PS, unit="ps").start(start_high=False))
        for node in self.nodes:
            self.drive_context(node, node.ctx, hold=False)
            node.in_reset = True
            node.reset_until = reset_cycles
            node.reset_start = 1
        self.ring_reset_until = reset_cycles
        self.ring_reset_start = 1
        await self.run(reset_cycles + 1)

    async def run(self, cycles, until=None):
        for _ in range(cycles):
            await self.step()
            if until is not None and until():
                return True
        return False

    async def step(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        self.driving = True
        for hook in list(self.hooks):
            hook(self)
        for node in self.nodes:
            self.drive_node(node)
        self.bus.put("i_ring_rst_n", 0, 1, 0 if self.ring_reset_active() else 1)
        self.bus.flush()
        self.driving = False
        await ReadOnly()
        for node in self.nodes:
            self.observe_node(node)
        self.observe_ring()

    def ring_reset_active(self):
        return self.ring_reset_until is not None and self.cycle <= self.ring_reset_until

    def next_drive(self):
        """The cycle whose inputs a call made now will drive."""
        return self.cycle if self.driving else self.cycle + 1

    def fail(self, node, message):
        raise TestbenchError(f"{self.test_name} seed {self.seed} cycle {self.cycle} node {node.index}: {message}")

    # STIMULUS INTERFACE

    def replace_memory(self, memory):
        self.memory = memory
        for node in self.nodes:
            node.expect = Expectation(memory, node.index)

    def set_context(self, node, ctx):
        """Drive a new context this cycle. Requests pause for this cycle, so every request sees one context."""
        old = node.ctx
        if (old.pmpcfg, old.pmpaddr) != (ctx.pmpcfg, ctx.pmpaddr):
            self.memory.change_pmp(node.index, old.pmpcfg, old.pmpaddr)
        node.ctx = ctx
        node.ctx_cycle = self.next_drive()
        self.drive_context(node, ctx)

    def drive_context(self, node, ctx, hold=True):
        n = node.index
        put = self.bus.put
        put("i_priv", n, 2, ctx.priv)
        put("i_virt", n, 1, ctx.virt)
        put("i_data_priv", n, 2, ctx.data_priv)
        put("i_data_virt", n, 1, ctx.data_virt)
        put("i_satp", n, 64, ctx.satp)
        put("i_vsatp", n, 64, ctx.vsatp)
        put("i_hgatp", n, 64, ctx.hgatp)
        put("i_mstatus_sum", n, 1, ctx.sum)
        put("i_mstatus_mxr", n, 1, ctx.mxr)
        put("i_vsstatus_sum", n, 1, ctx.vs_sum)
        put("i_vsstatus_mxr", n, 1, ctx.vs_mxr)
        cfg = 0
        addr = 0
        for index in range(16):
            cfg |= ctx.pmpcfg[index] << (8 * index)
            addr |= ctx.pmpaddr[index] << (PMPADDR_W * index)
        put("i_pmpcfg", n, 128, cfg)
        put("i_pmpaddr", n, 16 * PMPADDR_W, addr)

    def request(self, node, port, vpn, access, name="", once=False):
        """Queue an access on a port. It is sent again after every miss until it is answered."""
        item = Access(vpn, access, name, once=once)
        node.ports[port].queue.append(item)
        return item

    def fence(self, node, fence, broadcast=False):
        item = {"fence": fence, "broadcast": broadcast, "request": None, "accept": None, "done": None}
        node.fences.append(item)
        return item

    def reset_node(self, node, cycles):
        """Hold the node's core reset low from this cycle for `cycles` cycles."""
        node.in_reset = True
        node.reset_start = self.next_drive()
        node.reset_until = node.reset_start + cycles - 1

    def reset_ring(self, cycles):
        self.ring_reset_start = self.next_drive()
        self.ring_reset_until = self.ring_reset_start + cycles - 1

    def idle(self, node):
        return not node.fences and node.fence is None and \
            all(not port.live and not port.queue for port in node.ports)

    # DRIVE

    def drive_node(self, node):
        env_cycle = self.cycle
        n = node.index
        put = self.bus.put
        cfg = self.cfg
        dp = cfg["data_ports"]

        # reset
        if node.reset_until is not None and env_cycle > node.reset_until:
            node.reset_until = None
            node.in_reset = False
            node.reset_end = env_cycle
            node.pte_outstanding.clear()
            self.memory.emptied(n)
        put("i_rst_n", n, 1, 0 if node.in_reset else 1)

        # requests
        for port in node.ports:
            port.sent = None
            while port.queue and len(port.live) < self.knobs.live_per_port:
                item = port.queue.pop(0)
                item.first_cycle = env_cycle
                port.live.append(item)
            chosen = None
            if node.ctx_cycle != env_cycle and self.rng.random() < self.knobs.request_rate:
                ready = [item for item in port.live if not item.waiting and not item.inflight]
                if ready:
                    chosen = self.rng.choice(ready)
            valid = chosen is not None
            vpn = chosen.vpn if valid else self.rng.getrandbits(VPN_W)
            store = int(chosen.access == WRITE) if valid else self.rng.getrandbits(1)
            if port.fetch:
                put("i_fetch_req_valid", n, 1, int(valid))
                put("i_fetch_req_vpn", n, VPN_W, vpn)
            else:
                put("i_data_req_valid", n, 1, int(valid), port.index, dp)
                put("i_data_req_vpn", n, VPN_W, vpn, port.index, dp)
                put("i_data_req_store", n, 1, store, port.index, dp)
            if valid:
                chosen.inflight = True
                port.sent = (chosen, node.ctx, env_cycle, node.in_reset)

        # fence request
        if node.fence is None and node.fences and not node.in_reset:
            node.fence = node.fences.pop(0)
            node.fence["request"] = env_cycle
        fence = node.fence
        sending = fence is not None and fence["accept"] is None
        request = fence["fence"] if sending else fence_request(self.rng.randrange(3))
        put("i_fence_valid", n, 1, int(sending))
        put("i_fence_kind", n, 2, request["kind"])
        put("i_fence_addr_valid", n, 1, int(request["addr_valid"]))
        put("i_fence_addr", n, 64, request["addr"])
        put("i_fence_asid_valid", n, 1, int(request["asid_valid"]))
        put("i_fence_asid", n, 16, request["asid"])
        put("i_fence_vmid_valid", n, 1, int(request["vmid_valid"]))
        put("i_fence_vmid", n, 14, request["vmid"])
        put("i_fence_broadcast", n, 1, int(fence["broadcast"]) if sending else 0)

        # drain answer
        answer = node.drain_state == "high" and env_cycle >= node.drain_due
        put("i_drain_done", n, 1, int(answer))
        if answer:
            node.drain_log.append(env_cycle)
            node.drain_state = "answered"
            node.drain_answered = env_cycle

        # PTE port
        node.pte_ready = int(self.rng.random() < self.knobs.pte_ready_rate)
        put("i_pte_req_ready", n, 1, node.pte_ready)
        due = [tag for tag, (_, cycle) in node.pte_outstanding.items() if cycle <= env_cycle]
        if due:
            tag = self.rng.choice(due)
            address, _ = node.pte_outstanding.pop(tag)
            put("i_pte_resp_valid", n, 1, 1)
            put("i_pte_resp_tag", n, TAG_W, tag)
            put("i_pte_resp_data", n, 64, self.memory.read(address))
            put("i_pte_resp_error", n, 1, int((address & ~7) in self.memory.errors))
            node.pte_log.append((env_cycle, "resp", tag, address))
        else:
            put("i_pte_resp_valid", n, 1, 0)
            put("i_pte_resp_tag", n, TAG_W, self.rng.getrandbits(TAG_W))
            put("i_pte_resp_data", n, 64, self.rng.getrandbits(64))
            put("i_pte_resp_error", n, 1, self.rng.getrandbits(1))

    def latency(self):
        knobs = self.knobs
        if self.rng.random() < knobs.pte_long_rate:
            return self.rng.randint(*knobs.pte_long_latency)
        return self.rng.randint(*knobs.pte_latency)

    # OBSERVE

    def observe_node(self, node):
        bus = self.bus
        n = node.index
        cycle = self.cycle
        dp = self.cfg["data_ports"]

        # answers to last cycle's requests
        for port in node.ports:
            sent = getattr(port, "last", None)
            port.last = port.sent
            if sent is None:
                continue
            item, ctx, sent_cycle, in_reset = sent
            item.inflight = False
            if port.fetch:
                hit = bus.field("o_fetch_resp_hit", n, 1)
                page = bus.field("o_fetch_resp_page_fault", n, 1)
                access_fault = bus.field("o_fetch_resp_access_fault", n, 1)
                guest = bus.field("o_fetch_resp_guest_fault", n, 1)
            else:
                hit = bus.field("o_data_resp_hit", n, 1, port.index, dp)
                page = bus.field("o_data_resp_page_fault", n, 1, port.index, dp)
                access_fault = bus.field("o_data_resp_access_fault", n, 1, port.index, dp)
                guest = bus.field("o_data_resp_guest_fault", n, 1, port.index, dp)
            if hit + page + access_fault + guest > 1:
                self.fail(node, f"port {port.index}: more than one of hit and the fault bits")
            answer = None
            if hit:
                ppn = bus.field("o_fetch_resp_ppn", n, PPN_W) if port.fetch else \
                    bus.field("o_data_resp_ppn", n, PPN_W, port.index, dp)
                answer = Answer("hit", ppn)
            elif page:
                answer = Answer("page")
            elif access_fault:
                answer = Answer("access")
            elif guest:
                if port.fetch:
                    gpa = bus.field("o_fetch_resp_gpa", n, GPA_W)
                    implicit = bus.field("o_fetch_resp_gpa_implicit", n, 1)
                else:
                    gpa = bus.field("o_data_resp_gpa", n, GPA_W, port.index, dp)
                    implicit = bus.field("o_data_resp_gpa_implicit", n, 1, port.index, dp)
                answer = Answer("guest", gpa=gpa, gpa_implicit=bool(implicit))
            node.answers.append((cycle, port.index, item.vpn, answer))
            item.answers.append((cycle, answer))
            if in_reset:
                if answer is not None:
                    self.fail(node, f"port {port.index}: request in reset answered {answer}")
                item.miss_cycle = cycle
                item.waiting = False
                if item.once and item in port.live:
                    item.done = True
                    port.live.remove(item)
                continue
            if answer is None:
                item.miss_cycle = cycle
                item.waiting = True
                if item.once and item in port.live:
                    item.done = True
                    port.live.remove(item)
                continue
            allowed = node.expect.allowed(ctx, item.vpn, item.access)
            self.checked += 1
            if answer not in allowed:
                kind = ("read", "write", "exec")[item.access]
                self.fail(node, f"port {port.index} {kind} va {item.vpn << 12:#x} ({item.name}) "
                          f"regime {ctx.regime(item.access)}: seen {answer}, model allows "
                          f"{', '.join(sorted(str(a) for a in allowed))}; {describe(ctx)}")
            item.done = True
            if item in port.live:
                port.live.remove(item)

        # refill pulses
        for kind, name, ports in (("data", "o_data_refill", node.ports[:dp]),
                                  ("fetch", "o_fetch_refill", node.ports[dp:])):
            if bus.field(name, n, 1):
                node.refills[kind].append(cycle)
                for port in ports:
                    for item in port.live:
                        if item.waiting and item.miss_cycle is not None and item.miss_cycle <= cycle:
                            item.waiting = False

        # a missed access with no pulse in sight is a hang
        for port in node.ports:
            for item in port.live:
                if cycle - item.first_cycle > WATCHDOG:
                    kind = "fetch" if port.fetch else "data"
                    pulses = [c for c in node.refills[kind] if c >= item.first_cycle]
                    self.fail(node, f"port {port.index}: {('read', 'write', 'exec')[item.access]} va "
                              f"{item.vpn << 12:#x} ({item.name}) unanswered for {WATCHDOG} cycles: "
                              f"{len(item.answers)} misses, last in cycle {item.miss_cycle}, "
                              f"{'waiting for a pulse' if item.waiting else 'not waiting'}, {len(pulses)} "
                              f"{kind} refill pulses since cycle {item.first_cycle} (last {pulses[-1:]}), "
                              f"{len(node.pte_outstanding)} PTE reads outstanding, regime "
                              f"{node.ctx.regime(item.access)}; {describe(node.ctx)}")
                if node.in_reset:
                    item.waiting = False

        # reset behaviour, from the first edge in reset on
        if node.in_reset:
            if cycle > node.reset_start:
                for name in ("o_fence_ready", "o_pte_req_valid", "o_drain_req"):
                    if bus.field(name, n, 1):
                        self.fail(node, f"{name} high in reset")
            if node.fence is not None:
                node.fence_log.append(dict(node.fence, lost=cycle))
                node.fence = None
            node.drain_state = "idle"
            return

        # fences
        ready = bus.field("o_fence_ready", n, 1)
        done = bus.field("o_fence_done", n, 1)
        fence = node.fence
        if fence is not None and fence["accept"] is None:
            if ready:
                fence["accept"] = cycle
                fence["serial"] = self.memory.serial
        elif fence is not None and ready and cycle > fence["accept"]:
            self.fail(node, "o_fence_ready high while a fence is in progress")
        if done:
            if fence is None or fence["accept"] is None or fence["accept"] == cycle:
                self.fail(node, "o_fence_done with no fence in progress")
            fence["done"] = cycle
            node.fence_log.append(fence)
            node.fence = None
            covered = range(self.nodes_count) if fence["broadcast"] else [n]
            if fence["broadcast"]:
                self.check_broadcast(node, fence)
            self.memory.fence_done(fence["fence"], covered, fence["serial"])
        if node.fence is not None and cycle - node.fence["request"] > FENCE_WATCHDOG:
            self.fail(node, f"fence requested in cycle {node.fence['request']} not done")

        # drain requests: the request may stay high in the cycle after the answer
        drain = bus.field("o_drain_req", n, 1)
        if node.drain_state == "answered" and cycle > node.drain_answered + 1:
            node.drain_state = "idle"
        if node.drain_state == "idle" and drain:
            node.drain_state = "high"
            node.drain_due = cycle + 1 + self.rng.randint(*self.knobs.drain_delay)
        elif node.drain_state == "high" and not drain:
            self.fail(node, "o_drain_req fell before i_drain_done")

        # PTE requests
        if bus.field("o_pte_req_valid", n, 1) and node.pte_ready:
            address = bus.field("o_pte_req_addr", n, PA_W)
            tag = bus.field("o_pte_req_tag", n, TAG_W)
            if tag in node.pte_outstanding:
                self.fail(node, f"PTE tag {tag} sent again before its response")
            if address & 7:
                self.fail(node, f"PTE address {address:#x} not 8-byte aligned")
            node.pte_outstanding[tag] = (address, cycle + self.latency())
            node.pte_log.append((cycle, "req", tag, address))

    def observe_ring(self):
        if self.ring_reset_active() and self.cycle > self.ring_reset_start:
            for node in self.nodes:
                for name in ("o_ring_valid", "o_ring_ready"):
                    if self.bus.field(name, node.index, 1):
                        self.fail(node, f"{name} high in cluster reset")

    def check_broadcast(self, origin, fence):
        # Every other node in service must have answered a drain since the fence was accepted
        for node in self.nodes:
            if node is origin:
                continue
            if node.reset_end is not None and node.reset_end >= fence["accept"]:
                continue
            if node.in_reset:
                continue
            if not any(fence["accept"] < cycle <= fence["done"] for cycle in node.drain_log):
                self.fail(origin, f"broadcast done in cycle {fence['done']} before node {node.index} "
                          "answered a drain request")


def describe(ctx):
    mode, asid, _ = satp_fields(ctx.satp)
    vmode, vasid, _ = satp_fields(ctx.vsatp)
    hmode = (ctx.hgatp >> 60) & 0xF
    return (f"priv {ctx.priv} virt {ctx.virt} data priv {ctx.data_priv} data virt {ctx.data_virt} "
            f"satp mode {mode} asid {asid:#x} vsatp mode {vmode} asid {vasid:#x} hgatp mode {hmode} "
            f"sum {ctx.sum} mxr {ctx.mxr} vs_sum {ctx.vs_sum} vs_mxr {ctx.vs_mxr}")

