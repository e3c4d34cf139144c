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
from env.config import EXT_SIGN, EXT_ZERO, LINE_BYTES, LOAD, PAGE_BYTES, STA, STD  # noqa: E402
from env.core import WrongPath  # noqa: E402
from scripted import EAGER, scripted_env  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_MS = 10
BASE = 0x8000_0000
OLDEST_LOAD_MARGIN = 24        # requirements: L2 latency plus 24 cycles
LR_WINDOW = 64                 # interface: cycles an LR keeps its line
LATENCY = 40                   # L2 request to first beat, fixed
LR_LATENCY = 80                # keeps the removed loads' fills out past the oldest load's miss
LATER = 100_000                # issue offset of a load that a hook releases
NEVER = 1 << 40

# KNOWN ISSUES
# Bounds this release misses, listed in the README. The tests still run and
# must still miss the bound; a pass is reported as an error, so the list is
# kept current.
KNOWN_ISSUES = {
    ("oldest_load_partial_cover_late_commit", "large"): "store-buffer reads leave after the load issues",
    ("oldest_load_partial_cover_late_commit", "small"): "store-buffer reads leave after the load issues",
}


class BoundMissed(Exception):
    """A measured latency is over its bound. Raised instead of an assertion so
    that a known miss cannot hide a failed value check."""


def known_issue(name):
    return (BoundMissed,) if (name, BUILD) in KNOWN_ISSUES else ()


def check_bound(latency, bound, message):
    if latency > bound:
        raise BoundMissed(f"{message}: {latency} cycles, bound {bound}")


# PYTEST ENTRY

@pytest.mark.parametrize("build", ("large", "small"))
def test_bounds(build):
    import runner
    runner.run("top_bounds", "mfl_lsu", "test_top_bounds", HERE, build=build)


# OPERATIONS AND HELPERS

def load(address, size=3, ext=EXT_ZERO):
    return MemOp("load", address, size, ext=ext)


def store(address, data, size=3):
    return MemOp("store", address, size, data=data)


def lr(address, size=3):
    return MemOp("lr", address, size, ext=EXT_SIGN)


def sc(address, data, size=3):
    return MemOp("sc", address, size, ext=EXT_SIGN, data=data)


def line_at(set_index, tag, base=BASE):
    return base + tag * PAGE_BYTES + set_index * LINE_BYTES


def make(dut, seed, **changes):
    return scripted_env(dut, BUILD, seed, EAGER.but(**changes), log=dut._log)


def figure(dut, name, text):
    dut._log.info("FIGURE %s %s: %s", name, BUILD, text)


def release(core, index, c):
    """Issue the load of op `index` from the cycle after `c`."""
    core.issue_at[(index, LOAD)] = (c + 1 - core.t0, 0)


def live(core, index, kind):
    for uop in core.rob:
        if not uop.wrong and uop.index == index and uop.kind == kind:
            return uop
    return None


def held(core, index):
    """The load of op `index` is not allocated yet or has its hold bit set."""
    for uop in core.rob:
        if not uop.wrong and uop.index == index and uop.kind == LOAD:
            return (core.hold_now >> uop.lq) & 1
    return True


def requests(env, lines, start):
    return [(c, line) for c, channel, _, line, _ in env.l2.log if channel == "A" and line in lines and c >= start]


async def quiet(env, cycles=16):
    count = 0
    while count < cycles:
        await env.idle(1)
        count = count + 1 if env.l2.idle() else 0


# LR WINDOW AGAINST THE OLDEST LOAD

def abandon(env, core, paths, ready):
    """Send each list of `paths` ahead of the next program, as a path that the core abandons.

    A path goes in once the one before it is flushed, and is flushed from
    its first micro-op in the cycle `ready(uops, c)` first holds after all
    of it is allocated. Nothing of it retires and the model never applies
    it. Returns the micro-ops of each path, for the report.
    """
    queue = [WrongPath(ops, env.model.fork().evaluate(ops), NEVER, 0) for ops in paths]
    sent = []
    decide = core.decide

    def decide_and_flush(c, obs, drive):
        if core.wp is None and queue:
            core.wp = queue.pop(0)
            sent.append([])
        path = core.wp
        if path is not None and path.deadline == NEVER:
            sent[-1][:] = [uop for uop in core.rob if uop.wrong]
            if len(sent[-1]) == len(path.slots) and ready(sent[-1], c):
                path.deadline = c
        decide(c, obs, drive)

    core.decide = decide_and_flush
    return sent


async def lr_window_case(env, core, rng, set_index, removed):
    """One run of the LR window case. Returns the oldest load's latency and a description."""
    ways = env.cfg.l1d_ways
    reserved = line_at(set_index, 1) + 8
    oldest = 1
    lines = [line_at(set_index, 4 + k) + 8 * (k % 8) for k in range(ways - 1)]
    core.clear_script()
    await env.run([load(reserved)])
    await quiet(env)

    if removed:
        ops = [lr(reserved), load(line_at(set_index, 3) + 16), sc(reserved, rng.getrandbits(64) | 1),
               load(reserved)]
        others = {env.pages.translate(address) >> 6 for address in lines}
    else:
        ops = [lr(reserved), load(line_at(set_index, 3) + 16)] + [load(address) for address in lines[1:]]
        ops += [store(lines[0], rng.getrandbits(64)), sc(reserved, rng.getrandbits(64) | 1), load(reserved)]
        others = {env.pages.translate(op.addr) >> 6 for op in ops[oldest + 1:-2]}

    # The oldest load goes once every other line of the set has its request out
    seen = {}
    start = env.cycle

    def release_oldest(c):
        lr_done = core.results[0].complete if core.results else None
        if "issue" in seen or lr_done is None or core.t0 is None or held(core, oldest):
            return
        busy = {line for line, _ in env.l2.outstanding.values()} | set(env.l2.await_ack)
        reserving = len(busy & others)
        if reserving >= ways - 1 or c >= lr_done + LR_WINDOW // 2:
            seen.update(issue=c + 1, reserving=reserving, lr_done=lr_done)
            release(core, oldest, c)

    def requested(uops, c):
        out = {line for _, line in requests(env, others, start)}
        return all(env.pages.translate(uop.op.addr) >> 6 in out for uop in uops)

    env.l2.hooks.append(release_oldest)
    if removed:
        # In the small build the oldest of these loads asks last, because
        # only the oldest load may take the last free MSHR
        paths = abandon(env, core, [[load(address) for address in lines[1:]], [load(lines[0])]], requested)
    core.issue(oldest, LOAD, LATER)
    try:
        results = await env.run(ops)
    finally:
        env.l2.hooks.remove(release_oldest)
        if removed:
            del core.decide

    load_ = results[oldest]
    latency = load_.data - load_.issue
    where = "misses of a removed path" if removed else "misses of younger loads"
    line = env.pages.translate(load_.op.addr) >> 6
    env.log.info("%s: LR done %d, oldest load issued %d with %d of the set's other %d ways reserved, its request "
                 "at %s, wakeups %s, data %d; requests of the other lines %s; SC returned %d", where,
                 seen["lr_done"], load_.issue, seen["reserving"], ways - 1, requests(env, {line}, start),
                 load_.wakeups, load_.data, requests(env, others, start), results[-2].value)
    if removed:
        flushed = [uop.removed for path in paths for uop in path]
        assert len(flushed) == ways - 1 and max(flushed) < results[0].complete, (
            f"{where}: the removed loads were flushed at {flushed}, the LR completed at {results[0].complete}")
    # Younger loads are held behind the LR and ask after it, so the last
    # free way is kept for the oldest load
    least = ways - 1 if removed else ways - 2
    assert seen["reserving"] >= least, (
        f"{where}: only {seen['reserving']} of the set's other {ways - 1} lines had requests out when the oldest "
        f"load issued")
    assert load_.issue == seen["issue"], (
        f"{where}: the oldest load issued at {load_.issue}, released for {seen['issue']}")
    assert load_.issue < seen["lr_done"] + LR_WINDOW, f"{where}: the oldest load issued after the LR window"
    await quiet(env)
    await env.check_memory()
    return latency, (f"{latency} cycles with {where}, issued {load_.issue - seen['lr_done']} cycles after the LR "
                     f"completed")


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms", expect_error=known_issue("oldest_load_lr_window"))
async def oldest_load_lr_window(dut):
    """The oldest load misses to a set whose last free way an LR window may keep.

    Line X of one set is in the L1, Exclusive, and an LR to it completes.
    In a first run, loads to WAYS - 2 other lines of the set and a committed
    store to one more then miss. They are younger than the LR, so they are
    held until it completes. In a second run, loads on a path that the core
    abandons miss to WAYS - 1 lines of the set before the LR, which reserves
    every way but X's, and their fills keep the ways after the flush. The
    oldest load, to yet another line of the set, issues after the LR once
    those requests are out, inside the 64-cycle window. It must complete
    within L2 latency plus 24 cycles of its issue, so the window must give
    up X's way where no other is left. The SC to X after the loads may then
    fail, which the scoreboard accepts after a fill in the set, and every
    value and the final memory must match the model.
    """
    env, core, recorder = make(dut, 91, l2_latency=(LR_LATENCY, LR_LATENCY))
    await env.start()
    rng = random.Random(91)
    bound = LR_LATENCY + OLDEST_LOAD_MARGIN
    measured = []
    for removed in (False, True):
        await env.reset()
        measured.append(await lr_window_case(env, core, rng, 21, removed))
    worst = max(measured)
    figure(dut, "oldest_load_lr_window", f"{'; '.join(text for _, text in measured)}, L2 latency {LR_LATENCY} "
                                         f"(target {bound})")
    check_bound(worst[0], bound, f"oldest load behind an LR window ({worst[1]})")


# PARTIAL COVER BEHIND A FULL STORE BUFFER

@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("oldest_load_partial_cover_full_csb"))
async def oldest_load_partial_cover_full_csb(dut):
    """The oldest load waits for the drain of a partly covering store while the store buffer is full.

    Eight committed stores to absent lines of eight sets fill the store
    buffer, and every entry waits for its line (in the small build only
    three get an MSHR, the others are refused until one frees). A word store
    behind them is at the SQ head and cannot drain. The oldest load reads the
    doubleword that holds the word and issues once the stores' requests are
    out. Its line is absent in a first run and in the L1 in a second. It must
    complete within L2 latency plus 24 cycles of its issue.
    """
    env, core, recorder = make(dut, 92, l2_latency=(LATENCY, LATENCY))
    await env.start()
    rng = random.Random(92)
    entries = env.cfg.csb_entries
    sent = min(entries, env.cfg.mshrs - 1)
    bound = LATENCY + OLDEST_LOAD_MARGIN
    measured = []
    for resident in (False, True):
        where = "line in the L1" if resident else "line absent"
        await env.reset()
        target = line_at(30, 6) + 8
        if resident:
            core.clear_script()
            await env.run([load(target)])
            await quiet(env)
        ops = [store(line_at(2 + k, 7) + 8 * rng.randrange(8), rng.getrandbits(64)) for k in range(entries)]
        ops += [store(target + 4, rng.getrandbits(32), 2), load(target)]
        covering, oldest = entries, entries + 1
        filling = {env.pages.translate(op.addr) >> 6 for op in ops[:entries]}

        seen = {}

        def release_oldest(c, seen=seen, filling=filling):
            if "issue" in seen or core.t0 is None or not core.results or held(core, oldest):
                return
            committed = core.results[covering].std_retire is not None
            out = len({line for _, line in requests(env, filling, start)})
            if (committed and out >= sent) or c >= core.t0 + 200:
                seen.update(issue=c + 1, out=out, committed=committed, sq_free=recorder.obs[c].sq_free)
                release(core, oldest, c)

        env.l2.hooks.append(release_oldest)
        core.clear_script()
        core.issue(oldest, LOAD, LATER)
        start = env.cycle
        try:
            results = await env.run(ops)
        finally:
            env.l2.hooks.remove(release_oldest)

        load_ = results[oldest]
        latency = load_.data - load_.issue
        drained = [c for c, obs in sorted(recorder.obs.items())
                   if c > load_.issue and obs.sq_free == env.cfg.sq_entries]
        line = env.pages.translate(target) >> 6
        dut._log.info("%s: oldest load issued %d with %d store lines requested and SQ free %d, store drained by %s, "
                      "load wakeups %s, data %d, requests of its line %s", where, load_.issue, seen["out"],
                      seen["sq_free"], drained[:1], load_.wakeups, load_.data, requests(env, {line}, start))
        assert seen["committed"] and seen["out"] >= sent, (
            f"{where}: the store buffer was not full when the load issued")
        assert seen["sq_free"] == env.cfg.sq_entries - 1, (
            f"{where}: SQ free count {seen['sq_free']} when the load issued, expected the covering store alone")
        assert load_.wakeups and load_.wakeups[0] == load_.issue + 3 and len(load_.wakeups) > 1, (
            f"{where}: the oldest load did not wait (wakeups {load_.wakeups})")
        measured.append((latency, f"{latency} cycles with the {where}"))
        await quiet(env)
        await env.check_memory()
    worst = max(measured)
    figure(dut, "oldest_load_partial_cover_full_csb", f"{'; '.join(text for _, text in measured)}, from the "
                                                      f"load's issue, L2 latency {LATENCY} (target {bound})")
    check_bound(worst[0], bound, f"oldest load behind a partial cover and a full store buffer ({worst[1]})")


# PARTIAL COVER WITH A LATE COMMIT

@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("oldest_load_partial_cover_late_commit"))
async def oldest_load_partial_cover_late_commit(dut):
    """The oldest load waits for a partly covering store that commits after the load has issued.

    The program is that of the full store buffer case: eight stores to
    absent lines of eight sets, a word store, and the oldest load of the
    doubleword that holds the word. The load issues once every STA and STD
    has completed, and no store retires before the cycle after its issue.
    The eight stores then fill the store buffer, and the word store drains
    only once one of their lines is owned and written. Their ownership
    requests may leave at their STAs or only from the store buffer, and the
    test reports which. The load's line is absent in a first run and in the
    L1 in a second. It must complete within L2 latency plus 24 cycles of its
    issue.
    """
    env, core, recorder = make(dut, 93, l2_latency=(LATENCY, LATENCY))
    await env.start()
    rng = random.Random(93)
    entries = env.cfg.csb_entries
    bound = LATENCY + OLDEST_LOAD_MARGIN
    measured = []
    for resident in (False, True):
        where = "line in the L1" if resident else "line absent"
        await env.reset()
        target = line_at(30, 6) + 8
        if resident:
            core.clear_script()
            await env.run([load(target)])
            await quiet(env)
        ops = [store(line_at(2 + k, 7) + 8 * rng.randrange(8), rng.getrandbits(64)) for k in range(entries)]
        ops += [store(target + 4, rng.getrandbits(32), 2), load(target)]
        oldest = entries + 1
        filling = {env.pages.translate(op.addr) >> 6 for op in ops[:entries]}

        # Stores retire from the cycle after the load's issue
        def release_oldest(c):
            if core.t0 is None or 0 not in core.retire_after:
                return
            load_uop = live(core, oldest, LOAD)
            if (oldest, LOAD) in core.scripted_done:
                if load_uop is not None and load_uop.issue is not None:
                    del core.retire_after[0]
                return
            stores = [live(core, index, kind) for index in range(oldest) for kind in (STA, STD)]
            if held(core, oldest) or any(uop is None or uop.cmpl is None for uop in stores):
                return
            if core.issue_at[(oldest, LOAD)][0] == LATER:
                release(core, oldest, c)

        env.l2.hooks.append(release_oldest)
        core.clear_script()
        core.issue(oldest, LOAD, LATER)
        core.hold(0, NEVER)
        start = env.cycle
        try:
            results = await env.run(ops)
        finally:
            env.l2.hooks.remove(release_oldest)

        load_ = results[oldest]
        latency = load_.data - load_.issue
        line = env.pages.translate(target) >> 6
        store_requests = requests(env, filling, start)
        retired = min(min(result.retire, result.std_retire) for result in results[:oldest])
        sq_free = recorder.obs[load_.issue].sq_free
        drained = [c for c, obs in sorted(recorder.obs.items())
                   if c > load_.issue and obs.sq_free == env.cfg.sq_entries]
        dut._log.info("%s: oldest load issued %d with SQ free %d, first store retired %d, store lines requested "
                      "at %s, store drained by %s, load wakeups %s, data %d, requests of its line %s", where,
                      load_.issue, sq_free, retired, [c for c, _ in store_requests], drained[:1], load_.wakeups,
                      load_.data, requests(env, {line}, start))
        assert retired > load_.issue, (
            f"{where}: a store retired at {retired}, before the load issued at {load_.issue}")
        early = sum(c < load_.issue for c, _ in store_requests)
        dut._log.info("%s: %d of %d store line requests left before the load issued", where, early,
                      len(store_requests))
        assert sq_free == env.cfg.sq_entries - oldest, (
            f"{where}: SQ free count {sq_free} when the load issued, expected every store in the SQ")
        assert load_.wakeups and load_.wakeups[0] == load_.issue + 3 and len(load_.wakeups) > 1, (
            f"{where}: the oldest load did not wait (wakeups {load_.wakeups})")
        measured.append((latency, f"{latency} cycles with the {where}"))
        await quiet(env)
        await env.check_memory()
    worst = max(measured)
    figure(dut, "oldest_load_partial_cover_late_commit", f"{'; '.join(text for _, text in measured)}, from the "
                                                         f"load's issue, L2 latency {LATENCY} (target {bound})")
    check_bound(worst[0], bound, f"oldest load behind a partial cover committed after its issue ({worst[1]})")


# Keep pytest from collecting the cocotb tests, which the runner starts
for _test in (oldest_load_lr_window, oldest_load_partial_cover_full_csb, oldest_load_partial_cover_late_commit):
    _test.__test__ = False
del _test
