import os
import random
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "common"))

import cocotb  # noqa: E402

from env import AddressPool, Knobs, MemOp, random_mix  # noqa: E402
from env.config import (  # noqa: E402
    A_READ_SHARED, A_READ_UNIQUE, AMO_ADD, C_WRITEBACK, D_GRANT, D_GRANT_DATA, EXT_SIGN,
    EXT_ZERO, LINE_BYTES, LOAD, PAGE_BYTES, STA,
)
from env.streams import with_atomics  # noqa: E402
from scripted import EAGER, scripted_env  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_MS = 10
BASE = 0x8000_0000
LATER = 100_000                # issue offset of an operation that a hook releases

# Oldest-load bound of the requirements: L2 latency plus 24 cycles. The L2
# latency of one load runs from the acceptance of its read on A to the last
# beat of the grant. Reads are granted 30 cycles after acceptance, so with
# two back-to-back beats the latency is 31 and the bound 55.
OLDEST_LOAD_MARGIN = 24
READ_LATENCY = 30
NOMINAL_L2_LATENCY = READ_LATENCY + 1
BOUND_L2 = dict(l2_latency=(READ_LATENCY, READ_LATENCY), l2_wback_latency=(0, 0), l2_beat_gap_rate=0.0,
                l2a_ready_rate=1.0, l2c_ready_rate=1.0, probe_rate=0.0)


class BoundMissed(Exception):
    """An oldest load took longer than its bound. Raised instead of an assertion so that a
    listed miss cannot hide a failed value check."""


# KNOWN ISSUES
# Bounds this tree misses, listed in the README. These tests still run and
# must still miss; a pass is reported as an error, so the list is kept current.
KNOWN_ISSUES = {}


def known_issue(name):
    return (BoundMissed,) if (name, BUILD) in KNOWN_ISSUES else ()


# PYTEST ENTRY

@pytest.mark.parametrize("build", ("large", "small"))
def test_repairs(build):
    import runner
    runner.run("top_repairs", "mfl_lsu", "test_top_repairs", HERE, build=build)


# OPERATIONS AND HELPERS

def load(address, size=3, ext=EXT_ZERO):
    return MemOp("load", address, size, ext=ext)


def store(address, data, size=3):
    return MemOp("store", address, size, data=data)


def lr(address, size=3):
    return MemOp("lr", address, size, ext=EXT_SIGN)


def amo(address, func, data, size=3):
    return MemOp("amo", address, size, ext=EXT_SIGN, data=data, func=func)


def fence():
    return MemOp("fence", 0, 3)


def line_at(set_index, tag, base=BASE):
    return base + tag * PAGE_BYTES + set_index * LINE_BYTES


def make(dut, seed, **changes):
    return scripted_env(dut, BUILD, seed, EAGER.but(**changes), log=dut._log)


def figure(dut, name, text):
    dut._log.info("FIGURE %s %s: %s", name, BUILD, text)


def pa_line(env, address):
    return env.pages.translate(address) >> 6


def set_of(line):
    return line % 64


def release(core, index, c):
    """Issue the load of op `index` from the cycle after `c`."""
    core.issue_at[(index, LOAD)] = (c + 1 - core.t0, 0)


def allow_retire(core, index, c):
    """Let op `index` retire from the cycle after `c`."""
    core.retire_after[index] = c + 1 - core.t0


async def quiet(env, cycles=16):
    count = 0
    while count < cycles:
        await env.idle(1)
        count = count + 1 if env.l2.idle() else 0


async def warm(env, addresses):
    env.core.clear_script()
    await env.run([load(address) for address in addresses])
    await env.idle(8)


def channel_events(env, channel, start, opcode=None):
    """Messages taken on one channel from `start`, as (cycle, opcode, line), counting the first beat only."""
    return [(c, op, line) for c, ch, op, line, beat in env.l2.log
            if ch == channel and c >= start and (opcode is None or op == opcode) and beat == 0]


def reads(env, start):
    """Every read and Upgrade taken on A from `start`, as [line, opcode, accepted, last beat]."""
    open_reads = {}
    found = []
    for c, channel, opcode, line, beat in env.l2.log:
        if c < start:
            continue
        if channel == "A":
            entry = [line, opcode, c, None]
            open_reads[line] = entry
            found.append(entry)
        elif channel == "D" and line in open_reads:
            if (opcode == D_GRANT_DATA and beat == 1) or opcode == D_GRANT:
                open_reads.pop(line)[3] = c
    return found


# OLDEST-LOAD EPISODES

class Episode:
    """One load while it was the oldest unfinished load of its program.

    It starts at the later of the load's issue and the cycle the last older
    load completed, and ends with the load's data.
    """

    def __init__(self, index, line, start, end, l2_latency, in_flight, rereads, set_reads, writebacks):
        self.index = index
        self.line = line
        self.start = start
        self.end = end
        self.l2_latency = l2_latency
        self.in_flight = in_flight        # read of the line on A and not yet granted at the start
        self.rereads = rereads            # reads of the line taken on A from the start
        self.set_reads = set_reads        # reads of other lines of the set taken from the start
        self.writebacks = writebacks      # Writebacks taken on C from the start

    @property
    def latency(self):
        return self.end - self.start

    @property
    def bound(self):
        return self.l2_latency + OLDEST_LOAD_MARGIN

    @property
    def over(self):
        return self.latency > self.bound

    def describe(self):
        flight = "none" if self.in_flight is None else (
            f"{'ReadUnique' if self.in_flight[1] == A_READ_UNIQUE else 'ReadShared'} taken {self.in_flight[2]}, "
            f"last beat {self.in_flight[3]}")
        return (f"load {self.index} of line {self.line:#x}: oldest from {self.start}, data {self.end}, "
                f"{self.latency} cycles against {self.bound}; read in flight at the start: {flight}; its line "
                f"read from the start at {[entry[2] for entry in self.rereads]}; other lines of the set read at "
                f"{[entry[2] for entry in self.set_reads]}; Writebacks at {self.writebacks}")


def episodes(env, results, start):
    """The oldest-load episodes of a program run from cycle `start`."""
    found = reads(env, start)
    writebacks = [c for c, _, _ in channel_events(env, "C", start, C_WRITEBACK)]
    out = []
    finished = start
    for index, result in enumerate(results):
        if not result.op.is_load or result.cause is not None or result.data is None:
            continue
        begin = max(result.issue, finished)
        finished = max(finished, result.data)
        if result.data <= begin:
            continue
        line = pa_line(env, result.op.addr)
        own = [entry for entry in found if entry[0] == line and entry[2] < result.data
               and (entry[3] is None or entry[3] >= begin)]
        l2_latency = max([NOMINAL_L2_LATENCY] + [entry[3] - entry[2] for entry in own if entry[3] is not None])
        in_flight = next((entry for entry in own if entry[2] < begin), None)
        rereads = [entry for entry in own if entry[2] >= begin]
        set_reads = [entry for entry in found if entry[0] != line and set_of(entry[0]) == set_of(line)
                     and begin <= entry[2] <= result.data]
        out.append(Episode(index, line, begin, result.data, l2_latency, in_flight, rereads, set_reads,
                           [c for c in writebacks if begin <= c <= result.data]))
    return out


def check_episodes(dut, name, runs, landed, aimed):
    """Report the worst episode of every run and fail if any went over its bound.

    `runs` is a list of (label, episodes), `landed` the runs whose stimulus
    reached the shape aimed at. A sweep that never reached it fails too.
    """
    every = [(episode, label) for label, found in runs for episode in found]
    assert every, f"{name}: no oldest-load episode was measured"
    worst = max(every, key=lambda item: item[0].latency - item[0].bound)
    over = [(episode, label) for episode, label in every if episode.over]
    figure(dut, name, f"worst {worst[0].latency} cycles against {worst[0].bound} ({worst[1]}), "
                      f"{len(over)} of {len(every)} oldest-load episodes over the bound, {len(landed)} of "
                      f"{len(runs)} runs reached {aimed}")
    for episode, label in over[:6]:
        dut._log.info("over the bound in %s: %s", label, episode.describe())
    assert landed, f"{name}: no run reached {aimed}"
    if over:
        episode, label = over[0]
        raise BoundMissed(f"{name}: {len(over)} oldest-load episodes over the bound, first in {label}: "
                          f"{episode.describe()}")


# ATOMIC MISS INTO A SET OF DIRTY LINES

def expect_writebacks(env, expected, start):
    """Check the data of every Writeback of a line in `expected` (PA >> 6 to bytes) as it is taken.

    The expected bytes come from the reference model. Returns the list of
    (cycle, line) of the Writebacks checked.
    """
    checked = []
    lines = set(expected)
    absorb = env.l2._writeback

    def writeback(c, line, source, data):
        want = expected.get(line)
        if want is not None:
            checked.append((c, line))
            seen = bytes(data)
            if seen != want:
                owner = [f"{other:#x}" for other, value in expected.items() if value == seen and other != line]
                diff = [k for k in range(LINE_BYTES) if seen[k] != want[k]]
                taken = [(entry[2], f"{entry[0]:#x}") for entry in reads(env, start) if entry[0] in lines]
                env.sb.fail(c, f"Writeback of line {line:#x} differs from the model at bytes {diff[:8]} "
                               f"(those of line {owner or 'unknown'}), after reads of the set at {taken} and "
                               f"earlier Writebacks at {[(cycle, hex(address)) for cycle, address in checked[:-1]]}: "
                               f"{seen.hex()} against {want.hex()}")
        absorb(c, line, source, data)

    env.l2._writeback = writeback
    return checked


async def atomic_victim_case(env, rng, set_index, kind):
    ways = env.cfg.l1d_ways
    dirty_lines = [line_at(set_index, 1 + way) for way in range(ways)]
    filler = line_at(set_index, 20)
    target = line_at(set_index, 21) + 8 * rng.randrange(8)
    atomic = amo(target, AMO_ADD, rng.getrandbits(64)) if kind == "amo" else lr(target)
    ops = [store(line + 8 * k, rng.getrandbits(64)) for line in dirty_lines for k in range(8)]
    ops += [fence(), store(filler, 0x5555_5555_5555_5555), atomic, load(target)]

    after = env.model.fork()
    after.evaluate(ops)
    lines = [pa_line(env, address) for address in dirty_lines + [filler, target]]
    absorb = env.l2._writeback
    start = env.cycle
    checked = expect_writebacks(env, {line: after.line(line) for line in lines}, start)
    env.core.clear_script()
    try:
        results = await env.run(ops)
        await quiet(env)
    finally:
        env.l2._writeback = absorb

    where = f"{kind} to line {pa_line(env, target):#x} of set {set_index}"
    victims = [c for c, line in checked if line in lines[:ways]]
    unique = [entry for entry in reads(env, start) if entry[0] == lines[-1] and entry[1] == A_READ_UNIQUE]
    atomic_result = results[-2]
    assert unique and unique[0][2] >= atomic_result.issue, (
        f"{where}: no ReadUnique for the atomic's line after its issue at {atomic_result.issue}")
    assert len(victims) >= 2, f"{where}: {len(victims)} dirty lines of the set written back, expected two"
    await env.check_memory()
    return where, victims


async def atomic_victim(dut, kind, seed):
    env, core, recorder = make(dut, seed, l2_latency=(16, 30), l2_wback_latency=(2, 8))
    await env.start()
    rng = random.Random(seed)
    done = []
    for set_index in (5, 18, 43):
        await env.reset()
        done.append(await atomic_victim_case(env, rng, set_index, kind))
    dut._log.info("%s", "; ".join(f"{where}: dirty victims written back at {victims}" for where, victims in done))


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms")
async def amo_miss_writes_back_own_victim(dut):
    """An AMO misses into a set of dirty lines right after a store's miss filled one of its ways.

    Every way of the set is made dirty by stores and a FENCE, a store to a
    new line of the set evicts one of them, and an AMO at the ROB head to
    yet another line misses and evicts a second. Each Writeback must carry
    its own line's bytes as the model has them. Three sets are tried.
    """
    await atomic_victim(dut, "amo", 121)


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms")
async def lr_miss_writes_back_own_victim(dut):
    """As ``amo_miss_writes_back_own_victim`` with an LR in place of the AMO."""
    await atomic_victim(dut, "lr", 122)


@cocotb.test(timeout_time=TIMEOUT_MS * 40, timeout_unit="ms")
async def random_atomics_in_full_sets(dut):
    """Random loads, stores, FENCE, AMO, LR and SC on more lines per set than ways.

    Misses of atomics evict lines that stores have made dirty. Every
    Writeback is checked against the granted line and the committed stores
    by the L2 model, every value against the model, and memory at the end.
    """
    seed = 123
    rng = random.Random(seed)
    knobs = Knobs(l2_latency=(8, 30), l2_wback_latency=(2, 8), alloc_rate=1.0, issue_rate=1.0)
    env, core, recorder = scripted_env(dut, BUILD, seed, knobs, log=dut._log)
    await env.start()
    ways = env.cfg.l1d_ways
    pool = AddressPool([line_at(set_index, tag) for set_index in (9, 37) for tag in range(1, ways + 4)])
    start = env.cycle
    plain = random_mix(rng, 700, pool, load_rate=0.45, dep_rate=0.0, data_dep_rate=0.0)
    ops = with_atomics(rng, plain, pool.lines, rate=0.08)
    core.clear_script()
    results = await env.run(ops)
    await quiet(env)
    writebacks = channel_events(env, "C", start, C_WRITEBACK)
    atomic_lines = {pa_line(env, result.op.addr) for result in results if result.op.is_atomic}
    atomic_unique = [entry for entry in reads(env, start) if entry[1] == A_READ_UNIQUE and entry[0] in atomic_lines]
    await env.check_memory()
    kinds = {}
    for result in results:
        if result.op.is_barrier:
            kinds[result.op.kind] = kinds.get(result.op.kind, 0) + 1
    figure(dut, "random_atomics_in_full_sets",
           f"{len(ops)} operations, barriers {kinds}, {len(writebacks)} Writebacks, {len(atomic_unique)} "
           f"ReadUnique for lines that atomics use, {env.counters.sc_failures} SC failures")
    assert len(writebacks) >= 20 and len(atomic_unique) >= 10, "the stream evicted too little"


# OLDEST LOAD WHOSE LINE LEAVES BEFORE ITS REPLAY

def bound_env(dut, seed, **changes):
    return make(dut, seed, **{**BOUND_L2, **changes})


def first_read(env, line, start, opcode=None):
    for c, channel, op, address, _ in env.l2.log:
        if c >= start and channel == "A" and address == line and (opcode is None or op == opcode):
            return c
    return None


def once(done, name, c, due):
    """True in the first cycle at or after `due` that asks for action `name`."""
    if name in done or due is None or c < due:
        return False
    done.add(name)
    return True


async def scripted_run(env, ops, hook):
    env.l2.hooks.append(hook)
    try:
        return await env.run(ops)
    finally:
        env.l2.hooks.remove(hook)


async def sweep_runs(env, points, case):
    """Run `case(env, point)` after a reset for every point. Returns (label, episodes) and the landed labels."""
    runs = []
    landed = []
    for point in points:
        await env.reset()
        label, found, reached = await case(env, point)
        runs.append((label, found))
        if reached:
            landed.append(label)
    return runs, landed


def episode_of(found, index):
    return next((episode for episode in found if episode.index == index), None)


def set_traffic(rng, set_index, resident, count, window):
    """Younger loads to lines of the set, present and new, each with a release offset in `window`."""
    fresh = [line_at(set_index, 40 + k) for k in range(count)]
    lines = rng.sample(resident, min(count, len(resident))) + fresh[:rng.randint(1, count)]
    return [(load(line + 8 * rng.randrange(8)), rng.randint(*window)) for line in lines]


def release_traffic(core, traffic, first, accepted, c, done):
    for k, (_, offset) in enumerate(traffic):
        if once(done, ("traffic", k), c, accepted + offset):
            release(core, first + k, c)


async def join_store_read_case(env, point):
    delta, retire_offset, seed = point
    rng = random.Random(seed)
    core = env.core
    ways = env.cfg.l1d_ways
    set_index = 12
    resident = [line_at(set_index, 1 + way) for way in range(ways)]
    older = line_at(50, 1)
    head_line = line_at(52, 30)
    target, other = line_at(set_index, 30), line_at(set_index, 31)
    await warm(env, resident + [older])
    # The store to the head line waits on the miss of a younger load, so the store to X is not the
    # oldest store-buffer entry when its ReadUnique is allocated. Stores to lines of the set retire
    # together around the fill, the present ones moving the replacement order and the new one (Y)
    # choosing a victim. The stores come first, so that the unfinished older load does not keep
    # them from retiring.
    written = rng.sample(resident, rng.randint(0, ways)) + [other]
    ops = [store(head_line, 0x1111), store(target, 0x2222)]
    held = len(ops)
    ops += [store(address + 8 * rng.randrange(8), rng.getrandbits(64)) for address in written]
    older_index = len(ops)
    oldest = older_index + 1
    ops += [load(older), load(target + 8), load(head_line + 8)]
    first = len(ops)
    traffic = set_traffic(rng, set_index, resident, 3, (NOMINAL_L2_LATENCY - 8, NOMINAL_L2_LATENCY + 12))
    ops += [op for op, _ in traffic]
    line = pa_line(env, target)
    start = env.cycle
    seen = {}
    done = set()

    def hook(c):
        if core.t0 is None:
            return
        accepted = seen.get("accepted") or first_read(env, line, start)
        if accepted is None:
            return
        seen["accepted"] = accepted
        if once(done, "load", c, accepted):
            release(core, oldest, c)
        if once(done, "older", c, accepted + READ_LATENCY - 5 + delta):
            release(core, older_index, c)
        if once(done, "retire", c, accepted + retire_offset):
            allow_retire(core, held, c)
        release_traffic(core, traffic, first, accepted, c, done)

    core.clear_script()
    core.issue(oldest + 1, LOAD, 0)
    core.issue(older_index, LOAD, LATER)
    core.issue(oldest, LOAD, LATER)
    for index in range(first, len(ops)):
        core.issue(index, LOAD, LATER)
    core.hold(held, LATER)
    results = await scripted_run(env, ops, hook)
    await quiet(env)
    found = episodes(env, results, start)
    episode = episode_of(found, oldest)
    set_lines = {pa_line(env, address) for address in resident + [other]}
    set_reads = [entry[2] for entry in reads(env, start) if entry[0] in set_lines]
    reached = False
    if episode is not None and episode.in_flight is not None and episode.in_flight[1] == A_READ_UNIQUE:
        last = episode.in_flight[3]
        reached = last - 6 <= episode.start <= last and any(last <= c <= last + 14 for c in set_reads)
    return (f"oldest {delta:+d} cycles from the last beat, {len(written)} stores to the set retiring "
            f"{retire_offset} cycles after X's read, traffic seed {seed}", found, reached)


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def oldest_load_joins_store_buffer_read(dut):
    """The oldest load waits on a store-buffer ReadUnique for its line, and a store-buffer write to
    another line of the set misses right after the fill.

    The set is full of clean lines. An older committed store waits in the
    store buffer on a load's miss, and a committed store to new line X then
    sends a ReadUnique. Load L to X issues once that read is taken, so it
    joins the MSHR while an older load is unfinished. The older load hits
    and completes from 6 cycles before to the cycle of X's last beat, which
    makes L the oldest. Stores to new line Y of the set and to some of its
    present lines retire from 6 to 30 cycles after X's read was taken, so
    that Y's ReadUnique leaves around the fill. Younger loads to lines of
    the set, present and new, issue at random from 8 cycles before to 12
    after the last beat.
    Every oldest-load episode must end within L2 latency plus 24 cycles.
    """
    env, core, recorder = bound_env(dut, 131)
    await env.start()
    points = [(delta, offset, seed) for delta in (-3, -1, 1) for offset in range(6, 31, 4) for seed in range(3)]
    runs, landed = await sweep_runs(env, points, join_store_read_case)
    check_episodes(dut, "oldest_load_joins_store_buffer_read", runs, landed,
                   "a store-buffer read of the oldest load's line in flight at its start and a read of another "
                   "line of the set within 14 cycles of the fill")


async def present_then_evicted_case(env, point):
    load_offset, retire_offset, seed = point
    rng = random.Random(seed)
    core = env.core
    ways = env.cfg.l1d_ways
    set_index = 14
    resident = [line_at(set_index, 1 + way) for way in range(ways)]
    target, other = line_at(set_index, 30), line_at(set_index, 31)
    await warm(env, resident)
    # A younger load's miss brings X in, and the oldest load to X issues around that fill
    ops = [store(other, 0x4444), load(target + 8), load(target + 16)]
    oldest = 1
    traffic = set_traffic(rng, set_index, resident, 3, (NOMINAL_L2_LATENCY - 4, NOMINAL_L2_LATENCY + 10))
    ops += [op for op, _ in traffic]
    line = pa_line(env, target)
    start = env.cycle
    seen = {}
    done = set()

    def hook(c):
        if core.t0 is None:
            return
        accepted = seen.get("accepted") or first_read(env, line, start)
        if accepted is None:
            return
        seen["accepted"] = accepted
        if once(done, "load", c, accepted + NOMINAL_L2_LATENCY + load_offset - 1):
            release(core, oldest, c)
        if once(done, "retire", c, accepted + retire_offset):
            allow_retire(core, 0, c)
        release_traffic(core, traffic, 3, accepted, c, done)

    core.clear_script()
    core.issue(2, LOAD, 0)
    core.issue(oldest, LOAD, LATER)
    for index in range(3, len(ops)):
        core.issue(index, LOAD, LATER)
    core.hold(0, LATER)
    results = await scripted_run(env, ops, hook)
    await quiet(env)
    found = episodes(env, results, start)
    episode = episode_of(found, oldest)
    fill = next((entry for entry in reads(env, start) if entry[0] == line), None)
    other_reads = [entry[2] for entry in reads(env, start) if entry[0] == pa_line(env, other)]
    reached = False
    if episode is not None and fill is not None and fill[3] is not None:
        last = fill[3]
        reached = (last - 3 <= episode.start <= last + 8
                   and any(episode.start <= c <= episode.start + 12 for c in other_reads))
    return (f"oldest issued {load_offset:+d} cycles from the last beat, store retire {retire_offset}, traffic "
            f"seed {seed}", found, reached)


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def oldest_load_line_filled_then_evicted(dut):
    """The oldest load misses while a younger load's fill of its line completes, and a store-buffer
    write to another line of the set misses right after.

    The set is full of clean lines. A younger load misses on new line X, and
    the oldest load L to X issues from 2 cycles before to 6 after X's last
    beat, so that its request can find the line present. An older store to
    new line Y of the set retires from 6 to 30 cycles after X's read was
    taken, so its ReadUnique leaves around L's replay. Younger loads to lines
    of the set, present and new, issue at random from 4 cycles before to 10
    after the last beat. Every oldest-load episode must end within L2
    latency plus 24 cycles.
    """
    env, core, recorder = bound_env(dut, 132)
    await env.start()
    points = [(offset, retire, seed) for offset in range(-2, 7, 2) for retire in range(6, 31, 4) for seed in range(2)]
    runs, landed = await sweep_runs(env, points, present_then_evicted_case)
    check_episodes(dut, "oldest_load_line_filled_then_evicted", runs, landed,
                   "the oldest load issued around another requester's fill of its line and a read of another line "
                   "of the set within 12 cycles of its start")


async def younger_miss_after_fill_case(env, point):
    delta, seed = point
    rng = random.Random(seed)
    core = env.core
    ways = env.cfg.l1d_ways
    set_index = 16
    resident = [line_at(set_index, 1 + way) for way in range(ways)]
    older = line_at(50, 1)
    target = line_at(set_index, 30)
    # Misses to other sets take MSHRs, so that younger misses to the set may wait for one to free
    pressure = [line_at(40 + k, 30) for k in range(2)]
    await warm(env, resident + [older])
    ops = [load(older), load(target + 8)] + [load(address) for address in pressure]
    first = len(ops)
    traffic = set_traffic(rng, set_index, resident, ways, (NOMINAL_L2_LATENCY - 12, NOMINAL_L2_LATENCY + 10))
    ops += [op for op, _ in traffic]
    line = pa_line(env, target)
    start = env.cycle
    seen = {}
    done = set()

    def hook(c):
        if core.t0 is None:
            return
        accepted = seen.get("accepted") or first_read(env, line, start)
        if accepted is None:
            return
        seen["accepted"] = accepted
        if once(done, "older", c, accepted + READ_LATENCY - 5 + delta):
            release(core, 0, c)
        release_traffic(core, traffic, first, accepted, c, done)

    core.clear_script()
    core.issue(0, LOAD, LATER)
    for index in range(first, len(ops)):
        core.issue(index, LOAD, LATER)
    results = await scripted_run(env, ops, hook)
    await quiet(env)
    found = episodes(env, results, start)
    episode = episode_of(found, 1)
    younger_lines = {pa_line(env, op.addr) for op, _ in traffic}
    younger_reads = [entry[2] for entry in reads(env, start) if entry[0] in younger_lines]
    reached = False
    if episode is not None and episode.in_flight is not None and episode.in_flight[1] == A_READ_SHARED:
        last = episode.in_flight[3]
        reached = any(last <= c <= last + 10 for c in younger_reads)
    return f"oldest {delta:+d} cycles from the last beat, traffic seed {seed}", found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def oldest_load_line_taken_by_younger_miss(dut):
    """The oldest load sleeps on its own miss, allocated before it was the oldest, and younger loads
    miss into the set right after the fill.

    The set is full of clean lines. Load L misses on new line X while an
    older load is unfinished, and two younger loads miss in other sets. The
    older load hits and completes from 6 cycles before to the cycle of X's
    last beat. WAYS younger loads to lines of the set, present and new,
    issue at random from 12 cycles before to 10 after the last beat. Every
    oldest-load episode must end within L2 latency plus 24 cycles.
    """
    env, core, recorder = bound_env(dut, 133)
    await env.start()
    points = [(delta, seed) for delta in range(-4, 2) for seed in range(12)]
    runs, landed = await sweep_runs(env, points, younger_miss_after_fill_case)
    check_episodes(dut, "oldest_load_line_taken_by_younger_miss", runs, landed,
                   "the oldest load's own read in flight at its start and a younger miss to the set within 10 "
                   "cycles of the fill")


async def dirty_lines(env, rng, lines):
    """Make every line of `lines` dirty in the L1 with one doubleword store, then drain."""
    env.core.clear_script()
    await env.run([store(line + 8 * rng.randrange(8), rng.getrandbits(64)) for line in lines] + [fence()])
    await quiet(env)


async def writeback_buffer_case(env, point):
    point, burst, younger = point
    rng = random.Random(134 + point)
    core = env.core
    ways = env.cfg.l1d_ways
    sets = [20 + k for k in range(burst + 1)]
    target_set = sets[-1]
    await dirty_lines(env, rng, [line_at(set_index, 1 + way) for set_index in sets for way in range(ways)])
    target = line_at(target_set, 30)
    ops = [store(line_at(set_index, 30), rng.getrandbits(64)) for set_index in sets[:-1]]
    ops += [store(target, rng.getrandbits(64)), load(target + 8)]
    store_index, load_index = len(ops) - 2, len(ops) - 1
    # Younger misses into the dirty sets compete for the writeback buffers
    ops += [load(line_at(set_index, 31)) for set_index in sets[:younger]]
    line = pa_line(env, target)
    start = env.cycle

    done = set()

    def hook(c):
        if core.t0 is None or not core.results:
            return
        committed = core.results[store_index].std_retire
        if once(done, "load", c, None if committed is None else committed + point):
            for index in range(load_index, len(ops)):
                release(core, index, c)

    core.clear_script()
    for index in range(load_index, len(ops)):
        core.issue(index, LOAD, LATER)
    results = await scripted_run(env, ops, hook)
    await quiet(env)
    found = episodes(env, results, start)
    oldest = episode_of(found, load_index)
    unique = first_read(env, line, start, A_READ_UNIQUE)
    reached = False
    if oldest is not None and unique is not None and unique >= oldest.start:
        written = [c for c, _, _ in channel_events(env, "C", start, C_WRITEBACK)]
        reached = sum(oldest.start - 4 <= c <= unique for c in written) >= 2
    return (f"{burst} stores ahead, {younger} younger misses, oldest issued {point} cycles after the store's commit",
            found, reached)


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def oldest_load_joins_store_read_behind_writebacks(dut):
    """The oldest load joins a store-buffer miss whose dirty victim waits for a writeback buffer.

    Five, seven or eleven sets are full of dirty lines. Committed stores to
    a new line of each set miss one after the other, so their dirty victims
    take the writeback buffers in turn, and the oldest load to the last
    store's line issues from 0 to 12 cycles after that store commits, in
    some runs together with younger misses into the dirty sets. Every
    oldest-load episode must end within L2 latency plus 24 cycles. The
    small build's four MSHRs refuse the stores ahead instead, so the shape
    is aimed at the large build, and the small build checks the bound only.
    """
    env, core, recorder = bound_env(dut, 134)
    await env.start()
    points = [(offset, burst, 0) for burst in (4, 6, 10) for offset in range(0, 13)]
    points += [(offset, 6, 3) for offset in range(0, 13, 3)]
    runs, landed = await sweep_runs(env, points, writeback_buffer_case)
    if BUILD != "large":
        landed = [label for label, found in runs if found]
    check_episodes(dut, "oldest_load_joins_store_read_behind_writebacks", runs, landed,
                   "a ReadUnique of the oldest load's line after its start with two Writebacks between")


def set_conflict_stream(rng, count, sets, pages, load_rate=0.5):
    """Word loads and stores to `pages` lines in each of `sets`, each page at a word of its own.

    No two pages share a word offset, so no load meets a store at its page
    offset on another page, and no load is partly covered by a store.
    """
    ops = []
    for _ in range(count):
        tag = rng.randrange(pages)
        address = line_at(rng.choice(sets), 1 + tag) + 4 * tag
        if rng.random() < load_rate:
            ops.append(MemOp("load", address, 2, ext=EXT_SIGN))
        else:
            ops.append(MemOp("store", address, 2, data=rng.getrandbits(32)))
    return ops


@cocotb.test(timeout_time=TIMEOUT_MS * 40, timeout_unit="ms",
             expect_error=known_issue("oldest_load_bound_random"))
async def oldest_load_bound_random(dut):
    """Random loads and stores over more lines per set than ways, against the oldest-load bound.

    Two sets of WAYS + 4 lines each, 3,000 word accesses, half of them
    stores, each page at a word offset of its own, the core stub's random
    issue order and delays, reads granted 30 cycles after acceptance and
    WbAck at once. Every oldest-load episode must end within L2 latency
    plus 24 cycles.
    """
    seed = 137
    rng = random.Random(seed)
    knobs = Knobs(**BOUND_L2)
    env, core, recorder = scripted_env(dut, BUILD, seed, knobs, log=dut._log)
    await env.start()
    pages = env.cfg.l1d_ways + 4
    runs = []
    for part in range(6):
        start = env.cycle
        core.clear_script()
        results = await env.run(set_conflict_stream(rng, 500, (3, 24), pages))
        found = episodes(env, results, start)
        runs.append((f"part {part}", found))
        await quiet(env)
    await env.check_memory()
    every = [episode for _, found in runs for episode in found]
    shapes = {
        "store-buffer read in flight at the start": sum(
            1 for episode in every if episode.in_flight is not None and episode.in_flight[1] == A_READ_UNIQUE),
        "own or joined load read in flight at the start": sum(
            1 for episode in every if episode.in_flight is not None and episode.in_flight[1] == A_READ_SHARED),
        "line read again after a read in flight at the start": sum(
            1 for episode in every if episode.rereads and episode.in_flight is not None),
        "line read from 8 cycles after the start": sum(
            1 for episode in every if any(entry[2] >= episode.start + 8 for entry in episode.rereads)),
        "other lines of the set read during the episode": sum(1 for episode in every if episode.set_reads),
    }
    dut._log.info("episode shapes: %s", shapes)
    check_episodes(dut, "oldest_load_bound_random", runs, [label for label, found in runs if found],
                   "an oldest-load episode")


# LOAD AFTER AN ORDERING FLUSH, STORE AT THE SAME OFFSET ON ANOTHER PAGE

async def narrowed_search_case(env, recorder, point):
    sta_offset, hold_survivor = point
    core = env.core
    cfg = env.cfg
    rng = random.Random(140 + sta_offset)
    # Stores to absent lines: the store buffer takes its eight and the rest wait in the SQ
    older = cfg.csb_entries + (20 if cfg.name == "large" else cfg.sq_entries - 6)
    survivor_line, violated = line_at(50, 1), line_at(52, 1) + 8
    store_page = BASE + 9 * PAGE_BYTES
    load_page = store_page + 0x10_0000          # same VA[19:12], another physical page
    between = [line_at(54 + k, 1) for k in range(3)]
    await warm(env, [survivor_line, violated, load_page] + between)

    ops = [store(line_at(2 + k, 3), rng.getrandbits(64)) for k in range(older)]
    survivor = len(ops)
    ops += [load(survivor_line), store(violated, rng.getrandbits(64))]
    late = survivor + 1
    ops += [store(store_page + 0x024, rng.getrandbits(8), 0)]
    selected = len(ops) - 1
    ops += [store(address, rng.getrandbits(64)) for address in between]
    ops += [load(violated), load(load_page + 0x024, 2, EXT_SIGN)]
    flushed, oldest = len(ops) - 2, len(ops) - 1
    start = env.cycle

    core.clear_script()
    core.issue(flushed, LOAD, 0)
    core.issue(late, STA, sta_offset)
    if hold_survivor:
        core.hold(survivor, sta_offset + 12)
    results = await env.run(ops)
    await quiet(env)

    found = episodes(env, results, start)
    episode = episode_of(found, oldest)
    flushes = [c for c, obs in sorted(recorder.obs.items()) if c >= start and obs.order_valid]
    label = f"late STA at {sta_offset}, surviving load {'held' if hold_survivor else 'retired'}"
    reached = False
    distance = None
    if flushes:
        flush = flushes[0]
        distance = cfg.sq_entries - recorder.obs[flush].sq_free - 1 - len(between)
        resolved = all(results[k].complete is not None and results[k].complete < flush
                       for k in [selected] + list(range(selected + 1, selected + 1 + len(between))))
        reached = (resolved and results[flushed].attempts >= 2 and results[oldest].attempts >= 2
                   and distance >= (15 if cfg.name == "large" else 4))
    result = results[oldest]
    assert result.value == result.expect.value, f"{label}: the load returned {result.value:#x}"
    label += f", store {distance} entries behind the SQ head at the flush"
    if episode is not None:
        label += f", load {episode.latency} cycles after it became the oldest"
    return label, found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def load_after_flush_selects_store_on_other_page(dut):
    """After an ordering flush the oldest load selects an older store at its page offset on another page.

    Stores to absent lines fill the store buffer and wait in the SQ (28 in
    the large build, 14 in the small). Behind them come a load, a store
    whose STA issues late, a 1-byte store at page offset 0x024, three
    stores, a load that reads the late store's bytes early and a 4-byte
    load at offset 0x024 of another physical page with the same VA[19:12].
    The late STA flushes the early load and the 4-byte load, and the three
    stores keep their addresses. The 4-byte load must return memory and
    complete within L2 latency plus 24 cycles of becoming the oldest.
    """
    env, core, recorder = bound_env(dut, 140)
    await env.start()
    points = [(offset, held) for offset in (8, 16, 24) for held in (True, False)]
    runs, landed = await sweep_runs(env, points,
                                    lambda env, point: narrowed_search_case(env, recorder, point))
    for label, _ in runs:
        dut._log.info("%s", label)
    check_episodes(dut, "load_after_flush_selects_store_on_other_page", runs, landed,
                   "an ordering flush with the selected store resolved and far behind the SQ head")


# Keep pytest from collecting the cocotb tests, which the runner starts
for _test in (amo_miss_writes_back_own_victim, lr_miss_writes_back_own_victim, random_atomics_in_full_sets,
              oldest_load_joins_store_buffer_read, oldest_load_line_filled_then_evicted,
              oldest_load_line_taken_by_younger_miss, oldest_load_joins_store_read_behind_writebacks,
              oldest_load_bound_random, load_after_flush_selects_store_on_other_page):
    _test.__test__ = False
del _test
