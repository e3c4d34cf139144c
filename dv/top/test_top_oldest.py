import os
import random
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "common"))

import cocotb  # noqa: E402

from env import MemOp  # noqa: E402
from env.config import C_WRITEBACK, EXT_SIGN, EXT_ZERO, LOAD, PAGE_BYTES, STA  # noqa: E402
from env.core import WrongPath  # noqa: E402
from env.l2 import A_NAMES  # noqa: E402
from env.streams import random_atomic  # noqa: E402
from scripted import EAGER, scripted_env  # noqa: E402
from test_perf import FullWidth  # noqa: E402
from test_top_repairs import (  # noqa: E402
    BOUND_L2, LATER, NOMINAL_L2_LATENCY, READ_LATENCY, BoundMissed, allow_retire, bound_env, channel_events,
    check_episodes,
    dirty_lines, episode_of, episodes, fence, first_read, line_at, load, once, pa_line, quiet, reads, release,
    scripted_run, set_of, store, sweep_runs, warm,
)

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_MS = 10
SETS = (0, 63)
BASE_PAGE = 0x8000_0000
STRESS_SEEDS = range(211, 236)
STRESS_OPS = 1000

# Everything issues a cycle after allocation, in random order among ready micro-ops
STRESS = EAGER.but(oldest_first_rate=0.0, store_split_rate=1.0, **BOUND_L2)


# KNOWN ISSUES
# Bounds this tree misses, listed in the README. These tests still run and
# must still miss; a pass is reported as an error, so the list is kept current.
KNOWN_ISSUES = {}


def known_issue(name):
    return (BoundMissed,) if (name, BUILD) in KNOWN_ISSUES else ()


# PYTEST ENTRY

@pytest.mark.parametrize("build", ("large", "small"))
def test_oldest(build):
    import runner
    runner.run("top_oldest", "mfl_lsu", "test_top_oldest", HERE, build=build)


# OPERATIONS AND HELPERS

def stress_env(dut, seed, knobs=STRESS):
    """The stress environment, whose core stub renames and retires four micro-ops a cycle."""
    env, core, recorder = scripted_env(dut, BUILD, seed, knobs, log=dut._log)
    core.rng = FullWidth(core.rng, (knobs.alloc_width, knobs.retire_width))
    return env, core, recorder


def two_set_stream(rng, count, pages, load_rate=0.6):
    """Naturally aligned loads and stores of 1 to 8 bytes to two lines of each of `pages` pages.

    Every page holds one line of set 0 and one of set 63, so lines of the
    pages share page offsets and each set has more lines than ways. Each
    doubleword is accessed with one size, which changes from page to page,
    so a load is never partly covered by an older store but meets stores of
    other pages at its page offset.
    """
    ops = []
    for _ in range(count):
        line = line_at(rng.choice(SETS), 1 + rng.randrange(pages))
        dword = rng.randrange(8)
        size = (line // PAGE_BYTES + dword) % 4
        address = line + 8 * dword + rng.randrange(0, 8, 1 << size)
        if rng.random() < load_rate:
            ops.append(MemOp("load", address, size, ext=rng.choice((EXT_ZERO, EXT_SIGN))))
        else:
            ops.append(MemOp("store", address, size, data=rng.getrandbits(64)))
    return ops


def byte_span(op):
    return set(range(op.addr, op.addr + (1 << op.size)))


def store_relation(store_op, load_op):
    """How an older store meets a load: "covers", "partial", "offset" (page offset on another page) or None."""
    stored, loaded = byte_span(store_op), byte_span(load_op)
    if stored & loaded:
        return "covers" if loaded <= stored else "partial"
    if store_op.addr // PAGE_BYTES != load_op.addr // PAGE_BYTES:
        offsets = {address % PAGE_BYTES for address in stored}
        if offsets & {address % PAGE_BYTES for address in loaded}:
            return "offset"
    return None


def older_stores(results, episode, window=64):
    """Older stores that meet the episode's load and retired no earlier than `window` cycles before its start."""
    load_op = results[episode.index].op
    found = []
    for index in range(episode.index - 1, -1, -1):
        result = results[index]
        if not result.op.is_store:
            continue
        relation = store_relation(result.op, load_op)
        retired = result.std_retire if result.std_retire is not None else result.retire
        if relation is not None and (retired is None or retired >= episode.start - window):
            found.append((index, relation, result))
    return found


def own_writebacks(env, episode, before=16):
    """Writebacks of the episode's line taken on C from `before` cycles ahead of its start to its end."""
    return [c for c, _, line in channel_events(env, "C", episode.start - before, C_WRITEBACK)
            if line == episode.line and c <= episode.end]


def episode_shape(env, results, episode):
    """The first of the shapes below that the episode has, for the report."""
    relations = [relation for _, relation, _ in older_stores(results, episode)]
    if own_writebacks(env, episode):
        return "its line evicted dirty"
    if relations.count("offset") >= 3:
        return "three or more older stores at its page offset"
    if episode.in_flight is not None:
        return "read of its line in flight at the start"
    if episode.rereads and episode.rereads[0][2] > episode.start + 8:
        return "its read taken late"
    return "other"


def explain_over(env, results, found, label="this run"):
    for episode in found:
        if episode.over:
            explain(env.log, env, results, episode, label)


def explain(log, env, results, episode, label):
    result = results[episode.index]
    log.info("over the bound in %s (%s): %s; load %s %d bytes, wakeups %s", label,
             episode_shape(env, results, episode), episode.describe(), hex(result.op.addr), 1 << result.op.size,
             result.wakeups)
    for index, relation, store_result in older_stores(results, episode)[:8]:
        log.info("  older store %d (%s) at %#x, %d bytes: STA issued %s, completed %s, STD issued %s, "
                 "completed %s, retired %s and %s", index, relation, store_result.op.addr, 1 << store_result.op.size,
                 store_result.issue, store_result.complete, store_result.std_issue, store_result.std_complete,
                 store_result.retire, store_result.std_retire)
    if own_writebacks(env, episode):
        log.info("  Writebacks of its line at %s", own_writebacks(env, episode))
    set_reads = [(hex(entry[0]), A_NAMES[entry[1]], entry[2], entry[3]) for entry in reads(env, episode.start - 40)
                 if set_of(entry[0]) == set_of(episode.line) and entry[2] <= episode.end]
    log.info("  reads of its set from 40 cycles before the start (line, opcode, taken, last beat): %s", set_reads)
    writebacks = [(c, hex(line)) for c, _, line in channel_events(env, "C", episode.start - 40, C_WRITEBACK)
                  if set_of(line) == set_of(episode.line) and c <= episode.end]
    log.info("  Writebacks of its set from 40 cycles before the start: %s", writebacks)


# RANDOM STRESS ON TWO SETS

@cocotb.test(timeout_time=TIMEOUT_MS * 60, timeout_unit="ms", expect_error=known_issue("oldest_load_bound_two_sets"))
async def oldest_load_bound_two_sets(dut):
    """Random loads and stores on two sets of WAYS + 3 pages, against the oldest-load bound.

    Every page has a line in set 0 and one in set 63, 60 % of the accesses
    are loads, and each access is 1 to 8 bytes, naturally aligned, with one
    size for each doubleword of a page. Micro-ops issue a cycle after
    allocation in random order, rename and retire move four a cycle, reads
    are granted 30 cycles after acceptance and WbAck comes at once. 25
    streams of 1,000 operations run, each after a reset and followed by a
    memory check. Every load value is checked against the model, and every
    oldest-load episode must end within L2 latency plus 24 cycles.
    """
    env, core, recorder = stress_env(dut, 201)
    await env.start()
    pages = env.cfg.l1d_ways + 3
    runs = []
    shapes = {}
    for seed in STRESS_SEEDS:
        await env.reset()
        rng = random.Random(seed)
        start = env.cycle
        core.clear_script()
        results = await env.run(two_set_stream(rng, STRESS_OPS, pages))
        found = episodes(env, results, start)
        runs.append((f"stream seed {seed}", found))
        for episode in found:
            if episode.over:
                explain(dut._log, env, results, episode, f"stream seed {seed}")
                shape = episode_shape(env, results, episode)
                shapes[shape] = shapes.get(shape, 0) + 1
        await quiet(env)
        await env.check_memory()
    dut._log.info("shapes of the episodes over the bound: %s", shapes)
    check_episodes(dut, "oldest_load_bound_two_sets", runs, [label for label, found in runs if found],
                   "an oldest-load episode")


# MISS REQUEST BEHIND WORK ON ITS SET

async def set_work_case(env, point):
    lead, gap, early, late = point
    core = env.core
    ways = env.cfg.l1d_ways
    set_index, other_set = 5, 6
    resident = [line_at(set_index, 1 + way) for way in range(ways)]
    neighbours = [line_at(other_set, 1 + way) for way in range(ways)]
    await warm(env, resident + neighbours)
    rng = random.Random(300 + lead * 7 + gap)

    # Stores to lines of both sets retire in two groups, around the oldest load's request and its fill
    early_stores = [store(resident[0] + 8, rng.getrandbits(64)), store(neighbours[0], rng.getrandbits(64)),
                    store(resident[1] + 16, rng.getrandbits(64))]
    late_stores = [store(resident[2] + 24, rng.getrandbits(64)), store(resident[3], rng.getrandbits(64))]
    ops = early_stores + late_stores
    oldest = len(ops)
    target = line_at(set_index, 30)
    ops.append(load(target + 8))
    first = len(ops)
    younger = 3 if env.cfg.name == "large" else 2
    ops += [load(line_at(set_index, 40 + k) + 8 * k) for k in range(younger)]
    line = pa_line(env, target)
    first_line = pa_line(env, ops[first].addr)
    start = env.cycle
    seen = {}
    done = set()

    def hook(c):
        if core.t0 is None:
            return
        accepted = seen.get("accepted") or first_read(env, first_line, start)
        if accepted is None:
            return
        seen["accepted"] = accepted
        due = accepted + READ_LATENCY - lead
        if once(done, "oldest", c, due):
            release(core, oldest, c)
        if once(done, "early", c, due + early):
            allow_retire(core, 0, c)
        if once(done, "late", c, due + NOMINAL_L2_LATENCY + late):
            allow_retire(core, len(early_stores), c)

    core.clear_script()
    core.issue(oldest, LOAD, LATER)
    for k in range(younger):
        core.issue(first + k, LOAD, k * gap)
    core.hold(0, LATER)
    core.hold(len(early_stores), LATER)
    results = await scripted_run(env, ops, hook)
    await quiet(env)
    found = episodes(env, results, start)
    episode = episode_of(found, oldest)
    explain_over(env, results, found)
    reached = False
    if episode is not None:
        fills = [entry[3] for entry in reads(env, start) if entry[0] != line and set_of(entry[0]) == set_of(line)
                 and entry[3] is not None]
        reached = any(episode.start <= c <= episode.start + 12 for c in fills)
    return (f"oldest released {lead} cycles before the first fill, younger misses {gap} apart, stores retiring "
            f"{early} and {NOMINAL_L2_LATENCY + late} cycles after the release"), found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def oldest_load_request_behind_set_work(dut):
    """The oldest load misses to a set into which fills and store-buffer writes of other lines arrive.

    Two sets hold WAYS clean lines each. Two (small build) or three (large)
    younger loads miss on new lines of the first set, two or three cycles
    apart. The oldest load misses on another new line of the set from 2 to
    10 cycles before the last beat of their first fill. Committed stores to
    present lines of both sets retire 2 or 6 cycles after the oldest load
    issues, and more stores to the first set retire around its fill. The
    oldest load must complete within L2 latency plus 24 cycles of its issue.
    """
    env, core, recorder = bound_env(dut, 301)
    await env.start()
    points = [(lead, gap, early, late) for lead in range(2, 11, 2) for gap in (2, 3) for early in (2, 6)
              for late in (4, 10)]
    runs, landed = await sweep_runs(env, points, set_work_case)
    check_episodes(dut, "oldest_load_request_behind_set_work", runs, landed,
                   "a fill of another line of the set within 12 cycles of the oldest load's issue")


# LOAD THAT BECOMES THE OLDEST WITH ITS REQUEST IN FLIGHT

def plru_groups(count):
    """Ways 1 to `count` - 1 grouped so that hits on them in this order leave way 0 as the tree-PLRU choice."""
    groups = []
    size = 1
    while size < count:
        groups.append(list(range(size, 2 * size)))
        size *= 2
    return groups


async def present_line_case(env, point):
    lead, older, retire, touch, rival = point
    core = env.core
    cfg = env.cfg
    ways = cfg.l1d_ways
    set_index = 8
    resident = [line_at(set_index, 1 + way) for way in range(ways)]
    older_line = line_at(50, 1)
    target = line_at(set_index, 30)
    await warm(env, resident + [older_line])

    # The set fills from way 0, so the younger miss evicts the first resident line and X takes way 0.
    # Hits on the other resident lines after the fill leave way 0 as the replacement choice of the
    # committed store to new line Y of the set. Another younger load then misses to the set.
    ops = [store(line_at(set_index, 31), 0x5A5A), load(older_line), load(target + 8), load(target + 16)]
    held, older_index, oldest, younger = 0, 1, 2, 3
    hits = {}
    offset = 0
    for group in plru_groups(ways):
        for k, way in enumerate(group):
            hits[len(ops)] = (offset + k // cfg.load_pipes, k % cfg.load_pipes)
            ops.append(load(resident[way] + 8))
        offset += -(-len(group) // cfg.load_pipes)
    rival_index = len(ops)
    ops.append(load(line_at(set_index, 32)))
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
        due = accepted + NOMINAL_L2_LATENCY + lead
        if once(done, "oldest", c, due):
            release(core, oldest, c)
        if once(done, "older", c, due + older):
            release(core, older_index, c)
        if once(done, "retire", c, due + retire):
            allow_retire(core, held, c)
        if once(done, "rival", c, due + rival):
            release(core, rival_index, c)
        if once(done, "hits", c, due + touch):
            for index, (offset, pipe) in hits.items():
                core.issue_at[(index, LOAD)] = (c + 1 + offset - core.t0, pipe)

    core.clear_script()
    core.issue(younger, LOAD, 0)
    for index in (older_index, oldest, rival_index, *hits):
        core.issue(index, LOAD, LATER)
    core.hold(held, LATER)
    results = await scripted_run(env, ops, hook)
    await quiet(env)
    found = episodes(env, results, start)
    explain_over(env, results, found)
    episode = episode_of(found, oldest)
    fill = next((entry for entry in reads(env, start) if entry[0] == line), None)
    reached = False
    if episode is not None and fill is not None and fill[3] is not None:
        reached = (results[older_index].data > results[oldest].issue and episode.in_flight is None
                   and episode.start >= fill[3] - 4 and bool(episode.rereads))
    return (f"oldest issued {lead + 1:+d} cycles from the younger fill's last beat, older load {older:+d} cycles "
            f"after it, store to the set retiring {retire:+d}, hits on the set from {touch:+d}, a younger miss to "
            f"the set {rival:+d}"), found, reached


async def last_mshr_case(env, point):
    lead, older, retire, early, late = point
    core = env.core
    cfg = env.cfg
    set_index = 8
    resident = [line_at(set_index, 1 + way) for way in range(cfg.l1d_ways)]
    older_line = line_at(50, 1)
    await warm(env, resident + [older_line])

    # Younger misses to other sets leave two MSHRs free, the number a request flagged oldest needs.
    # Committed stores to present lines of the load's set retire around its request, and younger
    # misses to the set come around its request and its fill.
    stores = [store(resident[2] + 8, 0x1234), store(resident[3] + 16, 0x5678)]
    younger = cfg.mshrs - 2
    ops = stores + [load(older_line), load(line_at(set_index, 30) + 8), load(line_at(set_index, 31)),
                    load(line_at(set_index, 32))]
    older_index, oldest, set_early, set_late = 2, 3, 4, 5
    first = len(ops)
    ops += [load(line_at(10 + k, 30)) for k in range(younger)]
    spread = younger // cfg.load_pipes
    start = env.cycle
    done = set()

    def hook(c):
        if core.t0 is not None and once(done, "retire", c, core.t0 + spread + lead + retire):
            allow_retire(core, 0, c)

    core.clear_script()
    for index in range(first, len(ops)):
        core.issue(index, LOAD, 0, pipe=(index - first) % cfg.load_pipes)
    core.issue(oldest, LOAD, spread + lead)
    core.issue(older_index, LOAD, spread + lead + older)
    core.issue(set_early, LOAD, spread + lead + early)
    core.issue(set_late, LOAD, spread + lead + late)
    core.hold(0, LATER)
    results = await scripted_run(env, ops, hook)
    await quiet(env)
    found = episodes(env, results, start)
    explain_over(env, results, found)
    episode = episode_of(found, oldest)
    reached = False
    if episode is not None:
        busy = [entry for entry in reads(env, start) if entry[0] != episode.line and entry[2] < episode.start
                and (entry[3] is None or entry[3] > episode.start)]
        reached = results[older_index].data > results[oldest].issue and len(busy) >= younger
    label = (f"oldest issued {lead} cycles after the last of {younger} younger misses, older load {older:+d} cycles "
             f"after it, stores to its set retiring {retire:+d}, younger misses to its set {early:+d} and {late:+d}")
    return label, found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def load_becomes_oldest_with_request_in_flight(dut):
    """An older load completes while the miss request of the next load is in flight.

    In a first sweep a younger load's miss brings line X into way 0 of a set
    of WAYS clean lines, and load L to X issues 1 or 2 cycles after the
    fill's last beat, so that its request can find X present. Younger loads
    then hit on the set's other lines in an order that leaves way 0 as the
    tree-PLRU choice, the only older load hits and completes 5 or 6 cycles
    after L's issue, a committed store to a new line of the set retires 12
    or 14 cycles before L's issue, so that its miss chooses a victim around
    L's request, and another younger load misses to the set 6 or 8 cycles
    after L. In a second sweep MSHRS - 2 younger loads miss in other
    sets first, so that two MSHRs are left, L misses on a set of present
    lines, and the older load completes 5 or 6 cycles after L's issue.
    Committed stores to the set retire 9 cycles before L's issue, and
    younger loads miss to the set 2 or 5 and 42 or 44 cycles after L. L must
    complete within L2 latency plus 24 cycles of becoming the oldest.
    """
    env, core, recorder = bound_env(dut, 302)
    await env.start()
    points = [(lead, older, retire, 2, rival) for lead in (0, 1) for older in (1, 2) for retire in (-14, -12)
              for rival in (6, 8)]
    runs, landed = await sweep_runs(env, points, present_line_case)
    points = [(lead, older, -10, early, late) for lead in (8, 14) for older in (1, 2) for early in (2, 5)
              for late in (42, 44)]
    mshr_runs, mshr_landed = await sweep_runs(env, points, last_mshr_case)
    dut._log.info("line present: %d of %d runs reached the shape; MSHRs taken: %d of %d", len(landed), len(runs),
                  len(mshr_landed), len(mshr_runs))
    check_episodes(dut, "load_becomes_oldest_with_request_in_flight", runs + mshr_runs, landed + mshr_landed,
                   "an older load completing after the oldest load's issue, with its line present and then read "
                   "again, or with two MSHRs left")


# OLDER STORES AT THE PAGE OFFSET ON OTHER PAGES

async def same_offset_case(env, point):
    late, count, present, staggered = point
    core = env.core
    rng = random.Random(400 + late * 10 + count)
    offset = 0x2C8
    target = BASE_PAGE + offset
    if present:
        await warm(env, [target])
    head = store(BASE_PAGE + 40 * PAGE_BYTES + 0x100, rng.getrandbits(64))
    same = [store(BASE_PAGE + (8 + 4 * k) * PAGE_BYTES + offset + 4 * (k % 2), rng.getrandbits(32), 2)
            for k in range(count)]
    # A store without its address between the last two keeps the first narrowed pass waiting
    unresolved = store(BASE_PAGE + 44 * PAGE_BYTES + 0x640, rng.getrandbits(64))
    ops = [head] + same[:-1] + [unresolved, same[-1], load(target)]
    held, late_index, oldest = 0, count, count + 2
    start = env.cycle
    done = set()

    def hook(c):
        if core.t0 is not None and once(done, "retire", c, core.t0 + late + 2 * NOMINAL_L2_LATENCY + 24):
            allow_retire(core, held, c)

    core.clear_script()
    core.issue(oldest, LOAD, 2)
    core.issue(late_index, STA, 2 + late)
    if staggered:
        for k, index in enumerate(list(range(1, count)) + [count + 1]):
            core.issue(index, STA, 2 + late + 4 * k)
    core.hold(held, LATER)
    results = await scripted_run(env, ops, hook)
    await quiet(env)
    found = episodes(env, results, start)
    explain_over(env, results, found)
    episode = episode_of(found, oldest)
    result = results[oldest]
    reached = episode is not None and len(result.wakeups) >= 3 and results[late_index].issue > result.issue
    resolving = "their STAs 4 cycles apart from then" if staggered else "their STAs before the load"
    return (f"{count} stores at the offset, {resolving}, the STA between the last two {late} cycles after the load, "
            f"its line {'present' if present else 'absent'}, {len(result.wakeups)} passes"), found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def oldest_load_behind_same_offset_stores(dut):
    """The oldest load meets three to five older stores at its page offset on other physical pages.

    Behind a store at the SQ head that cannot retire, word stores overlap the
    oldest load's doubleword at the same page offset on other pages, and a
    store between the last two of them issues its STA 1, 5 or 9 cycles after
    the load. In half of the runs the word stores issue their STAs before
    the load, and in the others from that cycle on, 4 cycles apart, so that
    they resolve while the load waits. The load's line is absent in half of
    the runs. It must return memory and complete within L2 latency plus 24
    cycles of its issue.
    """
    env, core, recorder = bound_env(dut, 303)
    await env.start()
    points = [(late, count, present, staggered) for late in (1, 5, 9) for count in (3, 4, 5) for present in (False, True)
              for staggered in (False, True)]
    runs, landed = await sweep_runs(env, points, same_offset_case)
    check_episodes(dut, "oldest_load_behind_same_offset_stores", runs, landed,
                   "three or more passes of the oldest load, with the STA between the stores after its issue")


# LINE JUST EVICTED DIRTY

async def evicted_dirty_case(env, point):
    delay, other = point
    core = env.core
    ways = env.cfg.l1d_ways
    set_index, other_set = 24, 25
    dirty = [line_at(index, 1 + way) for index in (set_index, other_set) for way in range(ways)]
    evicter = store(line_at(set_index, 40) + 16, 0x7E57)

    # Find the store's dirty victim in the set, then start again from the same state
    await dirty_lines(env, random.Random(500), dirty)
    start = env.cycle
    core.clear_script()
    await env.run([evicter, fence()])
    await quiet(env)
    victims = [line for _, _, line in channel_events(env, "C", start, C_WRITEBACK) if set_of(line) == set_index]
    assert victims, f"the store's miss to set {set_index} wrote back no dirty line"
    victim = victims[0] << 6
    await env.reset()
    await dirty_lines(env, random.Random(500), dirty)

    # A younger miss into the other set of dirty lines takes a writeback buffer around the store's miss
    ops = [evicter, load(victim + 8), load(line_at(other_set, 40))]
    oldest, younger = 1, 2
    start = env.cycle
    core.clear_script()
    core.hold(0, LATER)
    core.issue(oldest, LOAD, LATER)
    core.issue(younger, LOAD, LATER)
    done = set()

    def hook(c):
        if core.t0 is None:
            return
        if once(done, "retire", c, core.t0 + 8):
            allow_retire(core, 0, c)
        committed = core.results[0].std_retire
        if once(done, "load", c, None if committed is None else committed + delay):
            release(core, oldest, c)
        if once(done, "younger", c, None if committed is None else committed + other):
            release(core, younger, c)

    results = await scripted_run(env, ops, hook)
    await quiet(env)
    found = episodes(env, results, start)
    explain_over(env, results, found)
    episode = episode_of(found, oldest)
    reached = False
    if episode is not None and episode.rereads:
        written = [c for c, _, line in channel_events(env, "C", start, C_WRITEBACK) if line == episode.line]
        reached = any(episode.start - 2 <= c <= episode.rereads[0][2] for c in written)
    return (f"oldest issued {delay + 1} cycles after the store's commit, a younger miss to another set of dirty lines "
            f"{other + 1} cycles after it"), found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def oldest_load_line_evicted_dirty(dut):
    """The oldest load misses on its line right after a committed store's miss evicted it dirty.

    Every way of two sets holds a dirty line. A committed store misses on a
    new line of the first set, and a first run finds which line it writes
    back. After a reset and the same stores, the oldest load to that line
    issues from 17 to 20 cycles after the store's commit, and a younger load
    misses into the second set from 11 to 14 cycles after the commit, so
    that its dirty victim takes a writeback buffer around the store's miss.
    The oldest load must complete within L2 latency plus 24 cycles of its
    issue.
    """
    env, core, recorder = bound_env(dut, 304)
    await env.start()
    points = [(delay, other) for delay in range(16, 20) for other in range(10, 14)]
    runs, landed = await sweep_runs(env, points, evicted_dirty_case)
    check_episodes(dut, "oldest_load_line_evicted_dirty", runs, landed,
                   "a Writeback of the oldest load's line between its start and its read")


# OLDEST LOAD AFTER A REMOVED LOAD LEFT ITS MSHR WAITING

async def run_after_wrong_path(env, ops, wrong_ops, resolve):
    """Run a program that a mispredicted path of `wrong_ops` precedes, removed `resolve` cycles after it starts."""
    core = env.core
    env._prepare(ops)
    core.wp = WrongPath(wrong_ops, env._model_at(0).evaluate(wrong_ops), env.cycle + resolve, 0)
    env.counters.wrong_paths += 1
    while not core.done():
        await env._cycle()
    return core.results


async def removed_sleeper_case(env, point):
    resolve, lead, rival, write_lead = point
    core = env.core
    rng = random.Random(800 + 64 * resolve + 8 * lead + rival + 512 * write_lead)
    ways = env.cfg.l1d_ways
    set_index, other_set = 63, 0
    present = line_at(41, 1)
    await warm(env, [present])
    await dirty_lines(env, rng, [line_at(index, 1 + way) for index in (set_index, other_set) for way in range(ways)])

    # On a mispredicted path load X misses on a line of another set and becomes the oldest load
    # while it sleeps, when the load ahead of it hits. Its read is still out when L misses into the
    # full dirty set, a younger load misses into the same set and a committed store's write misses
    # into the second dirty set.
    wrong = [load(present + 8), load(line_at(40, 30) + 8)]
    ops = [store(line_at(other_set, 31) + 24, rng.getrandbits(64)), load(line_at(set_index, 30) + 8),
           load(line_at(set_index, 31) + 16)]
    written, oldest, younger = 0, 1, 2
    start = env.cycle

    core.clear_script()
    core.issue(oldest, LOAD, lead)
    core.issue(younger, LOAD, lead + rival, pipe=env.cfg.load_pipes - 1)
    core.hold(written, lead - write_lead)
    results = await run_after_wrong_path(env, ops, wrong, resolve)
    await quiet(env)
    found = episodes(env, results, start)
    explain_over(env, results, found)
    episode = episode_of(found, oldest)
    removed = pa_line(env, wrong[-1].addr)
    pending = next((entry for entry in reads(env, start) if entry[0] == removed), None)
    result = results[oldest]
    reached = False
    if episode is not None and pending is not None and episode.rereads:
        writebacks = [c for c, _, _ in channel_events(env, "C", result.issue, C_WRITEBACK)
                      if c <= episode.rereads[0][2] + 8]
        reached = (pending[2] < result.issue and (pending[3] is None or pending[3] > episode.rereads[0][2])
                   and len(writebacks) >= 2)
    return (f"removed {resolve} cycles after the mispredicted load, oldest issued {lead} cycles after the program, "
            f"younger miss to its set {rival:+d} from it, store to the other set retiring {write_lead} before it"), \
        found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms",
             expect_error=known_issue("oldest_load_after_removed_sleeper"))
async def oldest_load_after_removed_sleeper(dut):
    """The oldest load misses into a full dirty set while the MSHR of a removed oldest load waits for its grant.

    Two sets hold WAYS dirty lines each. On a mispredicted path a load
    misses on a line of a third set and becomes the oldest load while it
    sleeps on its MSHR, and the path is removed 6 cycles after it was sent,
    before the grant. Load L then misses on a new line of the first dirty
    set 18 to 22 cycles after the program is sent, a younger load misses
    into the same set 1 or 2 cycles before L, and a committed store to a
    new line of the second dirty set retires from 23 to 14 cycles before L,
    so that its write misses around L's request. L must complete within L2
    latency plus 24 cycles of its issue.
    """
    env, core, recorder = bound_env(dut, 307)
    await env.start()
    points = [(6, lead, rival, write_lead) for lead in (18, 20, 22) for rival in (-2, -1)
              for write_lead in range(14, 24)]
    runs, landed = await sweep_runs(env, points, removed_sleeper_case)
    check_episodes(dut, "oldest_load_after_removed_sleeper", runs, landed,
                   "the removed load's read pending past the oldest load's read, with two Writebacks from the "
                   "oldest load's issue to 8 cycles after its read")


# ONE PAGE-OFFSET REPLAY AND A STORE-BUFFER WRITE TO THE SET

async def offset_replay_case(env, point):
    sta_lead, retire_lead, write_lead = point
    core = env.core
    rng = random.Random(600 + 64 * sta_lead + 8 * retire_lead + write_lead)
    offset = 0xFE0
    target = BASE_PAGE + 3 * PAGE_BYTES + offset
    word = BASE_PAGE + 7 * PAGE_BYTES + offset + 4
    half = BASE_PAGE + 11 * PAGE_BYTES + offset + 6
    written = BASE_PAGE + 15 * PAGE_BYTES + offset + 16
    await warm(env, [written])

    # A committed store to a present line of set 63 retires ahead of the two stores at the load's
    # page offset, so that its store-buffer write enters the set around the load's request.
    ops = [store(written, rng.getrandbits(64)), store(half, rng.getrandbits(16), 1),
           store(word, rng.getrandbits(32), 2), load(target)]
    write_index, half_index, word_index, oldest = 0, 1, 2, 3
    issue = 30
    start = env.cycle

    core.clear_script()
    core.issue(oldest, LOAD, issue)
    core.issue(word_index, STA, issue - sta_lead)
    core.hold(write_index, issue - write_lead)
    core.hold(half_index, issue - retire_lead)
    results = await env.run(ops)
    await quiet(env)
    found = episodes(env, results, start)
    explain_over(env, results, found)
    episode = episode_of(found, oldest)
    result = results[oldest]
    reached = episode is not None and len(result.wakeups) >= 3 and bool(episode.rereads)
    return (f"word store's STA {sta_lead} cycles before the load, half store retiring {retire_lead} cycles before "
            f"it, store to set 63 retiring {write_lead} cycles before it, {len(result.wakeups)} passes"), found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms",
             expect_error=known_issue("oldest_load_offset_replay_behind_set_write"))
async def oldest_load_offset_replay_behind_set_write(dut):
    """The oldest load replays once behind two stores at its page offset, then meets a store-buffer write.

    The load reads 8 bytes at page offset 0xFE0 (set 63) and misses. Two
    older stores on other pages match its page offset: a half at 0xFE6,
    which retires in the cycle before the load issues or in the same cycle,
    and a younger word at 0xFE4, whose STA issues 5 or 7 cycles before the
    load. A committed store to a present line of set 63 retires from 18
    to 6 cycles before the load, so that its store-buffer write enters the
    set around the load's miss request. The load must return memory and
    complete within L2 latency plus 24 cycles of its issue.
    """
    env, core, recorder = bound_env(dut, 305)
    await env.start()
    points = [(sta_lead, retire_lead, write_lead) for sta_lead in (5, 7) for retire_lead in (0, 1)
              for write_lead in range(6, 19)]
    runs, landed = await sweep_runs(env, points, offset_replay_case)
    check_episodes(dut, "oldest_load_offset_replay_behind_set_write", runs, landed,
                   "a replay of the oldest load")


# LOAD THAT BECOMES THE OLDEST JUST AFTER ITS MISS WAS REFUSED

async def refused_miss_case(env, point):
    gap, older = point
    core = env.core
    cfg = env.cfg
    younger = cfg.mshrs - 2
    older_line = line_at(50, 1)
    await warm(env, [older_line])

    # Younger misses to other sets take every MSHR that a younger miss may have, so the next
    # load's miss is refused unless it is the oldest. The older load hits and completes around
    # that miss's request.
    ops = [load(older_line + 8), load(line_at(20, 30) + 8)]
    older_index, oldest = 0, 1
    first = len(ops)
    ops += [load(line_at(30 + k, 30)) for k in range(younger)]
    spread = -(-younger // cfg.load_pipes)
    start = env.cycle

    core.clear_script()
    for k in range(younger):
        core.issue(first + k, LOAD, k // cfg.load_pipes, pipe=k % cfg.load_pipes)
    core.issue(oldest, LOAD, spread + gap)
    core.issue(older_index, LOAD, spread + gap + older, pipe=cfg.load_pipes - 1)
    results = await env.run(ops)
    await quiet(env)
    found = episodes(env, results, start)
    explain_over(env, results, found)
    episode = episode_of(found, oldest)
    result = results[oldest]
    reached = False
    if episode is not None:
        busy = [entry for entry in reads(env, start) if entry[0] != episode.line and entry[2] < result.issue + 4
                and (entry[3] is None or entry[3] > result.issue + 8)]
        reached = result.issue < results[older_index].data <= result.issue + 10 and len(busy) == younger
    return (f"oldest issued {gap} cycles after the last of {younger} younger misses, the older load {older:+d} "
            f"cycles after it"), found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms",
             expect_error=known_issue("load_becomes_oldest_after_refused_miss"))
async def load_becomes_oldest_after_refused_miss(dut):
    """A load becomes the oldest around the cycle its miss is refused for want of an MSHR.

    MSHRS - 2 younger loads miss in other sets, which leaves only the
    MSHRs kept for the oldest load and the store buffer. Load L misses
    about as many cycles after the last of them as they take to be
    allocated, and the only older load hits and issues from 1 cycle before
    to 6 cycles after L, so that L becomes the oldest while its request is
    in the controller or just after it was refused. L must complete within
    L2 latency plus 24 cycles of becoming the oldest.
    """
    env, core, recorder = bound_env(dut, 306)
    await env.start()
    younger = env.cfg.mshrs - 2
    points = [(gap, older) for gap in (max(1, younger - 3), younger + 1) for older in range(-1, 7)]
    runs, landed = await sweep_runs(env, points, refused_miss_case)
    check_episodes(dut, "load_becomes_oldest_after_refused_miss", runs, landed,
                   "the older load completing after the oldest load's issue, with every MSHR open to a younger "
                   "miss busy")


# STRESS STREAMS WITH ONE CHECKED

async def stress_seeds(dut, name, seeds, checked):
    """Run the streams of `oldest_load_bound_two_sets` for `seeds` in its order and check the episodes of
    those in `checked`. The streams ahead of them set the core stub's random issue order."""
    env, core, recorder = stress_env(dut, 201)
    await env.start()
    pages = env.cfg.l1d_ways + 3
    runs = []
    for seed in seeds:
        await env.reset()
        rng = random.Random(seed)
        start = env.cycle
        core.clear_script()
        results = await env.run(two_set_stream(rng, STRESS_OPS, pages))
        if seed in checked:
            found = episodes(env, results, start)
            runs.append((f"stream seed {seed}", found))
            for episode in found:
                if episode.over:
                    explain(dut._log, env, results, episode, f"stream seed {seed}")
        await quiet(env)
        await env.check_memory()
    check_episodes(dut, name, runs, [label for label, found in runs if found], "an oldest-load episode")


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms",
             expect_error=known_issue("oldest_load_after_flushed_request"))
async def oldest_load_after_flushed_request(dut):
    """Streams 211 to 216 of ``oldest_load_bound_two_sets``, with the episodes of stream 216 checked.

    On the small build stream 216 meets review finding 9.2: a flush
    removes a load whose miss request is already registered, and a new
    load takes its LQ index and becomes the oldest. Every oldest-load
    episode of the stream must end within L2 latency plus 24 cycles, and
    values and memory are checked in every stream.
    """
    await stress_seeds(dut, "oldest_load_after_flushed_request", range(211, 217), (216,))


# STRESS STREAMS THAT START FROM THEIR OWN SEED

STREAM_PC_BASE = 0x80_0000
THREE_SETS = (0, 13, 63)

# Mispredicted paths of 4 to 10 operations, resolved 20 to 60 cycles after they start
WRONG_PATHS = STRESS.but(wrong_path_rate=0.03, wrong_path_ops=(4, 10), wrong_path_resolve=(20, 60))


def page_stream(rng, count, pages, sets, load_rate, store_rate):
    """Loads and stores as in `two_set_stream` over a line of each of `sets` on each page, and other micro-ops.

    The rest of the operations are FENCE, LR, SC and AMO operations of word
    or doubleword size on the same lines.
    """
    lines = [line_at(index, 1 + page) for index in sets for page in range(pages)]
    ops = []
    for _ in range(count):
        line = line_at(rng.choice(sets), 1 + rng.randrange(pages))
        dword = rng.randrange(8)
        size = (line // PAGE_BYTES + dword) % 4
        address = line + 8 * dword + rng.randrange(0, 8, 1 << size)
        draw = rng.random()
        if draw < load_rate:
            ops.append(MemOp("load", address, size, ext=rng.choice((EXT_ZERO, EXT_SIGN))))
        elif draw < load_rate + store_rate:
            ops.append(MemOp("store", address, size, data=rng.getrandbits(64)))
        else:
            ops.append(random_atomic(rng, lines))
    return ops


def barrier_completions(results):
    """For each operation, the last completion of an older FENCE, LR, SC or AMO, or None."""
    barrier = []
    latest = None
    for result in results:
        barrier.append(latest)
        if result.op.kind in ("fence", "lr", "sc", "amo") and result.complete is not None:
            latest = result.complete if latest is None else max(latest, result.complete)
    return barrier


def after_barriers(results, found):
    """Start each episode no earlier than the completion of the last older FENCE, LR, SC or AMO.

    The bound leaves out the wait for such an operation, which the LSU
    also serves through its hold bits.
    """
    barrier = barrier_completions(results)
    kept = []
    for episode in found:
        done = barrier[episode.index]
        if done is not None and done > episode.start:
            episode.start = done
        if episode.end > episode.start:
            kept.append(episode)
    return kept


async def own_seed_streams(dut, name, seeds, make_stream, knobs=STRESS, reached=None):
    """Run one stream for each of `seeds`, each after a reset and from its own seed.

    The seed draws the stream and restarts the random source of the core
    stub, the DTLB and the L2, and the PCs start from one base in every
    stream, so a stream runs the same alone as among others. Values and
    memory are checked in every stream. Returns (label, episodes) of every
    stream and the labels of those in which `reached(results, episodes)`
    holds, or which have an episode at all when it is None.
    """
    env, core, recorder = stress_env(dut, 201, knobs)
    await env.start()
    runs = []
    landed = []
    for seed in seeds:
        await env.reset()
        env.rng.seed(seed)
        core.next_pc = STREAM_PC_BASE
        del env.l2.log[:]
        recorder.forget(env.cycle)
        start = env.cycle
        flushes = env.counters.order_flushes
        core.clear_script()
        results = await env.run(make_stream(random.Random(seed), env.cfg))
        found = after_barriers(results, episodes(env, results, start))
        over = [episode for episode in found if episode.over]
        worst = max(found, key=lambda episode: episode.latency - episode.bound, default=None)
        dut._log.info("stream seed %d: %d cycles, %d ordering flushes, %d episodes, worst %s, %d over the bound",
                      seed, env.cycle - start, env.counters.order_flushes - flushes, len(found),
                      "none" if worst is None else f"{worst.latency} against {worst.bound}", len(over))
        runs.append((f"stream seed {seed}", found))
        if reached(results, found) if reached is not None else found:
            landed.append(f"stream seed {seed}")
        for episode in over:
            explain(dut._log, env, results, episode, f"stream seed {seed}")
        await quiet(env)
        await env.check_memory()
    return runs, landed


def two_set_ops(rng, cfg):
    return two_set_stream(rng, STRESS_OPS, cfg.l1d_ways + 3)


def three_set_ops(rng, cfg):
    return page_stream(rng, STRESS_OPS, cfg.l1d_ways + 3, THREE_SETS, 0.55, 0.35)


def three_set_memory_ops(rng, cfg):
    return page_stream(rng, STRESS_OPS, cfg.l1d_ways + 3, THREE_SETS, 0.55 / 0.9, 1.0)


# Streams of the two-set stress with mispredicted paths in which a flush removes the oldest load
# in the cycle its miss request takes the last MSHR
FLUSH_IN_REQUEST_SEEDS = (5079,)

# Streams of the same stress in which the oldest load takes the last MSHR and a flush removes it
# a few cycles later, before its grant
REMOVED_MISS_SEEDS = (5047, 5055, 5058)

# Streams of the three-set stress with mispredicted paths in which the oldest load's read leaves
# late
THREE_SET_SEEDS = (6192, 6207, 6404, 6527)

# Streams of the two-set stress in which the oldest load missed while younger and at most one other
# read is open when it becomes the oldest
HELD_READ_SEEDS = (7268,)

# Streams of the three-set stress with FENCE, LR, SC and AMO operations in which the oldest load
# passes again 7 cycles after an older barrier completes
BARRIER_SEEDS = (1008, 1019, 1023, 1024, 1031, 1034)


async def checked_streams(dut, name, seeds, make_stream, knobs=STRESS, reached=None, aimed="an oldest-load episode"):
    runs, landed = await own_seed_streams(dut, name, seeds, make_stream, knobs=knobs, reached=reached)
    check_episodes(dut, name, runs, landed, aimed)


@cocotb.test(timeout_time=TIMEOUT_MS * 60, timeout_unit="ms",
             expect_error=known_issue("oldest_load_after_flush_in_request_cycle"))
async def oldest_load_after_flush_in_request_cycle(dut):
    """Streams of the two-set stress with mispredicted paths, in which a flush meets the oldest load's request.

    The operations are those of ``oldest_load_bound_two_sets`` (loads 60 %,
    stores 40 %, 1 to 8 bytes over WAYS + 3 pages with a line in sets 0 and
    63 each, issue in random order, reads granted 30 cycles after
    acceptance), and mispredicted paths of 4 to 10 operations on the same
    lines are resolved 20 to 60 cycles after they start. In these streams a
    load of such a path, refused an MSHR while younger, becomes the oldest,
    and the flush that removes it comes in the cycle its retried request is
    decided. Every oldest-load episode must end within L2 latency plus 24
    cycles, and values and memory are checked.
    """
    await checked_streams(dut, "oldest_load_after_flush_in_request_cycle", FLUSH_IN_REQUEST_SEEDS, two_set_ops,
                          WRONG_PATHS)


@cocotb.test(timeout_time=TIMEOUT_MS * 60, timeout_unit="ms",
             expect_error=known_issue("oldest_load_after_removed_oldest_miss"))
async def oldest_load_after_removed_oldest_miss(dut):
    """Streams of the same stress chosen for an oldest load's miss that takes the last MSHR shortly before a flush.

    The streams were chosen where a load on a mispredicted path took the
    last free MSHR as the oldest load, with the others held by store-buffer
    and younger misses, and the path was resolved before the grant, so the
    next oldest load missed while every MSHR was busy. The age hold from
    half the LQ free changes the issue order, and the streams no longer
    reach that case. Every
    oldest-load episode must end within L2 latency plus 24 cycles, and
    values and memory are checked.
    """
    await checked_streams(dut, "oldest_load_after_removed_oldest_miss", REMOVED_MISS_SEEDS, two_set_ops, WRONG_PATHS)


@cocotb.test(timeout_time=TIMEOUT_MS * 60, timeout_unit="ms",
             expect_error=known_issue("oldest_load_bound_three_sets"))
async def oldest_load_bound_three_sets(dut):
    """Random loads and stores on three sets of WAYS + 3 pages with mispredicted paths, against the oldest-load bound.

    Every page has a line in sets 0, 13 and 63. Of the operations 55 % are
    loads and 35 % stores of 1 to 8 bytes with one size for each doubleword
    of a page, in proportion, and mispredicted paths of 4 to 10 loads and
    stores on the same lines are resolved 20 to 60 cycles after they start.
    Micro-ops issue a cycle after allocation in random order, rename and
    retire move four a cycle, reads are granted 30 cycles after acceptance
    and WbAck comes at once. Every load value and the memory are checked,
    and every oldest-load episode must end within L2 latency plus 24 cycles.
    """
    await checked_streams(dut, "oldest_load_bound_three_sets", THREE_SET_SEEDS, three_set_memory_ops, WRONG_PATHS)


@cocotb.test(timeout_time=TIMEOUT_MS * 60, timeout_unit="ms",
             expect_error=known_issue("oldest_load_read_held_two_sets"))
async def oldest_load_read_held_two_sets(dut):
    """A stream of ``oldest_load_bound_two_sets``, from its own seed, whose oldest load missed while younger.

    At most one other read is open when the load becomes the oldest, and
    its victim is the line of a committed store. Every oldest-load episode
    must end within L2 latency plus 24 cycles, and values and memory are
    checked.
    """
    await checked_streams(dut, "oldest_load_read_held_two_sets", HELD_READ_SEEDS, two_set_ops)


@cocotb.test(timeout_time=TIMEOUT_MS * 60, timeout_unit="ms",
             expect_error=known_issue("oldest_load_after_barrier_completes"))
async def oldest_load_after_barrier_completes(dut):
    """Streams of the three-set stress with barriers, in which the oldest load waits behind an older barrier.

    Of the operations 55 % are loads, 35 % stores and the rest FENCE, LR,
    SC and AMO operations, over lines of sets 0, 13 and 63 on WAYS + 3
    pages. A load younger than a barrier issues before the barrier completes
    and becomes the oldest load when it does. The count starts at the
    barrier's completion, and every oldest-load episode must end within L2
    latency plus 24 cycles. Values and memory are checked.
    """
    await checked_streams(dut, "oldest_load_after_barrier_completes", BARRIER_SEEDS, three_set_ops)


# Keep pytest from collecting the cocotb tests, which the runner starts
for _test in (oldest_load_bound_two_sets, oldest_load_request_behind_set_work,
              load_becomes_oldest_with_request_in_flight, oldest_load_behind_same_offset_stores,
              oldest_load_line_evicted_dirty, oldest_load_after_removed_sleeper,
              oldest_load_offset_replay_behind_set_write,
              oldest_load_after_flushed_request, load_becomes_oldest_after_refused_miss,
              oldest_load_after_flush_in_request_cycle, oldest_load_after_removed_oldest_miss,
              oldest_load_bound_three_sets, oldest_load_read_held_two_sets, oldest_load_after_barrier_completes):
    _test.__test__ = False
del _test


# PAGE REPLAY AND A STORE-BUFFER WRITE TO THE SET

async def page_replay_case(env, point):
    retire, issue = point
    core = env.core
    rng = random.Random(600 + retire)
    offset = 0xFE0
    resident = line_at(63, 30)
    await warm(env, [resident])

    # A committed store to a present line of the load's set reaches the L1 around the load's miss.
    # Two stores on other pages at the load's page offset wait behind a held store.
    committed = store(resident + 8, rng.getrandbits(64))
    held = store(BASE_PAGE + 40 * PAGE_BYTES + 0x100, rng.getrandbits(64))
    word = store(BASE_PAGE + 8 * PAGE_BYTES + offset + 4, rng.getrandbits(32), 2)
    half = store(BASE_PAGE + 12 * PAGE_BYTES + offset + 6, rng.getrandbits(16), 1)
    ops = [committed, held, word, half, load(BASE_PAGE + offset)]
    oldest = 4
    start = env.cycle
    done = set()

    def hook(c):
        if core.t0 is None:
            return
        if once(done, "commit", c, core.t0 + retire):
            allow_retire(core, 0, c)
        if once(done, "release", c, core.t0 + issue + 2 * NOMINAL_L2_LATENCY + 24):
            allow_retire(core, 1, c)

    core.clear_script()
    core.issue(oldest, LOAD, issue)
    core.hold(0, LATER)
    core.hold(1, LATER)
    results = await scripted_run(env, ops, hook)
    await quiet(env)
    found = episodes(env, results, start)
    explain_over(env, results, found)
    episode = episode_of(found, oldest)
    result = results[oldest]
    reached = episode is not None and len(result.wakeups) == 3 and len(episode.rereads) == 1
    return (f"committed store to the set retiring {retire - issue:+d} cycles from the load's issue, "
            f"{len(result.wakeups)} passes"), found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def oldest_load_page_replay_behind_set_write(dut):
    """The oldest load replays past two stores on other pages and misses while a store-buffer write enters its set.

    The load reads 8 bytes at page offset 0xFE0 (set 63) of an absent line.
    Behind a store that cannot retire, a 4-byte store at 0xFE4 and a 2-byte
    store at 0xFE6 on two other pages have their addresses, so the first pass
    selects a store on another page and replays once. A committed store to a
    present line of set 63 retires from 24 to 8 cycles before the load
    issues, so that its store-buffer write enters the set around the load's
    miss request. The load must return memory and complete within L2
    latency plus 24 cycles of its issue.
    """
    env, core, recorder = bound_env(dut, 305)
    await env.start()
    issue = 30
    points = [(retire, issue) for retire in range(issue - 24, issue - 7)]
    runs, landed = await sweep_runs(env, points, page_replay_case)
    check_episodes(dut, "oldest_load_page_replay_behind_set_write", runs, landed,
                   "a page replay of the oldest load and one read of its line")


oldest_load_page_replay_behind_set_write.__test__ = False


# LINE EVICTED DIRTY JUST BEFORE A PAGE REPLAY

HINT_ALIAS = 0x10_0000          # another page with the same VA[19:12]


async def own_victim_case(env, point):
    delay, width, rival = point
    core = env.core
    ways = env.cfg.l1d_ways
    set_index, other_set = 0, 63
    rng = random.Random(700 + 8 * delay + width)
    dirty = [line_at(index, 1 + way) for index in (set_index, other_set) for way in range(ways)]
    evicter = store(line_at(set_index, 40) + 16, rng.getrandbits(64))

    # Find the store's dirty victim in the full dirty set, then start again from the same state
    await dirty_lines(env, random.Random(700), dirty)
    start = env.cycle
    core.clear_script()
    await env.run([evicter, fence()])
    await quiet(env)
    victims = [line for _, _, line in channel_events(env, "C", start, C_WRITEBACK) if set_of(line) == set_index]
    assert victims, f"the store's miss to set {set_index} wrote back no dirty line"
    victim = victims[0] << 6
    await env.reset()
    await dirty_lines(env, random.Random(700), dirty)

    # The load reads the victim line at a page offset that an older store writes on the page 1 MiB
    # above. That store has its address and cannot retire, and its VA[19:12] equals the load's, so
    # the first pass replays. A younger miss into the other dirty set keeps C busy around the
    # Writeback of the load's line.
    offset = 8
    other = store(victim + HINT_ALIAS + offset + 8 - (1 << width), rng.getrandbits(8 << width), width)
    ops = [evicter, other, load(victim + offset), load(line_at(other_set, 40) + 8)]
    written, held, oldest, younger = 0, 1, 2, 3
    late = 2 * NOMINAL_L2_LATENCY + 24
    start = env.cycle
    done = set()

    def hook(c):
        if core.t0 is None:
            return
        if once(done, "retire", c, core.t0 + 8):
            allow_retire(core, written, c)
        committed = core.results[written].std_retire
        if committed is None:
            return
        if once(done, "load", c, committed + delay):
            release(core, oldest, c)
        if once(done, "younger", c, committed + delay + (late if rival is None else rival)):
            release(core, younger, c)
        if once(done, "held", c, committed + delay + late):
            allow_retire(core, held, c)

    core.clear_script()
    core.hold(written, LATER)
    core.hold(held, LATER)
    core.issue(oldest, LOAD, LATER)
    core.issue(younger, LOAD, LATER, pipe=env.cfg.load_pipes - 1)
    results = await scripted_run(env, ops, hook)
    await quiet(env)
    found = episodes(env, results, start)
    explain_over(env, results, found)
    episode = episode_of(found, oldest)
    passes = len(results[oldest].wakeups)
    reached = False
    if episode is not None and episode.rereads and passes >= 3:
        others = [c for c, _, line in channel_events(env, "C", episode.start, C_WRITEBACK)
                  if line != episode.line and set_of(line) == set_index and c <= episode.end]
        reached = bool(own_writebacks(env, episode)) and bool(others)
    younger_text = "no younger miss" if rival is None else f"a younger miss {rival:+d} cycles from it"
    return (f"oldest issued {delay + 1} cycles after the store's commit, a {1 << width}-byte older store at its "
            f"page offset, {younger_text}, {passes} passes"), found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def oldest_load_replay_behind_own_victim_read(dut):
    """The oldest load replays at its page offset while its dirty line leaves, and misses into a set of dirty lines.

    Every way of sets 0 and 63 holds a dirty line. A committed store misses
    on a new line of set 0, and a first run finds which line it writes
    back. After a reset and the same stores, the oldest load reads that
    line from 13 to 19 cycles after the store's commit. An older 8- or
    4-byte store writes the load's page offset on another page with the
    same VA[19:12], has its address and cannot retire, so the load's first
    pass replays. The load's miss allocates an MSHR whose victim is dirty
    too. A younger load misses into set 63 from 7 to 3 cycles before the
    oldest load issues, or not until it has completed. The oldest load must
    return memory and complete within L2 latency plus 24 cycles of its issue.
    """
    env, core, recorder = bound_env(dut, 308)
    await env.start()
    points = [(delay, width, rival) for delay in range(12, 19) for width in (3, 2)
              for rival in (None, -7, -6, -5, -4, -3)]
    runs, landed = await sweep_runs(env, points, own_victim_case)
    check_episodes(dut, "oldest_load_replay_behind_own_victim_read", runs, landed,
                   "a replay of the oldest load, a Writeback of its line around its start and one of another line "
                   "of its set before its data")


oldest_load_replay_behind_own_victim_read.__test__ = False


# BARRIER MIX ON TWO SETS

# Upper ends of the shares of each kind of operation
BARRIER_MIX = ((0.55, "load"), (0.90, "store"), (0.93, "amo"), (0.955, "lr"), (0.98, "sc"), (1.0, "fence"))

# Streams of the barrier mix in which the oldest load is released by an older barrier's completion
# and misses behind a younger miss to its set
BARRIER_MIX_SEEDS = (2000, 2004, 2006, 2014, 2026, 2029)


def barrier_mix_ops(rng, cfg):
    """Loads and stores as in `two_set_stream`, and FENCE, LR, SC and AMO operations on the same lines."""
    pages = cfg.l1d_ways + 3
    lines = [line_at(index, 1 + page) for index in SETS for page in range(pages)]
    ops = []
    for _ in range(STRESS_OPS):
        line = line_at(rng.choice(SETS), 1 + rng.randrange(pages))
        dword = rng.randrange(8)
        size = (line // PAGE_BYTES + dword) % 4
        address = line + 8 * dword + rng.randrange(0, 8, 1 << size)
        draw = rng.random()
        kind = next(kind for end, kind in BARRIER_MIX if draw < end)
        if kind == "load":
            ops.append(MemOp("load", address, size, ext=rng.choice((EXT_ZERO, EXT_SIGN))))
        elif kind == "store":
            ops.append(MemOp("store", address, size, data=rng.getrandbits(64)))
        elif kind == "fence":
            ops.append(MemOp("fence", 0, 3))
        else:
            ops.append(random_atomic(rng, lines, kinds=(kind,)))
    return ops


def released_by_barrier(results, found):
    """True when an episode starts at an older barrier's completion and reads its line from the L2."""
    barrier = barrier_completions(results)
    return any(episode.start == barrier[episode.index] and episode.rereads for episode in found)


@cocotb.test(timeout_time=TIMEOUT_MS * 60, timeout_unit="ms")
async def oldest_load_after_barrier_mix(dut):
    """Streams of the two-set stress with FENCE, LR, SC and AMO operations, counted from a barrier's completion.

    Of the operations 55 % are loads, 35 % stores, 3 % AMOs, 2.5 % LRs,
    2.5 % SCs and 2 % FENCEs, over the lines of sets 0 and 63 on WAYS + 3
    pages, with the issue, retire and L2 of ``oldest_load_bound_two_sets``.
    An episode starts no earlier than the completion of the last older
    FENCE, LR, SC or AMO, and every oldest-load episode must end within L2
    latency plus 24 cycles. Values and memory are checked.
    """
    await checked_streams(dut, "oldest_load_after_barrier_mix", BARRIER_MIX_SEEDS, barrier_mix_ops,
                          reached=released_by_barrier,
                          aimed="an oldest-load episode that starts at an older barrier's completion and reads "
                                "its line")


oldest_load_after_barrier_mix.__test__ = False
