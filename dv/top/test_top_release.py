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
from env.config import AMO_ADD, C_WRITEBACK, EXT_SIGN, LOAD, PAGE_BYTES, STA, STD  # noqa: E402
from scripted import EAGER, scripted_env  # noqa: E402
from test_perf import FullWidth  # noqa: E402
from test_top_repairs import (  # noqa: E402
    BOUND_L2, LATER, NOMINAL_L2_LATENCY, BoundMissed, Episode, allow_retire, amo, channel_events, check_episodes,
    dirty_lines, episode_of, episodes, fence, line_at, load, lr, once, pa_line, quiet, reads, release,
    scripted_run, set_of, store, sweep_runs, warm,
)

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_MS = 10
BARRIERS = ("fence", "amo", "lr", "sc")
BARRIER_SET, OLDER_SET, LOAD_SET = 21, 20, 63

# Groups of four micro-ops every cycle, each micro-op ready a cycle after allocation
RELEASE = EAGER.but(store_split_rate=0.0, **BOUND_L2)


class HoldLate(Exception):
    """A hold bit that did not follow the rule of its condition. Raised apart from value checks."""


# KNOWN ISSUES
# Hold timing and bounds this tree misses. These tests still run and must
# still miss; a pass is reported as an error, so the list is kept current.
KNOWN_ISSUES = {
    **{("oldest_load_page_replay_into_dirty_set", build): (BoundMissed,) for build in ("large", "small")},
}


def known_issue(name):
    return KNOWN_ISSUES.get((name, BUILD), ())


# PYTEST ENTRY

@pytest.mark.parametrize("build", ("large", "small"))
def test_release(build):
    import runner
    runner.run("top_release", "mfl_lsu", "test_top_release", HERE, build=build)


# OPERATIONS AND HELPERS

def release_env(dut, seed):
    env, core, recorder = scripted_env(dut, BUILD, seed, RELEASE, log=dut._log)
    core.rng = FullWidth(core.rng, (RELEASE.alloc_width, RELEASE.retire_width))
    return env, core, recorder


def barrier(kind, address, rng):
    if kind == "fence":
        return fence()
    if kind == "lr":
        return lr(address)
    if kind == "sc":
        return MemOp("sc", address, 3, ext=EXT_SIGN, data=rng.getrandbits(64))
    return amo(address, AMO_ADD, rng.getrandbits(64))


def lq_index_watch(core, indices):
    """A hook that keeps the LQ index of each load of `indices` while it is live."""
    found = {}

    def hook(c):
        for index in indices:
            uop = core.live_of.get(index)
            if uop is not None and uop.lq is not None:
                found[index] = uop.lq

    return found, hook


def completion_watch(core, index):
    """A hook that keeps the completion cycle of op `index`'s first micro-op once it is seen."""
    seen = {}

    def hook(c):
        if "cycle" in seen:
            return
        uop = next((u for u in core.rob if u.index == index and u.kind != STD and not u.wrong), None)
        if uop is not None and uop.cmpl is not None:
            seen["cycle"] = uop.cmpl

    return seen, hook


def hook_chain(*hooks):
    def hook(c):
        for each in hooks:
            each(c)

    return hook


def hold_bit(recorder, c, lq):
    obs = recorder.obs.get(c)
    return None if obs is None else (obs.lq_hold >> lq) & 1


def hold_faults(recorder, label, lq, held_from, held_to, released):
    """Faults of one load's hold bit: it must be set from `held_from` to `held_to` and clear at `released`."""
    faults = []
    clear = [c for c in range(held_from, held_to + 1) if hold_bit(recorder, c, lq) != 1]
    if clear:
        faults.append(f"{label}: hold bit of LQ {lq} clear at {clear[:4]} while its condition held")
    seen = hold_bit(recorder, released, lq)
    if seen != 0:
        fall = next((c for c in range(released, released + 64) if hold_bit(recorder, c, lq) == 0), None)
        faults.append(f"{label}: hold bit of LQ {lq} set at {released}, where it must be clear, and clear first "
                      f"at {fall}")
    return faults


def counted_episodes(env, core, results, start, done):
    """Oldest-load episodes that count from the completion `done` of the last barrier ahead of the loads.

    A load that the scheduler would have issued by then counts from `done`,
    because the hold bit alone keeps it back, and a later one counts from the
    cycle that its script asks for.
    """
    found = reads(env, start)
    writebacks = [c for c, _, _ in channel_events(env, "C", start, C_WRITEBACK)]
    out = []
    finished = done
    for index, result in enumerate(results):
        if not result.op.is_load or result.data is None or result.issue is None:
            continue
        offset = core.issue_at.get((index, LOAD))
        wanted = result.issue if offset is None else min(result.issue, core.t0 + offset[0])
        begin = max(finished, wanted)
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


def check_holds(dut, name, faults):
    for fault in faults[:8]:
        dut._log.info("%s", fault)
    if faults:
        raise HoldLate(f"{name}: {len(faults)} hold-bit faults, first: {faults[0]}")


def check_all(dut, name, runs, landed, aimed, faults):
    """Hold faults and bound misses both fail, and so does a run that missed the shape aimed at."""
    missed = [label for label, _ in runs if label not in landed]
    assert not missed, f"{name}: {len(missed)} runs did not reach {aimed}, first: {missed[0]}"
    try:
        check_episodes(dut, name, runs, landed, aimed)
    except BoundMissed:
        check_holds(dut, name, faults)
        raise
    check_holds(dut, name, faults)


# LOADS BEHIND ONE BARRIER

async def barrier_case(env, recorder, point, faults):
    """One or two loads behind a barrier that an older store keeps from the ROB head.

    `shape` gives the oldest load L as "held" (scheduled after its hold bit
    rose) or "asleep" (issued before), and `younger` gives a second load M
    to another line of L's set as None, "asleep", or an offset from the
    release cycle at which the scheduler asks to issue it.
    """
    kind, shape, younger, retire = point
    core = env.core
    rng = random.Random(f"{kind} {shape} {younger} {retire}")
    older_line = line_at(OLDER_SET, 2)
    barrier_line = line_at(BARRIER_SET, 3)
    await warm(env, [older_line, barrier_line])

    # Two older stores fill the first group, so that the barrier and the loads are allocated together
    ops = [store(older_line + 8, rng.getrandbits(64)), store(older_line + 40, rng.getrandbits(64)),
           barrier(kind, barrier_line + 16, rng), load(line_at(LOAD_SET, 30) + 8)]
    fenced, oldest = 2, 3
    if younger is not None:
        ops.append(load(line_at(LOAD_SET, 31) + 24))
    loads = list(range(oldest, len(ops)))
    start = env.cycle
    lq, watch = lq_index_watch(core, loads)
    done = set()

    barrier_done, completion = completion_watch(core, fenced)

    def schedule(c):
        if core.t0 is None or younger is None or younger == "asleep":
            return
        completed = barrier_done.get("cycle")
        if once(done, "younger", c, completed):
            core.issue_at[(oldest + 1, LOAD)] = (max(c + 1, completed + 1 + younger) - core.t0, env.cfg.load_pipes - 1)

    core.clear_script()
    core.issue(oldest, LOAD, 0 if shape == "asleep" else 4)
    if younger == "asleep":
        core.issue(oldest + 1, LOAD, 0, pipe=env.cfg.load_pipes - 1)
    elif younger is not None:
        core.issue(oldest + 1, LOAD, LATER, pipe=env.cfg.load_pipes - 1)
    core.hold(0, retire)
    results = await scripted_run(env, ops, hook_chain(watch, completion, schedule))
    await quiet(env)

    label = (f"{kind}, oldest load {shape}, younger load "
             f"{'none' if younger is None else younger if younger == 'asleep' else f'asked for {younger:+d}'}, "
             f"older store retiring at {retire}")
    held = results[fenced]
    completed = held.complete
    assert completed is not None, f"{label}: the {kind} did not complete"
    reached = True
    for index in loads:
        result = results[index]
        if index not in lq:
            faults.append(f"{label}: LQ index of load {index} not seen")
            reached = False
            continue
        faults.extend(hold_faults(recorder, f"{label}, load {index}", lq[index], held.alloc + 3, completed - 1,
                                  completed + 1))
        asleep = (shape if index == oldest else younger) == "asleep"
        if asleep and not result.issue < held.alloc + 3:
            reached = False
        if not asleep and not result.issue > completed:
            reached = False
    found = counted_episodes(env, core, results, start, completed)
    episode = episode_of(found, oldest)
    if episode is None or not episode.rereads:
        reached = False
    else:
        label += f", L {episode.latency} cycles from the {kind}'s completion against {episode.bound}"
        if younger is not None:
            other = pa_line(env, ops[oldest + 1].addr)
            taken = [entry[2] - completed for entry in reads(env, start) if entry[0] == other]
            label += f", its read taken {episode.rereads[0][2] - completed} and M's {taken} after it"
    return label, found, reached


async def release_sweep(dut, name, seed, points, aimed):
    env, core, recorder = release_env(dut, seed)
    await env.start()
    faults = []
    runs, landed = await sweep_runs(env, points, lambda env, point: barrier_case(env, recorder, point, faults))
    for label, _ in runs:
        dut._log.info("%s", label)
    check_all(dut, name, runs, landed, aimed, faults)


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms", expect_error=known_issue("load_released_after_barrier"))
async def load_released_after_barrier(dut):
    """A load behind a FENCE, AMO, LR or SC is released in the cycle after the barrier completes.

    An older store whose retirement is held for 8 or 16 cycles keeps the
    barrier from the ROB head. The load misses on a new line of set 63. It
    is either scheduled after its hold bit rose, so that it issues when the
    bit falls, or issued in the cycle after its allocation, before the bit
    rose, so that it sleeps until the LSU wakes it. Its hold bit must be set
    from the third cycle after the barrier's allocation until the barrier
    completes and clear in the next cycle, and the load must complete within
    L2 latency plus 24 cycles of the barrier's completion.
    """
    points = [(kind, shape, None, retire) for kind in BARRIERS for shape in ("held", "asleep") for retire in (8, 16)]
    await release_sweep(dut, "load_released_after_barrier", 501, points, "every load in the shape aimed at")


@cocotb.test(timeout_time=TIMEOUT_MS * 40, timeout_unit="ms",
             expect_error=known_issue("oldest_load_released_with_younger_miss"))
async def oldest_load_released_with_younger_miss(dut):
    """The oldest load and a younger load to another line of its set leave a barrier together.

    As ``load_released_after_barrier``, with a younger load M to a new line
    of set 63 behind the oldest load L. M either slept behind the barrier
    like L, or the scheduler asks to issue it from 3 cycles before to 3
    after the cycle in which its hold bit must fall, and issues it in the
    first of those cycles with the bit clear. The completion is seen only
    in its own cycle, so every offset up to 0 asks for the cycle after it
    and gives the same stimulus. M's miss must not push L past L2 latency
    plus 24 cycles of the barrier's completion, and both hold bits must
    fall in the cycle after it.
    """
    points = [(kind, shape, younger, 12) for kind in BARRIERS for shape in ("held", "asleep")
              for younger in ("asleep",) + tuple(range(-3, 4))]
    await release_sweep(dut, "oldest_load_released_with_younger_miss", 502, points,
                        "every load in the shape aimed at")


# LOADS BEHIND TWO BARRIERS

async def two_barrier_case(env, recorder, point, faults):
    first_kind, second_kind, shape, gap = point
    core = env.core
    rng = random.Random(f"{first_kind} {second_kind} {shape} {gap}")
    older_lines = [line_at(OLDER_SET, 2), line_at(OLDER_SET + 1, 2)]
    barrier_lines = [line_at(BARRIER_SET + 2, 3), line_at(BARRIER_SET + 3, 3)]
    await warm(env, older_lines + barrier_lines)

    # Each barrier waits for the retirement of the store ahead of it, the second one `gap` cycles later
    ops = [store(older_lines[0] + 8, rng.getrandbits(64)), barrier(first_kind, barrier_lines[0] + 8, rng),
           store(older_lines[1] + 8, rng.getrandbits(64)), barrier(second_kind, barrier_lines[1] + 8, rng),
           load(line_at(LOAD_SET, 30) + 8)]
    oldest = 4
    start = env.cycle
    lq, watch = lq_index_watch(core, [oldest])
    core.clear_script()
    core.issue(oldest, LOAD, 0 if shape == "asleep" else 4)
    core.hold(0, 8)
    core.hold(2, 8 + gap)
    results = await scripted_run(env, ops, watch)
    await quiet(env)

    label = f"{first_kind} then {second_kind}, {gap} cycles apart, load {shape}"
    first, second = results[1], results[3]
    assert first.complete is not None and second.complete is not None, f"{label}: a barrier did not complete"
    reached = second.complete > first.complete + 2 and oldest in lq
    if oldest in lq:
        faults.extend(hold_faults(recorder, label, lq[oldest], second.alloc + 3, second.complete - 1,
                                  second.complete + 1))
    found = counted_episodes(env, core, results, start, second.complete)
    episode = episode_of(found, oldest)
    reached = reached and episode is not None and bool(episode.rereads)
    label += f", barriers completing at {first.complete - start} and {second.complete - start}"
    return label, found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms",
             expect_error=known_issue("load_released_after_last_barrier"))
async def load_released_after_last_barrier(dut):
    """A load behind two barriers that complete at different cycles is released after the later one.

    Each barrier follows a store whose retirement is held, the second one 6
    or 14 cycles longer, so the barriers complete at different cycles. The
    load's hold bit must stay set until the second completes and fall in the
    next cycle, and the load must complete within L2 latency plus 24 cycles
    of that completion.
    """
    env, core, recorder = release_env(dut, 503)
    await env.start()
    faults = []
    pairs = [("fence", "amo"), ("amo", "lr"), ("lr", "sc"), ("sc", "fence")]
    points = [(first, second, shape, gap) for first, second in pairs for shape in ("held", "asleep")
              for gap in (6, 14)]
    runs, landed = await sweep_runs(env, points,
                                    lambda env, point: two_barrier_case(env, recorder, point, faults))
    for label, _ in runs:
        dut._log.info("%s", label)
    check_all(dut, "load_released_after_last_barrier", runs, landed, "the second barrier completing later",
              faults)


# LOAD BEHIND A BARRIER AND ITS PREDICTED STORE

PC_PAIR = 0x1900
TRAIN_PAGE = 11


async def train_pair(env, rng):
    """Train the store-set predictor on the store at PC_PAIR + 4 and the load at PC_PAIR + 8."""
    flushes = env.counters.order_flushes
    env.core.clear_script()
    for _ in range(6):
        address = line_at(0, TRAIN_PAGE) + 8 * rng.randrange(512)
        await env.run([MemOp("load", address + 64, 3, pc=PC_PAIR),
                       MemOp("store", address, 3, data=rng.getrandbits(64), dep=0, pc=PC_PAIR + 4),
                       MemOp("load", address, 3, pc=PC_PAIR + 8)])
    assert env.counters.order_flushes > flushes, "the pair raised no ordering flush to train on"
    await quiet(env)


async def predicted_store_case(env, recorder, point, faults):
    kind, late = point
    core = env.core
    rng = random.Random(f"{kind} {late}")
    older_line = line_at(OLDER_SET, 2)
    barrier_line = line_at(BARRIER_SET, 3)
    await warm(env, [older_line, barrier_line])
    await train_pair(env, rng)

    # The load's predicted store sends its STD either well before the barrier completes or `late` cycles after
    ops = [store(older_line + 8, rng.getrandbits(64)), store(older_line + 40, rng.getrandbits(64)),
           barrier(kind, barrier_line + 16, rng),
           MemOp("store", line_at(BARRIER_SET + 4, 3) + 8, 3, data=rng.getrandbits(64), pc=PC_PAIR + 4),
           MemOp("load", line_at(LOAD_SET, 30) + 8, 3, pc=PC_PAIR + 8)]
    fenced, predicted, oldest = 2, 3, 4
    start = env.cycle
    lq, watch = lq_index_watch(core, [oldest])
    done = set()

    barrier_done, completion = completion_watch(core, fenced)

    def schedule(c):
        if core.t0 is None or late is None:
            return
        completed = barrier_done.get("cycle")
        if once(done, "std", c, None if completed is None else completed + late - 1):
            core.issue_at[(predicted, STD)] = (c + 1 - core.t0, 0)

    core.clear_script()
    core.issue(oldest, LOAD, 4)
    core.issue(predicted, STD, 2 if late is None else LATER)
    core.hold(0, 12)
    results = await scripted_run(env, ops, hook_chain(watch, completion, schedule))
    await quiet(env)

    std_issue = results[predicted].std_issue
    label = (f"{kind}, predicted store's STD "
             f"{'early' if late is None else f'{late} cycles after the completion'}")
    held = results[fenced]
    completed = held.complete
    assert completed is not None and std_issue is not None, f"{label}: the {kind} or the STD did not complete"
    if oldest not in lq:
        faults.append(f"{label}: LQ index of the load not seen")
        return label, [], False
    if late is None:
        reached = std_issue < completed - 2
        faults.extend(hold_faults(recorder, label, lq[oldest], held.alloc + 3, completed - 1, completed + 1))
        counted_from = completed
    else:
        # The STD completes a cycle after its issue, so its condition has ended by then at the latest
        reached = std_issue > completed + 2
        faults.extend(hold_faults(recorder, label, lq[oldest], held.alloc + 3, std_issue, std_issue + 2))
        counted_from = std_issue
    found = counted_episodes(env, core, results, start, counted_from)
    episode = episode_of(found, oldest)
    reached = reached and results[oldest].issue > counted_from and episode is not None and bool(episode.rereads)
    label += f", STD issued {std_issue - completed:+d} cycles from the completion"
    return label, found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms",
             expect_error=known_issue("load_released_after_barrier_and_store"))
async def load_released_after_barrier_and_store(dut):
    """A load held by a barrier and by its predicted store is released after the later of the two.

    The predictor is trained on a store and load pair first. The load is
    then allocated behind a FENCE, AMO, LR or SC and behind a store of its
    store set, whose STD issues either long before the barrier completes or
    3 or 9 cycles after. The prediction holds the load from the cycle after
    its allocation, so it is never issued before its hold bit rises. The
    bit must stay set until the barrier completes or, when the STD comes
    later, through the STD's issue. It must fall in the cycle after the
    barrier's completion, or at the latest two cycles after the STD's issue,
    a cycle after the STD completes. The load must complete within L2
    latency plus 24 cycles of the later of the two.
    """
    env, core, recorder = release_env(dut, 505)
    await env.start()
    faults = []
    points = [(kind, late) for kind in BARRIERS for late in (None, 3, 9)]
    runs, landed = await sweep_runs(env, points,
                                    lambda env, point: predicted_store_case(env, recorder, point, faults))
    for label, _ in runs:
        dut._log.info("%s", label)
    check_all(dut, "load_released_after_barrier_and_store", runs, landed,
              "the load held and the STD on the side of the completion aimed at", faults)


# PAGE REPLAY WITH ITS LINE JUST EVICTED DIRTY

async def replay_victim_case(env, point):
    delay, ahead = point
    core = env.core
    ways = env.cfg.l1d_ways
    set_index, other_sets = 0, (1, 2)
    offset = set_index * 64 + 8
    dirty = [line_at(index, 1 + way) for index in (set_index,) + other_sets for way in range(ways)]
    # Store-buffer writes to new lines of other dirty sets go first, so that their victims hold writeback buffers
    writes = [store(line_at(other_sets[k], 40) + 8 * k, 0x7E50 + k) for k in range(ahead)]
    writes.append(store(line_at(set_index, 40) + 16, 0x7E57))

    # Find the last store's dirty victim in the set, then start again from the same state
    await dirty_lines(env, random.Random(700), dirty)
    start = env.cycle
    core.clear_script()
    await env.run(writes + [fence()])
    await quiet(env)
    victims = [line for _, _, line in channel_events(env, "C", start, C_WRITEBACK) if set_of(line) == set_index]
    assert victims, f"the store's miss to set {set_index} wrote back no dirty line"
    victim = victims[0] << 6
    await env.reset()
    await dirty_lines(env, random.Random(700), dirty)

    # A word store at the load's page offset, on another physical page with the same VA[19:12], has its
    # address, so the load's first pass replays while the store-buffer write evicts the load's line
    target = victim + (offset % 64)
    other_page = target + 0x10_0000 + 4
    assert pa_line(env, other_page) != pa_line(env, target)
    ops = writes + [store(other_page, 0x5A5A_5A5A, 2), load(target)]
    evicter, same_offset, oldest = ahead, ahead + 1, ahead + 2
    start = env.cycle
    core.clear_script()
    for index in range(evicter + 1):
        core.hold(index, LATER)
    core.hold(same_offset, LATER)
    core.issue(same_offset, STA, 0)
    core.issue(oldest, LOAD, LATER)
    done = set()

    def hook(c):
        if core.t0 is None:
            return
        if once(done, "retire", c, core.t0 + 8):
            for index in range(evicter + 1):
                allow_retire(core, index, c)
        committed = core.results[evicter].std_retire
        due = None if committed is None else committed + delay
        if once(done, "load", c, due):
            release(core, oldest, c)
        if once(done, "drain", c, None if due is None else due + 2 * NOMINAL_L2_LATENCY + 24):
            allow_retire(core, same_offset, c)

    results = await scripted_run(env, ops, hook)
    await quiet(env)
    await env.check_memory()
    found = episodes(env, results, start)
    episode = episode_of(found, oldest)
    result = results[oldest]
    reached = False
    if episode is not None and episode.rereads:
        written = [c for c, _, line in channel_events(env, "C", start, C_WRITEBACK) if line == episode.line]
        own_victim = [c for c, _, line in channel_events(env, "C", episode.start, C_WRITEBACK)
                      if line != episode.line and set_of(line) == set_index and c <= episode.end]
        evicted = any(episode.start - 8 <= c <= episode.rereads[0][2] for c in written)
        reached = len(result.wakeups) >= 3 and evicted and bool(own_victim)
    label = (f"{ahead} store-buffer misses ahead, oldest issued {delay + 1} cycles after the last store's commit, "
             f"{len(result.wakeups)} passes")
    if episode is not None:
        label += f", {episode.latency} cycles against {episode.bound}"
    sta = results[same_offset]
    if episode is not None and episode.rereads:
        written = [c - result.issue for c, _, line in channel_events(env, "C", start, C_WRITEBACK)
                   if line == episode.line]
        label += f", its line written back {written} and read {episode.rereads[0][2] - result.issue} after its issue"
    return label, found, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms",
             expect_error=known_issue("oldest_load_page_replay_into_dirty_set"))
async def oldest_load_page_replay_into_dirty_set(dut):
    """The oldest load replays at its page offset while a store-buffer write evicts its dirty line.

    Sets 0, 1 and 2 are full of dirty lines. One or two committed stores to
    new lines of sets 1 and 2 miss first, so that their dirty victims hold
    writeback buffers, and a committed store to a new line of set 0 evicts
    line X, which a first run finds. After a reset and the same stores, a
    word store at the page offset of X's second doubleword, on another
    physical page with the same VA[19:12], issues its STA, and the oldest
    load of that doubleword issues from 19 to 33 cycles after the last
    store's commit. Its first pass replays for the page offset, its line
    request finds X leaving and takes a dirty victim of its own, and its
    replay misses. The load must complete within L2 latency plus 24 cycles
    of its issue.
    """
    env, core, recorder = release_env(dut, 504)
    await env.start()
    points = [(delay, 2) for delay in range(18, 33)] + [(delay, 1) for delay in range(18, 27, 2)]
    runs, landed = await sweep_runs(env, points, replay_victim_case)
    for label, _ in runs:
        dut._log.info("%s", label)
    check_episodes(dut, "oldest_load_page_replay_into_dirty_set", runs, landed,
                   "a page replay and a miss of the oldest load, a Writeback of its line near its start and one of "
                   "its own victim before its completion")


# Keep pytest from collecting the cocotb tests, which the runner starts
for _test in (load_released_after_barrier, oldest_load_released_with_younger_miss, load_released_after_last_barrier,
              load_released_after_barrier_and_store, oldest_load_page_replay_into_dirty_set):
    _test.__test__ = False
del _test
