"""L2 TLB unit tests. Fills are checked against page tables, the fence rule and the ports' misses."""

import json
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from tlb_l2_model import (ACCESS_READ, ACCESS_WRITE, ENTRY, FAULT, FAULT_NONE, FENCE,
                          FENCE_SFENCE_VMA, FILL_FAULT, FILL_INSTALL, FILL_RETRY, MISS, PRIV_S,
                          REGIME_SATP, REGIME_VS, Contents, PageTables, pack, unpack, width)

PARAMETERS = json.loads(os.environ["TLB_L2_PARAMETERS"])
PORTS = PARAMETERS["PORTS"]
SETS = PARAMETERS["SETS"]
WAYS = PARAMETERS["WAYS"]
SUPER_ENTRIES = PARAMETERS["SUPER_ENTRIES"]
WALKS = PARAMETERS["WALKS"]
SET_W = SETS.bit_length() - 1
MISS_W = width(MISS)
ENTRY_W = width(ENTRY)
CLOCK_NS = 10
ASIDS = [1, 2]
SUPER_REGIONS = [0x4000, 0x4001]  # 2 MiB regions; the second is split into 4 KiB pieces
L2_HIT_FILL_LIMIT = 4  # fill cycles after the miss; the refill pulse follows one cycle later
WALK_FILL_CYCLES = 3  # from the L2 taking a walk result to its fill


def page_pool():
    """4 KiB pages that crowd two sets, and pages inside the two regions."""
    pages = [(k << SET_W) | s for s in (3, 5) for k in range(1, 7)]
    for region in SUPER_REGIONS:
        pages += [(region << 9) | offset for offset in (0, 1, 7, 200)]
    return pages


def miss_key(miss):
    return (miss["vpn"], miss["regime"], miss["asid"], miss["vmid"])


class Bench:
    """Drives the L1 miss ports, a walker and the shootdown sequence, and checks every fill."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tables = PageTables(SUPER_REGIONS, SUPER_REGIONS[1:])
        self.cycle = 0
        self.sending = [None] * PORTS  # miss offered on each port
        self.outstanding = [dict() for _ in range(PORTS)]  # key -> accepted miss
        self.walks = {}  # id -> [miss, ready cycle, marked, result]
        self.done_offer = None
        self.required = {}  # translation key -> oldest version a fill may carry
        self.fence_state = "idle"
        self.fence = None
        self.fence_pending = {}
        self.fence_cycles = []
        self.fence_start = 0
        self.stats = {"install": 0, "fault": 0, "retry": 0, "fences": 0}
        self.traffic = True
        self.fences_on = True
        self.walk_log = []
        self.done_taken = None
        self.last_fill = None
        self.last_entry = None
        self.hold_until = None  # ready cycle of new walks, when a test holds them
        self.stopped_offers = 0  # cycles with a miss offered while the stop is high

    # DRIVE
    def idle_inputs(self):
        dut = self.dut
        dut.i_miss_valid.value = 0
        dut.i_miss.value = 0
        dut.i_walk_ready.value = 0
        dut.i_done_valid.value = 0
        dut.i_done_id.value = 0
        dut.i_done_marked.value = 0
        dut.i_done_fault.value = 0
        dut.i_done_gpa.value = 0
        dut.i_done_gpa_implicit.value = 0
        dut.i_done_entry.value = 0
        dut.i_fence_stop.value = 0
        dut.i_fence_mark.value = 0
        dut.i_ctx_change.value = 0
        dut.i_fence_apply.value = 0
        dut.i_fence.value = 0

    async def reset(self):
        self.dut.i_rst_n.value = 0
        self.idle_inputs()
        for _ in range(3):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    def new_miss(self, port):
        vpn = self.rng.choice(self.pool)
        asid = self.rng.choice(ASIDS)
        access = ACCESS_WRITE if self.rng.random() < 0.25 else ACCESS_READ
        miss = {"vpn": vpn, "access": access, "regime": REGIME_SATP, "priv": PRIV_S,
                "asid": asid, "vmid": 0}
        if miss_key(miss) in self.outstanding[port]:
            return None
        return miss

    def drive(self):
        dut = self.dut
        valid = 0
        word = 0
        for port in range(PORTS):
            if self.sending[port] is None and self.traffic and self.rng.random() < 0.3:
                self.sending[port] = self.new_miss(port)
            if self.sending[port] is not None:
                valid |= 1 << port
                word |= pack(MISS, self.sending[port]) << (port * MISS_W)
        dut.i_miss_valid.value = valid
        dut.i_miss.value = word

        dut.i_walk_ready.value = int(self.rng.random() < 0.7)

        if self.done_offer is None:
            ready = [w for w, walk in self.walks.items() if walk[1] <= self.cycle]
            if ready:
                walk_id = self.rng.choice(ready)
                # A directed test may have read the walk's PTEs earlier
                if self.walks[walk_id][3] is None:
                    self.walks[walk_id][3] = self.tables.walk(self.walks[walk_id][0])
                self.done_offer = walk_id
        if self.done_offer is not None:
            fault, entry = self.walks[self.done_offer][3]
            dut.i_done_valid.value = 1
            dut.i_done_id.value = self.done_offer
            dut.i_done_marked.value = int(self.walks[self.done_offer][2])
            dut.i_done_fault.value = fault
            dut.i_done_entry.value = pack(ENTRY, entry) if entry else 0
        else:
            dut.i_done_valid.value = 0

        self.drive_fence()

    def drive_fence(self):
        dut = self.dut
        mark = 0
        apply = 0
        if self.fence_state == "idle" and self.fences_on and self.rng.random() < 0.01:
            self.fence = self.random_fence()
            self.fence_state = "accept"
            self.fence_start = self.cycle
        if self.fence_state == "accept":
            mark = 1
        elif self.fence_state == "apply":
            apply = 1
        dut.i_fence_mark.value = mark
        dut.i_fence_apply.value = apply
        dut.i_fence_stop.value = int(self.fence_state != "idle")
        if self.fence_state != "idle" and any(s is not None for s in self.sending):
            self.stopped_offers += 1
        dut.i_fence.value = pack(FENCE, self.fence) if self.fence else 0

    def random_fence(self):
        choice = self.rng.randrange(4)
        vpn = self.rng.choice(self.pool)
        if choice == 3 and self.rng.random() < 0.5:
            vpn = (SUPER_REGIONS[1] << 9) | 300  # a page of the split region that no test asks
        fence = {"kind": FENCE_SFENCE_VMA, "page_valid": int(choice in (1, 3)), "page": 0,
                 "asid_valid": int(choice in (2, 3)), "asid": 0, "vmid_valid": 0, "vmid": 0}
        if fence["page_valid"]:
            fence["page"] = vpn
        if fence["asid_valid"]:
            fence["asid"] = self.rng.choice(ASIDS)
        return fence

    # SAMPLE
    def sample(self):
        dut = self.dut
        ready = int(dut.o_miss_ready.value)
        for port in range(PORTS):
            if ready >> port & 1:
                assert self.sending[port] is not None, f"port {port} taken without a miss"
                assert not (self.fence_state != "idle"), "miss taken while stopped"
                self.outstanding[port][miss_key(self.sending[port])] = self.sending[port]
                self.sending[port] = None

        if int(dut.o_walk_valid.value) and int(dut.i_walk_ready.value):
            walk_id = int(dut.o_walk_id.value)
            assert walk_id not in self.walks, f"walk {walk_id} started twice"
            miss = unpack(MISS, int(dut.o_walk_miss.value))
            ready = self.hold_until if self.hold_until is not None else self.cycle + self.rng.randrange(1, 25)
            self.walks[walk_id] = [miss, ready, False, None]
            self.walk_log.append(miss["vpn"])

        if self.done_offer is not None and int(dut.o_done_ready.value):
            del self.walks[self.done_offer]
            self.done_offer = None
            self.done_taken = self.cycle

        if int(dut.o_fill_valid.value):
            self.check_fill()
            self.last_fill = self.cycle

        self.sample_fence()

    def check_fill(self):
        dut = self.dut
        kind = int(dut.o_fill_kind.value)
        ports = int(dut.o_fill_ports.value)
        miss = unpack(MISS, int(dut.o_fill_miss.value))
        key = miss_key(miss)
        assert ports != 0, "fill to no port"
        for port in range(PORTS):
            if ports >> port & 1:
                assert key in self.outstanding[port], f"fill to port {port} without its miss {key}"
                del self.outstanding[port][key]
        if kind == FILL_INSTALL:
            self.stats["install"] += 1
            entry = unpack(ENTRY, int(dut.o_fill_entry.value))
            cut = ~0x1FF if entry["level"] else ~0
            assert entry["vpn"] == miss["vpn"] & cut, "entry of another page"
            assert entry["asid"] == miss["asid"] or entry["global_map"], "entry of another ASID"
            assert entry["vmid"] == miss["vmid"] and entry["regime"] == miss["regime"], (
                "entry of another VMID or regime")
            version = self.tables.version_of(miss, entry["ppn"])
            assert version is not None, f"physical page {entry['ppn']:#x} is no version of {key}"
            tkey = self.tables.key_of(miss)
            self.last_entry = entry
            assert version >= self.required.get(tkey, 0), (
                f"{key}: version {version} installed after a fence that required "
                f"{self.required[tkey]}")
        elif kind == FILL_FAULT:
            self.stats["fault"] += 1
            fault = unpack(FAULT, int(dut.o_fill_fault.value))
            assert fault["tag"] == pack(MISS, miss), "fault tag is not the fill's miss"
            assert fault["kind"] != FAULT_NONE, "fault fill without a fault"
        else:
            assert kind == FILL_RETRY, f"unknown fill kind {kind}"
            self.stats["retry"] += 1

    def sample_fence(self):
        dut = self.dut
        if self.fence_state == "accept":
            # Writes visible at acceptance must be seen after the L1 compare.
            for walk in self.walks.values():
                walk[2] = True
            keys = list(self.tables.version.keys())
            self.fence_pending = {k: self.tables.version[k]
                                  for k in self.tables.fence_keys(self.fence, keys)}
            self.fence_state = "wait"
        elif self.fence_state == "wait":
            if int(dut.o_idle.value):
                self.fence_state = "apply"
        elif self.fence_state == "apply":
            for k, version in self.fence_pending.items():
                self.required[k] = max(self.required.get(k, 0), version)
            self.fence_state = "inval"
        elif self.fence_state == "inval":
            if int(dut.o_fence_done.value):
                self.fence_cycles.append(self.cycle - self.fence_start)
                self.stats["fences"] += 1
                self.fence_state = "idle"
                self.fence = None
                # Software changes the tables only between fences.
                for _ in range(self.rng.randrange(3)):
                    self.tables.write(self.rng.choice(self.pool), self.rng.choice(ASIDS),
                                      self.rng)

    async def step(self):
        self.drive()
        await ReadOnly()
        self.sample()
        await RisingEdge(self.dut.i_clk)
        self.cycle += 1


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
    bench = Bench(dut, seed)
    bench.pool = page_pool()
    for vpn in bench.pool:
        for asid in ASIDS:
            bench.tables.write(vpn, asid, bench.rng)
    await bench.reset()
    return bench


async def drain(bench, limit):
    bench.traffic = False
    bench.fences_on = False
    for _ in range(limit):
        if bench.fence_state == "idle" and not any(bench.outstanding) and not bench.walks and \
                all(s is None for s in bench.sending):
            return
        await bench.step()
    left = [len(o) for o in bench.outstanding]
    raise AssertionError(f"misses still waiting after {limit} cycles: {left}")


@cocotb.test()
async def random_traffic_with_fences(dut):
    """Misses of every port, walks with random latency, page-table writes and fences of every
    scope. Every accepted miss gets exactly one fill, and no fill carries a translation older than
    a fence whose L1 compare has run."""
    bench = await start(dut, 11)
    for _ in range(12000):
        await bench.step()
    await drain(bench, 3000)
    dut._log.info("fills and fences: %s, fence cycles max %d", bench.stats,
                  max(bench.fence_cycles))
    assert bench.stats["install"] > 200 and bench.stats["fences"] > 20
    assert bench.stats["retry"] > 0 and bench.stats["fault"] > 0


async def fill_for(bench, port, vpn, asid, limit=200, vmid=0, regime=REGIME_SATP):
    """Send one miss on `port` and step until its fill; returns the cycles from the offer."""
    miss = {"vpn": vpn, "access": ACCESS_READ, "regime": regime, "priv": PRIV_S,
            "asid": asid, "vmid": vmid}
    bench.sending[port] = miss
    offered = bench.cycle
    for _ in range(limit):
        filled = miss_key(miss) in bench.outstanding[port]
        await bench.step()
        if filled and miss_key(miss) not in bench.outstanding[port]:
            return bench.cycle - 1 - offered
    raise AssertionError(f"no fill for {miss}")


@cocotb.test()
async def l2_hit_latency(dut):
    """A miss that hits the L2 is filled three cycles after it is offered, so the refill pulse
    comes four cycles after the L1's miss answer. The limit is the fifth cycle. A walk result is
    filled three cycles after the L2 takes it."""
    bench = await start(dut, 3)
    bench.traffic = False
    bench.fences_on = False
    for vpn in (bench.pool[0], (SUPER_REGIONS[0] << 9) | 7, (SUPER_REGIONS[1] << 9) | 1):
        bench.tables.invalid[bench.tables.key(vpn, 1)] = False
        installs = bench.stats["install"]
        await fill_for(bench, 0, vpn, 1)
        assert bench.stats["install"] == installs + 1, "the walk did not install"
        assert bench.last_fill == bench.done_taken + WALK_FILL_CYCLES, (
            f"walk result taken in cycle {bench.done_taken}, filled in {bench.last_fill}")
        for port in range(1, PORTS):
            cycles = await fill_for(bench, port, vpn, 1)
            dut._log.info("L2 hit on port %d, page %#x: fill %d cycles after the miss, refill "
                          "pulse %d", port, vpn, cycles, cycles + 1)
            assert cycles + 1 <= L2_HIT_FILL_LIMIT + 1, f"refill pulse {cycles + 1} cycles late"


@cocotb.test()
async def split_superpage_address_fence(dut):
    """4 KiB pieces of a 2 MiB leaf are removed by an address fence on another page of the leaf,
    which sweeps because split entries are counted."""
    bench = await start(dut, 5)
    bench.traffic = False
    bench.fences_on = False
    region = SUPER_REGIONS[1] << 9
    pieces = [region | 1, region | 7, region | 200]
    for vpn in pieces:
        bench.tables.invalid[bench.tables.key(vpn, 2)] = False
    for vpn in pieces:
        await fill_for(bench, 0, vpn, 2)
    bench.fence = {"kind": FENCE_SFENCE_VMA, "page_valid": 1, "page": region | 300,
                   "asid_valid": 0, "asid": 0, "vmid_valid": 0, "vmid": 0}
    bench.fence_state = "accept"
    bench.fence_start = bench.cycle
    bench.fences_on = False
    reads = 0
    while bench.fence_state != "idle":
        await bench.step()
        reads += int(dut.inval_read.value)
    # a sweep reads every set that holds an entry, the address path one set
    assert reads >= len({vpn % SETS for vpn in pieces}), (
        f"an address fence with split entries read {reads} sets, so it did not sweep")
    bench.walk_log.clear()
    for vpn in pieces:
        await fill_for(bench, 1, vpn, 2)
    assert sorted(bench.walk_log) == sorted(pieces), (
        f"pieces that survived the fence hit the L2: {set(pieces) - set(bench.walk_log)}")


# FILL MODEL COUNTEREXAMPLES

def read_miss(vpn, asid):
    return {"vpn": vpn, "access": ACCESS_READ, "regime": REGIME_SATP, "priv": PRIV_S, "asid": asid,
            "vmid": 0}


def page_fence(vpn, asid):
    return {"kind": FENCE_SFENCE_VMA, "page_valid": 1, "page": vpn, "asid_valid": 1, "asid": asid,
            "vmid_valid": 0, "vmid": 0}


def remap(bench, vpn, asid, vmid=0, regime=REGIME_SATP):
    """A new valid, dirty version of the page."""
    bench.tables.write(vpn, asid, bench.rng, vmid, regime)
    key = bench.tables.key(vpn, asid, vmid, regime)
    bench.tables.invalid[key] = False
    bench.tables.dirty[key] = True


async def directed(dut, seed):
    bench = await start(dut, seed)
    bench.traffic = False
    bench.fences_on = False
    return bench


async def run_fence(bench, fence, limit=2000):
    bench.fence = fence
    bench.fence_state = "accept"
    bench.fence_start = bench.cycle
    for _ in range(limit):
        if bench.fence_state == "idle":
            return
        await bench.step()
    raise AssertionError(f"fence not done after {limit} cycles")


async def held_walk(bench, port, miss, limit=100):
    """Offer `miss` and hold its walk; returns the walk's table row."""
    bench.hold_until = 1 << 40
    bench.sending[port] = miss
    for _ in range(limit):
        await bench.step()
        for walk in bench.walks.values():
            if miss_key(walk[0]) == miss_key(miss):
                bench.hold_until = None
                return walk
    raise AssertionError(f"no walk for {miss}")


@cocotb.test()
async def l2_miss_during_fence_stop(dut):
    """Misses of a remapped page offered on every port while the fence's stop is high. None is
    taken under the stop, and none fills an L1 with the old page after the compare."""
    bench = await directed(dut, 21)
    for vpn in bench.pool[:4]:
        remap(bench, vpn, 1)
        await fill_for(bench, 0, vpn, 1)
        remap(bench, vpn, 1)
        miss = read_miss(vpn, 1)
        offered = bench.stopped_offers
        bench.fence = page_fence(vpn, 1)
        bench.fence_state = "accept"
        while bench.fence_state != "idle":
            for port in range(PORTS):
                if bench.sending[port] is None and miss_key(miss) not in bench.outstanding[port]:
                    bench.sending[port] = dict(miss)
            await bench.step()
        assert bench.stopped_offers > offered, "no miss was offered under the stop"
        await drain(bench, 500)


@cocotb.test()
async def fence_against_l2_hit_in_flight(dut):
    """A page's L2 hit is in flight while a fence of that page arrives, swept over eight offsets."""
    bench = await directed(dut, 22)
    for offset in range(8):
        vpn = bench.pool[offset]
        remap(bench, vpn, 2)
        await fill_for(bench, 0, vpn, 2)
        remap(bench, vpn, 2)
        bench.sending[1] = read_miss(vpn, 2)
        for _ in range(offset):
            await bench.step()
        await run_fence(bench, page_fence(vpn, 2))
        await drain(bench, 500)
        await fill_for(bench, 2 % PORTS, vpn, 2)


@cocotb.test()
async def fence_against_walk_last_pte(dut):
    """A walk reads its last PTE, the page is remapped, and a fence arrives around the walk result,
    swept over eleven offsets. The old page never fills an L1 after the compare."""
    bench = await directed(dut, 23)
    for offset in range(-3, 8):
        vpn = bench.pool[offset + 3]
        remap(bench, vpn, 1)
        miss = read_miss(vpn, 1)
        walk = await held_walk(bench, 0, miss)
        walk[3] = bench.tables.walk(miss)
        remap(bench, vpn, 1)
        walk[1] = bench.cycle + 3 + offset
        for _ in range(3):
            await bench.step()
        await run_fence(bench, page_fence(vpn, 1))
        await drain(bench, 500)
        await fill_for(bench, 1, vpn, 1)


@cocotb.test()
async def second_port_merges_at_walk_result(dut):
    """A second port misses the page of a walk in cycles swept around the walk result's arrival. Both
    ports get exactly one fill."""
    bench = await directed(dut, 24)
    for offset in range(-3, 5):
        vpn = bench.pool[offset + 3]
        remap(bench, vpn, 2)
        miss = read_miss(vpn, 2)
        walk = await held_walk(bench, 0, miss)
        walk[1] = bench.cycle + 4
        for _ in range(4 + offset):
            await bench.step()
        bench.sending[1] = dict(miss)
        await drain(bench, 300)


@cocotb.test()
async def full_walk_table(dut):
    """With every walk held in flight, a miss of another page is answered FILL_RETRY and the ports
    keep going, instead of a stall that would deadlock the walk results."""
    bench = await directed(dut, 25)
    bench.hold_until = 1 << 40
    pages = bench.pool[:WALKS]
    for index, vpn in enumerate(pages):
        remap(bench, vpn, 1)
        bench.sending[index % PORTS] = read_miss(vpn, 1)
        for _ in range(40):
            await bench.step()
            if bench.sending[index % PORTS] is None:
                break
    for _ in range(100):
        if len(bench.walks) == WALKS:
            break
        await bench.step()
    assert len(bench.walks) == WALKS, f"{len(bench.walks)} walks in flight, expected {WALKS}"

    retries = bench.stats["retry"]
    extra = bench.pool[WALKS + 1]
    remap(bench, extra, 1)
    await fill_for(bench, PORTS - 1, extra, 1, limit=50)
    assert bench.stats["retry"] == retries + 1, "the miss that found every walk in use was not retried"
    assert len(bench.walks) == WALKS, "a walk ended while the table was held"

    bench.hold_until = None
    for walk in bench.walks.values():
        walk[1] = bench.cycle
    await drain(bench, 500)


@cocotb.test()
async def refused_miss_takes_next_free_walk(dut):
    """A miss refused by a full walk table gets the next walk that ends, although another port
    offers misses of other pages in every cycle and is back at the L2 first."""
    bench = await directed(dut, 26)
    bench.hold_until = 1 << 40
    for index, vpn in enumerate(bench.pool[:WALKS]):
        remap(bench, vpn, 1)
        bench.sending[index % PORTS] = read_miss(vpn, 1)
        for _ in range(40):
            await bench.step()
            if bench.sending[index % PORTS] is None:
                break
    for _ in range(100):
        if len(bench.walks) == WALKS:
            break
        await bench.step()
    assert len(bench.walks) == WALKS, f"{len(bench.walks)} walks in flight, expected {WALKS}"

    held = bench.pool[WALKS]
    others = bench.pool[WALKS + 1:WALKS + 9]
    for vpn in [held] + others:
        remap(bench, vpn, 1)
    retries = bench.stats["retry"]
    await fill_for(bench, 0, held, 1, limit=50)
    assert bench.stats["retry"] == retries + 1, "the miss that found every walk in use was not retried"

    # one walk ends now, and port 0 comes back eight cycles later
    first = min(bench.walks)
    bench.walks[first][1] = bench.cycle
    started = len(bench.walk_log)
    for cycle in range(300):
        if bench.sending[1] is None:
            waiting = [vpn for vpn in others if miss_key(read_miss(vpn, 1)) not in bench.outstanding[1]]
            bench.sending[1] = read_miss(waiting[cycle % len(waiting)], 1) if waiting else None
        if cycle >= 8 and bench.sending[0] is None and not bench.outstanding[0]:
            bench.sending[0] = read_miss(held, 1)
        await bench.step()
        if len(bench.walk_log) > started:
            break
    assert len(bench.walk_log) > started, "no walk started after one ended"
    assert bench.walk_log[started] == held, (
        f"the freed walk went to page {bench.walk_log[started]:#x}, not to the refused miss {held:#x}")

    bench.sending[1] = None
    bench.hold_until = None
    for walk in bench.walks.values():
        walk[1] = bench.cycle
    await drain(bench, 1000)


# ADDRESS SPACES

@cocotb.test()
async def one_page_in_several_contexts(dut):
    """A 4 KiB page and a 2 MiB superpage are walked and installed in two ASIDs and in two VMIDs.
    Every later lookup of them on every port hits the L2 within the hit latency and gets the
    physical page of its own address space."""
    bench = await directed(dut, 27)
    contents = Contents(SETS, WAYS, SUPER_ENTRIES)
    contexts = [(REGIME_SATP, 1, 0), (REGIME_SATP, 2, 0), (REGIME_VS, 1, 1), (REGIME_VS, 1, 2)]
    region = SUPER_REGIONS[0] << 9
    pages = [(bench.pool[0], bench.pool[0]), (region | 7, region | 200)]  # installed, looked up

    # install
    for vpn, _ in pages:
        for regime, asid, vmid in contexts:
            remap(bench, vpn, asid, vmid, regime)
            started = len(bench.walk_log)
            await fill_for(bench, 0, vpn, asid, vmid=vmid, regime=regime)
            assert len(bench.walk_log) == started + 1, (
                f"page {vpn:#x} of {regime, asid, vmid} did not walk")
            miss = {"vpn": vpn, "regime": regime, "asid": asid, "vmid": vmid}
            contents.install(bench.tables.key_of(miss), bench.last_entry)

    # look up
    for port in range(PORTS):
        for _, vpn in pages:
            for regime, asid, vmid in contexts:
                miss = {"vpn": vpn, "regime": regime, "asid": asid, "vmid": vmid}
                key = bench.tables.key_of(miss)
                assert contents.lookup(key, vpn) is not None, "the model expects no hit"
                ppn = bench.tables.ppn(vpn, key, bench.tables.version[key])
                started = len(bench.walk_log)
                cycles = await fill_for(bench, port, vpn, asid, vmid=vmid, regime=regime)
                where = f"port {port}, page {vpn:#x} of {regime, asid, vmid}"
                assert len(bench.walk_log) == started, f"{where}: missed the L2 and walked"
                assert cycles <= L2_HIT_FILL_LIMIT, (
                    f"{where}: filled {cycles} cycles after the miss")
                assert bench.last_entry["ppn"] == ppn, (
                    f"{where}: physical page {bench.last_entry['ppn']:#x}, expected {ppn:#x}")
