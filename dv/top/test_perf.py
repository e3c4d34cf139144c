import os
import random
import sys
import time
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from env import MemOp  # noqa: E402
from env.config import LINE_BYTES, LOAD, PAGE_BYTES, STA, STD  # noqa: E402
from env.core import SQ_KINDS  # noqa: E402
from env.model import overlap  # noqa: E402
from env.streams import static_pair_loop  # noqa: E402
from scripted import EAGER, scripted_env  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_MS = 10

# TARGETS OF THE REQUIREMENTS
LOAD_TO_USE = 4
LOADS_PER_CYCLE = {"large": 1.8, "small": 0.9}
STORES_PER_CYCLE = {"large": 0.9}
FLUSHES_PER_1000_LOADS = 1.0
OLDEST_LOAD_MARGIN = 24

BASE = 0x8000_0000

# KNOWN ISSUES
# Targets this release misses, listed in the README. These tests still run and
# must still fail on their target; a pass is reported as an error, so the list
# is kept current.
KNOWN_ISSUES = {}


class TargetMissed(Exception):
    """A measured figure misses its target. Raised instead of an assertion so
    that a known miss cannot hide a failed value check."""


def known_issue(name):
    return (TargetMissed,) if (name, BUILD) in KNOWN_ISSUES else ()


def check_target(met, message):
    if not met:
        raise TargetMissed(message)


class FullWidth:
    """Random source of the core stub that always sends and retires groups of the widest size."""

    def __init__(self, rng, widths):
        self.rng = rng
        self.widths = set(widths)

    def randint(self, low, high):
        if low == 1 and high in self.widths:
            return high
        return self.rng.randint(low, high)

    def __getattr__(self, name):
        return getattr(self.rng, name)


def make(dut, seed, knobs=None, full_width=False):
    """With `full_width` the stub sends and retires four micro-ops a cycle and splits every store
    whose STA falls in lane 3, as rename may."""
    knobs = (knobs or EAGER).but()
    if full_width:
        knobs.store_split_rate = 1.0
    env, core, recorder = scripted_env(dut, BUILD, seed, knobs, log=dut._log)
    if full_width:
        core.rng = FullWidth(core.rng, (knobs.alloc_width, knobs.retire_width))
    return env, core, recorder


def figure(dut, name, text):
    dut._log.info("FIGURE %s %s: %s", name, BUILD, text)


def region(first_set, count, tag, base=BASE):
    """`count` lines on consecutive sets, all on page `tag`."""
    return [base + tag * PAGE_BYTES + ((first_set + k) % 64) * LINE_BYTES for k in range(count)]


async def warm(env, lines):
    env.core.clear_script()
    await env.run([MemOp("load", line, 3) for line in lines])
    await env.idle(16)


# LOAD-TO-USE

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def load_to_use_hit(dut):
    """Issue to data of L1-hit loads on every pipe, every size, against 4 cycles (wakeup at issue plus 3)."""
    env, core, recorder = make(dut, 31)
    await env.start()
    lines = region(4, 8, 1)
    await warm(env, lines)
    seen = []
    for pipe in range(env.cfg.load_pipes):
        ops = [MemOp("load", line + 8 * k, k % 4, ext=k % 3) for k, line in enumerate(lines)]
        core.clear_script()
        for k in range(len(ops)):
            core.issue(k, LOAD, 2 * k, pipe)
        results = await env.run(ops)
        for result in results:
            assert result.value == result.expect.value
            assert result.wakeups[0] == result.issue + 3 and not result.cancels, (
                f"pipe {pipe}: wakeups {result.wakeups}, cancels {result.cancels}, issue {result.issue}")
            seen.append(result.load_to_use)
    figure(dut, "load_to_use_hit", f"{max(seen)} cycles worst, {min(seen)} best over {len(seen)} loads "
                                   f"(target {LOAD_TO_USE})")
    assert max(seen) <= LOAD_TO_USE


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def load_to_use_forward(dut):
    """Issue to data of loads fully covered by an older store with data, against 4 cycles."""
    env, core, recorder = make(dut, 32)
    await env.start()
    lines = region(12, 4, 2)
    await warm(env, lines)
    shapes = [((0, 3), (0, 3)), ((0, 3), (4, 2)), ((0, 3), (7, 0)), ((2, 1), (2, 1)), ((4, 2), (6, 1))]
    seen = []
    for pipe in range(env.cfg.load_pipes):
        for (store_offset, store_size), (load_offset, load_size) in shapes:
            line = lines[len(seen) % len(lines)]
            core.clear_script()
            core.issue(0, STA, 0)
            core.issue(0, STD, 0)
            core.issue(1, LOAD, 3, pipe)
            core.hold(0, 40)
            results = await env.run([MemOp("store", line + store_offset, store_size, data=0x8192A3B4C5D6E7F8),
                                     MemOp("load", line + load_offset, load_size, ext=1)])
            load = results[1]
            assert load.value == load.expect.value
            assert load.wakeups[0] == load.issue + 3 and not load.cancels, (
                f"pipe {pipe}: wakeups {load.wakeups}, cancels {load.cancels}, issue {load.issue}")
            seen.append(load.load_to_use)
    figure(dut, "load_to_use_forward", f"{max(seen)} cycles worst, {min(seen)} best over {len(seen)} loads "
                                       f"(target {LOAD_TO_USE})")
    assert max(seen) <= LOAD_TO_USE


# THROUGHPUT

def aliasing_stream(rng, count, load_lines, store_lines, alias_rate=0.2, load_share=2 / 3, recur=None):
    """Loads and stores to warm lines, `alias_rate` of the loads reading a recent store's bytes.

    Independent loads and stores use separate lines, so the only loads that
    meet a store are the aliasing ones. With `recur` the program is a loop
    of that many operations, whose PCs and aliasing pairs repeat every
    iteration while the addresses move on. There every store's address
    waits for the load before it, as a pointer would, so the aliasing load
    is ready before its store's STA.
    """
    ops = []
    stores = []
    body = None
    if recur:
        body = []
        for k in range(recur):
            if rng.random() < load_share or not body or body[-1][0] != "load":
                near_store = any(kind == "store" for kind, _ in body[-4:])
                body.append(("load", near_store and rng.random() < alias_rate))
            else:
                body.append(("store", False))
    for i in range(count):
        dep = None
        if body is not None:
            kind, alias = body[i % len(body)]
            pc = 0x2000 + 4 * (i % len(body))
            if kind == "store":
                dep = i - 1
        else:
            kind = "load" if rng.random() < load_share else "store"
            alias = kind == "load" and bool(stores) and rng.random() < alias_rate
            pc = 0x2000 + 4 * (i % 1024)
        if kind == "store":
            addr = rng.choice(store_lines) + 8 * rng.randrange(8)
            op = MemOp("store", addr, 3, data=rng.getrandbits(64), dep=dep, pc=pc)
            stores.append((i, op))
        elif alias:
            recent = [op for index, op in stores[-4:] if i - index <= 8] or [stores[-1][1]]
            store = recent[-1] if body is not None else rng.choice(recent)
            size = rng.choice((2, 3))
            offset = rng.randrange(0, 8, 1 << size)
            op = MemOp("load", store.addr + offset, size, ext=1, pc=pc)
        else:
            op = MemOp("load", rng.choice(load_lines) + 8 * rng.randrange(8), 3, pc=pc)
        ops.append(op)
    return ops


def stall_shares(env, recorder, start):
    """Shares of the cycles since `start` in which a port or a queue held the stream back."""
    cycles = [obs for c, obs in recorder.obs.items() if c >= start]
    pipes = env.cfg.load_pipes
    share = lambda count: f"{100 * count / len(cycles):.1f}%"
    not_ready = sum(pipes - sum(obs.ld_ready) for obs in cycles) / pipes
    return (f"load issue ready low {share(not_ready)}, STA ready low "
            f"{share(sum(not obs.sta_ready for obs in cycles))}, LQ full "
            f"{share(sum(obs.lq_free == 0 for obs in cycles))}, SQ full "
            f"{share(sum(obs.sq_free == 0 for obs in cycles))} of the cycles")


def predictor_figures(env, before, loads):
    """Replays, holds and allocation stalls since the counters were `before`."""
    counters = env.counters
    replays = (counters.replays - before["replays"]) / loads
    held = counters.held_load_cycles - before["held_load_cycles"]
    stalls = counters.alloc_stall_cycles - before["alloc_stall_cycles"]
    return (f"{replays:.3f} replay passes per load, {held / loads:.3f} held cycles per load, "
            f"{stalls} allocation-stall cycles (longest run {counters.longest_alloc_stall})")


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms", expect_error=known_issue("throughput_aliasing_stream"))
async def throughput_aliasing_stream(dut):
    """Loads and stores a cycle on a 10,000-op L1-hit stream with 20% aliasing pairs, and replays per load.

    The core stub allocates and retires four micro-ops a cycle and issues
    each micro-op in the cycle after its allocation. The measured run splits
    a store whose STA falls in lane 3 across two groups, and the same
    stream is run again with every store in one group, reported only.
    """
    rng = random.Random(33)
    env, core, recorder = make(dut, 33, full_width=True)
    await env.start()
    load_lines = region(0, 64, 3)
    store_lines = region(0, 64, 4)
    await warm(env, load_lines + store_lines)
    ops = aliasing_stream(rng, 10_000, load_lines, store_lines)
    loads = sum(op.is_load for op in ops)
    stores = len(ops) - loads
    before = env.counters.as_dict()
    start = env.cycle
    core.clear_script()
    await env.run(ops)
    cycles = env.cycle - start
    load_rate, store_rate = loads / cycles, stores / cycles
    replays = (env.counters.replays - before["replays"]) / loads
    flushes = env.counters.order_flushes - before["order_flushes"]
    figure(dut, "throughput_aliasing_stream", stall_shares(env, recorder, start))
    figure(dut, "throughput_aliasing_stream", predictor_figures(env, before, loads))
    figure(dut, "throughput_aliasing_stream",
           f"{load_rate:.3f} loads and {store_rate:.3f} stores a cycle ({loads} loads, {stores} stores, "
           f"{cycles} cycles), {replays:.3f} replay passes per load, {flushes} ordering flushes "
           f"(targets {LOADS_PER_CYCLE[BUILD]} loads" +
           (f", {STORES_PER_CYCLE[BUILD]} stores)" if BUILD in STORES_PER_CYCLE else ")"))

    # The same stream with every store in one group. Its loads have PCs of
    # their own, so that the predictor starts from the same state.
    unsplit = [replace(op, pc=op.pc + 0x10_0000) for op in ops]
    env.knobs.store_split_rate = 0.0
    flushes_before = env.counters.order_flushes
    start = env.cycle
    await env.run(unsplit)
    cycles = env.cycle - start
    env.knobs.store_split_rate = 1.0
    figure(dut, "throughput_aliasing_stream",
           f"without split stores {loads / cycles:.3f} loads and {stores / cycles:.3f} stores a cycle, "
           f"{env.counters.order_flushes - flushes_before} ordering flushes")

    # The same run without aliasing shows what the core stub and the pipes can carry
    ops = aliasing_stream(rng, 10_000, load_lines, store_lines, alias_rate=0.0)
    replays_before = env.counters.replays
    start = env.cycle
    await env.run(ops)
    cycles = env.cycle - start
    plain = sum(op.is_load for op in ops) / cycles
    plain_replays = (env.counters.replays - replays_before) / sum(op.is_load for op in ops)
    figure(dut, "throughput_aliasing_stream", f"without aliasing {plain:.3f} loads and "
                                              f"{(len(ops) - plain * cycles) / cycles:.3f} stores a cycle, "
                                              f"{plain_replays:.3f} replay passes per load")
    figure(dut, "throughput_aliasing_stream", stall_shares(env, recorder, start))

    check_target(load_rate >= LOADS_PER_CYCLE[BUILD], f"{load_rate:.3f} loads a cycle")
    if BUILD in STORES_PER_CYCLE:
        check_target(store_rate >= STORES_PER_CYCLE[BUILD], f"{store_rate:.3f} stores a cycle")


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms", expect_error=known_issue("ordering_flush_rate"))
async def ordering_flush_rate(dut):
    """Ordering flushes per 1,000 loads after the first 1,000 ops of a loop with recurring aliasing pairs.

    About one op a cycle is allocated, so neither build's load pipes are
    backed up, and every micro-op issues in the cycle after its allocation.
    An aliasing load then issues together with its store's STA, and only a
    prediction can hold it.
    """
    rng = random.Random(34)
    env, core, recorder = make(dut, 34, EAGER.but(alloc_width=2))
    await env.start()
    load_lines = region(0, 32, 5)
    store_lines = region(32, 32, 5)
    await warm(env, load_lines + store_lines)
    body = 12
    ops = aliasing_stream(rng, 4_000, load_lines, store_lines, alias_rate=0.5, load_share=0.5, recur=body)
    split = -(-1000 // body) * body
    training, measured = ops[:split], ops[split:]
    for op in measured:
        op.dep = None if op.dep is None else op.dep - split
    core.clear_script()
    training_flushes = env.counters.order_flushes
    await env.run(training)
    training_flushes = env.counters.order_flushes - training_flushes
    before = env.counters.as_dict()
    loads = sum(op.is_load for op in measured)
    await env.run(measured)
    flushes = env.counters.order_flushes - before["order_flushes"]
    rate = 1000 * flushes / loads
    figure(dut, "ordering_flush_rate", f"{rate:.1f} ordering flushes per 1,000 loads after {split} ops "
                                       f"({flushes} over {loads} loads, target below {FLUSHES_PER_1000_LOADS:g}), "
                                       f"{training_flushes} in the first {split} ops")
    figure(dut, "ordering_flush_rate", predictor_figures(env, before, loads))
    check_target(rate < FLUSHES_PER_1000_LOADS, f"{rate:.1f} ordering flushes per 1,000 loads")


# OLDEST-LOAD LATENCY

@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms", expect_error=known_issue("oldest_load_latency"))
async def oldest_load_latency(dut):
    """Latency of the oldest unfinished load on a miss, against L2 latency plus 24.

    Sixteen sets are filled with dirty lines, then loads to new lines in
    those sets issue in a random order: younger misses take the MSHRs, every
    victim is dirty and the fills come back to back. A load's latency runs
    from the later of its issue and the cycle every older load had
    completed to its data.
    """
    latency = 30
    knobs = EAGER.but(l2_latency=(latency, latency), l2_wback_latency=(4, 12), oldest_first_rate=0.0,
                      issue_delay=(1, 12))
    rng = random.Random(35)
    env, core, recorder = make(dut, 35, knobs)
    await env.start()
    ways = env.cfg.l1d_ways
    sets = list(range(8, 24))
    resident = [line for tag in range(1, ways + 1) for line in region(sets[0], len(sets), tag)]
    await warm(env, resident)
    core.clear_script()
    await env.run([MemOp("store", line + 8 * rng.randrange(8), 3, data=rng.getrandbits(64)) for line in resident])
    await env.idle(80)

    misses = [line + 8 * rng.randrange(8) for tag in range(20, 26) for line in region(sets[0], len(sets), tag)]
    core.clear_script()
    results = await env.run([MemOp("load", address, 3) for address in misses])
    worst = (0, None)
    latencies = []
    finished = 0
    for index, result in enumerate(results):
        assert result.value == result.expect.value
        start = max(result.issue, finished)
        latencies.append(result.data - start)
        worst = max(worst, (result.data - start, index))
        finished = max(finished, result.data)
    bound = latency + OLDEST_LOAD_MARGIN
    over = sum(value > bound for value in latencies)
    slow = results[worst[1]]
    line = env.pages.translate(slow.op.addr) >> 6
    requests = [c for c, _, addr in recorder.requests() if addr == line]
    dut._log.info("slowest load %d: issue %d, wakeups %s, data %d, request for its line at %s, "
                  "older loads done at %d", worst[1], slow.issue, slow.wakeups, slow.data, requests,
                  max([r.data for r in results[:worst[1]]], default=0))
    figure(dut, "oldest_load_latency",
           f"worst {worst[0]} cycles (load {worst[1]}), {over} of {len(latencies)} loads over the bound, "
           f"L2 latency {latency}, {env.counters.l2_writebacks} writebacks, {env.counters.held_load_cycles} "
           f"held load-cycles (target {bound})")
    check_target(worst[0] <= bound, f"oldest load took {worst[0]} cycles")


# STORES TO LINES NOT IN THE L1

@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms")
async def store_miss_stream(dut):
    """Stores a cycle on streams of doubleword stores to lines that are not in the L1.

    One stream writes one doubleword of each of 400 lines, the other eight
    doublewords of each of 64 lines in address order, as a memset would.
    The core stub allocates four micro-ops a cycle, splits stores across
    groups as rename may and issues each micro-op in the cycle after its
    allocation, with L2 latency 30. The count runs from the first
    allocation to the last retire, and the figure also gives the cycles
    until every store has left the SQ. The requirements give no target for
    stores that miss, so the figure is only reported. Every store must
    reach memory with the model's value.
    """
    latency = 30
    env, core, recorder = make(dut, 39, EAGER.but(l2_latency=(latency, latency)), full_width=True)
    await env.start()
    rng = random.Random(39)
    shapes = (
        ("one doubleword a line", [line + 8 * rng.randrange(8) for tag in range(8, 15)
                                   for line in region(0, 64, tag)][:400]),
        ("eight doublewords a line", [line + 8 * k for line in region(0, 64, 20) for k in range(8)]),
    )
    for name, addresses in shapes:
        await env.reset()
        ops = [MemOp("store", address, 3, data=rng.getrandbits(64)) for address in addresses]
        core.clear_script()
        recorder.forget(env.cycle)
        start = env.cycle
        results = await env.run(ops)
        cycles = env.cycle - start
        while recorder.obs[env.cycle - 1].sq_free != env.cfg.sq_entries:
            await env.idle(1)
        drained = env.cycle - 1
        assert all(result.done and result.cause is None for result in results)
        reads = sum(1 for c, opcode, _ in recorder.requests(start))
        figure(dut, "store_miss_stream", f"{name}: {len(ops) / cycles:.3f} stores a cycle ({len(ops)} stores, "
                                         f"{cycles} cycles to the last retire, {drained - start} until the SQ is "
                                         f"empty), {reads} requests on A, L2 latency {latency} (no target)")
        await env.check_memory()


# LOOP WITH STATIC ALIASING PAIRS

class StreamProfile:
    """Allocation stalls and ordering flushes of one program, from the core stub's own decisions.

    A cycle in which the stub had micro-ops left but sent fewer than four is
    put down to what stopped the group. Both free counts at zero while the
    LQ has unused entries is taken as predictor training, the same rule as
    the environment's own counter.

    Each load-port slot is counted as an issue, or as idle because the port
    was not ready, in or within three cycles after an ordering flush, with
    only held loads ready, or with no load ready.

    Each ordering flush is timed from the issue of the store that it names
    (the older overlapping store whose STA completed last before the
    request) to the request, to the flush and to the cycle in which rename
    has sent again every micro-op that the flush removed.
    """

    REASONS = ("training", "LQ full", "SQ full", "store split", "ROB window")
    SLOTS = ("issued", "port not ready", "within 3 cycles of an ordering flush", "only held loads",
             "no load ready")

    def __init__(self, env):
        self.env = env
        self.core = env.core
        self.sb = env.sb
        self.counts = dict.fromkeys(self.REASONS, 0)
        self.longest_training = 0
        self.flushed = []         # op index of each ordering flush's load
        self.flush_cycles = []    # cycle of each ordering flush
        self.costs = []           # (STA issue, request, flush, refilled, micro-ops removed) per ordering flush
        self._run = 0
        self._request = None      # (load, cycle) of the pending ordering-flush request
        self._refill = None       # [slot to reach, STA issue, request, flush, removed]
        self.issued = []          # every load issued by the scheduler
        self.issued_stas = []     # every STA issued by the scheduler
        self.slots = dict.fromkeys(self.SLOTS, 0)
        self.held_idle = []       # held loads of each idle slot that had only held loads

    def __enter__(self):
        core = self.core
        build_group, flush, commit = core._build_group, core._flush, core.commit
        order_request = self.sb._order_request
        pick_issue = core._pick_issue

        def counted_pick(c, obs, flush_seq):
            picks = pick_issue(c, obs, flush_seq)
            self._slots(c, obs, picks)
            return picks

        def counted_group(c, obs, flushing):
            group = build_group(c, obs, flushing)
            self._count(obs, group)
            return group

        def counted_flush(c, seq, reason, subject):
            if reason == "order":
                self.flushed.append(subject.index)
                self.flush_cycles.append(c)
                self._flush_started(c, seq, subject)
            flush(c, seq, reason, subject)

        def timed_commit(c, post):
            commit(c, post)
            pending = self._refill
            if pending is not None and core.ptr >= pending[0]:
                self.costs.append((pending[1], pending[2], pending[3], c, pending[4]))
                self._refill = None

        def timed_request(c, obs, core_):
            order_request(c, obs, core_)
            if core_.order is not None and (self._request is None or self._request[0] is not core_.order):
                self._request = (core_.order, c)

        core._build_group = counted_group
        core._pick_issue = counted_pick
        core._flush = counted_flush
        core.commit = timed_commit
        self.sb._order_request = timed_request
        return self

    def __exit__(self, *exc):
        del self.core._build_group
        del self.core._pick_issue
        del self.core._flush
        del self.core.commit
        del self.sb._order_request

    def _slots(self, c, obs, picks):
        core = self.core
        load_picks, sta, _ = picks
        if sta is not None:
            self.issued_stas.append(sta)
        waiting = [uop for uop in core.waiting
                   if uop.kind == LOAD and uop not in load_picks and core._eligible(uop, c)]
        held = [uop for uop in waiting if (obs.lq_hold >> uop.lq) & 1]
        after_flush = bool(self.flush_cycles) and c - self.flush_cycles[-1] <= 3
        for pipe, uop in enumerate(load_picks):
            if uop is not None:
                self.issued.append(uop)
                reason = "issued"
            elif not obs.ld_ready[pipe]:
                reason = "port not ready"
            elif after_flush or obs.order_valid:
                reason = "within 3 cycles of an ordering flush"
            elif held:
                reason = "only held loads"
                self.held_idle.extend(held)
            else:
                reason = "no load ready"
            self.slots[reason] += 1

    def slot_text(self, ops, window):
        """Load-port slots by use, and whether the held loads of idle slots read one of the last `window` stores."""
        removed = sum(uop.removed is not None for uop in self.issued)
        parts = ", ".join(f"{self.slots[reason]} {reason}" for reason in self.SLOTS[1:])
        recent = {}
        stores = []
        for index, op in enumerate(ops):
            if op.is_store:
                stores.append(op.addr & ~7)
            else:
                recent[index] = (op.addr & ~7) in stores[-window:]
        aliasing = sum(recent.get(uop.index, False) for uop in self.held_idle)
        stas_removed = sum(uop.removed is not None for uop in self.issued_stas)
        return (f"load-port slots: {self.slots['issued']} issued ({removed} of loads that a flush removed), "
                f"idle {parts}; held loads summed over the idle slots with only held loads, {aliasing} aliasing "
                f"and {len(self.held_idle) - aliasing} not; {len(self.issued_stas)} STAs issued ({stas_removed} that a "
                f"flush removed)")

    def _flush_started(self, c, seq, load):
        core = self.core
        request = self._request[1] if self._request is not None and self._request[0] is load else c
        stores = [s for s in core.stores
                  if load.expect.pa is not None and s.seq < load.seq and s.removed is None and s.cmpl is not None and s.expect.cause is None
                  and load.data <= s.cmpl <= request
                  and overlap(s.expect.pa, s.op.size, load.expect.pa, load.op.size)]
        sta_issue = max(stores, key=lambda s: s.cmpl).issue if stores else None
        removed = sum(1 for uop in core.rob if uop.seq >= seq)
        # A flush before the window has refilled ends the count of the one before
        if self._refill is not None:
            pending = self._refill
            self.costs.append((pending[1], pending[2], pending[3], c, pending[4]))
        self._refill = [core.ptr, sta_issue, request, c, removed]

    def _count(self, obs, group):
        core = self.core
        training = obs.lq_free == 0 and obs.sq_free == 0 and core.lq_live < self.env.cfg.lq_entries
        self._run = self._run + 1 if training else 0
        self.longest_training = max(self.longest_training, self._run)
        waiting = core.ptr + len(group)
        if len(group) >= 4 or waiting >= len(core.slots):
            return
        kind = core.slots[waiting][1]
        loads = sum(entry[2] == LOAD for entry in group)
        stores = sum(entry[2] in SQ_KINDS for entry in group)
        if training:
            reason = "training"
        elif kind == LOAD and loads >= obs.lq_free:
            reason = "LQ full"
        elif kind in SQ_KINDS and stores >= obs.sq_free:
            reason = "SQ full"
        elif kind == STA and len(group) == 3:
            reason = "store split"
        else:
            reason = "ROB window"
        self.counts[reason] += 1

    def stall_text(self):
        blocked = sum(self.counts[reason] for reason in self.REASONS[:3])
        parts = ", ".join(f"{self.counts[reason]} {reason}" for reason in self.REASONS[:3])
        return (f"{blocked} allocation-stall cycles ({parts}; longest training run {self.longest_training}), "
                f"{self.counts['store split']} cycles with a store held for the next group, "
                f"{self.counts['ROB window']} at the ROB window")

    def flush_text(self):
        """Ordering-flush cost in cycles, summed over the flushes of the program."""
        timed = [cost for cost in self.costs if cost[0] is not None]
        if not self.costs:
            return "no ordering flush"
        lsu = sum(request - issue for issue, request, _, _, _ in timed)
        rob = sum(flush - request for _, request, flush, _, _ in self.costs)
        refill = sum(refilled - flush for _, _, flush, refilled, _ in self.costs)
        whole = sum(refilled - issue for issue, _, _, refilled, _ in timed)
        removed = sum(cost[4] for cost in self.costs)
        worst_lsu = max((request - issue for issue, request, _, _, _ in timed), default=0)
        return (f"{len(self.costs)} ordering flushes ({len(timed)} named a store) cost {whole} cycles from the "
                f"store's STA issue to the refilled window: STA issue to flush request {lsu} (the LSU's share, "
                f"at most {worst_lsu} a flush), request to flush {rob}, flush to the last removed micro-op sent "
                f"again {refill}; {removed} micro-ops removed and sent again, {removed / 4:.0f} allocation cycles "
                f"at four a cycle")


def replay_split(ops, results, window):
    """Replay passes per load, by what the load meets among the last `window` stores.

    An aliasing load reads a store's doubleword. A page-offset load reads a
    doubleword at the page offset of a store on another page.
    """
    groups = {"aliasing": [0, 0], "page offset": [0, 0], "other": [0, 0]}
    stores = []
    for op, result in zip(ops, results):
        if op.is_store:
            stores.append(op.addr)
            continue
        recent = stores[-window:]
        dword = op.addr & ~7
        if dword in recent:
            group = groups["aliasing"]
        elif any((dword ^ address) % PAGE_BYTES == 0 for address in recent):
            group = groups["page offset"]
        else:
            group = groups["other"]
        group[0] += 1
        group[1] += max(0, len(result.wakeups) - 1)
    return ", ".join(f"{name} {replays / max(1, loads):.3f} ({loads} loads)"
                     for name, (loads, replays) in groups.items())


def loop_misses(load_rate, store_rate, rate):
    """The loop targets that one run misses, as text, empty when it meets them all."""
    short = []
    if load_rate < LOADS_PER_CYCLE[BUILD]:
        short.append(f"{load_rate:.3f} loads a cycle")
    if BUILD in STORES_PER_CYCLE and store_rate < STORES_PER_CYCLE[BUILD]:
        short.append(f"{store_rate:.3f} stores a cycle")
    if rate >= FLUSHES_PER_1000_LOADS:
        short.append(f"{rate:.3f} ordering flushes per 1,000 loads")
    return ", ".join(short)


def loop_targets():
    stores = f" and {STORES_PER_CYCLE[BUILD]} stores" if BUILD in STORES_PER_CYCLE else ""
    return (f"{LOADS_PER_CYCLE[BUILD]} loads{stores} a cycle or at or above {FLUSHES_PER_1000_LOADS:g} "
            f"ordering flush per 1,000 loads")


LOOP_BODIES = (64, 256, 1024)
LOOP_SEEDS = (36, 37, 38, 39)
LOOP_OPS = 10_000
FLUSHES_COUNTED_FROM = 1_000  # ops before this one train the predictor
LOOP_LOAD_LINES = region(0, 64, 3)
LOOP_STORE_LINES = region(0, 64, 4)


async def loop_env(dut, body, load_oldest_first=None):
    """A started environment whose core stub sends, issues and retires as the loop tests define."""
    knobs = EAGER.but(sta_delay=(2, 2), load_oldest_first_rate=load_oldest_first)
    env, core, recorder = make(dut, body, knobs, full_width=True)
    await env.start()
    return env, recorder


def loop_stream(seed, body, pc_base):
    return static_pair_loop(random.Random(seed), LOOP_OPS, body, LOOP_LOAD_LINES, LOOP_STORE_LINES,
                            recent_stores=4, pc_base=pc_base)


async def loop_run(dut, env, recorder, name, seed, ops, body, label, warm_up=None, counts=None):
    """One run of the loop from a reset, with the figures it prints.

    Returns loads and stores a cycle and the ordering flushes per 1,000
    loads from op 1,000 on. Those count the loads of ops 1,000 onwards once
    each, however often a flush sends one again, and the ordering flushes
    whose flushed-from load is one of them. `warm_up` replaces the loads of
    the loop lines after the reset, and `counts` is filled with the flush
    and load counts behind the rates.
    """
    core = env.core
    clock = time.monotonic()
    await env.reset()
    if warm_up is None:
        await warm(env, LOOP_LOAD_LINES + LOOP_STORE_LINES)
    else:
        await warm_up(env)
    loads = sum(op.is_load for op in ops)
    stores = len(ops) - loads

    core.clear_script()
    recorder.forget(env.cycle)
    before = env.counters.as_dict()
    start = env.cycle
    with StreamProfile(env) as profile:
        results = await env.run(ops)
    cycles = env.cycle - start
    wrong = [k for k, result in enumerate(results) if result.op.is_load and result.value != result.expect.value]
    assert not wrong, f"seed {seed} {label}: loads {wrong[:8]} returned other values than the model's"

    load_rate, store_rate = loads / cycles, stores / cycles
    counters = env.counters
    flushes = counters.order_flushes - before["order_flushes"]
    replays = (counters.replays - before["replays"]) / loads
    held = (counters.held_load_cycles - before["held_load_cycles"]) / loads
    first_pass = sum(index < body for index in profile.flushed)
    repeats = len(profile.flushed) - len({ops[index].pc for index in profile.flushed})
    first_flush = min(profile.flushed, default=len(ops))
    carried = sum(result.held > 0 for result in results[:first_flush] if result.op.is_load)
    late = [index for index in profile.flushed if index >= FLUSHES_COUNTED_FROM]
    late_loads = sum(op.is_load for op in ops[FLUSHES_COUNTED_FROM:])
    early_pcs = {ops[index].pc for index in profile.flushed if index < FLUSHES_COUNTED_FROM}
    late_new = sum(ops[index].pc not in early_pcs for index in late)
    rate = 1000 * len(late) / late_loads
    if counts is not None:
        counts.update(cycles=cycles, flushes=flushes, late_flushes=len(late), late_loads=late_loads)

    where = f"seed {seed} {label}"
    figure(dut, name, f"{where}: {load_rate:.3f} loads and {store_rate:.3f} stores a cycle ({loads} "
                      f"loads, {stores} stores, {cycles} cycles), {flushes} ordering flushes "
                      f"({first_pass} in the first iteration, {repeats} of a load PC flushed before), "
                      f"{replays:.3f} replay passes per load, "
                      f"{held:.3f} held cycles per load")
    figure(dut, name, f"{where}: {profile.stall_text()}")
    figure(dut, name, f"{where}: {profile.flush_text()}")
    figure(dut, name, f"{where}: {profile.slot_text(ops, 4)}")
    figure(dut, name, f"{where}: replay passes per load, {replay_split(ops, results, env.cfg.sq_entries)}")
    figure(dut, name, f"{where}: {stall_shares(env, recorder, start)}")
    figure(dut, name, f"{where}: {rate:.2f} ordering flushes per 1,000 loads from op {FLUSHES_COUNTED_FROM:,} "
                      f"({len(late)} over {late_loads} loads, {late_new} of a load PC not flushed before op "
                      f"{FLUSHES_COUNTED_FROM:,}; flushed ops {late}), target below {FLUSHES_PER_1000_LOADS:g}")
    late_pcs = []
    for pc in dict.fromkeys(ops[index].pc for index in late):
        times = [(index, c - start) for index, c in zip(profile.flushed, profile.flush_cycles) if ops[index].pc == pc]
        late_pcs.append(f"{pc:#x} (body op {times[0][0] % body}, {len(times)} flushes, first at op {times[0][0]}, "
                        f"cycle {times[0][1]})")
    if late_pcs:
        figure(dut, name, f"{where}: load PCs flushed from op {FLUSHES_COUNTED_FROM:,}: {', '.join(late_pcs)}")
    figure(dut, name, f"{where}: {carried} loads held before the first ordering flush, "
                      f"{time.monotonic() - clock:.1f} s wall time")
    return load_rate, store_rate, rate


async def loop_static_pairs(dut, body):
    """Loads and stores a cycle and ordering flushes per 1,000 loads on a loop whose aliasing pairs are fixed by PC.

    Each seed draws 10,000 ops of a loop with two loads to a store. A fifth
    of the body's loads read a store among the last four before them in the
    body, the PCs are fixed by position in the body and every line is warm.
    The core stub allocates four micro-ops a cycle, sending a store's STD at
    the start of the next group when its STA falls in lane 3, and retires
    four a cycle. Loads and STDs are ready in the cycle after their
    allocation and STAs two cycles after it, and every port takes its oldest
    ready micro-op. Throughput counts from the first op, so the predictor's
    training is part of every run, and ordering flushes count from op 1,000
    on. Both targets are checked on every seed.

    A second run of each seed keeps every store in one group, which leaves
    lane 3 empty in front of such a store, and is reported only.
    """
    name = f"throughput_loop_static_pairs_{body}"
    env, recorder = await loop_env(dut, body)
    missed = []
    rates = []
    started = time.monotonic()
    for run, seed in enumerate(LOOP_SEEDS):
        # Each run has PCs of its own, with another SSIT index order, so
        # training that a reset may leave behind cannot match its pairs.
        measured = {}
        for split, base in ((True, 0x100_0000), (False, 0x200_0000)):
            pc_base = base + 0x2_5000 * (len(LOOP_SEEDS) * LOOP_BODIES.index(body) + run)
            ops = loop_stream(seed, body, pc_base)
            env.knobs.store_split_rate = 1.0 if split else 0.0
            label = "with stores split across groups" if split else "without split stores"
            measured[split] = await loop_run(dut, env, recorder, name, seed, ops, body, label)
        load_rate, store_rate, rate = measured[True]
        rates.append((rate, seed))
        figure(dut, name, f"seed {seed}: {load_rate:.3f} loads and {store_rate:.3f} stores a cycle and {rate:.2f} "
                          f"ordering flushes per 1,000 loads from op {FLUSHES_COUNTED_FROM:,} with split stores, "
                          f"{measured[False][0]:.3f}, {measured[False][1]:.3f} and {measured[False][2]:.2f} without")

        short = loop_misses(load_rate, store_rate, rate)
        if short:
            missed.append(f"seed {seed}: {short}")

    worst, worst_seed = max(rates)
    figure(dut, name, f"worst {worst:.2f} ordering flushes per 1,000 loads from op {FLUSHES_COUNTED_FROM:,} "
                      f"(seed {worst_seed}, target below {FLUSHES_PER_1000_LOADS:g})")
    figure(dut, name, f"{len(missed)} of {len(LOOP_SEEDS)} runs with split stores below {loop_targets()}, "
                      f"{time.monotonic() - started:.1f} s wall time")
    check_target(not missed, "; ".join(missed))


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("throughput_loop_static_pairs_64"))
async def throughput_loop_static_pairs_64(dut):
    """The loop with static aliasing pairs, 64-op body."""
    await loop_static_pairs(dut, 64)


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("throughput_loop_static_pairs_256"))
async def throughput_loop_static_pairs_256(dut):
    """The loop with static aliasing pairs, 256-op body."""
    await loop_static_pairs(dut, 256)


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("throughput_loop_static_pairs_1024"))
async def throughput_loop_static_pairs_1024(dut):
    """The loop with static aliasing pairs, 1,024-op body."""
    await loop_static_pairs(dut, 1024)
